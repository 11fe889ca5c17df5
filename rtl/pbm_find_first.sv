// Pipelined round-robin find-first

`include "pbm_assert.svh"

module pbm_find_first #(
    parameter int unsigned WIDTH = 512,
    parameter int unsigned GROUP = 32,
    localparam int unsigned GROUPS = WIDTH / GROUP,
    localparam int unsigned INDEX_BITS = $clog2(WIDTH),
    localparam int unsigned MEMBER_BITS = $clog2(GROUP),
    localparam int unsigned GROUP_BITS = $clog2(GROUPS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic [WIDTH-1:0] request_i,
    input logic             hold_i,

    output logic                  pick_valid_o,
    output logic [INDEX_BITS-1:0] pick_index_o
);

  typedef logic [MEMBER_BITS-1:0] member_t;
  typedef logic [GROUP_BITS-1:0] group_t;
  typedef logic [INDEX_BITS-1:0] index_t;
  typedef logic [GROUP-1:0] member_bits_t;
  typedef logic [GROUPS-1:0] group_bits_t;

  // Lowest set bit
  // A prefix OR marks every bit above the first one, and the one-hot result
  // is encoded by OR trees, so the depth grows with the log of the width.
  function automatic member_t lowest_member(logic [GROUP-1:0] bits);
    logic [GROUP-1:0] prefix;
    logic [GROUP-1:0] first;
    member_t index;
    prefix = bits;
    for (int unsigned shift = 1; shift < GROUP; shift = shift * 2) begin
      prefix = prefix | (prefix << shift);
    end
    first = bits & ~(prefix << 1);
    index = '0;
    for (int unsigned i = 0; i < GROUP; i++) begin
      index = index | (first[i] ? member_t'(i) : '0);
    end
    return index;
  endfunction

  function automatic group_t lowest_group(logic [GROUPS-1:0] bits);
    logic [GROUPS-1:0] prefix;
    logic [GROUPS-1:0] first;
    group_t index;
    prefix = bits;
    for (int unsigned shift = 1; shift < GROUPS; shift = shift * 2) begin
      prefix = prefix | (prefix << shift);
    end
    first = bits & ~(prefix << 1);
    index = '0;
    for (int unsigned i = 0; i < GROUPS; i++) begin
      index = index | (first[i] ? group_t'(i) : '0);
    end
    return index;
  endfunction

  // First set bit at or after a start position, wrapping around
  // Each position is compared with the start, which maps to less and
  // shallower logic than a mask built by shifting and subtracting.
  function automatic member_t first_member(logic [GROUP-1:0] bits, member_t start);
    member_bits_t upper;
    for (int unsigned i = 0; i < GROUP; i++) begin
      upper[i] = bits[i] && (member_t'(i) >= start);
    end
    return (upper != '0) ? lowest_member(upper) : lowest_member(bits);
  endfunction

  function automatic group_t first_group(logic [GROUPS-1:0] bits, group_t start);
    group_bits_t upper;
    for (int unsigned i = 0; i < GROUPS; i++) begin
      upper[i] = bits[i] && (group_t'(i) >= start);
    end
    return (upper != '0) ? lowest_group(upper) : lowest_group(bits);
  endfunction

  // Group stage state
  member_t member_pointer_q[GROUPS];
  logic [GROUPS-1:0] group_any_d;
  logic [GROUPS-1:0] group_any_q;
  member_t member_index_d[GROUPS];
  member_t member_index_q[GROUPS];

  // Select stage state
  group_t group_pointer_q;
  logic last_valid_q;
  group_t last_group_q;
  logic [GROUPS-1:0] group_eligible;
  logic select_valid;
  group_t select_group;
  member_t select_member;
  logic pick_valid_q;
  index_t pick_index_q;

  // Find the first request of every group
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic [GROUP-1:0] group_request;
    assign group_request = request_i[g*GROUP+:GROUP];
    assign group_any_d[g] = |group_request;
    assign member_index_d[g] = first_member(group_request, member_pointer_q[g]);

    `PBM_ASSERT(member_hit_a, group_any_d[g] |-> group_request[member_index_d[g]])
  end

  // Choose a group, skipping the one picked last cycle
  // Its member index was found before its pointer moved, so taking it again
  // at once would repeat the same request.
  always_comb begin
    group_eligible = group_any_q;
    if (last_valid_q) begin
      group_eligible[last_group_q] = 1'b0;
    end
    select_valid  = |group_eligible;
    select_group  = first_group(group_eligible, group_pointer_q);
    select_member = member_index_q[select_group];
  end

  // Pipeline registers and pointers
  // While hold_i is high the pick is not taken, so it stays and the pointers
  // stay with it. The group stage follows the requests.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_any_q     <= '0;
      group_pointer_q <= '0;
      last_valid_q    <= 1'b0;
      last_group_q    <= '0;
      pick_valid_q    <= 1'b0;
      pick_index_q    <= '0;
      for (int unsigned g = 0; g < GROUPS; g++) begin
        member_pointer_q[g] <= '0;
        member_index_q[g]   <= '0;
      end
    end else if (clear_i) begin
      group_any_q     <= '0;
      group_pointer_q <= '0;
      last_valid_q    <= 1'b0;
      pick_valid_q    <= 1'b0;
      for (int unsigned g = 0; g < GROUPS; g++) begin
        member_pointer_q[g] <= '0;
      end
    end else begin
      group_any_q <= group_any_d;
      for (int unsigned g = 0; g < GROUPS; g++) begin
        member_index_q[g] <= member_index_d[g];
      end
      if (!hold_i) begin
        last_valid_q <= select_valid;
        pick_valid_q <= select_valid;
      end
      if (select_valid && !hold_i) begin
        last_group_q                   <= select_group;
        group_pointer_q                <= select_group + 1'b1;
        member_pointer_q[select_group] <= select_member + 1'b1;
        pick_index_q                   <= {select_group, select_member};
      end
    end
  end

  assign pick_valid_o = pick_valid_q;
  assign pick_index_o = pick_index_q;

  // Assertions
  if (GROUPS < 2 || (1 << GROUP_BITS) != GROUPS || (1 << MEMBER_BITS) != GROUP) begin : g_shape
    $error(
        "pbm_find_first: GROUP and WIDTH / GROUP must be powers of two, with two groups or more"
    );
  end

  `PBM_ASSERT_KNOWN(request_known_a, request_i)
  `PBM_ASSERT(select_hit_a, select_valid |-> group_any_q[select_group])

endmodule
