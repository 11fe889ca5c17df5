// APB4 registers, counters and mode control

module pbm_regs
  import pbm_pkg::*;
#(
    parameter mode_table_t MODE_TABLE = DEFAULT_MODE_TABLE
) (
    input logic clk_i,
    input logic rst_ni,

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

    output pbm_cfg_t cfg_o,
    output logic     hold_o,
    output logic     clear_o,

    input logic cell_offered_i,
    input logic request_offered_i,
    input unit_flags_t idle_i,

    output logic   flush_start_o,
    output queue_t flush_queue_o,
    input  flush_state_t flush_i,
    input  logic   flush_done_i,

    input ingress_events_t ingress_events_i,
    input request_events_t request_events_i,
    input egress_events_t  egress_events_i,
    input memory_events_t  memory_events_i,

    input slot_count_t tail_occupancy_i,
    input slot_count_t tail_high_water_i,
    input slot_count_t head_occupancy_i,
    input slot_count_t head_high_water_i,
    input page_count_t free_pages_i,
    input logic        pages_exhausted_i,

    output queue_t       occupancy_queue_o,
    input  queue_count_t occupancy_i,

    output logic irq_o
);

endmodule
