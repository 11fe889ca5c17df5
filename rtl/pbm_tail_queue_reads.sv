// Tail writer queue flag reads

`include "pbm_assert.svh"

module pbm_tail_queue_reads
  import pbm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input block_cells_t block_cells_i,

    input block_cells_t                  short_i   [MAX_QUEUES],
    input logic         [MAX_QUEUES-1:0] positive_i,
    input logic         [MAX_QUEUES-1:0] acked_i,
    input logic         [MAX_QUEUES-1:0] unacked_i,
    input logic         [MAX_QUEUES-1:0] busy_i,

    input logic         pick_update_i,
    input queue_t       pick_queue_i,
    input block_cells_t pick_short_i,
    input logic         moved_update_i,
    input queue_t       moved_queue_i,
    input block_cells_t moved_short_i,
    input logic         moved_positive_i,

    input  queue_t       writeback_queue_i,
    output block_cells_t writeback_short_o,
    output logic         writeback_positive_o,
    output logic         writeback_full_o,
    output logic         writeback_free_o,

    input  queue_t transfer_queue_i,
    output logic   transfer_dram_o,
    output logic   transfer_busy_o,

    input  queue_t decision_queue_i,
    output logic   decision_acked_o,
    output logic   decision_unacked_o
);

  typedef logic [BLOCK_CELL_BITS:0] writeback_word_t;

  writeback_word_t writeback_words[MAX_QUEUES];
  writeback_word_t writeback_word;
  logic [1:0] transfer_words[MAX_QUEUES];
  logic [1:0] decision_words[MAX_QUEUES];

  for (genvar q = 0; q < MAX_QUEUES; q++) begin : g_word
    assign writeback_words[q] = {short_i[q], positive_i[q]};
    assign transfer_words[q]  = {acked_i[q] || unacked_i[q], busy_i[q]};
    assign decision_words[q]  = {acked_i[q], unacked_i[q]};
  end

  // Writeback read
  pbm_mux #(
      .T      (writeback_word_t),
      .ENTRIES(MAX_QUEUES)
  ) u_writeback_mux (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .entries_i(writeback_words),
      .select_i (writeback_queue_i),
      .entry_o  (writeback_word)
  );

  // Take a pick or transfer of the last cycle from its result
  // Its flops are written only now, and the queue's flags take it the same
  // way. Selecting it after the mux keeps the count read off that path.
  always_comb begin
    {writeback_short_o, writeback_positive_o} = writeback_word;
    if (pick_update_i && pick_queue_i == writeback_queue_i) begin
      writeback_short_o = pick_short_i;
    end
    if (moved_update_i && moved_queue_i == writeback_queue_i) begin
      writeback_short_o = moved_short_i;
      writeback_positive_o = moved_positive_i;
    end
  end

  // Register the writeback read
  // The pick checks it in the next cycle. Registered here, the count read
  // and the pick update's arithmetic stay inside the queue state.
  logic writeback_full_q;
  logic writeback_free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writeback_full_q <= 1'b0;
      writeback_free_q <= 1'b0;
    end else begin
      writeback_full_q <= writeback_short_o >= block_cells_i;
      writeback_free_q <= !writeback_positive_o;
    end
  end

  assign writeback_full_o = writeback_full_q;
  assign writeback_free_o = writeback_free_q;

  // Transfer read
  pbm_mux #(
      .T      (logic [1:0]),
      .ENTRIES(MAX_QUEUES)
  ) u_transfer_mux (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .entries_i(transfer_words),
      .select_i (transfer_queue_i),
      .entry_o  ({transfer_dram_o, transfer_busy_o})
  );

  // Decision read
  pbm_mux #(
      .T      (logic [1:0]),
      .ENTRIES(MAX_QUEUES)
  ) u_decision_mux (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .entries_i(decision_words),
      .select_i (decision_queue_i),
      .entry_o  ({decision_acked_o, decision_unacked_o})
  );

  // Assertions
  `PBM_ASSERT_NEVER(update_overlap_a,
                    pick_update_i && moved_update_i && pick_queue_i == moved_queue_i)

endmodule
