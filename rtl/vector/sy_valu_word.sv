// One 32-bit word of the vector ALU, with carries, shifts and saturation cut at the element edges.
module sy_valu_word
  import sy_pkg::*;
(
    input  valu_ctrl_t                        ctrl_i,
    input  valu_shift_t                       shift_i,
    input  logic        [    VALU_WORD_W-1:0] x_i,       // va, or ~va where negated
    input  logic        [    VALU_WORD_W-1:0] y_i,       // vb as the adder takes it
    output logic        [    VALU_WORD_W-1:0] result_o,
    output logic        [VALU_WORD_BYTES-1:0] flags_o    // compare result, one bit per byte
);

  localparam int unsigned BYTES = VALU_WORD_BYTES;

  // ELEMENT EDGES
  // joined[k] is set where byte k and byte k + 1 belong to one element.
  logic [BYTES-1:0] joined;
  logic [BYTES-1:0] top;
  logic [2:0] elem;  // one-hot: int32, int16, int8

  assign elem = {ctrl_i.elem32, ctrl_i.elem16, ctrl_i.elem8};
  assign joined = {1'b0, !ctrl_i.elem8, ctrl_i.elem32, !ctrl_i.elem8};
  assign top = ~joined;

  // Each byte takes the value of its element's top byte.
  function automatic logic [BYTES-1:0] from_top(input logic [BYTES-1:0] value,
                                                input logic [2:0] width);
    return ({BYTES{width[0]}} & value) |
        ({BYTES{width[1]}} & {{2{value[3]}}, {2{value[1]}}}) |
        ({BYTES{width[2]}} & {BYTES{value[3]}});
  endfunction

  // Each byte takes the OR over its element.
  function automatic logic [BYTES-1:0] any_in(input logic [BYTES-1:0] value,
                                              input logic [2:0] width);
    return ({BYTES{width[0]}} & value) |
        ({BYTES{width[1]}} & {{2{|value[3:2]}}, {2{|value[1:0]}}}) |
        ({BYTES{width[2]}} & {BYTES{|value}});
  endfunction

  function automatic logic [VALU_WORD_W-1:0] to_bits(input logic [BYTES-1:0] value);
    logic [VALU_WORD_W-1:0] bits;
    for (int k = 0; k < BYTES; k++) begin
      bits[8*k+:8] = {8{value[k]}};
    end
    return bits;
  endfunction

  function automatic logic [BYTES-1:0] byte_any(input logic [VALU_WORD_W-1:0] value);
    logic [BYTES-1:0] any;
    for (int k = 0; k < BYTES; k++) begin
      any[k] = |value[8*k+:8];
    end
    return any;
  endfunction

  // SIGNS
  // For ABS and NEG x holds ~va, so there a set sign means va is not negative.
  logic [BYTES-1:0] byte_sign;
  logic [BYTES-1:0] sign;
  logic [BYTES-1:0] fill;  // sign extension of a right shift

  for (genvar k = 0; k < BYTES; k++) begin : g_sign
    assign byte_sign[k] = x_i[8*k+7];
  end

  assign sign = from_top(byte_sign, elem);
  assign fill = sign & {BYTES{ctrl_i.arith_shift}};

  // ADDER
  logic [VALU_WORD_W-1:0] sum;
  logic [BYTES-1:0] carry_out;
  logic [BYTES-1:0] overflow;
  logic [BYTES-1:0] exact_sign;

  sy_valu_adder u_adder (
      .x_i       (x_i),
      .y_i       (y_i),
      .joined_i  (joined[BYTES-2:0]),
      .carry_i   ({{2{ctrl_i.carry_hi}}, {2{ctrl_i.carry_lo}}}),
      .sum_o     (sum),
      .carry_o   (carry_out),
      .overflow_o(overflow),
      .sign_o    (exact_sign)
  );

  // Compares take y as ~vb, so equal bytes give x ^ y all ones.
  logic [BYTES-1:0] less;
  logic [BYTES-1:0] byte_equal;

  for (genvar k = 0; k < BYTES; k++) begin : g_compare
    assign less[k] = ctrl_i.unsigned_cmp ? !carry_out[k] : exact_sign[k];
    assign byte_equal[k] = &(x_i[8*k+:8] ^ y_i[8*k+:8]);
  end

  // AVERAGE
  logic [VALU_WORD_W-1:0] average;

  for (genvar k = 0; k < BYTES; k++) begin : g_average
    if (k < BYTES - 1) begin : g_inner
      assign average[8*k+7] = top[k] ? exact_sign[k] : sum[8*k+8];
    end else begin : g_last
      assign average[8*k+7] = exact_sign[k];
    end
    assign average[8*k+:7] = sum[8*k+1+:7];
  end

  // RIGHT SHIFT
  // Each stage moves bits down by its step inside the element and fills from
  // the element's sign extension where the source lies above the element.
  logic [VALU_WORD_W-1:0] right_stage[VALU_COUNT_W+1];
  logic [VALU_WORD_W-1:0] fill_bits;

  assign fill_bits = to_bits(fill);
  assign right_stage[0] = x_i;

  for (genvar s = 0; s < VALU_COUNT_W; s++) begin : g_right
    localparam int unsigned STEP = 1 << s;

    for (genvar j = 0; j < VALU_WORD_W; j++) begin : g_bit
      localparam bit CROSS8 = (j % 8) + STEP >= 8;
      localparam bit CROSS16 = (j % 16) + STEP >= 16;
      localparam bit CROSS32 = j + STEP >= 32;

      if (CROSS32) begin : g_fill
        assign right_stage[s+1][j] = shift_i.right_count[s] ? fill_bits[j] : right_stage[s][j];
      end else if (CROSS16) begin : g_cross16
        assign right_stage[s+1][j] = (!shift_i.right_count[s] && right_stage[s][j]) ||
            (shift_i.right_take16[s] && right_stage[s][j+STEP]) ||
            (shift_i.right_fill16[s] && fill_bits[j]);
      end else if (CROSS8) begin : g_cross8
        assign right_stage[s+1][j] = (!shift_i.right_count[s] && right_stage[s][j]) ||
            (shift_i.right_take8[s] && right_stage[s][j+STEP]) ||
            (shift_i.right_fill8[s] && fill_bits[j]);
      end else begin : g_take
        assign right_stage[s+1][j] = shift_i.right_count[s] ?
            right_stage[s][j+STEP] : right_stage[s][j];
      end
    end
  end

  // ROUNDING
  // The half, sticky and result bit 0 come from masks of va, in parallel
  // with the shifter, so only the increment waits for the shifted value.
  logic [BYTES-1:0] half;
  logic [BYTES-1:0] sticky;
  logic [BYTES-1:0] low_bit;
  logic [BYTES-1:0] round_up;

  assign half = any_in(
      byte_any(x_i & shift_i.half_mask), elem
  ) | (fill & {BYTES{shift_i.right_over}});
  assign sticky = any_in(byte_any(x_i & shift_i.sticky_mask), elem);
  assign low_bit = any_in(
      byte_any(x_i & shift_i.lsb_mask), elem
  ) | (fill & {BYTES{shift_i.right_beyond}});

  always_comb begin
    unique case (ctrl_i.rnd)
      RND_HUP:   round_up = half;
      RND_HEVEN: round_up = half & (sticky | low_bit);
      RND_HAWAY: round_up = half & (sticky | ~fill);
      default:   round_up = '0;
    endcase
  end

  // The increment never leaves the element, because a right shift by one or
  // more leaves headroom.
  logic [VALU_WORD_W-1:0] right_result;
  logic [BYTES-1:0] unused_round_carry;
  logic [BYTES-1:0] unused_round_overflow;
  logic [BYTES-1:0] unused_round_sign;

  sy_valu_adder u_round (
      .x_i       (right_stage[VALU_COUNT_W]),
      .y_i       ('0),
      .joined_i  (joined[BYTES-2:0]),
      .carry_i   (round_up),
      .sum_o     (right_result),
      .carry_o   (unused_round_carry),
      .overflow_o(unused_round_overflow),
      .sign_o    (unused_round_sign)
  );

  // LEFT SHIFT
  logic [VALU_WORD_W-1:0] left_stage[VALU_COUNT_W+1];

  assign left_stage[0] = x_i;

  for (genvar s = 0; s < VALU_COUNT_W; s++) begin : g_left
    localparam int unsigned STEP = 1 << s;

    for (genvar j = 0; j < VALU_WORD_W; j++) begin : g_bit
      localparam bit CROSS8 = (j % 8) < STEP;
      localparam bit CROSS16 = (j % 16) < STEP;
      localparam bit CROSS32 = j < STEP;

      if (CROSS32) begin : g_zero
        assign left_stage[s+1][j] = !shift_i.left_count[s] && left_stage[s][j];
      end else if (CROSS16) begin : g_cross16
        assign left_stage[s+1][j] = (!shift_i.left_count[s] && left_stage[s][j]) ||
            (shift_i.left_take16[s] && left_stage[s][j-STEP]);
      end else if (CROSS8) begin : g_cross8
        assign left_stage[s+1][j] = (!shift_i.left_count[s] && left_stage[s][j]) ||
            (shift_i.left_take8[s] && left_stage[s][j-STEP]);
      end else begin : g_take
        assign left_stage[s+1][j] = shift_i.left_count[s] ?
            left_stage[s][j-STEP] : left_stage[s][j];
      end
    end
  end

  // A saturating shift overflows when a masked bit differs from the sign. At
  // a count of the full width every bit is masked and compared with 0.
  logic [VALU_WORD_W-1:0] left_reference;
  logic [BYTES-1:0] left_overflow;

  assign left_reference = to_bits(sign & {BYTES{!shift_i.left_full}});
  assign left_overflow  = any_in(byte_any((x_i ^ left_reference) & shift_i.left_mask), elem);

  // RESULT
  logic [BYTES-1:0] exact_sign_e;
  logic [BYTES-1:0] overflow_e;
  logic [BYTES-1:0] less_e;
  logic [BYTES-1:0] equal_e;

  assign exact_sign_e = from_top(exact_sign, elem);
  assign overflow_e = from_top(overflow, elem);
  assign less_e = from_top(less, elem);
  assign equal_e = ~any_in(~byte_equal, elem);

  logic [VALU_WORD_W-1:0] bitwise;

  always_comb begin
    unique case (ctrl_i.logic_fn)
      VL_AND:  bitwise = x_i & y_i;
      VL_OR:   bitwise = x_i | y_i;
      VL_XOR:  bitwise = x_i ^ y_i;
      VL_ANDN: bitwise = x_i & ~y_i;
      default: bitwise = ~x_i;
    endcase
  end

  // MIN and MAX take y as ~vb, and ABS keeps ~x where va is not negative.
  logic [BYTES-1:0] arith_sat;
  logic [BYTES-1:0] left_sat;
  logic [BYTES-1:0] abs_keep;
  logic [BYTES-1:0] use_sum;
  logic [BYTES-1:0] use_a;
  logic [BYTES-1:0] use_b;
  logic [BYTES-1:0] use_left;
  logic [BYTES-1:0] use_sat;
  logic [BYTES-1:0] sat_negative;
  logic [VALU_WORD_W-1:0] saturated;

  assign arith_sat = overflow_e & {BYTES{ctrl_i.sel_sum && ctrl_i.sat}};
  assign left_sat = left_overflow & {BYTES{ctrl_i.sel_left && ctrl_i.left_sat}};
  assign abs_keep = sign & {BYTES{ctrl_i.sel_abs}};
  assign use_sum = {BYTES{ctrl_i.sel_sum}} & ~arith_sat & ~abs_keep;
  assign use_a = ({BYTES{ctrl_i.sel_min}} & less_e) | ({BYTES{ctrl_i.sel_max}} & ~less_e);
  assign use_b = ({BYTES{ctrl_i.sel_min}} & ~less_e) | ({BYTES{ctrl_i.sel_max}} & less_e);
  assign use_left = {BYTES{ctrl_i.sel_left}} & ~left_sat;
  assign use_sat = arith_sat | left_sat;
  assign sat_negative = ctrl_i.sel_left ? sign : exact_sign_e;

  for (genvar k = 0; k < BYTES; k++) begin : g_saturated
    assign saturated[8*k+:8] = {top[k] ~^ sat_negative[k], {7{!sat_negative[k]}}};
  end

  assign result_o = (to_bits(
      use_sum
  ) & sum) | ({VALU_WORD_W{ctrl_i.sel_avg}} & average) | (to_bits(
      use_a
  ) & x_i) | (to_bits(
      abs_keep
  ) & ~x_i) | (to_bits(
      use_b
  ) & ~y_i) | ({VALU_WORD_W{ctrl_i.sel_right}} & right_result) | (to_bits(
      use_left
  ) & left_stage[VALU_COUNT_W]) | (to_bits(
      use_sat
  ) & saturated) | ({VALU_WORD_W{ctrl_i.sel_logic}} & bitwise);

  // COMPARE
  always_comb begin
    unique case (ctrl_i.cond)
      CND_EQ: flags_o = equal_e;
      CND_NE: flags_o = ~equal_e;
      CND_LT, CND_LTU: flags_o = less_e;
      CND_LE: flags_o = less_e | equal_e;
      CND_GT: flags_o = ~less_e & ~equal_e;
      default: flags_o = ~less_e;
    endcase
  end

endmodule
