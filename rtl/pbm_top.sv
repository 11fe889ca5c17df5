// Armadale-PBM top level

module pbm_top
  import pbm_pkg::*;
#(
    parameter mode_table_t MODE_TABLE = DEFAULT_MODE_TABLE
) (
    input logic clk_i,
    input logic rst_ni,

    // Cell intake
    input  logic                  s_axis_tvalid_i,
    output logic                  s_axis_tready_o,
    input  logic [ CELL_BITS-1:0] s_axis_tdata_i,
    input  logic [QUEUE_BITS-1:0] s_axis_tdest_i,
    input  logic [  TAG_BITS-1:0] s_axis_tuser_i,

    // Dequeue requests
    input  logic                  deq_valid_i,
    output logic                  deq_ready_o,
    input  logic [QUEUE_BITS-1:0] deq_queue_i,

    // Cell output
    output logic                     m_axis_tvalid_o,
    input  logic                     m_axis_tready_i,
    output logic [    CELL_BITS-1:0] m_axis_tdata_o,
    output logic [   QUEUE_BITS-1:0] m_axis_tdest_o,
    output logic [OUT_USER_BITS-1:0] m_axis_tuser_o,

    // DRAM
    output logic                     m_axi_awvalid_o,
    input  logic                     m_axi_awready_i,
    output logic [  AXI_ID_BITS-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_BITS-1:0] m_axi_awaddr_o,
    output logic [              7:0] m_axi_awlen_o,
    output logic [              2:0] m_axi_awsize_o,
    output logic [              1:0] m_axi_awburst_o,
    output logic                     m_axi_wvalid_o,
    input  logic                     m_axi_wready_i,
    output logic [AXI_DATA_BITS-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_BITS-1:0] m_axi_wstrb_o,
    output logic                     m_axi_wlast_o,
    output logic [AXI_USER_BITS-1:0] m_axi_wuser_o,
    input  logic                     m_axi_bvalid_i,
    output logic                     m_axi_bready_o,
    input  logic [  AXI_ID_BITS-1:0] m_axi_bid_i,
    input  logic [              1:0] m_axi_bresp_i,
    output logic                     m_axi_arvalid_o,
    input  logic                     m_axi_arready_i,
    output logic [  AXI_ID_BITS-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_BITS-1:0] m_axi_araddr_o,
    output logic [              7:0] m_axi_arlen_o,
    output logic [              2:0] m_axi_arsize_o,
    output logic [              1:0] m_axi_arburst_o,
    input  logic                     m_axi_rvalid_i,
    output logic                     m_axi_rready_o,
    input  logic [  AXI_ID_BITS-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_BITS-1:0] m_axi_rdata_i,
    input  logic [              1:0] m_axi_rresp_i,
    input  logic                     m_axi_rlast_i,
    input  logic [AXI_USER_BITS-1:0] m_axi_ruser_i,

    // Registers
    input  logic                     psel_i,
    input  logic                     penable_i,
    input  logic                     pwrite_i,
    input  logic [APB_ADDR_BITS-1:0] paddr_i,
    input  logic [APB_DATA_BITS-1:0] pwdata_i,
    input  logic [APB_STRB_BITS-1:0] pstrb_i,
    input  logic [              2:0] pprot_i,
    output logic [APB_DATA_BITS-1:0] prdata_o,
    output logic                     pready_o,
    output logic                     pslverr_o,
    output logic                     irq_o
);

  // Configuration and mode control
  pbm_cfg_t cfg;
  logic hold;
  logic clear;

  // Intake
  logic commit_valid;
  commit_t commit;
  slot_count_t tail_occupancy;
  slot_count_t tail_high_water;
  ingress_events_t ingress_events;

  // Tail reads
  logic tail_read_valid;
  tail_read_req_t tail_read;
  logic tail_data_valid;
  tail_read_rsp_t tail_data;
  logic tail_free_valid;
  slot_t tail_free_slot;

  // Page chains
  logic page_req_valid;
  logic page_req_ready;
  page_req_t page_req;
  logic page_rsp_valid;
  page_rsp_t page_rsp;
  page_count_t free_pages;
  logic pages_exhausted;

  // DRAM traffic
  logic write_cmd_valid;
  logic write_cmd_ready;
  write_cmd_t write_cmd;
  logic write_beat_valid;
  logic write_beat_ready;
  write_beat_t write_beat;
  logic write_rsp_valid;
  write_rsp_t write_rsp;
  logic read_cmd_valid;
  logic read_cmd_ready;
  read_cmd_t read_cmd;
  id_count_t read_ids_free;
  logic read_taken;
  logic landing_valid;
  landing_t landing;
  read_seq_t read_retired;
  memory_events_t memory_events;

  // Head appends and egress
  logic append_valid;
  logic append_ready;
  head_append_t append;
  logic advance;
  slot_count_t head_occupancy;
  slot_count_t head_high_water;
  logic [MAX_QUEUES-1:0] head_short;
  logic [MAX_QUEUES-1:0] below_target;
  logic grant_settled;
  logic grantless_valid;
  queue_t grantless_queue;
  block_cells_t grantless_cells;
  logic grantless_next_valid;
  queue_t grantless_next_queue;
  logic depart_valid;
  queue_t depart_queue;
  egress_events_t egress_events;
  out_user_t m_axis_tuser;

  // Requests and grants
  logic request_valid;
  request_event_t request;
  logic exit_valid;
  exit_t exit_entry;
  request_events_t request_events;
  logic grant_valid;
  queue_t grant_queue;
  logic [MAX_QUEUES-1:0] uncovered;

  // Flush and status
  logic flush_start;
  queue_t flush_queue;
  flush_state_t flush;
  logic flush_detach;
  logic flush_done;
  unit_flags_t flush_quiet;
  unit_flags_t idle;
  queue_t occupancy_queue;
  queue_count_t occupancy;

  assign m_axis_tuser_o = m_axis_tuser;

  pbm_regs #(
      .MODE_TABLE(MODE_TABLE)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .pprot_i          (pprot_i),
      .prdata_o         (prdata_o),
      .pready_o         (pready_o),
      .pslverr_o        (pslverr_o),
      .cfg_o            (cfg),
      .hold_o           (hold),
      .clear_o          (clear),
      .cell_offered_i   (s_axis_tvalid_i),
      .request_offered_i(deq_valid_i),
      .idle_i           (idle),
      .flush_start_o    (flush_start),
      .flush_queue_o    (flush_queue),
      .flush_i          (flush),
      .flush_done_i     (flush_done),
      .ingress_events_i (ingress_events),
      .request_events_i (request_events),
      .egress_events_i  (egress_events),
      .memory_events_i  (memory_events),
      .tail_occupancy_i (tail_occupancy),
      .tail_high_water_i(tail_high_water),
      .head_occupancy_i (head_occupancy),
      .head_high_water_i(head_high_water),
      .free_pages_i     (free_pages),
      .pages_exhausted_i(pages_exhausted),
      .occupancy_queue_o(occupancy_queue),
      .occupancy_i      (occupancy),
      .irq_o            (irq_o)
  );

  pbm_ingress u_ingress (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .hold_i           (hold),
      .clear_i          (clear),
      .s_axis_tvalid_i  (s_axis_tvalid_i),
      .s_axis_tready_o  (s_axis_tready_o),
      .s_axis_tdata_i   (s_axis_tdata_i),
      .s_axis_tdest_i   (s_axis_tdest_i),
      .s_axis_tuser_i   (s_axis_tuser_i),
      .commit_valid_o   (commit_valid),
      .commit_o         (commit),
      .tail_read_valid_i(tail_read_valid),
      .tail_read_i      (tail_read),
      .tail_data_valid_o(tail_data_valid),
      .tail_data_o      (tail_data),
      .tail_free_valid_i(tail_free_valid),
      .tail_free_slot_i (tail_free_slot),
      .tail_occupancy_o (tail_occupancy),
      .tail_high_water_o(tail_high_water),
      .pages_exhausted_i(pages_exhausted),
      .depart_valid_i   (depart_valid),
      .depart_queue_i   (depart_queue),
      .occupancy_queue_i(occupancy_queue),
      .occupancy_o      (occupancy),
      .flush_i          (flush),
      .flush_detach_i   (flush_detach),
      .flush_quiet_o    (flush_quiet.ingress),
      .events_o         (ingress_events),
      .idle_o           (idle.ingress)
  );

  pbm_tail_writer u_tail_writer (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cfg_i                 (cfg),
      .clear_i               (clear),
      .commit_valid_i        (commit_valid),
      .commit_i              (commit),
      .tail_occupancy_i      (tail_occupancy),
      .grant_valid_i         (grant_valid),
      .grant_queue_i         (grant_queue),
      .uncovered_i           (uncovered),
      .head_short_i          (head_short),
      .below_target_i        (below_target),
      .grant_settled_o       (grant_settled),
      .grantless_valid_o     (grantless_valid),
      .grantless_queue_o     (grantless_queue),
      .grantless_cells_o     (grantless_cells),
      .grantless_next_valid_o(grantless_next_valid),
      .grantless_next_queue_o(grantless_next_queue),
      .tail_read_valid_o     (tail_read_valid),
      .tail_read_o           (tail_read),
      .tail_data_valid_i     (tail_data_valid),
      .tail_data_i           (tail_data),
      .tail_free_valid_o     (tail_free_valid),
      .tail_free_slot_o      (tail_free_slot),
      .page_req_valid_o      (page_req_valid),
      .page_req_ready_i      (page_req_ready),
      .page_req_o            (page_req),
      .page_rsp_valid_i      (page_rsp_valid),
      .page_rsp_i            (page_rsp),
      .write_cmd_valid_o     (write_cmd_valid),
      .write_cmd_ready_i     (write_cmd_ready),
      .write_cmd_o           (write_cmd),
      .write_beat_valid_o    (write_beat_valid),
      .write_beat_ready_i    (write_beat_ready),
      .write_beat_o          (write_beat),
      .write_rsp_valid_i     (write_rsp_valid),
      .write_rsp_i           (write_rsp),
      .append_valid_o        (append_valid),
      .append_ready_i        (append_ready),
      .append_o              (append),
      .flush_i               (flush),
      .flush_detach_i        (flush_detach),
      .flush_quiet_o         (flush_quiet.tail_writer),
      .idle_o                (idle.tail_writer)
  );

  pbm_page_alloc u_page_alloc (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .clear_i          (clear),
      .page_req_valid_i (page_req_valid),
      .page_req_ready_o (page_req_ready),
      .page_req_i       (page_req),
      .page_rsp_valid_o (page_rsp_valid),
      .page_rsp_o       (page_rsp),
      .read_retired_i   (read_retired),
      .unit_idle_i      (idle),
      .free_pages_o     (free_pages),
      .pages_exhausted_o(pages_exhausted),
      .flush_start_i    (flush_start),
      .flush_queue_i    (flush_queue),
      .flush_o          (flush),
      .flush_detach_o   (flush_detach),
      .flush_quiet_i    (flush_quiet),
      .flush_done_o     (flush_done),
      .idle_o           (idle.page_alloc)
  );

  // The sequencer reports its own quiet state through flush_done_o
  assign flush_quiet.page_alloc = 1'b1;

  pbm_lookahead u_lookahead (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg),
      .hold_i         (hold),
      .clear_i        (clear),
      .deq_valid_i    (deq_valid_i),
      .deq_ready_o    (deq_ready_o),
      .deq_queue_i    (deq_queue_i),
      .commit_valid_i (commit_valid),
      .commit_i       (commit),
      .advance_i      (advance),
      .request_valid_o(request_valid),
      .request_o      (request),
      .exit_valid_o   (exit_valid),
      .exit_o         (exit_entry),
      .flush_i        (flush),
      .flush_detach_i (flush_detach),
      .flush_quiet_o  (flush_quiet.lookahead),
      .events_o       (request_events),
      .idle_o         (idle.lookahead)
  );

  pbm_replenish u_replenish (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cfg_i                 (cfg),
      .clear_i               (clear),
      .request_valid_i       (request_valid),
      .request_i             (request),
      .commit_valid_i        (commit_valid),
      .commit_i              (commit),
      .head_short_i          (head_short),
      .read_ids_free_i       (read_ids_free),
      .read_taken_i          (read_taken),
      .grant_settled_i       (grant_settled),
      .grantless_valid_i     (grantless_valid),
      .grantless_queue_i     (grantless_queue),
      .grantless_cells_i     (grantless_cells),
      .grantless_next_valid_i(grantless_next_valid),
      .grantless_next_queue_i(grantless_next_queue),
      .grant_valid_o         (grant_valid),
      .grant_queue_o         (grant_queue),
      .uncovered_o           (uncovered),
      .below_target_o        (below_target),
      .flush_i               (flush),
      .flush_detach_i        (flush_detach),
      .flush_quiet_o         (flush_quiet.replenish),
      .idle_o                (idle.replenish)
  );

  pbm_mem_port u_mem_port (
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
      .write_cmd_valid_i (write_cmd_valid),
      .write_cmd_ready_o (write_cmd_ready),
      .write_cmd_i       (write_cmd),
      .write_beat_valid_i(write_beat_valid),
      .write_beat_ready_o(write_beat_ready),
      .write_beat_i      (write_beat),
      .write_rsp_valid_o (write_rsp_valid),
      .write_rsp_o       (write_rsp),
      .read_cmd_valid_i  (read_cmd_valid),
      .read_cmd_ready_o  (read_cmd_ready),
      .read_cmd_i        (read_cmd),
      .read_ids_free_o   (read_ids_free),
      .read_taken_o      (read_taken),
      .landing_valid_o   (landing_valid),
      .landing_o         (landing),
      .read_retired_o    (read_retired),
      .flush_i           (flush),
      .flush_quiet_o     (flush_quiet.mem_port),
      .events_o          (memory_events),
      .idle_o            (idle.mem_port)
  );

  pbm_head_egress u_head_egress (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .clear_i          (clear),
      .append_valid_i   (append_valid),
      .append_ready_o   (append_ready),
      .append_i         (append),
      .read_cmd_valid_o (read_cmd_valid),
      .read_cmd_ready_i (read_cmd_ready),
      .read_cmd_o       (read_cmd),
      .landing_valid_i  (landing_valid),
      .landing_i        (landing),
      .exit_valid_i     (exit_valid),
      .exit_i           (exit_entry),
      .advance_o        (advance),
      .m_axis_tvalid_o  (m_axis_tvalid_o),
      .m_axis_tready_i  (m_axis_tready_i),
      .m_axis_tdata_o   (m_axis_tdata_o),
      .m_axis_tdest_o   (m_axis_tdest_o),
      .m_axis_tuser_o   (m_axis_tuser),
      .head_occupancy_o (head_occupancy),
      .head_high_water_o(head_high_water),
      .head_short_o     (head_short),
      .depart_valid_o   (depart_valid),
      .depart_queue_o   (depart_queue),
      .flush_i          (flush),
      .flush_detach_i   (flush_detach),
      .flush_quiet_o    (flush_quiet.head_egress),
      .events_o         (egress_events),
      .idle_o           (idle.head_egress)
  );

