// RAM-backed first-word fall-through FIFO

`include "pbm_assert.svh"

module pbm_ram_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 512,
    localparam int POINTER_BITS = $clog2(DEPTH),
    localparam int COUNT_BITS = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,

    input  logic push_valid_i,
    output logic push_ready_o,
    input  T     push_data_i,

    output logic pop_valid_o,
    input  logic pop_ready_i,
    output T     pop_data_o,

    output logic [COUNT_BITS-1:0] count_o
);

  typedef logic [POINTER_BITS-1:0] pointer_t;
  typedef logic [COUNT_BITS-1:0] count_t;

  localparam count_t FULL_COUNT = count_t'(DEPTH);

  // Entries in the RAM, and the head in the output stage
  pointer_t write_pointer_q;
  pointer_t read_pointer_q;
  count_t stored_q;
  logic out_valid_q;
  logic out_ram_q;
  T out_data_q;
  T read_data;

  logic push;
  logic pop;
  logic out_free;
  logic ram_read;
  logic ram_write;
  logic bypass;

  // Handshakes
  assign count_o = stored_q + count_t'(out_valid_q);
  assign push_ready_o = count_o != FULL_COUNT;
  assign pop_valid_o = out_valid_q;
  assign push = push_valid_i && push_ready_o && !clear_i;
  assign pop = out_valid_q && pop_ready_i;

  // Refill the output stage
  // The RAM word arrives one cycle after its read, so the stage takes it
  // from the RAM output in that cycle and holds it in flops from the next.
  // A push into an empty FIFO goes straight to the stage.
  assign out_free = !out_valid_q || pop;
  assign ram_read = out_free && stored_q != '0 && !clear_i;
  assign bypass = out_free && stored_q == '0 && push;
  assign ram_write = push && !bypass;

  pbm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(T))
  ) u_ram (
      .clk_i       (clk_i),
      .write_en_i  (ram_write),
      .write_addr_i(write_pointer_q),
      .write_data_i(push_data_i),
      .read_en_i   (ram_read),
      .read_addr_i (read_pointer_q),
      .read_data_o (read_data)
  );

  assign pop_data_o = out_ram_q ? read_data : out_data_q;

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      stored_q        <= '0;
      out_valid_q     <= 1'b0;
      out_ram_q       <= 1'b0;
    end else if (clear_i) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      stored_q        <= '0;
      out_valid_q     <= 1'b0;
      out_ram_q       <= 1'b0;
    end else begin
      write_pointer_q <= write_pointer_q + pointer_t'(ram_write);
      read_pointer_q  <= read_pointer_q + pointer_t'(ram_read);
      stored_q        <= stored_q + count_t'(ram_write) - count_t'(ram_read);
      out_valid_q     <= ram_read || bypass || !out_free;
      out_ram_q       <= ram_read;
    end
  end

  // Output stage data
  always_ff @(posedge clk_i) begin
    if (bypass) begin
      out_data_q <= push_data_i;
    end else if (out_ram_q) begin
      out_data_q <= read_data;
    end
  end

  // Assertions
  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("pbm_ram_fifo: DEPTH must be a power of two, at least 2");
  end

  `PBM_ASSERT_KNOWN(push_valid_known_a, push_valid_i)
  `PBM_ASSERT_KNOWN(pop_ready_known_a, pop_ready_i)
  `PBM_ASSERT_NEVER(push_full_a, push_valid_i && !push_ready_o && !clear_i)
  `PBM_ASSERT_NEVER(pop_empty_a, pop_ready_i && !pop_valid_o)
  `PBM_ASSERT(stored_range_a, stored_q <= FULL_COUNT)

endmodule
