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
  queue_t stage_queue_q;
  dl_slot_t stage_slot_q;

  // Event stage
  logic event_valid_q;
  request_event_t event_q;
  request_events_t events_q;

  // Exit prefetch
  logic forward_q;
  exit_t forward_entry_q;
  dl_slot_t leave_slot_q;
  logic [ENTRY_BITS-1:0] line_read_data;
  dl_slot_t read_slot;
  exit_t exit_entry;
  logic exit_live;
  logic exit_real;

  // Per-queue commit and claim counts
  queue_count_t commit_count;
  queue_count_t claim_count;
  queue_count_t claim_ram;
  logic [MAX_QUEUES-1:0] claim_known_d;
  logic [MAX_QUEUES-1:0] claim_known_q;
  logic claim_write;
  logic claim_last_valid_q;
  queue_t claim_last_queue_q;
  queue_count_t claim_last_count_q;

  // Pending requests
  logic [MAX_QUEUES-1:0] pending_nonzero_d;
  logic [MAX_QUEUES-1:0] pending_nonzero_q;
  dl_slot_t last_real_slot;
  logic check_valid_q;
  queue_t check_queue_q;
  dl_slot_t check_slot_q;
  logic emptied;

  // Request handshake
  logic accept;
  logic advance;

  assign deq_ready_o = rst_ni && advance_i && !hold_i;
  assign accept = deq_valid_i && deq_ready_o;
  assign advance = deq_ready_o && ((occupied_q != '0) || deq_valid_i);

  // Register the request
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
      stage_queue_q <= deq_queue_i;
      stage_slot_q <= write_slot_q;
    end
  end

  // Commit counts
  // The count read for a request accepted in cycle t holds every commit up
  // to cycle t - 1, which is the set the request must see.
  logic detach;
  logic commit_idle;

  assign detach = flush_detach_i && flush_i.active;

  pbm_occupancy_counter u_commit_count (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .count_valid_i(commit_valid_i),
      .count_queue_i(commit_i.queue),
      .zero_valid_i (detach),
      .zero_queue_i (flush_i.queue),
      .read_queue_i (deq_queue_i),
      .read_count_o (commit_count),
      .idle_o       (commit_idle)
  );

  // Claim counts
  // The request read serves the claim update as well, in the classify
  // cycle. The claim written in the cycle of the read is forwarded, because
  // the RAM returns the old word.
  always_comb begin
    claim_count = '0;
    if (claim_known_q[stage_queue_q]) begin
      claim_count = (claim_last_valid_q && (claim_last_queue_q == stage_queue_q)) ?
          claim_last_count_q : claim_ram;
    end
  end

  pbm_ram_1r1w #(
      .DEPTH(MAX_QUEUES),
      .WIDTH(QUEUE_COUNT_BITS)
  ) u_claim_count (
      .clk_i       (clk_i),
      .write_en_i  (claim_write),
      .write_addr_i(stage_queue_q),
      .write_data_i(claim_count + 1'b1),
      .read_en_i   (advance),
      .read_addr_i (deq_queue_i),
      .read_data_o (claim_ram)
  );

  // Classify the request
  // The requestable count is the commits less the claims, so the queue has
  // a requestable cell exactly when the two counts differ.
  logic stage_visible;
  entry_kind_e stage_kind;
  logic stage_real;
  exit_t stage_entry;

  assign stage_visible = commit_count != claim_count;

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
  assign claim_write = stage_real && !clear_i;

  // Track known claim counts
  // A detach or clear marks counts unknown, which reads as zero, so that
  // commit and claim counts restart together.
  always_comb begin
    claim_known_d = claim_known_q;
    if (claim_write) begin
      claim_known_d[stage_queue_q] = 1'b1;
    end
    if (detach) begin
      claim_known_d[flush_i.queue] = 1'b0;
    end
    if (clear_i) begin
      claim_known_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_known_q      <= '0;
      claim_last_valid_q <= 1'b0;
    end else begin
      claim_known_q      <= claim_known_d;
      claim_last_valid_q <= claim_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (claim_write) begin
      claim_last_queue_q <= stage_queue_q;
      claim_last_count_q <= claim_count + 1'b1;
    end
  end

  // Pending requests
  // A real request is pending from its classification until it leaves the
  // line. Requests accepted before a flush stay real and pending, and egress
  // answers them at exit. Requests refused as flushed never count, so the
  // flush sees quiet once every real entry of the queue has left. Each claim
  // writes its slot as the queue's last real slot, and a leaving real entry
  // empties its queue when it holds that slot and no claim came since. The
  // slot read takes a cycle, so the flag falls one cycle after the exit, and
  // the quiet report looks at the checked exit meanwhile.
  pbm_ram_1r1w #(
      .DEPTH(MAX_QUEUES),
      .WIDTH(DL_BITS)
  ) u_last_real (
      .clk_i       (clk_i),
      .write_en_i  (claim_write),
      .write_addr_i(stage_queue_q),
      .write_data_i(stage_slot_q),
      .read_en_i   (exit_real),
      .read_addr_i (exit_entry.queue),
      .read_data_o (last_real_slot)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= exit_real && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (exit_real) begin
      check_queue_q <= exit_entry.queue;
      check_slot_q  <= leave_slot_q;
    end
  end

  assign emptied = check_valid_q && (last_real_slot == check_slot_q)
      && !(claim_last_valid_q && (claim_last_queue_q == check_queue_q));

  // Update the pending flags
  always_comb begin
    pending_nonzero_d = pending_nonzero_q;
    if (emptied) begin
      pending_nonzero_d[check_queue_q] = 1'b0;
    end
    if (claim_write) begin
      pending_nonzero_d[stage_queue_q] = 1'b1;
    end
    if (clear_i) begin
      pending_nonzero_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_nonzero_q <= '0;
    end else begin
      pending_nonzero_q <= pending_nonzero_d;
    end
  end

  // Report a quiet flushed queue
  // A request accepted just before the flush started may still be in the
  // classify stage, not yet counted.
  logic flush_pending;

  assign flush_pending = pending_nonzero_q[flush_i.queue]
      && !(emptied && (check_queue_q == flush_i.queue));
  assign flush_quiet_o = !flush_pending && !(stage_real && (stage_queue_q == flush_i.queue));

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
      leave_slot_q <= read_slot;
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

  // Unused signals
  // A clear drops a commit still in the count pipeline just as it zeroes a
  // counted one, so the idle report leaves the commit counter out.
  logic unused_signals;
  assign unused_signals = ^{cfg_i, commit_i.slot, commit_idle};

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
  `PBM_ASSERT(commit_queue_valid_a,
              commit_valid_i |-> ({1'b0, commit_i.queue} < cfg_i.mode_cfg.num_queues))
  `PBM_ASSERT(requestable_range_a, stage_accept_q |-> ((commit_count - claim_count) != '1))
  `PBM_ASSERT_NEVER(
      pending_underflow_a,
      exit_real && !(pending_nonzero_q[exit_entry.queue] && !(emptied && (check_queue_q == exit_entry.queue))))
  `PBM_ASSERT_NEVER(detach_not_quiet_a, detach && !flush_quiet_o)
  `PBM_ASSERT_NEVER(commit_at_detach_a,
                    detach && commit_valid_i && (commit_i.queue == flush_i.queue))
  `PBM_ASSERT(request_participant_range_a, request_valid_o |-> (request_o.queue <= phantom))
  `PBM_ASSERT(check_slot_known_a, check_valid_q |-> !$isunknown(last_real_slot))

endmodule
