// One queue's tail writer flags and ready bits

`include "pbm_assert.svh"

module pbm_tail_queue_flags
  import pbm_pkg::*;
#(
    parameter int unsigned UNACKED_BITS = 6,
    localparam type unacked_t = logic [UNACKED_BITS-1:0]
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input block_cells_t block_cells_i,
    input logic         grantless_i,
    input logic         writeback_active_i,
    input logic         above_hold_i,
    input logic         flushing_i,
    input logic         uncovered_i,
    input logic         head_short_i,
    input logic         below_target_i,

    input logic commit_i,
    input logic pick_i,
    input logic restore_i,
    input logic transfer_i,
    input logic transfer_grantless_i,
    input logic decision_i,
    input logic decision_credit_i,
    input logic decision_unacked_i,
    input logic decision_acked_set_i,
    input logic decision_acked_clear_i,
    input logic grantless_done_i,
    input logic detach_i,

    input logic         pick_update_i,
    input block_cells_t pick_short_i,
    input logic         moved_update_i,
    input block_cells_t moved_short_i,
    input logic         moved_positive_i,

    output block_cells_t short_o,
    output logic         positive_o,
    output block_cells_t short_now_o,
    output logic         positive_now_o,
    output unacked_t     unacked_o,
    output logic         acked_o,
    output logic         busy_o,

    output logic writeback_ready_o,
    output logic transfer_ready_o
);

  logic dram_empty;
  logic full;
  block_cells_t short_now;
  logic positive_now;
  block_cells_t short_q;
  logic positive_q;
  unacked_t unacked_q;
  logic acked_q;
  logic busy_q;
  logic writeback_ready_q;
  logic transfer_ready_q;

  // Take the counts of a pick or transfer of the last cycle
  // Those two lower the short count and credit one cycle late, once their
  // reads are back, so the queue's state of this cycle is their result.
  always_comb begin
    short_now = short_q;
    positive_now = positive_q;
    if (pick_update_i) begin
      short_now = pick_short_i;
    end
    if (moved_update_i) begin
      short_now = moved_short_i;
      positive_now = moved_positive_i;
    end
  end

  assign full = short_now >= block_cells_i;
  assign dram_empty = !acked_q && unacked_q == '0;

  // Flags and unacknowledged count
  // A commit or a failed pick raises the short count at once, with no read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      short_q    <= '0;
      positive_q <= 1'b0;
      unacked_q  <= '0;
      acked_q    <= 1'b0;
      busy_q     <= 1'b0;
    end else if (clear_i || detach_i) begin
      short_q    <= '0;
      positive_q <= 1'b0;
      unacked_q  <= '0;
      acked_q    <= 1'b0;
      busy_q     <= 1'b0;
    end else begin
      short_q <= short_now;
      if (restore_i) begin
        short_q <= block_cells_i;
      end else if (commit_i && !full) begin
        short_q <= short_now + 1'b1;
      end
      positive_q <= positive_now || (decision_i && decision_credit_i);
      unacked_q <= unacked_q + unacked_t'(pick_i) - unacked_t'(restore_i)
          - unacked_t'(decision_i && decision_unacked_i);
      if (decision_i && decision_acked_set_i) begin
        acked_q <= 1'b1;
      end else if (decision_i && decision_acked_clear_i) begin
        acked_q <= 1'b0;
      end
      if (transfer_i && transfer_grantless_i) begin
        busy_q <= 1'b1;
      end else if (grantless_done_i) begin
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
      writeback_ready_q <= 1'b0;
      transfer_ready_q  <= 1'b0;
    end else if (clear_i) begin
      writeback_ready_q <= 1'b0;
      transfer_ready_q  <= 1'b0;
    end else begin
      writeback_ready_q <= writeback_active_i && !flushing_i && full && !positive_now
          && !(dram_empty && uncovered_i && !above_hold_i);
      transfer_ready_q <= !flushing_i && short_now != '0
          && (positive_now || (grantless_i && dram_empty && head_short_i && below_target_i
          && !busy_q));
    end
  end

  // Outputs
  assign short_o = short_q;
  assign positive_o = positive_q;
  assign short_now_o = short_now;
  assign positive_now_o = positive_now;
  assign unacked_o = unacked_q;
  assign acked_o = acked_q;
  assign busy_o = busy_q;
  assign writeback_ready_o = writeback_ready_q;
  assign transfer_ready_o = transfer_ready_q;

  // Assertions
  `PBM_ASSERT_NEVER(update_overlap_a, pick_update_i && moved_update_i)

endmodule
