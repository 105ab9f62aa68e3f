// Every assertion macro empty, for proofs that read the vector units. The
// VALU's own checks call $onehot, which the prover's reader does not take.
`define SY_ASSERT_SVH

`define SY_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)

`define SY_ASSERT_NEVER(name, prop, clk = clk_i, rst_n = rst_ni)

`define SY_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)

`define SY_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
