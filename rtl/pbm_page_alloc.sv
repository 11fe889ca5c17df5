// Page chains, page free list and flush sequencing

module pbm_page_alloc
  import pbm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pbm_cfg_t cfg_i,
    input logic     clear_i,

    input  logic      page_req_valid_i,
    output logic      page_req_ready_o,
    input  page_req_t page_req_i,
    output logic      page_rsp_valid_o,
    output page_rsp_t page_rsp_o,

    output page_count_t free_pages_o,
    output logic        pages_exhausted_o,

    input  logic         flush_start_i,
    input  queue_t       flush_queue_i,
    output flush_state_t flush_o,
    output logic         flush_detach_o,
    input  unit_flags_t  flush_quiet_i,
    output logic         flush_done_o,

    output logic idle_o
);

endmodule
