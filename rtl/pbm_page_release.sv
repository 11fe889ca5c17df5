// Released pages waiting for their reads

`include "pbm_assert.svh"

module pbm_page_release
  import pbm_pkg::*;
#(
    parameter int unsigned ENTRIES = 128,
    localparam int unsigned COUNT_BITS = $clog2(ENTRIES + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic      consume_i,
    output read_seq_t reads_issued_o,
    output logic      window_full_o,

    input read_seq_t read_retired_i,
    input logic      read_path_idle_i,

    input  logic                       pending_i,
    output logic                       room_o,
    input  logic                       push_i,
    input  page_t                      push_page_i,
    input  read_seq_t                  push_tag_i,
    output logic                       head_valid_o,
    output page_t                      head_page_o,
    output logic                       head_reached_o,
    input  logic                       pop_i,
    output logic      [COUNT_BITS-1:0] count_o
);

  // Tags are compared as signed differences, so no more than half the
  // sequence space may be outstanding.
  localparam read_seq_t READ_WINDOW = read_seq_t'(1) << (READ_SEQ_BITS - 1);

  typedef struct packed {
    page_t     page;
    read_seq_t tag;
  } release_entry_t;

  read_seq_t read_issued_d;
  read_seq_t read_issued_q;
  read_seq_t read_offset_q;
  read_seq_t read_base_d;
  read_seq_t read_base_q;
  read_seq_t read_done;
  read_seq_t reads_open;
  logic read_path_quiet;
  logic read_path_quiet_q;
  release_entry_t release_push;
  logic release_ready;
  release_entry_t release_head;
  read_seq_t release_wait;
  logic head_stable_q;
  logic head_reached_q;
  read_seq_t release_step;

  // Count read consumes
  // Every CONSUME is followed by exactly one DRAM read, issued in request
  // order, so the memory port's count of retired reads tells which of them
  // are done. A CLAIM reads nothing and is not counted.
  // A claim sent as CONSUME counts a read that never comes. Once the read
  // path has been idle for two cycles, every count not yet retired is such a
  // claim and is added to the offset. Two cycles cover units whose idle flag
  // is registered as well as those whose flag is not.
  assign read_issued_d = read_issued_q + read_seq_t'(consume_i);
  assign read_path_quiet = read_path_idle_i;
  assign read_done = read_retired_i + read_offset_q;
  assign release_wait = read_done - release_head.tag;

  // Count open reads
  // read_retired_i arrives late and the window feeds the request ready, so
  // the issued count less the offset is kept in its own register and the
  // window takes one subtraction after the port.
  assign read_base_d = ((read_path_quiet && read_path_quiet_q) ? read_retired_i : read_base_q)
      + read_seq_t'(consume_i);
  assign reads_open = read_base_q - read_retired_i;

  assign reads_issued_o = read_issued_d;
  assign window_full_o = reads_open[READ_SEQ_BITS-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_issued_q     <= '0;
      read_offset_q     <= '0;
      read_base_q       <= '0;
      read_path_quiet_q <= 1'b0;
    end else begin
      read_issued_q     <= read_issued_d;
      read_base_q       <= read_base_d;
      read_path_quiet_q <= read_path_quiet;
      if (read_path_quiet && read_path_quiet_q) begin
        read_offset_q <= read_issued_q - read_retired_i;
      end
    end
  end

  // Queue released pages
  // A page leaves its chain at the CONSUME or CLAIM that empties it, before
  // the reads of its blocks are done. It waits, tagged with the read count
  // after that request, until the memory port has retired as many reads.
  assign room_o = 32'(count_o) + 32'(pending_i) < ENTRIES;
  assign release_push.page = push_page_i;
  assign release_push.tag = push_tag_i;

  pbm_fifo #(
      .T    (release_entry_t),
      .DEPTH(ENTRIES)
  ) u_release (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(push_i && !clear_i),
      .push_ready_o(release_ready),
      .push_data_i (release_push),
      .pop_valid_o (head_valid_o),
      .pop_ready_i (pop_i),
      .pop_data_o  (release_head),
      .count_o     (count_o)
  );

  assign head_page_o = release_head.page;

  // Register the release compare
  // read_retired_i arrives late in the cycle and the head tag comes through
  // the read mux of the queue, so the compare is registered. A head pushed or
  // uncovered by a pop in the last cycle has no registered compare yet and
  // waits a cycle. The done count only grows, so a compare one cycle old
  // never lets a page go before its reads.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_stable_q  <= 1'b0;
      head_reached_q <= 1'b0;
    end else begin
      head_stable_q  <= head_valid_o && !pop_i && !clear_i;
      head_reached_q <= !release_wait[READ_SEQ_BITS-1];
    end
  end

  assign head_reached_o = head_stable_q && head_reached_q;

  // Assertions
  assign release_step   = push_tag_i - release_head.tag;

  `PBM_ASSERT_NEVER(release_overflow_a, push_i && !clear_i && !release_ready)
  `PBM_ASSERT_NEVER(release_tags_ordered_a,
                    push_i && head_valid_o && !clear_i && release_step[READ_SEQ_BITS-1])
  `PBM_ASSERT(reads_window_a, 32'(reads_open) <= 32'(READ_WINDOW))
  `PBM_ASSERT(read_base_a, read_base_q == read_issued_q - read_offset_q)
  `PBM_ASSERT_NEVER(recycle_early_a, pop_i && !head_reached_o)
  `PBM_ASSERT_NEVER(release_early_a, pop_i && release_wait[READ_SEQ_BITS-1])
  `PBM_ASSERT_KNOWN(read_retired_known_a, read_retired_i)

endmodule
