// Top-level testbench harness

module pbm_tb_top (
    input logic clk,
    input logic rst_n,

    // Cell intake
    input  logic          s_axis_tvalid,
    output logic          s_axis_tready,
    input  logic [1023:0] s_axis_tdata,
    input  logic [   8:0] s_axis_tdest,
    input  logic [  15:0] s_axis_tuser,

    // Dequeue requests
    input  logic       deq_valid,
    output logic       deq_ready,
    input  logic [8:0] deq_queue,

    // Cell output
    output logic          m_axis_tvalid,
    input  logic          m_axis_tready,
    output logic [1023:0] m_axis_tdata,
    output logic [   8:0] m_axis_tdest,
    output logic [  18:0] m_axis_tuser,

    // DRAM
    output logic          m_axi_awvalid,
    input  logic          m_axi_awready,
    output logic [   4:0] m_axi_awid,
    output logic [  39:0] m_axi_awaddr,
    output logic [   7:0] m_axi_awlen,
    output logic [   2:0] m_axi_awsize,
    output logic [   1:0] m_axi_awburst,
    output logic          m_axi_wvalid,
    input  logic          m_axi_wready,
    output logic [1023:0] m_axi_wdata,
    output logic [ 127:0] m_axi_wstrb,
    output logic          m_axi_wlast,
    output logic [  15:0] m_axi_wuser,
    input  logic          m_axi_bvalid,
    output logic          m_axi_bready,
    input  logic [   4:0] m_axi_bid,
    input  logic [   1:0] m_axi_bresp,
    output logic          m_axi_arvalid,
    input  logic          m_axi_arready,
    output logic [   4:0] m_axi_arid,
    output logic [  39:0] m_axi_araddr,
    output logic [   7:0] m_axi_arlen,
    output logic [   2:0] m_axi_arsize,
    output logic [   1:0] m_axi_arburst,
    input  logic          m_axi_rvalid,
    output logic          m_axi_rready,
    input  logic [   4:0] m_axi_rid,
    input  logic [1023:0] m_axi_rdata,
    input  logic [   1:0] m_axi_rresp,
    input  logic          m_axi_rlast,
    input  logic [  15:0] m_axi_ruser,

    // Registers
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [11:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    input  logic [ 2:0] apb_pprot,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,
    output logic        irq,

    // Handshake flags packed for one read per cycle
    output logic [7:0] tb_flags
);

  // Hold the design in reset until the testbench has driven reset low at a
  // clock edge, so a random start value on the rst_n input is never seen as
  // a released reset.
  logic reset_seen = 1'b0;
  logic dut_rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign dut_rst_n = rst_n && reset_seen;

  pbm_top u_pbm_top (
      .clk_i          (clk),
      .rst_ni         (dut_rst_n),
      .s_axis_tvalid_i(s_axis_tvalid),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i (s_axis_tdata),
      .s_axis_tdest_i (s_axis_tdest),
      .s_axis_tuser_i (s_axis_tuser),
      .deq_valid_i    (deq_valid),
      .deq_ready_o    (deq_ready),
      .deq_queue_i    (deq_queue),
      .m_axis_tvalid_o(m_axis_tvalid),
      .m_axis_tready_i(m_axis_tready),
      .m_axis_tdata_o (m_axis_tdata),
      .m_axis_tdest_o (m_axis_tdest),
      .m_axis_tuser_o (m_axis_tuser),
      .m_axi_awvalid_o(m_axi_awvalid),
      .m_axi_awready_i(m_axi_awready),
      .m_axi_awid_o   (m_axi_awid),
      .m_axi_awaddr_o (m_axi_awaddr),
      .m_axi_awlen_o  (m_axi_awlen),
      .m_axi_awsize_o (m_axi_awsize),
      .m_axi_awburst_o(m_axi_awburst),
      .m_axi_wvalid_o (m_axi_wvalid),
      .m_axi_wready_i (m_axi_wready),
      .m_axi_wdata_o  (m_axi_wdata),
      .m_axi_wstrb_o  (m_axi_wstrb),
      .m_axi_wlast_o  (m_axi_wlast),
      .m_axi_wuser_o  (m_axi_wuser),
      .m_axi_bvalid_i (m_axi_bvalid),
      .m_axi_bready_o (m_axi_bready),
      .m_axi_bid_i    (m_axi_bid),
      .m_axi_bresp_i  (m_axi_bresp),
      .m_axi_arvalid_o(m_axi_arvalid),
      .m_axi_arready_i(m_axi_arready),
      .m_axi_arid_o   (m_axi_arid),
      .m_axi_araddr_o (m_axi_araddr),
      .m_axi_arlen_o  (m_axi_arlen),
      .m_axi_arsize_o (m_axi_arsize),
      .m_axi_arburst_o(m_axi_arburst),
      .m_axi_rvalid_i (m_axi_rvalid),
      .m_axi_rready_o (m_axi_rready),
      .m_axi_rid_i    (m_axi_rid),
      .m_axi_rdata_i  (m_axi_rdata),
      .m_axi_rresp_i  (m_axi_rresp),
      .m_axi_rlast_i  (m_axi_rlast),
      .m_axi_ruser_i  (m_axi_ruser),
      .psel_i         (apb_psel),
      .penable_i      (apb_penable),
      .pwrite_i       (apb_pwrite),
      .paddr_i        (apb_paddr),
      .pwdata_i       (apb_pwdata),
      .pstrb_i        (apb_pstrb),
      .pprot_i        (apb_pprot),
      .prdata_o       (apb_prdata),
      .pready_o       (apb_pready),
      .pslverr_o      (apb_pslverr),
      .irq_o          (irq)
  );

  // Pack the per-cycle flags
  assign tb_flags = {
    1'b0, irq, m_axi_bready, m_axi_rready, m_axis_tvalid, deq_ready, s_axis_tready, rst_n
  };

endmodule
