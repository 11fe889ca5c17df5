// Per-queue tail writer counters and ready vectors

`include "pbm_assert.svh"

module pbm_tail_queue_state
  import pbm_pkg::*;
#(
    parameter int unsigned CREDIT_BITS = SLOT_COUNT_BITS + 1,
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

    input  queue_t      writeback_read_queue_i,
    output slot_count_t writeback_read_unwritten_o,
    output credit_t     writeback_read_credit_o,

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

  localparam credit_t CREDIT_MAX = {1'b0, {(CREDIT_BITS - 1) {1'b1}}};
  localparam slot_count_t UNWRITTEN_MAX = slot_count_t'(CELL_SLOTS);
  localparam unacked_t UNACKED_MAX = unacked_t'(WRITE_RECORDS);

  slot_count_t block_count;
  slot_count_t minus_block;
  slot_count_t minus_transfer;
  slot_count_t full_mask;
  credit_t block_credit;
  credit_t minus_transfer_credit;

  slot_count_t unwritten[MAX_QUEUES];
  credit_t credit[MAX_QUEUES];
  unacked_t unacked[MAX_QUEUES];
  logic [MAX_QUEUES-1:0] acked;
  logic [MAX_QUEUES-1:0] grantless_busy;
  logic [MAX_QUEUES-1:0] writeback_ready_q;
  logic [MAX_QUEUES-1:0] transfer_ready_q;

  // Credit counts cells that grants cover and that have not yet moved. A
  // grantless transfer leaves it alone, because the replenisher counts its
  // cells as granted.

  // Shared operands
  // A queue holds a full block when any unwritten bit at or above the block
  // size is set, since b is a power of two.
  // Each queue adds one signed change chosen from these, with its commit
  // folded in, so a late decision meets a single adder.
  assign block_count = slot_count_t'(block_cells_i);
  assign minus_block = -block_count;
  assign minus_transfer = -slot_count_t'(transfer_cells_i);
  assign block_credit = credit_t'(block_cells_i);
  assign minus_transfer_credit = -transfer_cells_i;
  assign full_mask = ~((slot_count_t'(1) << block_shift_i) - 1'b1);

  for (genvar q = 0; q < MAX_QUEUES; q++) begin : g_queue
    localparam queue_t QUEUE = queue_t'(q);

    logic commit_hit;
    logic pick_hit;
    logic restore_hit;
    logic transfer_hit;
    logic decision_hit;
    logic done_hit;
    logic detach_hit;
    logic flush_hit;
    logic dram_empty;
    logic credit_positive;
    slot_count_t unwritten_base;
    slot_count_t unwritten_delta;
    credit_t credit_delta;
    slot_count_t unwritten_q;
    credit_t credit_q;
    unacked_t unacked_q;
    logic acked_q;
    logic busy_q;

    // Decode the events for this queue
    assign commit_hit = commit_valid_i && commit_queue_i == QUEUE;
    assign pick_hit = pick_valid_i && pick_queue_i == QUEUE;
    assign restore_hit = restore_valid_i && restore_queue_i == QUEUE;
    assign transfer_hit = transfer_valid_i && transfer_queue_i == QUEUE;
    assign decision_hit = decision_valid_i && decision_queue_i == QUEUE;
    assign done_hit = grantless_done_valid_i && grantless_done_queue_i == QUEUE;
    assign detach_hit = detach_valid_i && detach_queue_i == QUEUE;
    assign flush_hit = flush_i.active && flush_i.queue == QUEUE;
    assign dram_empty = !acked_q && unacked_q == '0;
    assign credit_positive = !credit_q[CREDIT_BITS-1] && credit_q != '0;

    // Choose the change of this cycle
    // A pick and a failed pick of one queue cancel out, and a transfer never
    // meets a pick or a credit grant of the same queue.
    always_comb begin
      unwritten_base  = unwritten_q + slot_count_t'(commit_hit);
      unwritten_delta = '0;
      if (pick_hit && !restore_hit) begin
        unwritten_delta = minus_block;
      end else if (restore_hit && !pick_hit) begin
        unwritten_delta = block_count;
      end else if (transfer_hit) begin
        unwritten_delta = minus_transfer;
      end
      credit_delta = '0;
      if (decision_hit && decision_credit_i) begin
        credit_delta = block_credit;
      end else if (transfer_hit && !transfer_grantless_i) begin
        credit_delta = minus_transfer_credit;
      end
    end

    // Counters
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        unwritten_q <= '0;
        credit_q    <= '0;
        unacked_q   <= '0;
        acked_q     <= 1'b0;
        busy_q      <= 1'b0;
      end else if (clear_i || detach_hit) begin
        unwritten_q <= '0;
        credit_q    <= '0;
        unacked_q   <= '0;
        acked_q     <= 1'b0;
        busy_q      <= 1'b0;
      end else begin
        unwritten_q <= unwritten_base + unwritten_delta;
        credit_q <= credit_q + credit_delta;
        unacked_q   <= unacked_q + unacked_t'(pick_hit) - unacked_t'(restore_hit)
            - unacked_t'(decision_hit && decision_unacked_i);
        if (decision_hit && decision_acked_set_i) begin
          acked_q <= 1'b1;
        end else if (decision_hit && decision_acked_clear_i) begin
          acked_q <= 1'b0;
        end
        if (transfer_hit && transfer_grantless_i) begin
          busy_q <= 1'b1;
        end else if (done_hit) begin
          busy_q <= 1'b0;
        end
      end
    end

    // Ready bits
    // A queue with nothing in DRAM and uncovered requests is about to move
    // head-ward, so it is held back until the tail passes both the high
    // watermark and Q(b-1). The tail bound already allows that many cells,
    // and a block written earlier turns the next grant into a claim that
    // reads it from the tail again.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        writeback_ready_q[q] <= 1'b0;
        transfer_ready_q[q]  <= 1'b0;
      end else if (clear_i) begin
        writeback_ready_q[q] <= 1'b0;
        transfer_ready_q[q]  <= 1'b0;
      end else begin
        writeback_ready_q[q] <= writeback_active_i && !flush_hit
            && (unwritten_q & full_mask) != '0 && !credit_positive
            && !(dram_empty && uncovered_i[q] && !above_hold_i);
        transfer_ready_q[q] <= !flush_hit && unwritten_q != '0
            && (credit_positive || (grantless_i && dram_empty && head_short_i[q]
            && below_target_i[q] && !busy_q));
      end
    end

    `PBM_ASSERT_NEVER(credit_negative_a, credit_q[CREDIT_BITS-1])

    assign unwritten[q] = unwritten_q;
    assign credit[q] = credit_q;
    assign unacked[q] = unacked_q;
    assign acked[q] = acked_q;
    assign grantless_busy[q] = busy_q;
  end

  // Read ports
  assign writeback_read_unwritten_o = unwritten[writeback_read_queue_i];
  assign writeback_read_credit_o = credit[writeback_read_queue_i];
  assign transfer_read_unwritten_o = unwritten[transfer_read_queue_i];
  assign transfer_read_credit_o = credit[transfer_read_queue_i];
  assign transfer_read_dram_o = acked[transfer_read_queue_i]
      || unacked[transfer_read_queue_i] != '0;
  assign transfer_read_busy_o = grantless_busy[transfer_read_queue_i];
  assign decision_read_acked_o = acked[decision_read_queue_i];
  assign decision_read_unacked_o = unacked[decision_read_queue_i] != '0;

  assign writeback_ready_o = writeback_ready_q;
  assign transfer_ready_o = transfer_ready_q;

  // Assertions
  logic double_unacked;
  logic credit_with_transfer;

  assign double_unacked = decision_valid_i && decision_unacked_i && restore_valid_i
      && decision_queue_i == restore_queue_i && unacked[decision_queue_i] < 2;
  assign credit_with_transfer = decision_valid_i && decision_credit_i && transfer_valid_i
      && decision_queue_i == transfer_queue_i;

  `PBM_ASSERT_NEVER(pick_short_a, pick_valid_i && unwritten[pick_queue_i] < block_count)
  `PBM_ASSERT_NEVER(
      pick_credit_a,
      pick_valid_i && !credit[pick_queue_i][CREDIT_BITS-1] && credit[pick_queue_i] != '0)
  `PBM_ASSERT_NEVER(pick_transfer_a,
                    pick_valid_i && transfer_valid_i && pick_queue_i == transfer_queue_i)
  `PBM_ASSERT_NEVER(
      transfer_short_a,
      transfer_valid_i && unwritten[transfer_queue_i] < slot_count_t'(transfer_cells_i))
  `PBM_ASSERT_NEVER(transfer_credit_a, transfer_valid_i && !transfer_grantless_i && $signed
                    (credit[transfer_queue_i]) < $signed(transfer_cells_i))
  `PBM_ASSERT_NEVER(grantless_with_credit_a,
                    transfer_valid_i && transfer_grantless_i && (credit[transfer_queue_i] != '0))
  `PBM_ASSERT_NEVER(transfer_empty_a, transfer_valid_i && transfer_cells_i == '0)
  `PBM_ASSERT_NEVER(credit_overflow_a, decision_valid_i && decision_credit_i && $signed
                    (credit[decision_queue_i]) > $signed(CREDIT_MAX - block_credit))
  `PBM_ASSERT_NEVER(unwritten_overflow_a,
                    commit_valid_i && unwritten[commit_queue_i] >= UNWRITTEN_MAX)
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

endmodule
