// Cell order checks for the tail writer

`include "pbm_assert.svh"

module pbm_tail_writer_checker
  import pbm_pkg::*;
#(
    parameter int unsigned RING_ENTRIES = 64,
    localparam type record_t = logic [WRITE_INDEX_BITS-1:0],
    localparam type ring_index_t = logic [$clog2(RING_ENTRIES)-1:0]
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input block_cells_t block_cells_i,

    input logic   commit_valid_i,
    input queue_t commit_queue_i,

    input logic           tail_read_valid_i,
    input tail_read_req_t tail_read_i,
    input queue_t         data_queue_i,

    input logic    write_valid_i,
    input record_t write_record_i,
    input beat_t   write_beat_i,

    input logic        cell_valid_i,
    input ring_index_t cell_index_i,
    input queue_t      cell_queue_i,

    input logic        append_ok_i,
    input record_t     append_record_i,
    input page_t       append_page_i,
    input page_block_t append_block_i,

    input logic        block_valid_i,
    input ring_index_t block_index_i,

    input logic beat_valid_i,
    input logic beat_ready_i,
    input logic beat_last_i,

    input logic         append_valid_i,
    input logic         append_ready_i,
    input append_kind_e append_kind_i,
    input queue_t       append_queue_i,
    input ring_index_t  append_index_i,
    input logic         append_copy_i,
    input record_t      append_copy_record_i,
    input beat_t        append_copy_beat_i,

    input logic   detach_valid_i,
    input queue_t detach_queue_i
);

`ifndef SYNTHESIS
  typedef logic [PAGE_BITS+PAGE_BLOCK_BITS-1:0] block_key_t;

  // Every committed cell of a queue has a sequence number. A pop takes the
  // oldest listed cell, so its number is the count of earlier pops. A
  // claimed cell keeps the number its write pop gave it.
  int unsigned committed_q[MAX_QUEUES];
  int unsigned popped_q[MAX_QUEUES];
  int unsigned appended_q[MAX_QUEUES];
  int unsigned record_first_q[WRITE_RECORDS];
  block_key_t record_key_q[WRITE_RECORDS];
  int unsigned block_first_q[block_key_t];
  int unsigned ring_sequence_q[RING_ENTRIES];
  int unsigned flight_sequence_q[TAIL_READ_LATENCY];
  int unsigned return_sequence;
  int unsigned beats_q;

  int unsigned issue_sequence;
  logic pop;
  logic append_fire;
  logic beat_fire;
  block_key_t append_key;
  int unsigned block_cells;

  assign pop = tail_read_valid_i && tail_read_i.mode == TAIL_READ_POP;
  assign append_fire = append_valid_i && append_ready_i;
  assign beat_fire = beat_valid_i && beat_ready_i;
  assign append_key = {append_page_i, append_block_i};
  assign block_cells = int'(block_cells_i);
  assign issue_sequence = popped_q[tail_read_i.queue];
  assign return_sequence = flight_sequence_q[TAIL_READ_LATENCY-1];

  // Shadow state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni || clear_i) begin
      for (int unsigned q = 0; q < MAX_QUEUES; q++) begin
        committed_q[q] <= 0;
        popped_q[q]    <= 0;
        appended_q[q]  <= 0;
      end
      beats_q <= 0;
      for (int unsigned i = 0; i < TAIL_READ_LATENCY; i++) begin
        flight_sequence_q[i] <= 0;
      end
    end else begin
      flight_sequence_q[0] <= issue_sequence;
      for (int unsigned i = 1; i < TAIL_READ_LATENCY; i++) begin
        flight_sequence_q[i] <= flight_sequence_q[i-1];
      end
      if (commit_valid_i) begin
        committed_q[commit_queue_i] <= committed_q[commit_queue_i] + 1;
      end
      if (pop) begin
        popped_q[tail_read_i.queue] <= popped_q[tail_read_i.queue] + 1;
      end
      if (write_valid_i && write_beat_i == '0) begin
        record_first_q[write_record_i] <= return_sequence;
      end
      if (cell_valid_i) begin
        ring_sequence_q[cell_index_i] <= return_sequence;
      end
      if (append_ok_i) begin
        record_key_q[append_record_i] <= append_key;
      end
      if (block_valid_i) begin
        ring_sequence_q[block_index_i] <= block_first_q[append_key];
      end
      if (append_fire) begin
        appended_q[append_queue_i] <= appended_q[append_queue_i]
            + (append_kind_i == APPEND_BLOCK ? block_cells : 1);
      end
      if (beat_fire) begin
        beats_q <= beat_last_i ? 0 : beats_q + 1;
      end
      if (detach_valid_i) begin
        committed_q[detach_queue_i] <= 0;
        popped_q[detach_queue_i]    <= 0;
        appended_q[detach_queue_i]  <= 0;
      end
    end
  end

  // First sequence number of every block written to DRAM
  // An associative array cannot take a nonblocking assignment. It is written
  // only by this block and read in later cycles, so a blocking write is safe.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i) begin
    if (rst_ni && !clear_i && write_valid_i && int'(write_beat_i) == block_cells - 1) begin
      block_first_q[record_key_q[write_record_i]] = return_sequence - int'(write_beat_i);
    end
  end
  /* verilator lint_on BLKSEQ */

  // Checks
  logic pop_unlisted;
  logic read_not_popped;
  logic beat_out_of_order;
  int unsigned append_sequence;
  logic block_unknown;
  logic append_out_of_order;
  logic beat_count_wrong;
  logic cell_queue_wrong;

  assign pop_unlisted = pop && committed_q[tail_read_i.queue] <= popped_q[tail_read_i.queue];
  assign read_not_popped = tail_read_valid_i
      && (!pop || !tail_read_i.free_slot || tail_read_i.slot != '0);
  assign beat_out_of_order = write_valid_i && write_beat_i != '0
      && return_sequence != record_first_q[write_record_i] + int'(write_beat_i);
  assign block_unknown = block_valid_i && block_first_q.exists(append_key) == 0;
  assign append_sequence = append_copy_i
      ? record_first_q[append_copy_record_i] + int'(append_copy_beat_i)
      : ring_sequence_q[append_index_i];
  assign append_out_of_order = append_fire && append_sequence != appended_q[append_queue_i];
  assign beat_count_wrong = beat_fire && (beat_last_i != (beats_q == block_cells - 1));
  assign cell_queue_wrong = cell_valid_i && data_queue_i != cell_queue_i;

  `PBM_ASSERT_NEVER(pop_unlisted_a, pop_unlisted)
  `PBM_ASSERT_NEVER(read_not_popped_a, read_not_popped)
  `PBM_ASSERT_NEVER(beat_order_a, beat_out_of_order)
  `PBM_ASSERT_NEVER(block_unknown_a, block_unknown)
  `PBM_ASSERT_NEVER(append_order_a, append_out_of_order)
  `PBM_ASSERT_NEVER(beat_count_a, beat_count_wrong)
  `PBM_ASSERT_NEVER(cell_queue_a, cell_queue_wrong)
`endif

endmodule
