// Head lists and fixed-delay egress

module pbm_head_egress
  import pbm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pbm_cfg_t cfg_i,
    input logic     clear_i,

    input  logic         append_valid_i,
    output logic         append_ready_o,
    input  head_append_t append_i,

    output logic      read_cmd_valid_o,
    input  logic      read_cmd_ready_i,
    output read_cmd_t read_cmd_o,

    input logic     landing_valid_i,
    input landing_t landing_i,

    input logic  exit_valid_i,
    input exit_t exit_i,

    output logic advance_o,

    output logic         m_axis_tvalid_o,
    input  logic         m_axis_tready_i,
    output cell_data_t   m_axis_tdata_o,
    output queue_t       m_axis_tdest_o,
    output out_user_t    m_axis_tuser_o,

    output slot_count_t head_occupancy_o,
    output slot_count_t head_high_water_o,
    output logic [MAX_QUEUES-1:0] head_short_o,

    output logic   depart_valid_o,
    output queue_t depart_queue_o,

    input  flush_state_t flush_i,
    input  logic         flush_detach_i,
    output logic         flush_quiet_o,

    output egress_events_t events_o,
    output logic           idle_o
);

endmodule
