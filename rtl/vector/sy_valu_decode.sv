// Decode of a VALU op into word controls, shift masks and adder operands, ahead of the V1 register.
`include "sy_assert.svh"

module sy_valu_decode
  import sy_pkg::*;
#(
    parameter int unsigned VLEN = 128
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           valid_i,  // a VALU-class op issues
    input  logic        [             2:0] major_i,
    input  logic        [             6:0] body_i,
    input  logic        [VALU_COUNT_W-1:0] count_i,  // shift count, at most 33
    input  logic        [        VLEN-1:0] a_i,
    input  logic        [        VLEN-1:0] b_i,      // vb, or the broadcast scalar
    output valu_ctrl_t                     ctrl_o,
    output valu_shift_t                    shift_o,
    output logic        [        VLEN-1:0] x_o,
    output logic        [        VLEN-1:0] y_o
);

  // FIELDS
  etype_e etype;
  varith_fn_e fn;
  logic sat;
  logic shift;
  logic compare;
  vshift_kind_e shift_kind;
  cond_e cond;
  logic bitwise;

  always_comb begin
    etype      = etype_e'(body_i[6:5]);
    fn         = VA_ADD;
    sat        = 1'b0;
    shift      = 1'b0;
    compare    = 1'b0;
    shift_kind = vshift_kind_e'(body_i[3:2]);
    cond       = cond_e'(body_i[2:0]);
    bitwise    = 1'b0;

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
  // The operand inversions are applied here, ahead of the V1 register, so
  // that no control of wide fan-out lies in front of the V1 adders.
  logic invert_lo;  // x takes ~va in bits 15:0 of each word
  logic invert_hi;
  logic b_pass;  // y takes vb, else 0
  logic b_invert;

  always_comb begin
    ctrl_o             = '0;
    invert_lo          = 1'b0;
    invert_hi          = 1'b0;
    b_pass             = 1'b0;
    b_invert           = 1'b0;
    ctrl_o.elem8       = etype == ET_I8;
    ctrl_o.elem16      = etype == ET_I16 || etype == ET_C16;
    ctrl_o.elem32      = etype == ET_I32;
    ctrl_o.sat         = sat;
    ctrl_o.left_sat    = shift_kind == VSK_SLLSAT;
    ctrl_o.arith_shift = shift_kind == VSK_SRA;
    ctrl_o.rnd         = rnd_e'(body_i[1:0]);
    ctrl_o.logic_fn    = vlogic_fn_e'(body_i[2:0]);
    ctrl_o.cond        = cond;

    if (bitwise) begin
      ctrl_o.sel_logic = 1'b1;
      b_pass           = 1'b1;
    end else if (shift) begin
      ctrl_o.sel_right = shift_kind == VSK_SRL || shift_kind == VSK_SRA;
      ctrl_o.sel_left  = !ctrl_o.sel_right;
    end else if (compare) begin
      b_pass              = 1'b1;
      b_invert            = 1'b1;
      ctrl_o.carry_lo     = 1'b1;
      ctrl_o.carry_hi     = 1'b1;
      ctrl_o.unsigned_cmp = cond == CND_LTU || cond == CND_GEU;
    end else begin
      unique case (fn)
        VA_ADD: begin
          ctrl_o.sel_sum = 1'b1;
          b_pass = 1'b1;
        end
        VA_SUB, VA_MIN, VA_MAX, VA_MINU, VA_MAXU: begin
          ctrl_o.sel_sum      = fn == VA_SUB;
          ctrl_o.sel_min      = fn == VA_MIN || fn == VA_MINU;
          ctrl_o.sel_max      = fn == VA_MAX || fn == VA_MAXU;
          ctrl_o.unsigned_cmp = fn == VA_MINU || fn == VA_MAXU;
          b_pass              = 1'b1;
          b_invert            = 1'b1;
          ctrl_o.carry_lo     = 1'b1;
          ctrl_o.carry_hi     = 1'b1;
        end
        VA_ABS, VA_NEG: begin
          ctrl_o.sel_sum = 1'b1;
          ctrl_o.sel_abs = fn == VA_ABS;
          invert_lo = 1'b1;
          invert_hi = 1'b1;
          ctrl_o.carry_lo = 1'b1;
          ctrl_o.carry_hi = 1'b1;
        end
        VA_AVG: begin
          ctrl_o.sel_avg = 1'b1;
          b_pass = 1'b1;
          ctrl_o.carry_lo = 1'b1;
          ctrl_o.carry_hi = 1'b1;
        end
        // The odd int16 lane of each word is the imaginary part.
        VA_CONJ: begin
          ctrl_o.sel_sum = 1'b1;
          invert_hi = ctrl_o.elem16;
          ctrl_o.carry_hi = ctrl_o.elem16;
        end
        default: ctrl_o.sel_sum = 1'b1;
      endcase
    end
  end

  // ADDER OPERANDS
  localparam int unsigned HALF_W = VALU_WORD_W / 2;

  assign x_o = a_i ^ {(VLEN / VALU_WORD_W) {{HALF_W{invert_hi}}, {HALF_W{invert_lo}}}};
  assign y_o = {VLEN{b_pass}} & (b_i ^ {VLEN{b_invert}});

  // SHIFT MASKS
  // Counts above the element width + 1 round like width + 1, so each width
  // clamps the count before its masks are taken.
  function automatic valu_shift_t width_masks(input int unsigned width,
                                              input logic [VALU_COUNT_W-1:0] count);
    valu_shift_t masks;
    logic [VALU_COUNT_W-1:0] right;
    logic [VALU_COUNT_W-1:0] left;
    int unsigned position;
    masks = '0;
    right = (count > VALU_COUNT_W'(width + 1)) ? VALU_COUNT_W'(width + 1) : count;
    left = (count > VALU_COUNT_W'(width)) ? VALU_COUNT_W'(width) : count;
    masks.right_count = right;
    masks.left_count = left;
    masks.right_over = right > VALU_COUNT_W'(width);
    masks.right_beyond = right >= VALU_COUNT_W'(width);
    masks.left_full = left >= VALU_COUNT_W'(width);
    for (int j = 0; j < VALU_WORD_W; j++) begin
      position = j % width;
      masks.half_mask[j] = right == VALU_COUNT_W'(position + 1);
      masks.sticky_mask[j] = right > VALU_COUNT_W'(position + 1);
      masks.lsb_mask[j] = right == VALU_COUNT_W'(position);
      masks.left_mask[j] = masks.left_full ||
          (position + 2 <= width && left >= VALU_COUNT_W'(width - 1 - position));
    end
    return masks;
  endfunction

  always_comb begin
    if (ctrl_o.elem32) begin
      shift_o = width_masks(32, count_i);
    end else if (ctrl_o.elem16) begin
      shift_o = width_masks(16, count_i);
    end else begin
      shift_o = width_masks(8, count_i);
    end
    shift_o.right_take8  = shift_o.right_count & {VALU_COUNT_W{!ctrl_o.elem8}};
    shift_o.right_fill8  = shift_o.right_count & {VALU_COUNT_W{ctrl_o.elem8}};
    shift_o.right_take16 = shift_o.right_count & {VALU_COUNT_W{ctrl_o.elem32}};
    shift_o.right_fill16 = shift_o.right_count & {VALU_COUNT_W{!ctrl_o.elem32}};
    shift_o.left_take8   = shift_o.left_count & {VALU_COUNT_W{!ctrl_o.elem8}};
    shift_o.left_take16  = shift_o.left_count & {VALU_COUNT_W{ctrl_o.elem32}};
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  `SY_ASSERT_NEVER(UndefinedMajor, valid_i && major_i > MJ_VLOGIC)
  `SY_ASSERT_NEVER(UndefinedArith, valid_i && major_i == MJ_VARITH && body_i[3:0] > VA_MAXU)
  `SY_ASSERT_NEVER(UndefinedLogic, valid_i && major_i == MJ_VLOGIC && body_i[2:0] > VL_NOT)
  `SY_ASSERT_NEVER(CountRange, valid_i && count_i > VALU_COUNT_W'(VALU_WORD_W + 1))
`endif

endmodule
