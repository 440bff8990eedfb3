// Assertion macros

`ifndef HSL_ASSERT_SVH
`define HSL_ASSERT_SVH

`ifndef SYNTHESIS
`define HSL_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");
`define HSL_ASSERT_NEVER(name, expr, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !(expr)) \
    else $error("%m: %s", `"name`");
`define HSL_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s", `"name`");
`define HSL_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`define HSL_ASSERT_INIT(name, expr) \
  initial begin : name \
    if (!(expr)) $fatal(1, "%m: %s", `"name`"); \
  end
`else
`define HSL_ASSERT(name, prop, clk, rst_n)
`define HSL_ASSERT_NEVER(name, expr, clk, rst_n)
`define HSL_ASSERT_KNOWN(name, sig, clk, rst_n)
`define HSL_COVER(name, prop, clk, rst_n)
`define HSL_ASSERT_INIT(name, expr)
`endif

`endif
