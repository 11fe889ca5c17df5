// Cell intake and tail lists

module pbm_ingress
  import pbm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pbm_cfg_t cfg_i,
    input logic     hold_i,
    input logic     clear_i,

    input  logic       s_axis_tvalid_i,
    output logic       s_axis_tready_o,
    input  cell_data_t s_axis_tdata_i,
    input  queue_t     s_axis_tdest_i,
    input  tag_t       s_axis_tuser_i,

    output logic    commit_valid_o,
    output commit_t commit_o,

    input  logic           tail_read_valid_i,
    input  tail_read_req_t tail_read_i,
    output logic           tail_data_valid_o,
    output tail_read_rsp_t tail_data_o,
    input  logic           tail_free_valid_i,
    input  slot_t          tail_free_slot_i,

    output slot_count_t tail_occupancy_o,
    output slot_count_t tail_high_water_o,
    input  logic        pages_exhausted_i,

    input logic   depart_valid_i,
    input queue_t depart_queue_i,

    input  queue_t       occupancy_queue_i,
    output queue_count_t occupancy_o,

    input  flush_state_t flush_i,
    input  logic         flush_detach_i,
    output logic         flush_quiet_o,

    output ingress_events_t events_o,
    output logic            idle_o
);

endmodule
