// Assertion macros

`ifndef YR_ASSERT_SVH
`define YR_ASSERT_SVH

`ifndef SYNTHESIS

`define YR_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define YR_ASSERT_NEVER(name, expr) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) !(expr)) \
    else $error("%m: assertion %s failed", `"name`");

`define YR_ASSERT_KNOWN(name, expr) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(expr)) \
    else $error("%m: assertion %s failed", `"name`");

`define YR_ASSERT_STABLE(name, valid, ready, payload) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) \
    ((valid) && !(ready)) |=> ((valid) && $stable(payload))) \
    else $error("%m: assertion %s failed", `"name`");

`define YR_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`else

`define YR_ASSERT(name, prop)
`define YR_ASSERT_NEVER(name, expr)
`define YR_ASSERT_KNOWN(name, expr)
`define YR_ASSERT_STABLE(name, valid, ready, payload)
`define YR_COVER(name, prop)

`endif

`endif
