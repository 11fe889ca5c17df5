// AXI4 manager for DRAM blocks

`include "pbm_assert.svh"

module pbm_mem_port
  import pbm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Only the block geometry and the DRAM base are used here.
    // verilator lint_off UNUSEDSIGNAL
    input pbm_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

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

    input  logic        write_cmd_valid_i,
    output logic        write_cmd_ready_o,
    input  write_cmd_t  write_cmd_i,
    input  logic        write_beat_valid_i,
    output logic        write_beat_ready_o,
    input  write_beat_t write_beat_i,
    output logic        write_rsp_valid_o,
    output write_rsp_t  write_rsp_o,

    input  logic      read_cmd_valid_i,
    output logic      read_cmd_ready_o,
    input  read_cmd_t read_cmd_i,
    output id_count_t read_ids_free_o,
    output logic      read_taken_o,

    output logic     landing_valid_o,
    output landing_t landing_o,

    output read_seq_t read_retired_o,

    input  flush_state_t flush_i,
    output logic         flush_quiet_o,

    output memory_events_t events_o,
    output logic           idle_o
);

  // Quarantine after reset
  // No AW or AR is issued for QUARANTINE_CYCLES cycles, and every response
  // taken meanwhile is counted as late and dropped.
  localparam int unsigned QUARANTINE_BITS = $clog2(QUARANTINE_CYCLES);

  typedef logic [QUARANTINE_BITS-1:0] quarantine_count_t;

  localparam quarantine_count_t QUARANTINE_LAST = quarantine_count_t'(QUARANTINE_CYCLES - 1);

  quarantine_count_t quarantine_count_q;
  logic quarantine_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quarantine_count_q <= '0;
      quarantine_q <= 1'b1;
    end else if (quarantine_q) begin
      quarantine_count_q <= quarantine_count_q + 1'b1;
      quarantine_q <= quarantine_count_q != QUARANTINE_LAST;
    end
  end

  // Register the block geometry
  // The geometry only changes in a mode change, while the port is idle and
  // the block takes no cell or request for five cycles. A copy one cycle late
  // is therefore safe, and it keeps cfg_i off the paths to the ready outputs.
  block_cells_t block_cells_q;
  logic [2:0] block_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_cells_q <= DEFAULT_MODE_TABLE[MODE_LOOKAHEAD_512].block_cells;
      block_shift_q <= DEFAULT_MODE_TABLE[MODE_LOOKAHEAD_512].block_shift;
    end else begin
      block_cells_q <= cfg_i.mode_cfg.block_cells;
      block_shift_q <= cfg_i.mode_cfg.block_shift;
    end
  end

  // Time base
  // Both trackers stamp their deadlines from one count, which steps only
  // while a read or write is outstanding, so an idle port holds it.
  time_base_t now_q;
  logic read_timing;
  logic write_timing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else if (read_timing || write_timing) begin
      now_q <= now_q + 1'b1;
    end
  end

  // Write side
  memory_events_t write_events;
  logic write_quiet;
  logic write_idle;

  pbm_write_tracker u_write_tracker (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .block_cells_i     (block_cells_q),
      .block_shift_i     (block_shift_q),
      .dram_base_i       (cfg_i.dram_base),
      .quarantine_i      (quarantine_q),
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
      .write_cmd_valid_i (write_cmd_valid_i),
      .write_cmd_ready_o (write_cmd_ready_o),
      .write_cmd_i       (write_cmd_i),
      .write_beat_valid_i(write_beat_valid_i),
      .write_beat_ready_o(write_beat_ready_o),
      .write_beat_i      (write_beat_i),
      .write_rsp_valid_o (write_rsp_valid_o),
      .write_rsp_o       (write_rsp_o),
      .now_i             (now_q),
      .timing_o          (write_timing),
      .flush_queue_i     (flush_i.queue),
      .flush_quiet_o     (write_quiet),
      .events_o          (write_events),
      .idle_o            (write_idle)
  );

  // Read side
  memory_events_t read_events;
  logic read_quiet;
  logic read_idle;

  pbm_read_tracker u_read_tracker (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .block_cells_i   (block_cells_q),
      .block_shift_i   (block_shift_q),
      .dram_base_i     (cfg_i.dram_base),
      .quarantine_i    (quarantine_q),
      .m_axi_arvalid_o (m_axi_arvalid_o),
      .m_axi_arready_i (m_axi_arready_i),
      .m_axi_arid_o    (m_axi_arid_o),
      .m_axi_araddr_o  (m_axi_araddr_o),
      .m_axi_arlen_o   (m_axi_arlen_o),
      .m_axi_arsize_o  (m_axi_arsize_o),
      .m_axi_arburst_o (m_axi_arburst_o),
      .m_axi_rvalid_i  (m_axi_rvalid_i),
      .m_axi_rready_o  (m_axi_rready_o),
      .m_axi_rid_i     (m_axi_rid_i),
      .m_axi_rdata_i   (m_axi_rdata_i),
      .m_axi_rresp_i   (m_axi_rresp_i),
      .m_axi_rlast_i   (m_axi_rlast_i),
      .m_axi_ruser_i   (m_axi_ruser_i),
      .read_cmd_valid_i(read_cmd_valid_i),
      .read_cmd_ready_o(read_cmd_ready_o),
      .read_cmd_i      (read_cmd_i),
      .read_ids_free_o (read_ids_free_o),
      .read_taken_o    (read_taken_o),
      .landing_valid_o (landing_valid_o),
      .landing_o       (landing_o),
      .read_retired_o  (read_retired_o),
      .now_i           (now_q),
      .timing_o        (read_timing),
      .flush_queue_i   (flush_i.queue),
      .flush_quiet_o   (read_quiet),
      .events_o        (read_events),
      .idle_o          (read_idle)
  );

  // Merge events
  // Both sides can report a contract violation or a late response in the
  // same cycle. The second report waits in a small backlog, so the counters
  // lose none unless both sides misbehave together for many cycles.
  localparam int unsigned BACKLOG_BITS = 4;

  typedef logic [BACKLOG_BITS-1:0] backlog_t;

  backlog_t violation_backlog_q;
  backlog_t violation_backlog_d;
  backlog_t late_backlog_q;
  backlog_t late_backlog_d;
  logic violation_out;
  logic late_out;
  memory_events_t events_d;
  memory_events_t events_q;

  function automatic backlog_t next_backlog(input logic first, input logic second,
                                            input backlog_t backlog);
    logic [BACKLOG_BITS:0] total;
    total = {1'b0, backlog} + (BACKLOG_BITS + 1)'(first) + (BACKLOG_BITS + 1)'(second);
    if (total != '0) begin
      total = total - 1'b1;
    end
    if (total > (BACKLOG_BITS + 1)'({BACKLOG_BITS{1'b1}})) begin
      total = (BACKLOG_BITS + 1)'({BACKLOG_BITS{1'b1}});
    end
    return backlog_t'(total);
  endfunction

  assign violation_out = read_events.contract_violation || write_events.contract_violation ||
      (violation_backlog_q != '0);
  assign late_out = read_events.late_response || write_events.late_response ||
      (late_backlog_q != '0);
  assign violation_backlog_d = next_backlog(
      read_events.contract_violation, write_events.contract_violation, violation_backlog_q
  );
  assign late_backlog_d = next_backlog(
      read_events.late_response, write_events.late_response, late_backlog_q
  );

  always_comb begin
    events_d = write_events | read_events;
    events_d.contract_violation = violation_out;
    events_d.late_response = late_out;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      violation_backlog_q <= '0;
      late_backlog_q <= '0;
      events_q <= '0;
    end else begin
      violation_backlog_q <= violation_backlog_d;
      late_backlog_q <= late_backlog_d;
      events_q <= events_d;
    end
  end

  assign events_o = events_q;
  assign flush_quiet_o = write_quiet && read_quiet;
  assign idle_o = write_idle && read_idle;

  // Assertions
  `PBM_ASSERT_KNOWN(events_known_a, events_o)
  `PBM_ASSERT_KNOWN(flush_active_known_a, flush_i.active)
  `PBM_ASSERT(quarantine_sticky_a, !quarantine_q |=> !quarantine_q)
  `PBM_ASSERT_NEVER(quarantine_issue_a, quarantine_q && (m_axi_awvalid_o || m_axi_arvalid_o))
  `PBM_ASSERT_NEVER(quarantine_accept_a, quarantine_q && (write_cmd_ready_o || read_cmd_ready_o))
  `PBM_ASSERT_NEVER(landing_in_quarantine_a, quarantine_q && landing_valid_o)

endmodule
