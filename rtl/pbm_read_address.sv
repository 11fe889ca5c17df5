// DRAM read address channel

`include "pbm_assert.svh"

module pbm_read_address
  import pbm_pkg::*;
#(
    parameter  int unsigned DEPTH      = 2,
    localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input block_cells_t       block_cells_i,
    input logic         [2:0] block_shift_i,
    input dram_base_t         dram_base_i,

    input  logic        push_valid_i,
    output logic        push_ready_o,
    input  axi_id_t     push_id_i,
    input  page_t       push_page_i,
    input  page_block_t push_block_i,

    output logic            m_axi_arvalid_o,
    input  logic            m_axi_arready_i,
    output axi_id_t         m_axi_arid_o,
    output axi_addr_t       m_axi_araddr_o,
    output logic      [7:0] m_axi_arlen_o,
    output logic      [2:0] m_axi_arsize_o,
    output logic      [1:0] m_axi_arburst_o,

    output logic                  show_o,
    output logic                  fire_o,
    output logic [COUNT_BITS-1:0] count_o
);

  localparam int unsigned OFFSET_BITS = $clog2(PAGE_BYTES);
  localparam int unsigned CELL_SHIFT = $clog2(CELL_BYTES);

  typedef struct packed {
    axi_id_t    id;
    axi_addr_t  addr;
    logic [7:0] len;
  } address_entry_t;

  // Form the block address by shifts
  address_entry_t push_entry;
  logic [OFFSET_BITS-1:0] block_offset;
  logic [DRAM_SPAN_BITS-1:0] span;

  assign block_offset = OFFSET_BITS'(push_block_i) << (CELL_SHIFT + 32'(block_shift_i));
  assign span = (DRAM_SPAN_BITS'(push_page_i) << OFFSET_BITS) | DRAM_SPAN_BITS'(block_offset);
  assign push_entry.id = push_id_i;
  assign push_entry.addr = {dram_base_i, span};
  assign push_entry.len = 8'(block_cells_i - 1'b1);

  // Address FIFO
  address_entry_t head;
  logic pop_valid;
  logic shown_q;

  pbm_fifo #(
      .T    (address_entry_t),
      .DEPTH(DEPTH)
  ) u_address_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready_o),
      .push_data_i (push_entry),
      .pop_valid_o (pop_valid),
      .pop_ready_i (m_axi_arready_i),
      .pop_data_o  (head),
      .count_o     (count_o)
  );

  assign m_axi_arvalid_o = pop_valid;
  assign m_axi_arid_o = head.id;
  assign m_axi_araddr_o = head.addr;
  assign m_axi_arlen_o = head.len;
  assign m_axi_arsize_o = AXI_SIZE_CELL;
  assign m_axi_arburst_o = AXI_BURST_INCR;

  // Mark the first cycle of each address on the bus
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_q <= 1'b0;
    end else begin
      shown_q <= m_axi_arvalid_o && !m_axi_arready_i;
    end
  end

  assign show_o = m_axi_arvalid_o && !shown_q;
  assign fire_o = m_axi_arvalid_o && m_axi_arready_i;

  // Assertions
  `PBM_ASSERT_KNOWN(arvalid_known_a, m_axi_arvalid_o)
  `PBM_ASSERT_STABLE(ar_stable_a, m_axi_arvalid_o, m_axi_arready_i, {
                     m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o, m_axi_arburst_o})
  `PBM_ASSERT_NEVER(push_overflow_a, push_valid_i && !push_ready_o)

endmodule
