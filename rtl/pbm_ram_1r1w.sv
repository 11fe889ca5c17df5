// Simple dual-port RAM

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

  logic [WIDTH-1:0] memory_q[DEPTH];
  logic [WIDTH-1:0] read_data_q;

  // Write port
  always_ff @(posedge clk_i) begin
    if (write_en_i) begin
      memory_q[write_addr_i] <= write_data_i;
    end
  end

  // Read port
  // A read of the address written in the same cycle returns the old word, so
  // a user that reads back a word it has just written must forward it.
  always_ff @(posedge clk_i) begin
    if (read_en_i) begin
      read_data_q <= memory_q[read_addr_i];
    end
  end

  assign read_data_o = read_data_q;

  // Assertions
`ifndef SYNTHESIS
  // Tie off the reset the macros disable on, because the wrapper has none.
  logic rst_ni;
  assign rst_ni = 1'b1;

  `PBM_ASSERT_KNOWN(write_en_known_a, write_en_i)
  `PBM_ASSERT_KNOWN(read_en_known_a, read_en_i)
  `PBM_ASSERT(write_addr_range_a, write_en_i |-> {1'b0, write_addr_i} < (ADDR_BITS + 1)'(DEPTH))
  `PBM_ASSERT(read_addr_range_a, read_en_i |-> {1'b0, read_addr_i} < (ADDR_BITS + 1)'(DEPTH))
`endif

endmodule