`ifndef SYNTHESIS
  pbm_cover_checker u_cover_checker (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .policy_i            (cfg.mode_cfg.policy),
      .block_cells_i       (cfg.mode_cfg.block_cells),
      .block_shift_i       (cfg.mode_cfg.block_shift),
      .clear_i             (clear),
      .request_valid_i     (request_valid),
      .commit_valid_i      (commit_valid),
      .commit_queue_i      (commit.queue),
      .launch_i            (u_replenish.launch),
      .decision_valid_i    (u_replenish.decision_valid),
      .grant_valid_i       (grant_valid),
      .grant_queue_i       (grant_queue),
      .append_valid_i      (append_valid),
      .append_ready_i      (append_ready),
      .append_kind_i       (append.kind),
      .append_queue_i      (append.queue),
      .read_cmd_valid_i    (read_cmd_valid),
      .read_cmd_ready_i    (read_cmd_ready),
      .read_cmd_queue_i    (read_cmd.queue),
      .read_cmd_slots_i    (read_cmd.slots),
      .landing_valid_i     (landing_valid),
      .landing_slot_i      (landing.slot),
      .flush_queue_i       (flush.queue),
      .flush_detach_i      (flush_detach),
      .read_timeout_i      (memory_events.read_timeout),
      .contract_violation_i(memory_events.contract_violation),
      .late_response_i     (memory_events.late_response)
  );
`endif

endmodule
