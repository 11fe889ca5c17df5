// Replenishment scheduler

module pbm_replenish
  import pbm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pbm_cfg_t cfg_i,
    input logic     clear_i,

    input logic           request_valid_i,
    input request_event_t request_i,

    input logic    commit_valid_i,
    input commit_t commit_i,

    input logic [MAX_QUEUES-1:0] head_short_i,
    input logic                  read_id_available_i,

    output logic   grant_valid_o,
    output queue_t grant_queue_o,

    output logic [MAX_QUEUES-1:0] uncovered_o,

    input  flush_state_t flush_i,
    input  logic         flush_detach_i,
    output logic         flush_quiet_o,

    output logic idle_o
);

endmodule
