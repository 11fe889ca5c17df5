// Page allocator test harness

`include "pbm_assert.svh"

module pbm_page_alloc_tb
  import pbm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        [1:0] mode_i,
    input page_count_t       page_limit_i,
    input logic              clear_i,

    input  logic              req_valid_i,
    output logic              req_ready_o,
    input  logic        [1:0] req_op_i,
    input  queue_t            req_queue_i,
    input  page_t             req_page_i,
    input  page_block_t       req_block_i,

    output logic              rsp_valid_o,
    output logic        [1:0] rsp_op_o,
    output logic              rsp_ok_o,
    output page_t             rsp_page_o,
    output page_block_t       rsp_block_o,
    output logic              rsp_poison_o,

    input read_seq_t read_retired_i,
    input logic      units_idle_i,

    output page_count_t free_pages_o,
    output logic        exhausted_o,

    input  logic   flush_start_i,
    input  queue_t flush_queue_i,
    output logic   flush_active_o,
    output queue_t flush_state_queue_o,
    output logic   flush_detach_o,
    input  logic   flush_quiet_i,
    output logic   flush_done_o,

    output logic idle_o
);

  pbm_cfg_t cfg;
  page_req_t page_req;
  page_rsp_t page_rsp;
  flush_state_t flush;

  // Configuration of the chosen mode
  always_comb begin
    cfg = '0;
    cfg.mode = mode_e'(mode_i);
    cfg.mode_cfg = DEFAULT_MODE_TABLE[mode_i];
    cfg.page_limit = page_limit_i;
  end

  assign page_req = '{
          op: page_op_e'(req_op_i),
          queue: req_queue_i,
          page: req_page_i,
          block: req_block_i
      };

  pbm_page_alloc #(
      .FLUSH_HOLD_CYCLES(4)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .clear_i          (clear_i),
      .page_req_valid_i (req_valid_i),
      .page_req_ready_o (req_ready_o),
      .page_req_i       (page_req),
      .page_rsp_valid_o (rsp_valid_o),
      .page_rsp_o       (page_rsp),
      .read_retired_i   (read_retired_i),
      .unit_idle_i      ({7{units_idle_i}}),
      .free_pages_o     (free_pages_o),
      .pages_exhausted_o(exhausted_o),
      .flush_start_i    (flush_start_i),
      .flush_queue_i    (flush_queue_i),
      .flush_o          (flush),
      .flush_detach_o   (flush_detach_o),
      .flush_quiet_i    ({7{flush_quiet_i}}),
      .flush_done_o     (flush_done_o),
      .idle_o           (idle_o)
  );

  assign rsp_op_o = page_rsp.op;
  assign rsp_ok_o = page_rsp.ok;
  assign rsp_page_o = page_rsp.page;
  assign rsp_block_o = page_rsp.block;
  assign rsp_poison_o = page_rsp.poison;
  assign flush_active_o = flush.active;
  assign flush_state_queue_o = flush.queue;

  `PBM_ASSERT_KNOWN(rsp_valid_known_a, rsp_valid_o)

endmodule
