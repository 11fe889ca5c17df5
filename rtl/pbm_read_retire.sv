// In-order read retirement

`include "pbm_assert.svh"

module pbm_read_retire
  import pbm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic    accept_i,
    input axi_id_t accept_id_i,

    input logic    complete_i,
    input axi_id_t complete_id_i,

    output logic      [READ_IDS-1:0] retiring_o,
    output logic      [READ_IDS-1:0] done_o,
    output logic                     busy_o,
    output read_seq_t                read_retired_o
);

  localparam int unsigned RING_COUNT_BITS = $clog2(READ_IDS + 1);

  // Retirement ring
  // A read completes with its last beat, from R or synthesized, in the cycle
  // the beat is looked up. Completions come in any order, at most one per
  // cycle. The ring head retires one cycle after its own completion at the
  // earliest, so the retired count moves only after the last beat has landed.
  logic [READ_IDS-1:0] done_q;
  logic [READ_IDS-1:0] done_d;
  logic [READ_IDS-1:0] retiring_q;
  logic [READ_IDS-1:0] retiring_d;
  logic ring_ready;
  logic ring_valid;
  axi_id_t ring_head;
  logic [RING_COUNT_BITS-1:0] ring_count;
  logic retire;
  read_seq_t retired_q;

  assign retire = ring_valid && done_q[ring_head];

  pbm_fifo #(
      .T    (axi_id_t),
      .DEPTH(READ_IDS)
  ) u_retire_ring (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(accept_i),
      .push_ready_o(ring_ready),
      .push_data_i (accept_id_i),
      .pop_valid_o (ring_valid),
      .pop_ready_i (retire),
      .pop_data_o  (ring_head),
      .count_o     (ring_count)
  );

  // Update the flags
  always_comb begin
    done_d = done_q;
    retiring_d = retiring_q;
    if (retire) begin
      done_d[ring_head] = 1'b0;
      retiring_d[ring_head] = 1'b0;
    end
    if (complete_i) begin
      done_d[complete_id_i] = 1'b1;
    end
    if (accept_i) begin
      retiring_d[accept_id_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q     <= '0;
      retiring_q <= '0;
      retired_q  <= '0;
    end else begin
      done_q     <= done_d;
      retiring_q <= retiring_d;
      retired_q  <= retired_q + read_seq_t'(retire);
    end
  end

  assign retiring_o = retiring_q;
  assign done_o = done_q;
  assign busy_o = ring_valid;
  assign read_retired_o = retired_q;

  // Assertions
  `PBM_ASSERT_NEVER(ring_overflow_a, accept_i && !ring_ready)
  `PBM_ASSERT(ring_count_a, 32'(ring_count) == $countones(retiring_q))
  `PBM_ASSERT(ring_head_member_a, ring_valid |-> retiring_q[ring_head])
  `PBM_ASSERT_NEVER(done_outside_a, |(done_q & ~retiring_q))
  `PBM_ASSERT(complete_once_a, complete_i |-> retiring_q[complete_id_i] && !done_q[complete_id_i])
  `PBM_ASSERT(retired_step_a, retired_q != $past(retired_q) |-> $past(retire))
  `PBM_ASSERT_KNOWN(retired_known_a, read_retired_o)
  `PBM_COVER(retire_waits_c, ring_valid && !done_q[ring_head] && (|(done_q & retiring_q)))
  `PBM_COVER(ring_full_c, 32'(ring_count) == READ_IDS)

endmodule
