// Simple dual-port RAM on ASAP7 register-file macros

`include "pbm_assert.svh"

module pbm_ram_1r1w #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64,
    localparam int ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,

    input logic                 write_en_i,
    input logic [ADDR_BITS-1:0] write_addr_i,
    input logic [    WIDTH-1:0] write_data_i,

    input  logic                 read_en_i,
    input  logic [ADDR_BITS-1:0] read_addr_i,
    output logic [    WIDTH-1:0] read_data_o
);

  // Macro geometry
  localparam int MACRO_DEPTH = 128;
  localparam int MACRO_WIDTH = 64;
  localparam int ROW_BITS = $clog2(MACRO_DEPTH);

  // Tiling
  localparam int BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int BANK_BITS = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int TILED_ADDR_BITS = BANK_BITS + ROW_BITS;
  localparam int PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

  typedef logic [ROW_BITS-1:0] row_t;
  typedef logic [BANK_BITS-1:0] bank_t;
  typedef logic [BANKS-1:0] bank_hot_t;
  typedef logic [WIDTH-1:0] word_t;
  typedef logic [PADDED_WIDTH-1:0] padded_t;

  // Split addresses into bank and row
  logic [TILED_ADDR_BITS-1:0] write_addr;
  logic [TILED_ADDR_BITS-1:0] read_addr;
  row_t write_row;
  row_t read_row;
  bank_t write_bank;
  bank_t read_bank;

  always_comb begin
    write_addr = '0;
    read_addr = '0;
    write_addr[ADDR_BITS-1:0] = write_addr_i;
    read_addr[ADDR_BITS-1:0] = read_addr_i;
  end

  assign write_row  = write_addr[ROW_BITS-1:0];
  assign read_row   = read_addr[ROW_BITS-1:0];
  assign write_bank = write_addr[TILED_ADDR_BITS-1:ROW_BITS];
  assign read_bank  = read_addr[TILED_ADDR_BITS-1:ROW_BITS];

  // Pad the last column
  padded_t write_data;
  padded_t write_mask;

  assign write_data = padded_t'(write_data_i);
  assign write_mask = padded_t'({WIDTH{1'b1}});

  // Macro array
  padded_t bank_data[BANKS];
  word_t bank_words[BANKS];
  bank_hot_t bank_reads;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic bank_write;
    logic bank_read;

    assign bank_write = write_en_i && (write_bank == bank_t'(bank));
    assign bank_read = read_en_i && (read_bank == bank_t'(bank));
    assign bank_reads[bank] = bank_read;
    assign bank_words[bank] = bank_data[bank][WIDTH-1:0];

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (bank_read),
          .wen_in   (bank_write),
          .raddr_in (read_row),
          .waddr_in (write_row),
          .wdata_in (write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in (write_mask[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .rdata_out(bank_data[bank][column*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  // Register the bank select one-hot
  // These flops load in every cycle, with no bank after a cycle without a
  // read, and their value only matters after a read, so they need no reset.
  logic read_valid_q;
  bank_hot_t read_bank_q;

  always_ff @(posedge clk_i) begin
    read_valid_q <= read_en_i;
    read_bank_q  <= bank_reads;
  end

  // Select the bank read
  // The mux's own select check is held off, because these flops have no
  // reset and hold any value before the first edge. The select is checked
  // after every read below instead.
  word_t selected_data;

  pbm_mux #(
      .T      (word_t),
      .ENTRIES(BANKS),
      .ONE_HOT(1'b1)
  ) u_bank_mux (
      .clk_i    (clk_i),
      .rst_ni   (1'b0),
      .entries_i(bank_words),
      .select_i (read_bank_q),
      .entry_o  (selected_data)
  );

  // Hold the last word
  // The macro output is undefined after a cycle without a read, so the last
  // word read is kept in flops and shown until the next read.
  word_t hold_q;

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      hold_q <= selected_data;
    end
  end

  assign read_data_o = read_valid_q ? selected_data : hold_q;

  // Assertions
`ifndef SYNTHESIS
  // Tie off the reset the macros disable on, because the wrapper has none.
  logic rst_ni;
  assign rst_ni = 1'b1;

  `PBM_ASSERT_KNOWN(write_en_known_a, write_en_i)
  `PBM_ASSERT_KNOWN(read_en_known_a, read_en_i)
  `PBM_ASSERT(write_addr_range_a, write_en_i |-> {1'b0, write_addr_i} < (ADDR_BITS + 1)'(DEPTH))
  `PBM_ASSERT(read_addr_range_a, read_en_i |-> {1'b0, read_addr_i} < (ADDR_BITS + 1)'(DEPTH))
  `PBM_ASSERT(read_bank_one_hot_a, read_en_i |=> $onehot(read_bank_q))
`endif

endmodule
