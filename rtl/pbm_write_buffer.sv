// Write beat buffer

`include "pbm_assert.svh"

module pbm_write_buffer
  import pbm_pkg::*;
#(
    parameter int unsigned CELLS = 32
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input block_cells_t block_cells_i,

    input logic       push_valid_i,
    input tag_t       push_tag_i,
    input cell_data_t push_data_i,

    input logic command_valid_i,
    input logic stopped_i,

    output logic        write_beat_valid_o,
    input  logic        write_beat_ready_i,
    output write_beat_t write_beat_o,

    output logic empty_o
);

  localparam int unsigned INDEX_BITS = $clog2(CELLS);
  localparam int unsigned COUNT_BITS = $clog2(CELLS + 1);
  localparam int unsigned WORD_BITS = TAG_BITS + CELL_BITS;
  localparam int unsigned COMMAND_BITS = WRITE_INDEX_BITS + 1;

  typedef logic [INDEX_BITS-1:0] index_t;
  typedef logic [COUNT_BITS-1:0] count_t;
  typedef logic [COMMAND_BITS-1:0] command_count_t;

  index_t write_index_q;
  index_t read_index_q;
  count_t stored_q;
  command_count_t commands_q;
  beat_t beat_q;
  logic out_valid_q;
  logic out_last_q;
  logic fire;
  logic fetch;
  logic discard;
  logic fetch_last;
  logic [WORD_BITS-1:0] read_word;

  // Fetch the next beat into the RAM output register
  // Beats of a block wait for its write command, so the command always
  // leads its data at this interface.
  assign fire = out_valid_q && write_beat_ready_i;
  assign fetch = stored_q != '0 && commands_q != '0 && (!out_valid_q || fire);
  assign fetch_last = beat_q == beat_t'(block_cells_i - 1'b1);

  // Drop beats that no command will follow
  // Cells popped before writes stopped, for blocks whose commands were never
  // issued, are discarded one per cycle. Their tail copies stay, and claims
  // send them from there.
  assign discard = stopped_i && commands_q == '0 && stored_q != '0;

  pbm_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(WORD_BITS)
  ) u_cells (
      .clk_i       (clk_i),
      .write_en_i  (push_valid_i),
      .write_addr_i(write_index_q),
      .write_data_i({push_tag_i, push_data_i}),
      .read_en_i   (fetch),
      .read_addr_i (read_index_q),
      .read_data_o (read_word)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_index_q <= '0;
      read_index_q  <= '0;
      stored_q      <= '0;
      commands_q    <= '0;
      beat_q        <= '0;
      out_valid_q   <= 1'b0;
      out_last_q    <= 1'b0;
    end else if (clear_i) begin
      write_index_q <= '0;
      read_index_q  <= '0;
      stored_q      <= '0;
      commands_q    <= '0;
      beat_q        <= '0;
      out_valid_q   <= 1'b0;
      out_last_q    <= 1'b0;
    end else begin
      write_index_q <= write_index_q + index_t'(push_valid_i);
      read_index_q <= read_index_q + index_t'(fetch || discard);
      stored_q <= stored_q + count_t'(push_valid_i) - count_t'(fetch || discard);
      commands_q <= commands_q + command_count_t'(command_valid_i)
          - command_count_t'(fetch && fetch_last);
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
  assign empty_o = stored_q == '0 && !out_valid_q;

  // Assertions
  `PBM_ASSERT_NEVER(push_full_a, push_valid_i && stored_q == count_t'(CELLS) && !fetch)
  `PBM_ASSERT(stored_range_a, stored_q <= count_t'(CELLS))
  `PBM_ASSERT_NEVER(command_after_stop_a, stopped_i && command_valid_i)
  `PBM_ASSERT_STABLE(beat_stable_a, write_beat_valid_o, write_beat_ready_i, write_beat_o)
  `PBM_ASSERT_KNOWN(beat_valid_known_a, write_beat_valid_o)

endmodule
