// Pipelined tournament tree

`include "pbm_assert.svh"

module pbm_tournament #(
    parameter int unsigned LEAVES = 513,
    parameter int unsigned KEY_BITS = 14,
    parameter int unsigned LEVELS_PER_STAGE = 2,
    parameter int unsigned TAP_LEVELS = 6,
    localparam int unsigned LEVELS = (LEAVES > 1) ? $clog2(LEAVES) : 1,
    localparam int unsigned INDEX_BITS = $clog2(LEAVES + 1),
    localparam int unsigned TAP_DEPTH = (TAP_LEVELS < LEVELS) ? TAP_LEVELS : LEVELS,
    localparam int unsigned STAGES = (LEVELS + LEVELS_PER_STAGE - 1) / LEVELS_PER_STAGE,
    localparam int unsigned TAP_STAGES = (TAP_DEPTH + LEVELS_PER_STAGE - 1) / LEVELS_PER_STAGE
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic launch_i,
    input logic launch_full_i,

    input logic [  LEAVES-1:0] leaf_valid_i,
    input logic [KEY_BITS-1:0] leaf_key_i  [LEAVES],
    input logic [  LEAVES-1:0] leaf_ahead_i,

    output logic busy_o,

    output logic                  tap_valid_o,
    output logic                  tap_found_o,
    output logic [INDEX_BITS-1:0] tap_index_o,

    output logic                  root_valid_o,
    output logic                  root_found_o,
    output logic [INDEX_BITS-1:0] root_index_o,
    output logic [  KEY_BITS-1:0] root_key_o,

    output logic                  root_next_valid_o,
    output logic [INDEX_BITS-1:0] root_next_index_o
);

  typedef logic [INDEX_BITS-1:0] index_t;

  // A larger key wins, then a leaf marked ahead, then the lower index
  typedef struct packed {
    logic found;
    logic [KEY_BITS-1:0] key;
    logic ahead;
  } rank_t;

  typedef struct packed {
    rank_t  rank;
    index_t index;
  } candidate_t;

  localparam int unsigned ORDER_BITS = KEY_BITS + 1;

  typedef logic [ORDER_BITS-1:0] order_t;

  // Compare in a balanced tree of bit pairs
  // Each pair passes on greater and equal flags, with the upper bit first.
  // Written as a plain > the comparison goes through an adder and a carry
  // network of about twice the gates, which ABC then spends long undoing.
  function automatic logic greater(order_t first, order_t second);
    order_t above;
    order_t equal;
    above = first & ~second;
    equal = ~(first ^ second);
    for (int unsigned span = 1; span < ORDER_BITS; span = 2 * span) begin
      for (int unsigned low = 0; low + span < ORDER_BITS; low = low + 2 * span) begin
        above[low] = above[low+span] || (equal[low+span] && above[low]);
        equal[low] = equal[low+span] && equal[low];
      end
    end
    return above[0];
  endfunction

  function automatic logic right_wins(rank_t left, rank_t right);
    if (!right.found) begin
      return 1'b0;
    end
    if (!left.found) begin
      return 1'b1;
    end
    return greater({right.key, right.ahead}, {left.key, left.ahead});
  endfunction

  // Stage control
  logic [STAGES:1] stage_valid_q;
  logic [STAGES:1] stage_full_q;
  logic [STAGES:1] stage_enter;

  always_comb begin
    stage_enter[1] = launch_i;
    for (int unsigned stage = 2; stage <= STAGES; stage++) begin
      stage_enter[stage] = stage_valid_q[stage-1] &&
          ((stage <= TAP_STAGES) || stage_full_q[stage-1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_full_q  <= '0;
    end else if (clear_i) begin
      stage_valid_q <= '0;
      stage_full_q  <= '0;
    end else begin
      stage_valid_q   <= stage_enter;
      stage_full_q[1] <= launch_full_i;
      for (int unsigned stage = 2; stage <= STAGES; stage++) begin
        stage_full_q[stage] <= stage_full_q[stage-1];
      end
    end
  end

  assign busy_o = |stage_valid_q;

  // Leaves
  candidate_t leaf[LEAVES];

  for (genvar leaf_index = 0; leaf_index < LEAVES; leaf_index++) begin : g_leaf
    assign leaf[leaf_index].rank.found = leaf_valid_i[leaf_index];
    assign leaf[leaf_index].rank.key = leaf_key_i[leaf_index];
    assign leaf[leaf_index].rank.ahead = leaf_ahead_i[leaf_index];
    assign leaf[leaf_index].index = index_t'(leaf_index);
  end

  // Comparator levels
  // Node n of a level covers leaves n * 2^level upwards. A node without a
  // right child passes its left child on, so the phantom leaf above a power
  // of two costs only pipeline flops.
  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int unsigned SPAN = 1 << level;
    localparam int unsigned NODES = (LEAVES + SPAN - 1) / SPAN;
    localparam int unsigned STAGE = (level + LEVELS_PER_STAGE - 1) / LEVELS_PER_STAGE;
    localparam bit REGISTERED = ((level % LEVELS_PER_STAGE) == 0) || (level == LEVELS);

    for (genvar node = 0; node < NODES; node++) begin : g_node
      localparam bit HAS_RIGHT = ((2 * node + 1) * (SPAN / 2)) < LEAVES;
      candidate_t left;
      candidate_t best;
      candidate_t result;

      if (level == 1) begin : g_from_leaves
        assign left = leaf[2*node];
      end else begin : g_from_level
        assign left = g_level[level-1].g_node[2*node].result;
      end

      if (HAS_RIGHT) begin : g_compare
        candidate_t right;

        if (level == 1) begin : g_right_leaf
          assign right = leaf[2*node+1];
        end else begin : g_right_node
          assign right = g_level[level-1].g_node[2*node+1].result;
        end
        assign best = right_wins(left.rank, right.rank) ? right : left;
      end else begin : g_pass
        assign best = left;
      end

      if (REGISTERED) begin : g_register
        always_ff @(posedge clk_i) begin
          if (stage_enter[STAGE]) begin
            result <= best;
          end
        end
      end else begin : g_wire
        assign result = best;
      end
    end
  end

  // Results
  candidate_t tap;
  candidate_t root;
  candidate_t root_next;

  assign tap = g_level[TAP_DEPTH].g_node[0].result;
  assign root = g_level[LEVELS].g_node[0].result;
  assign root_next = g_level[LEVELS].g_node[0].best;

  assign tap_valid_o = stage_valid_q[TAP_STAGES];
  assign tap_found_o = tap.rank.found;
  assign tap_index_o = tap.index;
  assign root_valid_o = stage_valid_q[STAGES] && stage_full_q[STAGES];
  assign root_found_o = root.rank.found;
  assign root_index_o = root.index;
  assign root_key_o = root.rank.key;

  // Give the root winner one cycle early
  // The index that the root stage takes at the next edge lets a user start a
  // RAM read for the winner before the result is valid.
  assign root_next_valid_o = stage_enter[STAGES];
  assign root_next_index_o = root_next.index;

  // The tap key and the tie bits are not reported
  logic unused_keys;
  assign unused_keys = ^{tap.rank.key, tap.rank.ahead, root.rank.ahead, root_next.rank};

  // Assertions
  if (((TAP_DEPTH % LEVELS_PER_STAGE) != 0) && (TAP_DEPTH != LEVELS)) begin : g_tap_check
    $error("pbm_tournament: the tap level must end a stage");
  end

  `PBM_ASSERT_KNOWN(launch_known_a, launch_i)
  `PBM_ASSERT_KNOWN(stage_valid_known_a, stage_valid_q)
  `PBM_ASSERT(tap_found_known_a, tap_valid_o |-> !$isunknown(tap.rank.found))
  `PBM_ASSERT(root_found_known_a, root_valid_o |-> !$isunknown(root.rank.found))
  `PBM_ASSERT(tap_index_range_a, tap_valid_o && tap.rank.found |-> (tap.index < index_t'(LEAVES)))
  `PBM_ASSERT(root_index_range_a,
              root_valid_o && root.rank.found |-> (root.index < index_t'(LEAVES)))

endmodule
