// Memory port test harness

`include "pbm_assert.svh"

module pbm_mem_port_tb
  import pbm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       [1:0] mode_i,
    input dram_base_t       dram_base_i,

    output logic            m_axi_awvalid_o,
    input  logic            m_axi_awready_i,
    output axi_id_t         m_axi_awid_o,
    output axi_addr_t       m_axi_awaddr_o,
    output logic      [7:0] m_axi_awlen_o,
    output logic      [2:0] m_axi_awsize_o,
    output logic      [1:0] m_axi_awburst_o,

    output logic                     m_axi_wvalid_o,
    input  logic                     m_axi_wready_i,
    output logic [AXI_DATA_BITS-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_BITS-1:0] m_axi_wstrb_o,
    output logic                     m_axi_wlast_o,
    output logic [AXI_USER_BITS-1:0] m_axi_wuser_o,

    input  logic          m_axi_bvalid_i,
    output logic          m_axi_bready_o,
    input  axi_id_t       m_axi_bid_i,
    input  logic    [1:0] m_axi_bresp_i,

    output logic            m_axi_arvalid_o,
    input  logic            m_axi_arready_i,
    output axi_id_t         m_axi_arid_o,
    output axi_addr_t       m_axi_araddr_o,
    output logic      [7:0] m_axi_arlen_o,
    output logic      [2:0] m_axi_arsize_o,
    output logic      [1:0] m_axi_arburst_o,

    input  logic                        m_axi_rvalid_i,
    output logic                        m_axi_rready_o,
    input  axi_id_t                     m_axi_rid_i,
    input  logic    [AXI_DATA_BITS-1:0] m_axi_rdata_i,
    input  logic    [              1:0] m_axi_rresp_i,
    input  logic                        m_axi_rlast_i,
    input  logic    [AXI_USER_BITS-1:0] m_axi_ruser_i,

    input  logic              write_cmd_valid_i,
    output logic              write_cmd_ready_o,
    input  queue_t            write_cmd_queue_i,
    input  page_t             write_cmd_page_i,
    input  page_block_t       write_cmd_block_i,
    input  logic              write_beat_valid_i,
    output logic              write_beat_ready_o,
    input  logic              write_beat_last_i,
    input  tag_t              write_beat_tag_i,
    input  cell_data_t        write_beat_data_i,
    output logic              write_rsp_valid_o,
    output logic              write_rsp_timeout_o,
    output logic        [1:0] write_rsp_resp_o,

    input  logic                                        read_cmd_valid_i,
    output logic                                        read_cmd_ready_o,
    input  queue_t                                      read_cmd_queue_i,
    input  page_t                                       read_cmd_page_i,
    input  page_block_t                                 read_cmd_block_i,
    input  logic                                        read_cmd_poison_i,
    input  logic        [MAX_BLOCK_CELLS*SLOT_BITS-1:0] read_cmd_slots_i,

    output logic       landing_valid_o,
    output slot_t      landing_slot_o,
    output logic       landing_poison_o,
    output tag_t       landing_tag_o,
    output cell_data_t landing_data_o,

    output read_seq_t read_retired_o,

    input  logic   flush_active_i,
    input  queue_t flush_queue_i,
    output logic   flush_quiet_o,

    output logic [$bits(memory_events_t)-1:0] events_o,
    output logic                              idle_o
);

  // Configuration from the default mode table
  pbm_cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.mode = mode_e'(mode_i);
    cfg.mode_cfg = DEFAULT_MODE_TABLE[mode_i];
    cfg.dram_base = dram_base_i;
  end

  // Messages
  write_cmd_t write_cmd;
  write_beat_t write_beat;
  write_rsp_t write_rsp;
  read_cmd_t read_cmd;
  landing_t landing;
  flush_state_t flush;
  memory_events_t events;

  assign write_cmd.queue = write_cmd_queue_i;
  assign write_cmd.page = write_cmd_page_i;
  assign write_cmd.block = write_cmd_block_i;
  assign write_beat.last = write_beat_last_i;
  assign write_beat.tag = write_beat_tag_i;
  assign write_beat.data = write_beat_data_i;
  assign write_rsp_timeout_o = write_rsp.timeout;
  assign write_rsp_resp_o = write_rsp.resp;
  assign read_cmd.queue = read_cmd_queue_i;
  assign read_cmd.page = read_cmd_page_i;
  assign read_cmd.block = read_cmd_block_i;
  assign read_cmd.poison = read_cmd_poison_i;
  assign read_cmd.slots = read_cmd_slots_i;
  assign landing_slot_o = landing.slot;
  assign landing_poison_o = landing.poison;
  assign landing_tag_o = landing.tag;
  assign landing_data_o = landing.data;
  assign flush.active = flush_active_i;
  assign flush.queue = flush_queue_i;
  assign events_o = events;

  pbm_mem_port u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg),
      .m_axi_awvalid_o   (m_axi_awvalid_o),
      .m_axi_awready_i   (m_axi_awready_i),
      .m_axi_awid_o      (m_axi_awid_o),
      .m_axi_awaddr_o    (m_axi_awaddr_o),
      .m_axi_awlen_o     (m_axi_awlen_o),
      .m_axi_awsize_o    (m_axi_awsize_o),
      .m_axi_awburst_o   (m_axi_awburst_o),
      .m_axi_wvalid_o    (m_axi_wvalid_o),
      .m_axi_wready_i    (m_axi_wready_i),
      .m_axi_wdata_o     (m_axi_wdata_o),
      .m_axi_wstrb_o     (m_axi_wstrb_o),
      .m_axi_wlast_o     (m_axi_wlast_o),
      .m_axi_wuser_o     (m_axi_wuser_o),
      .m_axi_bvalid_i    (m_axi_bvalid_i),
      .m_axi_bready_o    (m_axi_bready_o),
      .m_axi_bid_i       (m_axi_bid_i),
      .m_axi_bresp_i     (m_axi_bresp_i),
      .m_axi_arvalid_o   (m_axi_arvalid_o),
      .m_axi_arready_i   (m_axi_arready_i),
      .m_axi_arid_o      (m_axi_arid_o),
      .m_axi_araddr_o    (m_axi_araddr_o),
      .m_axi_arlen_o     (m_axi_arlen_o),
      .m_axi_arsize_o    (m_axi_arsize_o),
      .m_axi_arburst_o   (m_axi_arburst_o),
      .m_axi_rvalid_i    (m_axi_rvalid_i),
      .m_axi_rready_o    (m_axi_rready_o),
      .m_axi_rid_i       (m_axi_rid_i),
      .m_axi_rdata_i     (m_axi_rdata_i),
      .m_axi_rresp_i     (m_axi_rresp_i),
      .m_axi_rlast_i     (m_axi_rlast_i),
      .m_axi_ruser_i     (m_axi_ruser_i),
      .write_cmd_valid_i (write_cmd_valid_i),
      .write_cmd_ready_o (write_cmd_ready_o),
      .write_cmd_i       (write_cmd),
      .write_beat_valid_i(write_beat_valid_i),
      .write_beat_ready_o(write_beat_ready_o),
      .write_beat_i      (write_beat),
      .write_rsp_valid_o (write_rsp_valid_o),
      .write_rsp_o       (write_rsp),
      .read_cmd_valid_i  (read_cmd_valid_i),
      .read_cmd_ready_o  (read_cmd_ready_o),
      .read_cmd_i        (read_cmd),
      .landing_valid_o   (landing_valid_o),
      .landing_o         (landing),
      .read_retired_o    (read_retired_o),
      .flush_i           (flush),
      .flush_quiet_o     (flush_quiet_o),
      .events_o          (events),
      .idle_o            (idle_o)
  );

  // Harness checks
  `PBM_ASSERT_KNOWN(mode_known_a, mode_i)

endmodule
