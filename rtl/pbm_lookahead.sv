// Request intake and delay line

module pbm_lookahead
  import pbm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pbm_cfg_t cfg_i,
    input logic     hold_i,
    input logic     clear_i,

    input  logic   deq_valid_i,
    output logic   deq_ready_o,
    input  queue_t deq_queue_i,

    input logic    commit_valid_i,
    input commit_t commit_i,

    input logic advance_i,

    output logic           request_valid_o,
    output request_event_t request_o,

    output logic  exit_valid_o,
    output exit_t exit_o,

    input  flush_state_t flush_i,
    input  logic         flush_detach_i,
    output logic         flush_quiet_o,

    output request_events_t events_o,
    output logic            idle_o
);

endmodule
