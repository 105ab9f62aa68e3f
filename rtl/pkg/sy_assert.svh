// Assertion macros shared by every module
`ifndef SY_ASSERT_SVH
`define SY_ASSERT_SVH

`ifndef SYNTHESIS
`define SY_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s", `"name`");

`define SY_ASSERT_NEVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) !(prop)) \
    else $error("%m: %s", `"name`");

`define SY_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sig)) \
    else $error("%m: %s", `"name`");

`define SY_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!rst_n) (prop));
`else
`define SY_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define SY_ASSERT_NEVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define SY_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define SY_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`endif

`endif
