// Block copy buffer

`include "pbm_assert.svh"

module pbm_write_buffer
  import pbm_pkg::*;
#(
    parameter int unsigned CELLS = 128,
    localparam type record_t = logic [WRITE_INDEX_BITS-1:0]
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input block_cells_t block_cells_i,

    input  logic    alloc_valid_i,
    input  record_t alloc_record_i,
    output logic    alloc_ready_o,
    input  logic    free_valid_i,

    input logic       push_valid_i,
    input record_t    push_record_i,
    input beat_t      push_beat_i,
    input tag_t       push_tag_i,
    input cell_data_t push_data_i,

    input logic [WRITE_RECORDS-1:0] filled_i,

    input logic    command_valid_i,
    input record_t command_record_i,

    output logic        write_beat_valid_o,
    input  logic        write_beat_ready_i,
    output write_beat_t write_beat_o,

    input  logic       copy_valid_i,
    input  record_t    copy_record_i,
    input  beat_t      copy_beat_i,
    output logic       copy_ready_o,
    input  logic       copy_hold_i,
    output tag_t       copy_tag_o,
    output cell_data_t copy_data_o,

    output logic empty_o
);

  localparam int unsigned INDEX_BITS = $clog2(CELLS);
  localparam int unsigned COUNT_BITS = $clog2(CELLS + 1);
  localparam int unsigned WORD_BITS = TAG_BITS + CELL_BITS;

  typedef logic [INDEX_BITS-1:0] index_t;
  typedef logic [COUNT_BITS-1:0] count_t;

  // Blocks
  index_t base_q[WRITE_RECORDS];
  index_t alloc_index_q;
  count_t free_q;
  count_t block_count;

  // Beats
  logic command_ready;
  logic command_pending;
  record_t command_record;
  logic [$clog2(WRITE_RECORDS+1)-1:0] command_count;
  beat_t beat_q;
  logic out_valid_q;
  logic out_last_q;
  logic fire;
  logic fetch;
  logic fetch_last;

  // RAM ports
  logic read_en;
  index_t read_index;
  index_t write_index;
  logic [WORD_BITS-1:0] read_word;

  // Reserve a block at the pick
  // Blocks are freed in the order they were reserved, so a count of free
  // entries is all the ring needs.
  assign block_count   = count_t'(block_cells_i);
  assign alloc_ready_o = free_q >= block_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_index_q <= '0;
      free_q        <= count_t'(CELLS);
    end else if (clear_i) begin
      alloc_index_q <= '0;
      free_q        <= count_t'(CELLS);
    end else begin
      if (alloc_valid_i) begin
        alloc_index_q <= alloc_index_q + index_t'(block_cells_i);
      end
      free_q <= free_q - (alloc_valid_i ? block_count : '0) + (free_valid_i ? block_count : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      base_q[alloc_record_i] <= alloc_index_q;
    end
  end

  // Queue issued commands for their beats
  pbm_fifo #(
      .T    (record_t),
      .DEPTH(WRITE_RECORDS)
  ) u_commands (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(command_valid_i),
      .push_ready_o(command_ready),
      .push_data_i (command_record_i),
      .pop_valid_o (command_pending),
      .pop_ready_i (fetch && fetch_last),
      .pop_data_o  (command_record),
      .count_o     (command_count)
  );

  // Share the read port
  // A claim's copy goes first. Each reader keeps its word in the RAM output
  // register until it is taken, so neither reads while the other holds one.
  assign fire = out_valid_q && write_beat_ready_i;
  assign copy_ready_o = !out_valid_q || fire;
  assign fetch_last = beat_q == beat_t'(block_cells_i - 1'b1);
  assign fetch = command_pending && filled_i[command_record] && (!out_valid_q || fire)
      && !copy_valid_i && !copy_hold_i;
  assign read_en = fetch || (copy_valid_i && copy_ready_o);
  assign read_index = copy_valid_i ? base_q[copy_record_i] + index_t'(copy_beat_i)
      : base_q[command_record] + index_t'(beat_q);
  assign write_index = base_q[push_record_i] + index_t'(push_beat_i);

  pbm_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(WORD_BITS)
  ) u_cells (
      .clk_i       (clk_i),
      .write_en_i  (push_valid_i),
      .write_addr_i(write_index),
      .write_data_i({push_tag_i, push_data_i}),
      .read_en_i   (read_en),
      .read_addr_i (read_index),
      .read_data_o (read_word)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q      <= '0;
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else if (clear_i) begin
      beat_q      <= '0;
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else begin
      if (fetch) begin
        beat_q     <= fetch_last ? '0 : beat_q + 1'b1;
        out_last_q <= fetch_last;
      end
      if (fetch) begin
        out_valid_q <= 1'b1;
      end else if (fire) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign write_beat_valid_o = out_valid_q;
  assign write_beat_o = '{
          last: out_last_q,
          tag: read_word[CELL_BITS+:TAG_BITS],
          data: read_word[0+:CELL_BITS]
      };
  assign copy_tag_o = read_word[CELL_BITS+:TAG_BITS];
  assign copy_data_o = read_word[0+:CELL_BITS];
  assign empty_o = !command_pending && !out_valid_q;

  // Assertions
  `PBM_ASSERT_NEVER(alloc_full_a, alloc_valid_i && !alloc_ready_o)
  `PBM_ASSERT(free_range_a, free_q <= count_t'(CELLS))
  `PBM_ASSERT_NEVER(free_overflow_a, free_valid_i && free_q + block_count > count_t'(CELLS))
  `PBM_ASSERT_NEVER(command_overflow_a, command_valid_i && !command_ready)
  `PBM_ASSERT(command_range_a, command_count <= ($bits(command_count))'(WRITE_RECORDS))
  `PBM_ASSERT_NEVER(copy_during_hold_a, copy_valid_i && copy_hold_i)
  `PBM_ASSERT_NEVER(copy_with_beat_a, copy_valid_i && copy_ready_o && fetch)
  `PBM_ASSERT_STABLE(beat_stable_a, write_beat_valid_o, write_beat_ready_i, write_beat_o)
  `PBM_ASSERT_KNOWN(beat_valid_known_a, write_beat_valid_o)

endmodule
