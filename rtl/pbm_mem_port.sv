// AXI4 manager for DRAM blocks

module pbm_mem_port
  import pbm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pbm_cfg_t cfg_i,

    output logic                     m_axi_awvalid_o,
    input  logic                     m_axi_awready_i,
    output axi_id_t                  m_axi_awid_o,
    output axi_addr_t                m_axi_awaddr_o,
    output logic              [ 7:0] m_axi_awlen_o,
    output logic              [ 2:0] m_axi_awsize_o,
    output logic              [ 1:0] m_axi_awburst_o,

    output logic                     m_axi_wvalid_o,
    input  logic                     m_axi_wready_i,
    output logic [AXI_DATA_BITS-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_BITS-1:0] m_axi_wstrb_o,
    output logic                     m_axi_wlast_o,
    output logic [AXI_USER_BITS-1:0] m_axi_wuser_o,

    input  logic         m_axi_bvalid_i,
    output logic         m_axi_bready_o,
    input  axi_id_t      m_axi_bid_i,
    input  logic   [1:0] m_axi_bresp_i,

    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,
    output axi_id_t             m_axi_arid_o,
    output axi_addr_t           m_axi_araddr_o,
    output logic         [ 7:0] m_axi_arlen_o,
    output logic         [ 2:0] m_axi_arsize_o,
    output logic         [ 1:0] m_axi_arburst_o,

    input  logic                     m_axi_rvalid_i,
    output logic                     m_axi_rready_o,
    input  axi_id_t                  m_axi_rid_i,
    input  logic [AXI_DATA_BITS-1:0] m_axi_rdata_i,
    input  logic [             1:0] m_axi_rresp_i,
    input  logic                     m_axi_rlast_i,
    input  logic [AXI_USER_BITS-1:0] m_axi_ruser_i,

    input  logic       write_cmd_valid_i,
    output logic       write_cmd_ready_o,
    input  write_cmd_t write_cmd_i,
    input  logic        write_beat_valid_i,
    output logic        write_beat_ready_o,
    input  write_beat_t write_beat_i,
    output logic       write_rsp_valid_o,
    output write_rsp_t write_rsp_o,

    input  logic      read_cmd_valid_i,
    output logic      read_cmd_ready_o,
    input  read_cmd_t read_cmd_i,
    output logic      read_id_available_o,

    output logic     landing_valid_o,
    output landing_t landing_o,

    input  flush_state_t flush_i,
    output logic         flush_quiet_o,

    output memory_events_t events_o,
    output logic           idle_o
);

endmodule
