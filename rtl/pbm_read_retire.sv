// In-order read retirement

`include "pbm_assert.svh"

module pbm_read_retire
  import pbm_pkg::*;
#(
    parameter  int unsigned DEPTH         = 2 * READ_IDS,
    localparam int unsigned POSITION_BITS = $clog2(DEPTH),
    localparam int unsigned COUNT_BITS    = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                     accept_i,
    output logic [POSITION_BITS-1:0] accept_position_o,
    output logic                     room_o,

    input logic                     complete_i,
    input logic [POSITION_BITS-1:0] complete_position_i,

    output logic                       busy_o,
    output logic      [COUNT_BITS-1:0] count_o,
    output read_seq_t                  read_retired_o
);

  typedef logic [POSITION_BITS-1:0] position_t;
  typedef logic [COUNT_BITS-1:0] count_t;

  localparam count_t FULL_COUNT = count_t'(DEPTH);

  // Retirement ring
  // Each accepted read takes the next ring position, and its record keeps
  // the position rather than the read ID, so that the ID can be reused as
  // soon as its last beat lands. Completions come in any order, at most one
  // per cycle. The ring head retires one cycle after its own completion at
  // the earliest, so the retired count moves only after the last beat has
  // landed.
  position_t head_q;
  position_t tail_q;
  count_t count_q;
  logic [DEPTH-1:0] open_q;
  logic [DEPTH-1:0] open_d;
  logic [DEPTH-1:0] done_q;
  logic [DEPTH-1:0] done_d;
  logic retire;
  read_seq_t retired_q;

  assign retire = (count_q != '0) && done_q[head_q];

  // Update the flags
  always_comb begin
    open_d = open_q;
    done_d = done_q;
    if (retire) begin
      open_d[head_q] = 1'b0;
      done_d[head_q] = 1'b0;
    end
    if (complete_i) begin
      done_d[complete_position_i] = 1'b1;
    end
    if (accept_i) begin
      open_d[tail_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q    <= '0;
      tail_q    <= '0;
      count_q   <= '0;
      open_q    <= '0;
      done_q    <= '0;
      retired_q <= '0;
    end else begin
      head_q    <= head_q + position_t'(retire);
      tail_q    <= tail_q + position_t'(accept_i);
      count_q   <= count_q + count_t'(accept_i) - count_t'(retire);
      open_q    <= open_d;
      done_q    <= done_d;
      retired_q <= retired_q + read_seq_t'(retire);
    end
  end

  assign accept_position_o = tail_q;
  assign room_o = count_q != FULL_COUNT;
  assign busy_o = count_q != '0;
  assign count_o = count_q;
  assign read_retired_o = retired_q;

  // Assertions
  if ((1 << POSITION_BITS) != DEPTH) begin : g_depth_check
    $error("pbm_read_retire: the ring depth must be a power of two");
  end

  `PBM_ASSERT_NEVER(ring_overflow_a, accept_i && !room_o)
  `PBM_ASSERT(ring_count_a, 32'(count_q) == $countones(open_q))
  `PBM_ASSERT(ring_head_open_a, busy_o |-> open_q[head_q])
  `PBM_ASSERT_NEVER(done_outside_a, |(done_q & ~open_q))
  `PBM_ASSERT(complete_once_a,
              complete_i |-> open_q[complete_position_i] && !done_q[complete_position_i])
  `PBM_ASSERT(retired_step_a, retired_q != $past(retired_q) |-> $past(retire))
  `PBM_ASSERT_KNOWN(retired_known_a, read_retired_o)
  `PBM_COVER(retire_waits_c, busy_o && !done_q[head_q] && (|done_q))
  `PBM_COVER(ring_full_c, !room_o)

endmodule
