// Flush sequencer

`include "pbm_assert.svh"

module pbm_flush_seq
  import pbm_pkg::*;
#(
    parameter int unsigned HOLD_CYCLES = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,

    input logic   start_i,
    input queue_t queue_i,

    output flush_state_t flush_o,
    input  unit_flags_t  quiet_i,
    input  logic         queue_busy_i,

    output logic detach_o,
    input  logic splice_done_i,
    output logic done_o,

    output logic idle_o
);

  localparam int unsigned HOLD_BITS = $clog2(HOLD_CYCLES + 1);

  typedef logic [HOLD_BITS-1:0] hold_count_t;

  typedef enum logic [2:0] {
    FLUSH_IDLE,
    FLUSH_HOLD,
    FLUSH_QUIET,
    FLUSH_DETACH,
    FLUSH_SPLICE,
    FLUSH_DONE
  } flush_step_e;

  flush_step_e step_d;
  flush_step_e step_q;
  hold_count_t hold_d;
  hold_count_t hold_q;
  queue_t      queue_q;

  // Step through the flush
  always_comb begin
    step_d = step_q;
    hold_d = hold_q;
    case (step_q)
      // Latch the queue and raise the masks
      FLUSH_IDLE: begin
        if (start_i) begin
          step_d = FLUSH_HOLD;
          hold_d = hold_count_t'(HOLD_CYCLES - 1);
        end
      end
      // Hold the masks over the longest pick-to-issue pipeline
      FLUSH_HOLD: begin
        if (hold_q == '0) begin
          step_d = FLUSH_QUIET;
        end else begin
          hold_d = hold_q - 1'b1;
        end
      end
      // Wait until no unit has work for the queue
      FLUSH_QUIET: begin
        if ((&quiet_i) && !queue_busy_i) begin
          step_d = FLUSH_DETACH;
        end
      end
      // Detach lists and clear counts in every unit
      FLUSH_DETACH: begin
        step_d = FLUSH_SPLICE;
      end
      // Return the page chain to the free list
      FLUSH_SPLICE: begin
        if (splice_done_i) begin
          step_d = FLUSH_DONE;
        end
      end
      // Report completion and drop the masks
      FLUSH_DONE: begin
        step_d = FLUSH_IDLE;
      end
      default: begin
        step_d = FLUSH_IDLE;
      end
    endcase
    if (clear_i) begin
      step_d = FLUSH_IDLE;
    end
  end

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q  <= FLUSH_IDLE;
      hold_q  <= '0;
      queue_q <= '0;
    end else begin
      step_q <= step_d;
      hold_q <= hold_d;
      if ((step_q == FLUSH_IDLE) && start_i) begin
        queue_q <= queue_i;
      end
    end
  end

  assign flush_o.active = step_q != FLUSH_IDLE;
  assign flush_o.queue = queue_q;
  assign detach_o = step_q == FLUSH_DETACH;
  assign done_o = step_q == FLUSH_DONE;
  assign idle_o = step_q == FLUSH_IDLE;

  // Assertions
  if (HOLD_CYCLES < 1) begin : g_hold_check
    $error("pbm_flush_seq: HOLD_CYCLES must be at least 1");
  end

  `PBM_ASSERT_KNOWN(start_known_a, start_i)
  `PBM_ASSERT_KNOWN(step_known_a, step_q)
  `PBM_ASSERT_NEVER(start_while_active_a, start_i && (step_q != FLUSH_IDLE))
  `PBM_ASSERT_NEVER(clear_while_active_a, clear_i && (step_q != FLUSH_IDLE))
  `PBM_ASSERT_NEVER(splice_done_early_a, splice_done_i && (step_q != FLUSH_SPLICE))
  `PBM_ASSERT(detach_one_cycle_a, detach_o |=> !detach_o)

endmodule
