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

  // Classify stage
  logic stage_valid_q;
  logic stage_accept_q;
  logic stage_invalid_q;
  logic stage_flushing_q;
  logic stage_commit_same_q;
  queue_t stage_queue_q;
  logic [MAX_QUEUES-1:0] stage_select_q;
  dl_slot_t stage_slot_q;

  // Event stage
  logic event_valid_q;
  request_event_t event_q;
  request_events_t events_q;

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
  logic [MAX_QUEUES-1:0] requestable_several_q;
  line_count_t pending_q[MAX_QUEUES];
  logic [MAX_QUEUES-1:0] pending_nonzero_q;

  // Request handshake
  logic accept;
  logic advance;

  assign deq_ready_o = rst_ni && advance_i && !hold_i;
  assign accept = deq_valid_i && deq_ready_o;
  assign advance = deq_ready_o && ((occupied_q != '0) || deq_valid_i);

  // Register the request
  // Only the invalid and flushing checks, the same-cycle commit compare and
  // a decoder see the request inputs. The staged queue is kept one-hot as
  // well, so that looking up its counts needs no wide select tree.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q  <= 1'b0;
      stage_accept_q <= 1'b0;
    end else begin
      stage_valid_q  <= advance && !clear_i;
      stage_accept_q <= accept && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      stage_invalid_q <= {1'b0, deq_queue_i} >= cfg_i.mode_cfg.num_queues;
      stage_flushing_q <= flush_i.active && (flush_i.queue == deq_queue_i);
      stage_commit_same_q <= commit_valid_i && (commit_i.queue == deq_queue_i);
      stage_queue_q <= deq_queue_i;
      stage_select_q <= MAX_QUEUES'(1) << deq_queue_i;
      stage_slot_q <= write_slot_q;
    end
  end

  // Look up the staged queue
  logic stage_nonzero;
  logic stage_several;
  queue_count_t claim_base;
  line_count_t pending_base;

  always_comb begin
    stage_nonzero = 1'b0;
    stage_several = 1'b0;
    claim_base = '0;
    pending_base = '0;
    for (int unsigned index = 0; index < MAX_QUEUES; index++) begin
      stage_nonzero = stage_nonzero | (stage_select_q[index] & requestable_nonzero_q[index]);
      stage_several = stage_several | (stage_select_q[index] & requestable_several_q[index]);
      claim_base = claim_base | (requestable_q[index] & {QUEUE_COUNT_BITS{stage_select_q[index]}});
      pending_base = pending_base | (pending_q[index] & {DL_BITS{stage_select_q[index]}});
    end
  end

  // Classify the request
  // The count now includes the commits of the acceptance cycle, which the
  // request must not see, so a commit of its queue in that cycle is taken
  // back by asking for two cells instead of one.
  logic stage_visible;
  entry_kind_e stage_kind;
  logic stage_real;
  exit_t stage_entry;

  assign stage_visible = stage_commit_same_q ? stage_several : stage_nonzero;

  always_comb begin
    if (!stage_accept_q) begin
      stage_kind = ENTRY_IDLE;
    end else if (stage_invalid_q) begin
      stage_kind = ENTRY_INVALID;
    end else if (stage_flushing_q) begin
      stage_kind = ENTRY_FLUSHED;
    end else if (!stage_visible) begin
      stage_kind = ENTRY_EMPTY;
    end else begin
      stage_kind = ENTRY_REAL;
    end
  end

  assign stage_real = stage_valid_q && (stage_kind == ENTRY_REAL);
  assign stage_entry.kind = stage_kind;
  assign stage_entry.queue = stage_queue_q;

  // Requestable counts
  // A commit is counted at the end of its cycle. A commit and a claim of one
  // queue in one cycle cancel, and neither is written.
  logic detach;
  logic [MAX_QUEUES-1:0] commit_hit;
  logic [MAX_QUEUES-1:0] claim_hit;
  queue_count_t commit_base;

  assign detach = flush_detach_i && flush_i.active;
  assign commit_base = requestable_q[commit_i.queue];
  assign claim_hit = stage_select_q & {MAX_QUEUES{stage_real}};

  always_comb begin
    commit_hit = '0;
    commit_hit[commit_i.queue] = commit_valid_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < MAX_QUEUES; index++) begin
        requestable_q[index] <= '0;
      end
      requestable_nonzero_q <= '0;
      requestable_several_q <= '0;
    end else begin
      for (int unsigned index = 0; index < MAX_QUEUES; index++) begin
        if (clear_i || (detach && (flush_i.queue == queue_t'(index)))) begin
          requestable_q[index] <= '0;
          requestable_nonzero_q[index] <= 1'b0;
          requestable_several_q[index] <= 1'b0;
        end else if (commit_hit[index] && !claim_hit[index]) begin
          requestable_q[index] <= commit_base + 1'b1;
          requestable_nonzero_q[index] <= 1'b1;
          requestable_several_q[index] <= requestable_nonzero_q[index];
        end else if (claim_hit[index] && !commit_hit[index]) begin
          requestable_q[index] <= claim_base - 1'b1;
          requestable_nonzero_q[index] <= requestable_several_q[index];
          requestable_several_q[index] <= claim_base > queue_count_t'(2);
        end
      end
    end
  end

  // Pending counts
  // A real request is pending from its classification until it leaves the
  // line. Requests accepted before a flush stay real and pending, and egress
  // answers them at exit. Requests refused as flushed never count, so the
  // flush sees quiet once every real entry of the queue has left.
  logic [MAX_QUEUES-1:0] remove_hit;
  line_count_t remove_base;

  assign remove_base = pending_q[exit_entry.queue];

  always_comb begin
    remove_hit = '0;
    remove_hit[exit_entry.queue] = exit_real;
  end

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
        end else if (claim_hit[index] && !remove_hit[index]) begin
          pending_q[index] <= pending_base + 1'b1;
          pending_nonzero_q[index] <= 1'b1;
        end else if (remove_hit[index] && !claim_hit[index]) begin
          pending_q[index] <= remove_base - 1'b1;
          pending_nonzero_q[index] <= remove_base != line_count_t'(1);
        end
      end
    end
  end

  // A request accepted just before the flush started may still be in the
  // classify stage, not yet counted
  assign flush_quiet_o = !pending_nonzero_q[flush_i.queue] &&
      !(stage_real && (stage_queue_q == flush_i.queue));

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

  // Report the event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
      events_q <= '0;
    end else if (clear_i) begin
      event_valid_q <= 1'b0;
      events_q <= '0;
    end else begin
      event_valid_q <= stage_valid_q;
      events_q.accepted <= stage_accept_q;
      events_q.real_request <= stage_real;
      events_q.refused_empty <= stage_kind == ENTRY_EMPTY;
      events_q.refused_invalid <= stage_kind == ENTRY_INVALID;
      events_q.refused_flushed <= stage_kind == ENTRY_FLUSHED;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q) begin
      event_q.queue <= stage_real ? participant_t'(stage_queue_q) : phantom;
      event_q.slot  <= stage_slot_q;
    end
  end

  assign request_valid_o = event_valid_q;
  assign request_o = event_q;
  assign events_o = events_q;

  // Exit prefetch
  // Each advance reads the entry that leaves at the next advance. The
  // classify stage writes its entry one cycle after the advance, so when D
  // is 2 the slot read is the one being written, and the RAM would return
  // the old word. The entry is then taken from the stage.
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
      forward_entry_q <= stage_entry;
    end
  end

  pbm_ram_1r1w #(
      .DEPTH(DELAY_SLOTS),
      .WIDTH(ENTRY_BITS)
  ) u_line (
      .clk_i       (clk_i),
      .write_en_i  (stage_valid_q),
      .write_addr_i(stage_slot_q),
      .write_data_i(stage_entry),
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

  assign idle_o = (occupied_q == '0) && !stage_valid_q && !event_valid_q;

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
  // A mode change shows the new delay one cycle before the clear, while the
  // line is held
  `PBM_ASSERT(filled_range_a, !hold_i |-> (filled_q <= delay))
  `PBM_ASSERT(exit_on_advance_a, exit_valid_o |-> advance)
  `PBM_ASSERT(exit_kind_known_a, exit_valid_o |-> !$isunknown(exit_entry))
  `PBM_ASSERT(accept_advances_a, accept |-> advance)
  `PBM_ASSERT(several_means_nonzero_a, (requestable_several_q & ~requestable_nonzero_q) == '0)
  `PBM_ASSERT(commit_queue_valid_a,
              commit_valid_i |-> ({1'b0, commit_i.queue} < cfg_i.mode_cfg.num_queues))
  `PBM_ASSERT_NEVER(requestable_overflow_a, commit_valid_i && (requestable_q[commit_i.queue] == '1))
  `PBM_ASSERT_NEVER(pending_underflow_a, exit_real && !pending_nonzero_q[exit_entry.queue])
  `PBM_ASSERT_NEVER(detach_not_quiet_a, detach && !flush_quiet_o)
  `PBM_ASSERT_NEVER(commit_at_detach_a,
                    detach && commit_valid_i && (commit_i.queue == flush_i.queue))
  `PBM_ASSERT(request_participant_range_a, request_valid_o |-> (request_o.queue <= phantom))
  `PBM_ASSERT(claim_visible_a, stage_real |-> (claim_base != '0))
  `PBM_ASSERT(select_one_hot_a, stage_accept_q |-> $onehot(stage_select_q))
  `PBM_ASSERT(claim_leaves_commit_a,
              stage_real && stage_commit_same_q |-> (claim_base > queue_count_t'(1)))

endmodule
