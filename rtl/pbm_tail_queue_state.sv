// Per-queue tail writer counters and ready vectors

`include "pbm_assert.svh"

module pbm_tail_queue_state
  import pbm_pkg::*;
#(
    parameter int unsigned CREDIT_BITS = SLOT_COUNT_BITS,
    parameter int unsigned UNACKED_BITS = 6,
    localparam type credit_t = logic [CREDIT_BITS-1:0],
    localparam type unacked_t = logic [UNACKED_BITS-1:0]
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input block_cells_t       block_cells_i,
    input logic         [2:0] block_shift_i,
    input logic               grantless_i,
    input logic               writeback_active_i,
    input logic               above_hold_i,
    input flush_state_t       flush_i,

    input logic [MAX_QUEUES-1:0] uncovered_i,
    input logic [MAX_QUEUES-1:0] head_short_i,
    input logic [MAX_QUEUES-1:0] below_target_i,

    input logic   commit_valid_i,
    input queue_t commit_queue_i,

    input logic   pick_valid_i,
    input queue_t pick_queue_i,

    input logic   restore_valid_i,
    input queue_t restore_queue_i,

    input logic    transfer_valid_i,
    input queue_t  transfer_queue_i,
    input credit_t transfer_cells_i,
    input logic    transfer_grantless_i,

    input logic   decision_valid_i,
    input queue_t decision_queue_i,
    input logic   decision_credit_i,
    input logic   decision_unacked_i,
    input logic   decision_acked_set_i,
    input logic   decision_acked_clear_i,

    input logic   grantless_done_valid_i,
    input queue_t grantless_done_queue_i,

    input logic   detach_valid_i,
    input queue_t detach_queue_i,

    input  queue_t writeback_read_queue_i,
    output logic   writeback_read_full_o,
    output logic   writeback_read_free_o,

    input  queue_t      transfer_read_queue_i,
    output slot_count_t transfer_read_unwritten_o,
    output credit_t     transfer_read_credit_o,
    output logic        transfer_read_dram_o,
    output logic        transfer_read_busy_o,

    input  queue_t decision_read_queue_i,
    output logic   decision_read_acked_o,
    output logic   decision_read_unacked_o,

    output logic [MAX_QUEUES-1:0] writeback_ready_o,
    output logic [MAX_QUEUES-1:0] transfer_ready_o
);

  localparam unacked_t UNACKED_MAX = unacked_t'(WRITE_RECORDS);

  typedef logic [SLOT_COUNT_BITS+CREDIT_BITS-1:0] moved_word_t;

  // The unwritten count is committed - picked - transferred, and credit is
  // granted - spent, each counter with one writer. A pick or failed pick
  // reads the committed and transferred counts for the new short count, and
  // a transfer takes its counts from its own size read.

  block_cells_t block_q;
  slot_count_t block_count;
  logic unused_shift;
  block_cells_t short_count[MAX_QUEUES];
  logic [MAX_QUEUES-1:0] credit_positive;
  logic [MAX_QUEUES-1:0] acked;
  logic [MAX_QUEUES-1:0] unacked_any;
  logic [MAX_QUEUES-1:0] grantless_busy;

  function automatic logic detaching(queue_t target);
    return detach_valid_i && detach_queue_i == target;
  endfunction

  // Count up to one block
  function automatic block_cells_t up_to_block(slot_count_t count, block_cells_t block);
    return (count >= slot_count_t'(block)) ? block : block_cells_t'(count);
  endfunction

  // Cells added by a commit and a failed pick
  function automatic slot_count_t added(logic commit, logic restore, slot_count_t block);
    return slot_count_t'(commit) + (restore ? block : '0);
  endfunction

  // Register the block size
  // It changes only one cycle ahead of the clear of a mode change, so a copy
  // one cycle late serves, and keeps the port off the update paths. Counts
  // are kept in cells, so that none depends on the block size.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_q <= '0;
    end else begin
      block_q <= block_cells_i;
    end
  end

  assign block_count  = slot_count_t'(block_q);
  assign unused_shift = ^block_shift_i;

  // Commits
  logic commit_take;
  logic commit_valid_q;
  queue_t commit_queue_q;
  slot_count_t [1:0] committed_read;
  slot_count_t committed_follow;

  // Picks and failed picks
  logic pick_take;
  logic restore_take;
  logic block_take;
  queue_t block_queue;
  logic block_valid_q;
  logic block_pick_q;
  queue_t block_queue_q;
  logic block_commit_q;
  slot_count_t picked_read;
  slot_count_t picked_follow;
  slot_count_t picked_next;
  slot_count_t pick_unwritten;
  block_cells_t pick_short;
  logic pick_update;

  // Transfers
  moved_word_t moved_read;
  moved_word_t moved_follow;
  logic unused_spent;
  slot_count_t transferred_read;
  slot_count_t transferred_follow;
  credit_t spent_follow;
  credit_t granted_follow;
  slot_count_t read_unwritten;
  credit_t read_credit;
  queue_t read_queue_q;
  logic read_commit_q;
  logic read_restore_q;
  queue_t go_queue_q;
  slot_count_t go_unwritten_q;
  credit_t go_credit_q;
  slot_count_t go_transferred_q;
  credit_t go_spent_q;
  logic transfer_take;
  credit_t spend;
  logic moved_valid_q;
  queue_t moved_queue_q;
  slot_count_t moved_transferred_q;
  credit_t moved_spent_q;
  slot_count_t moved_unwritten_q;
  credit_t moved_credit_q;
  block_cells_t moved_short;
  logic moved_forward;
  logic grant_forward;
  slot_count_t size_unwritten;
  slot_count_t size_added;
  credit_t size_credit;

  // Credit grants
  logic grant_take;
  logic grant_valid_q;
  queue_t grant_queue_q;
  credit_t granted_read;

  // Commit counts
  assign commit_take = commit_valid_i && !clear_i && !detaching(commit_queue_i);

  pbm_tail_counter #(
      .WIDTH      (SLOT_COUNT_BITS),
      .EVENT_READS(2)
  ) u_committed (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .write_valid_i     (commit_valid_q),
      .write_queue_i     (commit_queue_q),
      .write_value_i     (committed_read[0] + 1'b1),
      .zero_valid_i      (detach_valid_i),
      .zero_queue_i      (detach_queue_i),
      .event_read_valid_i({pick_take, commit_take}),
      .event_read_queue_i({pick_queue_i, commit_queue_i}),
      .event_read_value_o(committed_read),
      .follow_queue_i    (transfer_read_queue_i),
      .follow_value_o    (committed_follow)
  );

  // Picked cell counts
  // A pick and a failed pick never meet, so they share one writer. A pick
  // works out its short count after the block leaves from the counts it
  // read and a commit of the same cycle.
  assign pick_take = pick_valid_i && !clear_i && !detaching(pick_queue_i);
  assign restore_take = restore_valid_i && !clear_i && !detaching(restore_queue_i);
  assign block_take = pick_take || restore_take;
  assign block_queue = pick_valid_i ? pick_queue_i : restore_queue_i;

  assign picked_next = block_pick_q ? picked_read + block_count : picked_read - block_count;
  assign pick_unwritten = committed_read[1] + slot_count_t'(block_commit_q) - picked_next
      - transferred_read;
  assign pick_short = up_to_block(pick_unwritten, block_q);
  assign pick_update = block_valid_q && block_pick_q;

  pbm_tail_counter #(
      .WIDTH      (SLOT_COUNT_BITS),
      .EVENT_READS(1)
  ) u_picked (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .write_valid_i     (block_valid_q),
      .write_queue_i     (block_queue_q),
      .write_value_i     (picked_next),
      .zero_valid_i      (detach_valid_i),
      .zero_queue_i      (detach_queue_i),
      .event_read_valid_i(block_take),
      .event_read_queue_i(block_queue),
      .event_read_value_o(picked_read),
      .follow_queue_i    (transfer_read_queue_i),
      .follow_value_o    (picked_follow)
  );

  // Transferred and spent counts
  assign transfer_take = transfer_valid_i && !clear_i && !detaching(transfer_queue_i);
  assign spend = transfer_grantless_i ? '0 : transfer_cells_i;
  assign transferred_read = moved_read[SLOT_COUNT_BITS+CREDIT_BITS-1:CREDIT_BITS];
  assign transferred_follow = moved_follow[SLOT_COUNT_BITS+CREDIT_BITS-1:CREDIT_BITS];
  assign spent_follow = moved_follow[CREDIT_BITS-1:0];
  assign unused_spent = ^moved_read[CREDIT_BITS-1:0];
  assign moved_short = up_to_block(moved_unwritten_q, block_q);

  pbm_tail_counter #(
      .WIDTH      (SLOT_COUNT_BITS + CREDIT_BITS),
      .EVENT_READS(1)
  ) u_moved (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .write_valid_i     (moved_valid_q),
      .write_queue_i     (moved_queue_q),
      .write_value_i     ({moved_transferred_q, moved_spent_q}),
      .zero_valid_i      (detach_valid_i),
      .zero_queue_i      (detach_queue_i),
      .event_read_valid_i(pick_take),
      .event_read_queue_i(pick_queue_i),
      .event_read_value_o(moved_read),
      .follow_queue_i    (transfer_read_queue_i),
      .follow_value_o    (moved_follow)
  );

  // Granted credit
  assign grant_take = decision_valid_i && decision_credit_i && !clear_i && !detaching(
      decision_queue_i
  );

  pbm_tail_counter #(
      .WIDTH      (CREDIT_BITS),
      .EVENT_READS(1)
  ) u_granted (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .write_valid_i     (grant_valid_q),
      .write_queue_i     (grant_queue_q),
      .write_value_i     (granted_read + credit_t'(block_q)),
      .zero_valid_i      (detach_valid_i),
      .zero_queue_i      (detach_queue_i),
      .event_read_valid_i(grant_take),
      .event_read_queue_i(decision_queue_i),
      .event_read_value_o(granted_read),
      .follow_queue_i    (transfer_read_queue_i),
      .follow_value_o    (granted_follow)
  );

  // Size read
  // The counts show the queue as it was when addressed. The transfer that
  // goes two cycles later adds the commits and failed picks of the queue
  // since, because the picks drop it on a pick of the queue, or on a
  // transfer or credit grant of the queue in the cycle before it.
  assign read_unwritten = committed_follow - picked_follow - transferred_follow;
  assign read_credit = granted_follow - spent_follow;

  // Forward a transfer or credit grant of the queue made in the cycle of the address
  // Its count reaches the RAM one cycle too late for the read, so it is
  // taken from the flops, which lets a queue transfer every two cycles. A
  // transfer and a credit grant of one queue never share a cycle.
  assign moved_forward = moved_valid_q && moved_queue_q == read_queue_q;
  assign grant_forward = grant_valid_q && grant_queue_q == read_queue_q;
  assign size_unwritten = moved_forward ? moved_unwritten_q : read_unwritten;
  assign size_credit = moved_forward ? moved_credit_q
      : read_credit + (grant_forward ? credit_t'(block_q) : '0);
  assign size_added = moved_forward ? '0 : added(read_commit_q, read_restore_q, block_count);

  // Pipeline registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q      <= 1'b0;
      commit_queue_q      <= '0;
      block_valid_q       <= 1'b0;
      block_pick_q        <= 1'b0;
      block_queue_q       <= '0;
      block_commit_q      <= 1'b0;
      grant_valid_q       <= 1'b0;
      grant_queue_q       <= '0;
      read_queue_q        <= '0;
      read_commit_q       <= 1'b0;
      read_restore_q      <= 1'b0;
      go_queue_q          <= '0;
      go_unwritten_q      <= '0;
      go_credit_q         <= '0;
      go_transferred_q    <= '0;
      go_spent_q          <= '0;
      moved_valid_q       <= 1'b0;
      moved_queue_q       <= '0;
      moved_transferred_q <= '0;
      moved_spent_q       <= '0;
      moved_unwritten_q   <= '0;
      moved_credit_q      <= '0;
    end else begin
      commit_valid_q <= commit_take;
      if (commit_take) begin
        commit_queue_q <= commit_queue_i;
      end
      block_valid_q <= block_take;
      if (block_take) begin
        block_pick_q   <= pick_take;
        block_queue_q  <= block_queue;
        block_commit_q <= commit_take && commit_queue_i == block_queue;
      end
      grant_valid_q <= grant_take;
      if (grant_take) begin
        grant_queue_q <= decision_queue_i;
      end
      read_queue_q <= transfer_read_queue_i;
      read_commit_q <= commit_take && commit_queue_i == transfer_read_queue_i;
      read_restore_q <= restore_take && restore_queue_i == transfer_read_queue_i;
      go_queue_q <= read_queue_q;
      go_unwritten_q <= size_unwritten + size_added + added(
          commit_take && commit_queue_i == read_queue_q,
          restore_take && restore_queue_i == read_queue_q,
          block_count
      );
      go_credit_q <= size_credit;
      go_transferred_q <= moved_forward ? moved_transferred_q : transferred_follow;
      go_spent_q <= moved_forward ? moved_spent_q : spent_follow;
      moved_valid_q <= transfer_take;
      if (transfer_take) begin
        moved_queue_q <= transfer_queue_i;
        moved_transferred_q <= go_transferred_q + slot_count_t'(transfer_cells_i);
        moved_spent_q <= go_spent_q + spend;
        moved_unwritten_q <= go_unwritten_q + added(
            commit_take && commit_queue_i == transfer_queue_i,
            restore_take && restore_queue_i == transfer_queue_i,
            block_count
        ) - slot_count_t'(transfer_cells_i);
        moved_credit_q <= go_credit_q - spend;
      end
    end
  end

  // Decode the events
  logic [MAX_QUEUES-1:0] commit_hits;
  logic [MAX_QUEUES-1:0] pick_hits;
  logic [MAX_QUEUES-1:0] restore_hits;
  logic [MAX_QUEUES-1:0] transfer_hits;
  logic [MAX_QUEUES-1:0] decision_hits;
  logic [MAX_QUEUES-1:0] done_hits;
  logic [MAX_QUEUES-1:0] detach_hits;
  logic [MAX_QUEUES-1:0] flush_hits;
  logic [MAX_QUEUES-1:0] pick_update_hits;
  logic [MAX_QUEUES-1:0] moved_update_hits;
  block_cells_t short_now[MAX_QUEUES];
  logic [MAX_QUEUES-1:0] positive_now;
  unacked_t unacked[MAX_QUEUES];

  function automatic logic [MAX_QUEUES-1:0] decode(logic valid, queue_t queue);
    logic [MAX_QUEUES-1:0] hits;
    hits = '0;
    hits[queue] = valid;
    return hits;
  endfunction

  assign commit_hits = decode(commit_valid_i, commit_queue_i);
  assign pick_hits = decode(pick_valid_i, pick_queue_i);
  assign restore_hits = decode(restore_valid_i, restore_queue_i);
  assign transfer_hits = decode(transfer_valid_i, transfer_queue_i);
  assign decision_hits = decode(decision_valid_i, decision_queue_i);
  assign done_hits = decode(grantless_done_valid_i, grantless_done_queue_i);
  assign detach_hits = decode(detach_valid_i, detach_queue_i);
  assign flush_hits = decode(flush_i.active, flush_i.queue);
  assign pick_update_hits = decode(pick_update, block_queue_q);
  assign moved_update_hits = decode(moved_valid_q, moved_queue_q);

  // Per-queue flags
  // Each queue is its own module, so that synthesis maps the small logic of
  // one queue at a time.
  for (genvar q = 0; q < MAX_QUEUES; q++) begin : g_queue
    pbm_tail_queue_flags #(
        .UNACKED_BITS(UNACKED_BITS)
    ) u_flags (
        .clk_i                 (clk_i),
        .rst_ni                (rst_ni),
        .clear_i               (clear_i),
        .block_cells_i         (block_q),
        .grantless_i           (grantless_i),
        .writeback_active_i    (writeback_active_i),
        .above_hold_i          (above_hold_i),
        .flushing_i            (flush_hits[q]),
        .uncovered_i           (uncovered_i[q]),
        .head_short_i          (head_short_i[q]),
        .below_target_i        (below_target_i[q]),
        .commit_i              (commit_hits[q]),
        .pick_i                (pick_hits[q]),
        .restore_i             (restore_hits[q]),
        .transfer_i            (transfer_hits[q]),
        .transfer_grantless_i  (transfer_grantless_i),
        .decision_i            (decision_hits[q]),
        .decision_credit_i     (decision_credit_i),
        .decision_unacked_i    (decision_unacked_i),
        .decision_acked_set_i  (decision_acked_set_i),
        .decision_acked_clear_i(decision_acked_clear_i),
        .grantless_done_i      (done_hits[q]),
        .detach_i              (detach_hits[q]),
        .pick_update_i         (pick_update_hits[q]),
        .pick_short_i          (pick_short),
        .moved_update_i        (moved_update_hits[q]),
        .moved_short_i         (moved_short),
        .moved_positive_i      (moved_credit_q != '0),
        .short_o               (short_count[q]),
        .positive_o            (credit_positive[q]),
        .short_now_o           (short_now[q]),
        .positive_now_o        (positive_now[q]),
        .unacked_o             (unacked[q]),
        .acked_o               (acked[q]),
        .busy_o                (grantless_busy[q]),
        .writeback_ready_o     (writeback_ready_o[q]),
        .transfer_ready_o      (transfer_ready_o[q])
    );

    assign unacked_any[q] = unacked[q] != '0;

`ifndef SYNTHESIS
    // Reference counts
    // Simulation keeps the counts in flops, updated in the cycle of each
    // event, to check the RAM counts and flags against. The testbench reads
    // credit_q.
    slot_count_t unwritten_q;
    credit_t credit_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        unwritten_q <= '0;
        credit_q    <= '0;
      end else if (clear_i || detach_hits[q]) begin
        unwritten_q <= '0;
        credit_q    <= '0;
      end else begin
        unwritten_q <= unwritten_q + added(
            commit_hits[q], restore_hits[q], slot_count_t'(block_cells_i)
        ) - (pick_hits[q] ? slot_count_t'(block_cells_i) : '0) -
            (transfer_hits[q] ? slot_count_t'(transfer_cells_i) : '0);
        credit_q <= credit_q
            + ((decision_hits[q] && decision_credit_i) ? credit_t'(block_cells_i) : '0)
            - ((transfer_hits[q] && !transfer_grantless_i) ? transfer_cells_i : '0);
      end
    end

    `PBM_ASSERT(short_count_a, short_now[q] == up_to_block(unwritten_q, block_cells_i))
    `PBM_ASSERT(credit_positive_a, positive_now[q] == (credit_q != '0))
`endif
  end

  // Flag reads
  // A writeback pick needs only a full block and no credit from its read.
  block_cells_t writeback_short;
  logic writeback_positive;

  pbm_tail_queue_reads u_reads (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .block_cells_i       (block_q),
      .short_i             (short_count),
      .positive_i          (credit_positive),
      .acked_i             (acked),
      .unacked_i           (unacked_any),
      .busy_i              (grantless_busy),
      .pick_update_i       (pick_update),
      .pick_queue_i        (block_queue_q),
      .pick_short_i        (pick_short),
      .moved_update_i      (moved_valid_q),
      .moved_queue_i       (moved_queue_q),
      .moved_short_i       (moved_short),
      .moved_positive_i    (moved_credit_q != '0),
      .writeback_queue_i   (writeback_read_queue_i),
      .writeback_short_o   (writeback_short),
      .writeback_positive_o(writeback_positive),
      .writeback_full_o    (writeback_read_full_o),
      .writeback_free_o    (writeback_read_free_o),
      .transfer_queue_i    (read_queue_q),
      .transfer_dram_o     (transfer_read_dram_o),
      .transfer_busy_o     (transfer_read_busy_o),
      .decision_queue_i    (decision_read_queue_i),
      .decision_acked_o    (decision_read_acked_o),
      .decision_unacked_o  (decision_read_unacked_o)
  );

  assign transfer_read_unwritten_o = size_unwritten;
  assign transfer_read_credit_o = size_credit;

  // Assertions
`ifndef SYNTHESIS
  localparam credit_t CREDIT_MAX = '1;

  slot_count_t unwritten[MAX_QUEUES];
  credit_t credit[MAX_QUEUES];
  logic read_checked_q;
  slot_count_t read_unwritten_q;
  credit_t read_credit_q;
  logic double_unacked;
  logic credit_with_transfer;

  for (genvar q = 0; q < MAX_QUEUES; q++) begin : g_reference
    assign unwritten[q] = g_queue[q].unwritten_q;
    assign credit[q] = g_queue[q].credit_q;
  end

  // Keep the reference counts at each size read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_checked_q   <= 1'b0;
      read_unwritten_q <= '0;
      read_credit_q    <= '0;
    end else begin
      read_checked_q   <= !clear_i && !detaching(transfer_read_queue_i);
      read_unwritten_q <= unwritten[transfer_read_queue_i];
      read_credit_q    <= credit[transfer_read_queue_i];
    end
  end

  assign double_unacked = decision_valid_i && decision_unacked_i && restore_valid_i
      && decision_queue_i == restore_queue_i && unacked[decision_queue_i] < 2;
  assign credit_with_transfer = decision_valid_i && decision_credit_i && transfer_valid_i
      && decision_queue_i == transfer_queue_i;

  `PBM_ASSERT(writeback_short_a, writeback_short == up_to_block(unwritten[writeback_read_queue_i],
                                                                block_cells_i))
  `PBM_ASSERT(writeback_positive_a, writeback_positive == (credit[writeback_read_queue_i] != '0))
  `PBM_ASSERT(read_unwritten_a, read_checked_q |-> read_unwritten == read_unwritten_q)
  `PBM_ASSERT(read_credit_a, read_checked_q |-> read_credit == read_credit_q)
  `PBM_ASSERT(transfer_queue_a, transfer_valid_i |-> transfer_queue_i == go_queue_q)
  `PBM_ASSERT(
      transfer_counts_a,
      transfer_valid_i |-> go_unwritten_q == unwritten[transfer_queue_i] && go_credit_q == credit[transfer_queue_i])
  `PBM_ASSERT_NEVER(pick_restore_a, pick_valid_i && restore_valid_i)
  `PBM_ASSERT_NEVER(pick_short_a, pick_valid_i && unwritten[pick_queue_i] < block_count)
  `PBM_ASSERT_NEVER(pick_credit_a, pick_valid_i && credit[pick_queue_i] != '0)
  `PBM_ASSERT_NEVER(pick_transfer_a,
                    pick_valid_i && transfer_valid_i && pick_queue_i == transfer_queue_i)
  `PBM_ASSERT_NEVER(
      transfer_short_a,
      transfer_valid_i && unwritten[transfer_queue_i] < slot_count_t'(transfer_cells_i))
  `PBM_ASSERT_NEVER(
      transfer_credit_a,
      transfer_valid_i && !transfer_grantless_i && credit[transfer_queue_i] < transfer_cells_i)
  `PBM_ASSERT_NEVER(grantless_with_credit_a,
                    transfer_valid_i && transfer_grantless_i && (credit[transfer_queue_i] != '0))
  `PBM_ASSERT_NEVER(transfer_empty_a, transfer_valid_i && transfer_cells_i == '0)
  `PBM_ASSERT_NEVER(
      credit_overflow_a,
      decision_valid_i && decision_credit_i && credit[decision_queue_i] > CREDIT_MAX - credit_t'(block_cells_i))
  `PBM_ASSERT_NEVER(unwritten_overflow_a,
                    commit_valid_i && unwritten[commit_queue_i] >= slot_count_t'(CELL_SLOTS))
  `PBM_ASSERT_NEVER(unacked_overflow_a, pick_valid_i && unacked[pick_queue_i] >= UNACKED_MAX)
  `PBM_ASSERT_NEVER(restore_unacked_a, restore_valid_i && unacked[restore_queue_i] == '0)
  `PBM_ASSERT_NEVER(decision_unacked_a,
                    decision_valid_i && decision_unacked_i && unacked[decision_queue_i] == '0)
  `PBM_ASSERT_NEVER(double_unacked_a, double_unacked)
  `PBM_ASSERT_NEVER(credit_transfer_a, credit_with_transfer)
  `PBM_ASSERT_NEVER(acked_conflict_a,
                    decision_valid_i && decision_acked_set_i && decision_acked_clear_i)
  `PBM_ASSERT_NEVER(acked_clear_empty_a,
                    decision_valid_i && decision_acked_clear_i && !acked[decision_queue_i])
`endif

endmodule
