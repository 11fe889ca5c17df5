// Flushed chain splice onto the free list

`include "pbm_assert.svh"

module pbm_page_splice
  import pbm_pkg::*;
  import pbm_page_pkg::*;
#(
    parameter int unsigned FLUSH_HOLD_CYCLES = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic         flush_start_i,
    input  queue_t       flush_queue_i,
    output flush_state_t flush_o,
    output logic         flush_detach_o,
    input  unit_flags_t  flush_quiet_i,
    output logic         flush_done_o,

    input logic accept_i,
    input logic queue_busy_i,
    input logic lookup_valid_i,
    input logic update_valid_i,
    input logic init_valid_i,
    input logic settled_i,

    output splice_step_e splice_o,
    output logic         busy_o,
    output logic         read_o,
    output logic         write_o,
    output logic         idle_o
);

  splice_step_e splice_d;
  splice_step_e splice_q;
  logic         splice_start;
  logic         splice_done;
  logic         flush_idle;

  // Step the splice
  // The splice waits for the request pipeline to drain, reads the chain,
  // links its tail to the list head with one write, and holds requests off
  // until the prefetch has been refilled from the longer list.
  assign splice_start = flush_detach_o;
  assign splice_done  = (splice_q == SPLICE_SETTLE) && settled_i;

  always_comb begin
    splice_d = splice_q;
    case (splice_q)
      SPLICE_IDLE: begin
        if (splice_start) begin
          splice_d = SPLICE_DRAIN;
        end
      end
      SPLICE_DRAIN: begin
        if (!lookup_valid_i && !update_valid_i && !init_valid_i) begin
          splice_d = SPLICE_READ;
        end
      end
      SPLICE_READ: begin
        splice_d = SPLICE_WRITE;
      end
      SPLICE_WRITE: begin
        splice_d = SPLICE_SETTLE;
      end
      SPLICE_SETTLE: begin
        if (splice_done) begin
          splice_d = SPLICE_IDLE;
        end
      end
      default: begin
        splice_d = SPLICE_IDLE;
      end
    endcase
    if (clear_i) begin
      splice_d = SPLICE_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      splice_q <= SPLICE_IDLE;
    end else begin
      splice_q <= splice_d;
    end
  end

  assign splice_o = splice_q;
  assign busy_o   = (splice_q != SPLICE_IDLE) || splice_start;
  assign read_o   = splice_q == SPLICE_READ;
  assign write_o  = splice_q == SPLICE_WRITE;
  assign idle_o   = (splice_q == SPLICE_IDLE) && flush_idle;

  // Sequence the flush
  pbm_flush_seq #(
      .HOLD_CYCLES(FLUSH_HOLD_CYCLES)
  ) u_flush_seq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .start_i      (flush_start_i),
      .queue_i      (flush_queue_i),
      .flush_o      (flush_o),
      .quiet_i      (flush_quiet_i),
      .queue_busy_i (queue_busy_i),
      .detach_o     (flush_detach_o),
      .splice_done_i(splice_done),
      .done_o       (flush_done_o),
      .idle_o       (flush_idle)
  );

  // Assertions
  `PBM_ASSERT_NEVER(splice_write_clash_a, write_o && (update_valid_i || init_valid_i))
  `PBM_ASSERT_NEVER(request_during_splice_a, accept_i && (splice_q != SPLICE_IDLE))

endmodule
