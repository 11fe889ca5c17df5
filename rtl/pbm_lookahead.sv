// Request intake and delay line

`include "pbm_assert.svh"

module pbm_lookahead
  import pbm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pbm_cfg_t cfg_i,
    input logic     hold_i,
    input logic     clear_i,

    input  logic   deq_valid_i,
    output logic   deq_ready_o,
    input  queue_t deq_queue_i,

    input logic    commit_valid_i,
    input commit_t commit_i,

    input logic advance_i,

    output logic           request_valid_o,
    output request_event_t request_o,

    output logic  exit_valid_o,
    output exit_t exit_o,

    input  flush_state_t flush_i,
    input  logic         flush_detach_i,
    output logic         flush_quiet_o,

    output request_events_t events_o,
    output logic            idle_o
);

  // Entries in the line never exceed D, which is below DELAY_SLOTS
  typedef logic [DL_BITS-1:0] line_count_t;

  localparam int unsigned ENTRY_BITS = $bits(exit_t);

  // Configuration
  line_count_t  delay;
  participant_t phantom;

  assign delay   = line_count_t'(cfg_i.mode_cfg.delay_entries);
  assign phantom = participant_t'(cfg_i.mode_cfg.num_queues);

  // Delay-line state
  dl_slot_t write_slot_d;
  dl_slot_t write_slot_q;
  line_count_t filled_d;
  line_count_t filled_q;
  line_count_t occupied_d;
  line_count_t occupied_q;

  // Write stage
  logic stage_valid_q;
  dl_slot_t stage_slot_q;
  exit_t stage_entry_q;
  participant_t stage_participant_q;
  request_events_t stage_events_q;

  // Exit prefetch
  logic forward_q;
  exit_t forward_entry_q;
  logic [ENTRY_BITS-1:0] line_read_data;
  dl_slot_t read_slot;
  exit_t exit_entry;
  logic exit_live;
  logic exit_real;

  // Per-queue counts
  queue_count_t requestable_q[MAX_QUEUES];
  logic [MAX_QUEUES-1:0] requestable_nonzero_q;
  line_count_t pending_q[MAX_QUEUES];
  logic [MAX_QUEUES-1:0] pending_nonzero_q;

  // Request handshake
  logic accept;
  logic advance;
  logic queue_invalid;
  logic queue_flushing;
  logic queue_empty;
  entry_kind_e accept_kind;
  logic accept_real;

  assign deq_ready_o = rst_ni && advance_i && !hold_i;
  assign accept = deq_valid_i && deq_ready_o;
  assign advance = deq_ready_o && ((occupied_q != '0) || deq_valid_i);

  // Classify the request
  assign queue_invalid = {1'b0, deq_queue_i} >= cfg_i.mode_cfg.num_queues;
  assign queue_flushing = flush_i.active && (flush_i.queue == deq_queue_i);
  assign queue_empty = !requestable_nonzero_q[deq_queue_i];

  always_comb begin
    if (queue_invalid) begin
      accept_kind = ENTRY_INVALID;
    end else if (queue_flushing) begin
      accept_kind = ENTRY_FLUSHED;
    end else if (queue_empty) begin
      accept_kind = ENTRY_EMPTY;
    end else begin
      accept_kind = ENTRY_REAL;
    end
  end

  assign accept_real = accept && (accept_kind == ENTRY_REAL);

  // Requestable counts
  // A commit is counted at the end of its cycle, so a request in the same
  // cycle does not see it and a request in the next cycle does. A commit and
  // a claim of one queue in one cycle cancel, and neither is written.
  logic requestable_cancel;
  logic commit_write;
  logic claim_write;
  queue_count_t commit_count;
  queue_count_t claim_count;
  logic claim_nonzero;
  logic detach;

  assign detach = flush_detach_i && flush_i.active;
  assign requestable_cancel = commit_valid_i && accept_real && (commit_i.queue == deq_queue_i);
  assign commit_write = commit_valid_i && !requestable_cancel;
  assign claim_write = accept_real && !requestable_cancel;
  assign commit_count = requestable_q[commit_i.queue] + 1'b1;
  assign claim_count = requestable_q[deq_queue_i] - 1'b1;
  assign claim_nonzero = requestable_q[deq_queue_i] != queue_count_t'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < MAX_QUEUES; index++) begin
        requestable_q[index] <= '0;
      end
      requestable_nonzero_q <= '0;
    end else begin
      for (int unsigned index = 0; index < MAX_QUEUES; index++) begin
        if (clear_i || (detach && (flush_i.queue == queue_t'(index)))) begin
          requestable_q[index] <= '0;
          requestable_nonzero_q[index] <= 1'b0;
        end else if (commit_write && (commit_i.queue == queue_t'(index))) begin
          requestable_q[index] <= commit_count;
          requestable_nonzero_q[index] <= 1'b1;
        end else if (claim_write && (deq_queue_i == queue_t'(index))) begin
          requestable_q[index] <= claim_count;
          requestable_nonzero_q[index] <= claim_nonzero;
        end
      end
    end
  end

  // Pending counts
  // A real request is pending from its acceptance until it leaves the line.
  // Requests accepted before a flush stay real and pending, and egress answers
  // them at exit. Requests refused as flushed never count, so the flush sees
  // quiet once every real entry of the queue has left.
  logic pending_cancel;
  logic pending_add;
  logic pending_remove;
  line_count_t pending_add_count;
  line_count_t pending_remove_count;
  logic pending_remove_nonzero;

  assign pending_cancel = accept_real && exit_real && (exit_entry.queue == deq_queue_i);
  assign pending_add = accept_real && !pending_cancel;
  assign pending_remove = exit_real && !pending_cancel;
  assign pending_add_count = pending_q[deq_queue_i] + 1'b1;
  assign pending_remove_count = pending_q[exit_entry.queue] - 1'b1;
  assign pending_remove_nonzero = pending_q[exit_entry.queue] != line_count_t'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < MAX_QUEUES; index++) begin
        pending_q[index] <= '0;
      end
      pending_nonzero_q <= '0;
    end else begin
      for (int unsigned index = 0; index < MAX_QUEUES; index++) begin
        if (clear_i) begin
          pending_q[index] <= '0;
          pending_nonzero_q[index] <= 1'b0;
        end else if (pending_add && (deq_queue_i == queue_t'(index))) begin
          pending_q[index] <= pending_add_count;
          pending_nonzero_q[index] <= 1'b1;
        end else if (pending_remove && (exit_entry.queue == queue_t'(index))) begin
          pending_q[index] <= pending_remove_count;
          pending_nonzero_q[index] <= pending_remove_nonzero;
        end
      end
    end
  end

  assign flush_quiet_o = !pending_nonzero_q[flush_i.queue];

  // Line pointers and counts
  always_comb begin
    write_slot_d = write_slot_q;
    filled_d = filled_q;
    occupied_d = occupied_q;
    if (clear_i) begin
      write_slot_d = '0;
      filled_d = '0;
      occupied_d = '0;
    end else begin
      if (advance) begin
        write_slot_d = write_slot_q + 1'b1;
        if (filled_q < delay) begin
          filled_d = filled_q + 1'b1;
        end
      end
      if (accept && !exit_valid_o) begin
        occupied_d = occupied_q + 1'b1;
      end else if (exit_valid_o && !accept) begin
        occupied_d = occupied_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot_q <= '0;
      filled_q <= '0;
      occupied_q <= '0;
    end else begin
      write_slot_q <= write_slot_d;
      filled_q <= filled_d;
      occupied_q <= occupied_d;
    end
  end

  // Write stage
  // The entry is written one cycle after its advance, which keeps the RAM
  // write off the request input path. The prefetch below forwards it when D
  // is 2 and its slot is read in that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q  <= 1'b0;
      stage_events_q <= '0;
    end else begin
      stage_valid_q <= advance && !clear_i;
      stage_events_q.accepted <= accept;
      stage_events_q.real_request <= accept_real;
      stage_events_q.refused_empty <= accept && (accept_kind == ENTRY_EMPTY);
      stage_events_q.refused_invalid <= accept && (accept_kind == ENTRY_INVALID);
      stage_events_q.refused_flushed <= accept && (accept_kind == ENTRY_FLUSHED);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      stage_slot_q <= write_slot_q;
      stage_entry_q.kind <= accept ? accept_kind : ENTRY_IDLE;
      stage_entry_q.queue <= deq_queue_i;
      stage_participant_q <= accept_real ? participant_t'(deq_queue_i) : phantom;
    end
  end

  assign request_valid_o = stage_valid_q;
  assign request_o.queue = stage_participant_q;
  assign request_o.slot = stage_slot_q;
  assign events_o = stage_events_q;

  // Exit prefetch
  // Each advance reads the entry that leaves at the next advance. A slot that
  // the write stage fills in the same cycle is taken from the stage, because
  // the RAM returns the old word.
  assign read_slot = write_slot_q + 1'b1 - dl_slot_t'(delay);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q <= 1'b0;
    end else if (advance) begin
      forward_q <= stage_valid_q && (stage_slot_q == read_slot);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      forward_entry_q <= stage_entry_q;
    end
  end

  pbm_ram_1r1w #(
      .DEPTH(DELAY_SLOTS),
      .WIDTH(ENTRY_BITS)
  ) u_line (
      .clk_i       (clk_i),
      .write_en_i  (stage_valid_q),
      .write_addr_i(stage_slot_q),
      .write_data_i(stage_entry_q),
      .read_en_i   (advance),
      .read_addr_i (read_slot),
      .read_data_o (line_read_data)
  );

  // Leaving entry
  // Slots not written since reset or clear hold no entry, so the leaving
  // entry counts only once D advances have filled the line.
  assign exit_entry = forward_q ? forward_entry_q : exit_t'(line_read_data);
  assign exit_live = filled_q >= delay;
  assign exit_valid_o = deq_ready_o && exit_live && (exit_entry.kind != ENTRY_IDLE);
  assign exit_real = exit_valid_o && (exit_entry.kind == ENTRY_REAL);
  assign exit_o = exit_entry;

  assign idle_o = (occupied_q == '0) && !stage_valid_q;

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{cfg_i, commit_i.slot};

  // Assertions
  `PBM_ASSERT_KNOWN(deq_valid_known_a, deq_valid_i)
  `PBM_ASSERT_KNOWN(advance_known_a, advance_i)
  `PBM_ASSERT_KNOWN(hold_known_a, hold_i)
  `PBM_ASSERT_KNOWN(commit_valid_known_a, commit_valid_i)
  `PBM_ASSERT_KNOWN(exit_valid_known_a, exit_valid_o)
  `PBM_ASSERT(delay_range_a, delay >= line_count_t'(2))
  `PBM_ASSERT(occupied_range_a, occupied_q <= filled_q)
  `PBM_ASSERT(filled_range_a, filled_q <= delay)
  `PBM_ASSERT(exit_on_advance_a, exit_valid_o |-> advance)
  `PBM_ASSERT(exit_kind_known_a, exit_valid_o |-> !$isunknown(exit_entry))
  `PBM_ASSERT(accept_advances_a, accept |-> advance)
  `PBM_ASSERT(commit_queue_valid_a,
              commit_valid_i |-> ({1'b0, commit_i.queue} < cfg_i.mode_cfg.num_queues))
  `PBM_ASSERT_NEVER(requestable_overflow_a, commit_valid_i && (requestable_q[commit_i.queue] == '1))
  `PBM_ASSERT_NEVER(pending_underflow_a, exit_real && !pending_nonzero_q[exit_entry.queue])
  `PBM_ASSERT_NEVER(detach_not_quiet_a, detach && !flush_quiet_o)
  `PBM_ASSERT_NEVER(commit_at_detach_a,
                    detach && commit_valid_i && (commit_i.queue == flush_i.queue))
  `PBM_ASSERT(request_participant_range_a, request_valid_o |-> (request_o.queue <= phantom))
  `PBM_ASSERT(claim_visible_a, accept_real |-> (requestable_q[deq_queue_i] != '0))

endmodule
