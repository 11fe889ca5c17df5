// Select one entry of a flop array

`include "pbm_assert.svh"

module pbm_mux #(
    parameter type T = logic,
    parameter int unsigned ENTRIES = 2,
    parameter bit ONE_HOT = 1'b0,
    localparam int unsigned INDEX_BITS = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int unsigned SELECT_BITS = ONE_HOT ? ENTRIES : INDEX_BITS
) (
    // Only the assertions use the clock and reset.
    // verilator lint_off UNUSEDSIGNAL
    input logic clk_i,
    input logic rst_ni,
    // verilator lint_on UNUSEDSIGNAL

    input  T                       entries_i[ENTRIES],
    input  logic [SELECT_BITS-1:0] select_i,
    output T                       entry_o
);

  localparam int unsigned WIDTH = $bits(T);
  localparam int unsigned HALF_BITS = (INDEX_BITS + 1) / 2;
  localparam int unsigned HALF_COUNT = 1 << HALF_BITS;

  typedef logic [WIDTH-1:0] word_t;
  typedef logic [HALF_BITS-1:0] half_t;

  logic [ENTRIES-1:0] one_hot;

  // Decode a binary select in two halves
  // Each entry then costs one AND gate on top of two small decoders.
  if (ONE_HOT) begin : g_one_hot
    assign one_hot = select_i;
  end else begin : g_binary
    half_t low;
    half_t high;
    logic [HALF_COUNT-1:0] low_hot;
    logic [HALF_COUNT-1:0] high_hot;

    assign {high, low} = (2 * HALF_BITS)'(select_i);

    always_comb begin
      for (int unsigned value = 0; value < HALF_COUNT; value++) begin
        low_hot[value]  = low == half_t'(value);
        high_hot[value] = high == half_t'(value);
      end
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        one_hot[entry] = low_hot[entry%HALF_COUNT] && high_hot[entry/HALF_COUNT];
      end
    end
  end

  // AND each entry with its select and OR the words in a balanced tree
  // The tree is stored heap style, with the root at node 1 and the leaves
  // from node LEAVES on.
  localparam int unsigned LEAVES = 1 << INDEX_BITS;

  word_t tree[2*LEAVES];

  always_comb begin
    tree[0] = '0;
    for (int unsigned leaf = 0; leaf < LEAVES; leaf++) begin
      if (leaf < ENTRIES) begin
        tree[LEAVES+leaf] = word_t'(entries_i[leaf]) & {WIDTH{one_hot[leaf]}};
      end else begin
        tree[LEAVES+leaf] = '0;
      end
    end
    for (int unsigned node = LEAVES - 1; node > 0; node--) begin
      tree[node] = tree[2*node] | tree[2*node+1];
    end
  end

  assign entry_o = T'(tree[1]);

  // Assertions
  if (ONE_HOT) begin : g_one_hot_check
    `PBM_ASSERT(select_one_hot_a, $onehot0(select_i))
  end else if (ENTRIES < (1 << INDEX_BITS)) begin : g_range_check
    `PBM_ASSERT(select_range_a, {1'b0, select_i} < (INDEX_BITS + 1)'(ENTRIES))
  end

endmodule
