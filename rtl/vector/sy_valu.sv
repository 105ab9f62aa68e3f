// Vector ALU datapath of the V1 stage, one partitioned word slice per 32 bits for every element type.
`include "sy_assert.svh"

module sy_valu
  import sy_pkg::*;
#(
    parameter int unsigned VLEN = 128,
    localparam int unsigned VBYTES = VLEN / 8,
    localparam int unsigned COUNT_W = VALU_COUNT_W,
    localparam int unsigned N_WIDTHS = 3
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               valid_i,                  // a VALU-class op is in V1
    input  logic [        2:0] major_i,
    input  logic [        6:0] body_i,
    input  logic [   VLEN-1:0] a_i,
    input  logic [   VLEN-1:0] b_i,                      // vb, or the broadcast scalar
    input  logic [COUNT_W-1:0] left_count_i [N_WIDTHS],  // clamped to 8, 16 and 32
    input  logic [COUNT_W-1:0] right_count_i[N_WIDTHS],  // clamped to 9, 17 and 33
    output logic [   VLEN-1:0] result_o,
    output logic [ VBYTES-1:0] flags_o                   // compare result, one bit per byte
);

  localparam int unsigned WORDS = VLEN / VALU_WORD_W;

  // DECODE
  etype_e etype;
  varith_fn_e fn;
  logic sat;
  logic shift;
  logic compare;
  vshift_kind_e shift_kind;
  rnd_e rnd;
  cond_e cond;
  logic bitwise;
  vlogic_fn_e logic_fn;

  always_comb begin
    etype      = etype_e'(body_i[6:5]);
    fn         = VA_ADD;
    sat        = 1'b0;
    shift      = 1'b0;
    compare    = 1'b0;
    shift_kind = vshift_kind_e'(body_i[3:2]);
    rnd        = rnd_e'(body_i[1:0]);
    cond       = cond_e'(body_i[2:0]);
    bitwise    = 1'b0;
    logic_fn   = vlogic_fn_e'(body_i[2:0]);

    unique case (major_i)
      MJ_VARITH: begin
        fn  = varith_fn_e'(body_i[3:0]);
        sat = body_i[4];
      end
      MJ_VARITHS: begin
        etype = etype_e'(body_i[4:3]);
        fn    = varith_fn_e'({2'b00, body_i[1:0]});
        sat   = body_i[2];
      end
      MJ_VSHI, MJ_VSHR: begin
        etype = etype_e'(body_i[5:4]);
        shift = 1'b1;
      end
      MJ_VCMP: begin
        compare = 1'b1;
      end
      MJ_VCMPS: begin
        etype   = etype_e'(body_i[4:3]);
        compare = 1'b1;
      end
      MJ_VLOGIC: begin
        bitwise = 1'b1;
      end
      default: ;
    endcase
  end

  // WORD CONTROL
  valu_ctrl_t ctrl;

  always_comb begin
    ctrl             = '0;
    ctrl.elem16      = etype == ET_I16 || etype == ET_C16;
    ctrl.elem32      = etype == ET_I32;
    ctrl.sat         = sat;
    ctrl.left_sat    = shift_kind == VSK_SLLSAT;
    ctrl.arith_shift = shift_kind == VSK_SRA;
    ctrl.rnd         = rnd;
    ctrl.logic_fn    = logic_fn;
    ctrl.cond        = cond;

    if (bitwise) begin
      ctrl.sel_logic = 1'b1;
    end else if (shift) begin
      ctrl.sel_right = shift_kind == VSK_SRL || shift_kind == VSK_SRA;
      ctrl.sel_left  = !ctrl.sel_right;
    end else if (compare) begin
      ctrl.b_pass       = 1'b1;
      ctrl.b_invert     = 1'b1;
      ctrl.carry_lo     = 1'b1;
      ctrl.carry_hi     = 1'b1;
      ctrl.unsigned_cmp = cond == CND_LTU || cond == CND_GEU;
    end else begin
      unique case (fn)
        VA_ADD: begin
          ctrl.sel_sum = 1'b1;
          ctrl.b_pass  = 1'b1;
        end
        VA_SUB, VA_MIN, VA_MAX, VA_MINU, VA_MAXU: begin
          ctrl.sel_sum      = fn == VA_SUB;
          ctrl.sel_min      = fn == VA_MIN || fn == VA_MINU;
          ctrl.sel_max      = fn == VA_MAX || fn == VA_MAXU;
          ctrl.unsigned_cmp = fn == VA_MINU || fn == VA_MAXU;
          ctrl.b_pass       = 1'b1;
          ctrl.b_invert     = 1'b1;
          ctrl.carry_lo     = 1'b1;
          ctrl.carry_hi     = 1'b1;
        end
        VA_ABS, VA_NEG: begin
          ctrl.sel_sum   = 1'b1;
          ctrl.sel_abs   = fn == VA_ABS;
          ctrl.invert_lo = 1'b1;
          ctrl.invert_hi = 1'b1;
          ctrl.carry_lo  = 1'b1;
          ctrl.carry_hi  = 1'b1;
        end
        VA_AVG: begin
          ctrl.sel_avg  = 1'b1;
          ctrl.b_pass   = 1'b1;
          ctrl.carry_lo = 1'b1;
          ctrl.carry_hi = 1'b1;
        end
        // The odd int16 lane of each word is the imaginary part.
        VA_CONJ: begin
          ctrl.sel_sum   = 1'b1;
          ctrl.invert_hi = ctrl.elem16;
          ctrl.carry_hi  = ctrl.elem16;
        end
        default: ctrl.sel_sum = 1'b1;
      endcase
    end
  end

  // SHIFT MASKS
  // The masks depend on the count and the element width only, so one set
  // serves every word. Each width uses its own clamped count.
  function automatic valu_shift_t width_masks(
      input int unsigned width, input logic [COUNT_W-1:0] right, input logic [COUNT_W-1:0] left);
    valu_shift_t masks;
    int unsigned position;
    masks.right_count  = right;
    masks.left_count   = left;
    masks.right_over   = right > COUNT_W'(width);
    masks.right_beyond = right >= COUNT_W'(width);
    masks.left_full    = left >= COUNT_W'(width);
    for (int j = 0; j < VALU_WORD_W; j++) begin
      position = j % width;
      masks.half_mask[j] = right == COUNT_W'(position + 1);
      masks.sticky_mask[j] = right > COUNT_W'(position + 1);
      masks.lsb_mask[j] = right == COUNT_W'(position);
      masks.left_mask[j] = masks.left_full ||
          (position + 2 <= width && left >= COUNT_W'(width - 1 - position));
    end
    return masks;
  endfunction

  valu_shift_t masks8;
  valu_shift_t masks16;
  valu_shift_t masks32;
  valu_shift_t masks;

  assign masks8  = width_masks(8, right_count_i[0], left_count_i[0]);
  assign masks16 = width_masks(16, right_count_i[1], left_count_i[1]);
  assign masks32 = width_masks(32, right_count_i[2], left_count_i[2]);
  assign masks   = ctrl.elem32 ? masks32 : (ctrl.elem16 ? masks16 : masks8);

  // WORD SLICES
  for (genvar i = 0; i < WORDS; i++) begin : g_word
    sy_valu_word u_word (
        .ctrl_i  (ctrl),
        .shift_i (masks),
        .a_i     (a_i[VALU_WORD_W*i+:VALU_WORD_W]),
        .b_i     (b_i[VALU_WORD_W*i+:VALU_WORD_W]),
        .result_o(result_o[VALU_WORD_W*i+:VALU_WORD_W]),
        .flags_o (flags_o[VALU_WORD_BYTES*i+:VALU_WORD_BYTES])
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset only disables the checks and is never sampled as data.
  // verilator lint_off SYNCASYNCNET
  `SY_ASSERT_NEVER(UndefinedMajor, valid_i && major_i == 3'd7)
  `SY_ASSERT_NEVER(UndefinedArith, valid_i && major_i == MJ_VARITH && body_i[3:0] > VA_MAXU)
  `SY_ASSERT_NEVER(UndefinedLogic, valid_i && major_i == MJ_VLOGIC && body_i[2:0] > VL_NOT)
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
