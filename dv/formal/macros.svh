// Assertion macros for the prover, read ahead of the RTL in place of the
// shared ones. Implications and unknown-value checks do not reach the prover,
// so those two macros are empty here.
`define SY_ASSERT_SVH

`define SY_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)

`define SY_ASSERT_NEVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) !(prop));

`define SY_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)

`define SY_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!rst_n) (prop));
