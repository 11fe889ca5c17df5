// Writeback and tail-to-head routing

module pbm_tail_writer
  import pbm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pbm_cfg_t cfg_i,
    input logic     clear_i,

    input logic    commit_valid_i,
    input commit_t commit_i,

    input slot_count_t tail_occupancy_i,

    input logic   grant_valid_i,
    input queue_t grant_queue_i,

    input logic [MAX_QUEUES-1:0] uncovered_i,
    input logic [MAX_QUEUES-1:0] head_short_i,

    output logic           tail_read_valid_o,
    output tail_read_req_t tail_read_o,
    input  logic           tail_data_valid_i,
    input  tail_read_rsp_t tail_data_i,
    output logic           tail_free_valid_o,
    output slot_t          tail_free_slot_o,

    output logic      page_req_valid_o,
    input  logic      page_req_ready_i,
    output page_req_t page_req_o,
    input  logic      page_rsp_valid_i,
    input  page_rsp_t page_rsp_i,

    output logic       write_cmd_valid_o,
    input  logic       write_cmd_ready_i,
    output write_cmd_t write_cmd_o,
    output logic        write_beat_valid_o,
    input  logic        write_beat_ready_i,
    output write_beat_t write_beat_o,
    input  logic       write_rsp_valid_i,
    input  write_rsp_t write_rsp_i,

    output logic         append_valid_o,
    input  logic         append_ready_i,
    output head_append_t append_o,

    input  flush_state_t flush_i,
    input  logic         flush_detach_i,
    output logic         flush_quiet_o,

    output logic idle_o
);

endmodule
