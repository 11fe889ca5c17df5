// Assertion macros

`ifndef PBM_ASSERT_SVH
`define PBM_ASSERT_SVH

// Concurrent assertions are left out of synthesis; every macro samples on
// clk_i and is disabled while rst_ni is low.
`ifndef SYNTHESIS
`define PBM_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");

`define PBM_ASSERT_NEVER(name, expr) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) !(expr)) \
    else $error("%m: %s", `"name`");

`define PBM_ASSERT_KNOWN(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sig)) \
    else $error("%m: %s", `"name`");

`define PBM_ASSERT_STABLE(name, valid, ready, payload) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) \
    (valid) && !(ready) |=> (valid) && $stable(payload)) \
    else $error("%m: %s", `"name`");

`define PBM_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define PBM_ASSERT(name, prop)
`define PBM_ASSERT_NEVER(name, expr)
`define PBM_ASSERT_KNOWN(name, sig)
`define PBM_ASSERT_STABLE(name, valid, ready, payload)
`define PBM_COVER(name, prop)
`endif

`endif
