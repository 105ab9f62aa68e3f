// Vector ALU datapath of the V1 stage, one partitioned 32-bit word slice for every element type.
`include "sy_assert.svh"

module sy_valu
  import sy_pkg::*;
#(
    parameter  int unsigned VLEN   = 128,
    localparam int unsigned VBYTES = VLEN / 8
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     valid_i,   // a VALU-class op is in V1
    input  valu_ctrl_t               ctrl_i,
    input  valu_shift_t              shift_i,
    input  logic        [  VLEN-1:0] x_i,       // va, inverted where the op negates it
    input  logic        [  VLEN-1:0] y_i,       // vb or the scalar, as the adder takes it
    output logic        [  VLEN-1:0] result_o,
    output logic        [VBYTES-1:0] flags_o    // compare result, one bit per byte
);

  localparam int unsigned WORDS = VLEN / VALU_WORD_W;

  // WORD SLICES
  for (genvar i = 0; i < WORDS; i++) begin : g_word
    sy_valu_word u_word (
        .ctrl_i  (ctrl_i),
        .shift_i (shift_i),
        .x_i     (x_i[VALU_WORD_W*i+:VALU_WORD_W]),
        .y_i     (y_i[VALU_WORD_W*i+:VALU_WORD_W]),
        .result_o(result_o[VALU_WORD_W*i+:VALU_WORD_W]),
        .flags_o (flags_o[VALU_WORD_BYTES*i+:VALU_WORD_BYTES])
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [6:0] sources;

  assign sources = {
    ctrl_i.sel_sum,
    ctrl_i.sel_avg,
    ctrl_i.sel_min,
    ctrl_i.sel_max,
    ctrl_i.sel_right,
    ctrl_i.sel_left,
    ctrl_i.sel_logic
  };

  `SY_ASSERT_NEVER(TwoSources, valid_i && !$onehot0(sources))
  `SY_ASSERT_NEVER(OneWidth, valid_i && !$onehot({ctrl_i.elem8, ctrl_i.elem16, ctrl_i.elem32}))
  `SY_ASSERT_NEVER(AbsOutsideSum, valid_i && ctrl_i.sel_abs && !ctrl_i.sel_sum)
`endif

endmodule
