// One 32-bit word of the vector ALU, with carries, shifts and saturation cut at the element edges.
module sy_valu_word
  import sy_pkg::*;
(
    input  valu_ctrl_t                        ctrl_i,
    input  valu_shift_t                       shift_i,
    input  logic        [    VALU_WORD_W-1:0] a_i,
    input  logic        [    VALU_WORD_W-1:0] b_i,
    output logic        [    VALU_WORD_W-1:0] result_o,
    output logic        [VALU_WORD_BYTES-1:0] flags_o    // compare result, one bit per byte
);

  localparam int unsigned BYTES = VALU_WORD_BYTES;
  localparam int unsigned WIDE_W = VALU_WORD_W + BYTES;  // one spacer bit above each byte

  // ELEMENT EDGES
  // joined[k] is set where byte k and byte k + 1 belong to one element.
  logic [BYTES-1:0] joined;
  logic [BYTES-1:0] top;

  assign joined = {
    1'b0, ctrl_i.elem16 || ctrl_i.elem32, ctrl_i.elem32, ctrl_i.elem16 || ctrl_i.elem32
  };
  assign top = ~joined;

  // Each byte takes the value of its element's top byte.
  function automatic logic [BYTES-1:0] from_top(input logic [BYTES-1:0] value, input logic elem16,
                                                input logic elem32);
    if (elem32) begin
      return {BYTES{value[3]}};
    end else if (elem16) begin
      return {{2{value[3]}}, {2{value[1]}}};
    end
    return value;
  endfunction

  // Each byte takes the OR over its element.
  function automatic logic [BYTES-1:0] any_in(input logic [BYTES-1:0] value, input logic elem16,
                                              input logic elem32);
    if (elem32) begin
      return {BYTES{|value}};
    end else if (elem16) begin
      return {{2{|value[3:2]}}, {2{|value[1:0]}}};
    end
    return value;
  endfunction

  function automatic logic [BYTES-1:0] all_in(input logic [BYTES-1:0] value, input logic elem16,
                                              input logic elem32);
    return ~any_in(~value, elem16, elem32);
  endfunction

  function automatic logic [VALU_WORD_W-1:0] to_bits(input logic [BYTES-1:0] value);
    logic [VALU_WORD_W-1:0] bits;
    for (int k = 0; k < BYTES; k++) begin
      bits[8*k+:8] = {8{value[k]}};
    end
    return bits;
  endfunction

  // Bytes whose OR is set somewhere in the masked bits
  function automatic logic [BYTES-1:0] byte_any(input logic [VALU_WORD_W-1:0] value);
    logic [BYTES-1:0] any;
    for (int k = 0; k < BYTES; k++) begin
      any[k] = |value[8*k+:8];
    end
    return any;
  endfunction

  logic [BYTES-1:0] a_top_bits;
  logic [BYTES-1:0] sign;
  logic [BYTES-1:0] fill;  // sign extension of a right shift

  for (genvar k = 0; k < BYTES; k++) begin : g_sign
    assign a_top_bits[k] = a_i[8*k+7];
  end

  assign sign = from_top(a_top_bits, ctrl_i.elem16, ctrl_i.elem32);
  assign fill = sign & {BYTES{ctrl_i.arith_shift}};

  // ADDER
  // A spacer bit above each byte either passes the carry on (1 + 0) or
  // replaces it with the carry into the next element (c + c). Its sum bit
  // then holds the carry out of the byte below, inverted where it passes.
  logic [VALU_WORD_W-1:0] x;
  logic [VALU_WORD_W-1:0] y;
  logic [BYTES-1:0] carry_in;
  logic [WIDE_W-1:0] x_wide;
  logic [WIDE_W-1:0] y_wide;
  logic [WIDE_W-1:0] sum_wide;
  logic [VALU_WORD_W-1:0] sum;
  logic [BYTES-1:0] carry_out;

  assign x = a_i ^ {{(VALU_WORD_W / 2) {ctrl_i.invert_hi}}, {(VALU_WORD_W / 2) {ctrl_i.invert_lo}}};
  assign y = {VALU_WORD_W{ctrl_i.b_pass}} & (b_i ^ {VALU_WORD_W{ctrl_i.b_invert}});
  assign carry_in = {{2{ctrl_i.carry_hi}}, {2{ctrl_i.carry_lo}}};

  for (genvar k = 0; k < BYTES; k++) begin : g_adder
    assign x_wide[9*k+:8] = x[8*k+:8];
    assign y_wide[9*k+:8] = y[8*k+:8];
    if (k < BYTES - 1) begin : g_spacer
      assign x_wide[9*k+8] = joined[k] || carry_in[k+1];
      assign y_wide[9*k+8] = !joined[k] && carry_in[k+1];
    end else begin : g_top
      assign x_wide[9*k+8] = 1'b0;
      assign y_wide[9*k+8] = 1'b0;
    end
    assign sum[8*k+:8]  = sum_wide[9*k+:8];
    assign carry_out[k] = sum_wide[9*k+8] ^ joined[k];
  end

  assign sum_wide = x_wide + y_wide + WIDE_W'(carry_in[0]);

  // Overflow and the sign of the exact result, read at each element's top byte
  logic [BYTES-1:0] overflow;
  logic [BYTES-1:0] exact_sign;
  logic [BYTES-1:0] less;
  logic [BYTES-1:0] byte_equal;

  for (genvar k = 0; k < BYTES; k++) begin : g_flags
    assign overflow[k] = (x[8*k+7] ~^ y[8*k+7]) && (sum[8*k+7] ^ x[8*k+7]);
    assign exact_sign[k] = x[8*k+7] ^ y[8*k+7] ^ carry_out[k];
    assign less[k] = ctrl_i.unsigned_cmp ? !carry_out[k] : exact_sign[k];
    assign byte_equal[k] = a_i[8*k+:8] == b_i[8*k+:8];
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
  assign right_stage[0] = a_i;

  for (genvar s = 0; s < VALU_COUNT_W; s++) begin : g_right
    localparam int unsigned STEP = 1 << s;

    for (genvar j = 0; j < VALU_WORD_W; j++) begin : g_bit
      localparam bit CROSS8 = (j % 8) + STEP >= 8;
      localparam bit CROSS16 = (j % 16) + STEP >= 16;
      localparam bit CROSS32 = j + STEP >= 32;
      logic source;

      if (j + STEP < VALU_WORD_W) begin : g_in
        logic crossing;
        assign crossing = ctrl_i.elem32 ? CROSS32 : (ctrl_i.elem16 ? CROSS16 : CROSS8);
        assign source   = crossing ? fill_bits[j] : right_stage[s][j+STEP];
      end else begin : g_out
        assign source = fill_bits[j];
      end
      assign right_stage[s+1][j] = shift_i.right_count[s] ? source : right_stage[s][j];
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
      byte_any(a_i & shift_i.half_mask), ctrl_i.elem16, ctrl_i.elem32
  ) | (fill & {BYTES{shift_i.right_over}});
  assign sticky = any_in(byte_any(a_i & shift_i.sticky_mask), ctrl_i.elem16, ctrl_i.elem32);
  assign low_bit = any_in(
      byte_any(a_i & shift_i.lsb_mask), ctrl_i.elem16, ctrl_i.elem32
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
  // more leaves headroom. The spacers carry each element's own round bit.
  logic [WIDE_W-1:0] shifted_wide;
  logic [WIDE_W-1:0] round_wide;
  logic [WIDE_W-1:0] rounded_wide;
  logic [VALU_WORD_W-1:0] right_result;

  for (genvar k = 0; k < BYTES; k++) begin : g_round
    assign shifted_wide[9*k+:8] = right_stage[VALU_COUNT_W][8*k+:8];
    assign round_wide[9*k+:8]   = '0;
    if (k < BYTES - 1) begin : g_spacer
      assign shifted_wide[9*k+8] = joined[k] || round_up[k+1];
      assign round_wide[9*k+8]   = !joined[k] && round_up[k+1];
    end else begin : g_top
      assign shifted_wide[9*k+8] = 1'b0;
      assign round_wide[9*k+8]   = 1'b0;
    end
    assign right_result[8*k+:8] = rounded_wide[9*k+:8];
  end

  assign rounded_wide = shifted_wide + round_wide + WIDE_W'(round_up[0]);

  logic unused_spacers;
  assign unused_spacers = ^{rounded_wide[9*BYTES-1], rounded_wide[9*2-1], rounded_wide[9*3-1],
                            rounded_wide[9-1]};

  // LEFT SHIFT
  logic [VALU_WORD_W-1:0] left_stage[VALU_COUNT_W+1];

  assign left_stage[0] = a_i;

  for (genvar s = 0; s < VALU_COUNT_W; s++) begin : g_left
    localparam int unsigned STEP = 1 << s;

    for (genvar j = 0; j < VALU_WORD_W; j++) begin : g_bit
      localparam bit CROSS8 = (j % 8) < STEP;
      localparam bit CROSS16 = (j % 16) < STEP;
      localparam bit CROSS32 = j < STEP;
      logic source;

      if (j >= STEP) begin : g_in
        logic crossing;
        assign crossing = ctrl_i.elem32 ? CROSS32 : (ctrl_i.elem16 ? CROSS16 : CROSS8);
        assign source   = !crossing && left_stage[s][j-STEP];
      end else begin : g_out
        assign source = 1'b0;
      end
      assign left_stage[s+1][j] = shift_i.left_count[s] ? source : left_stage[s][j];
    end
  end

  // A saturating shift overflows when a masked bit differs from the sign. At
  // a count of the full width every bit is masked and compared with 0.
  logic [VALU_WORD_W-1:0] left_reference;
  logic [BYTES-1:0] left_overflow;

  assign left_reference = to_bits(sign & {BYTES{!shift_i.left_full}});
  assign left_overflow = any_in(
      byte_any((a_i ^ left_reference) & shift_i.left_mask), ctrl_i.elem16, ctrl_i.elem32
  );

  // RESULT
  logic [BYTES-1:0] exact_sign_e;
  logic [BYTES-1:0] overflow_e;
  logic [BYTES-1:0] less_e;
  logic [BYTES-1:0] equal_e;

  assign exact_sign_e = from_top(exact_sign, ctrl_i.elem16, ctrl_i.elem32);
  assign overflow_e = from_top(overflow, ctrl_i.elem16, ctrl_i.elem32);
  assign less_e = from_top(less, ctrl_i.elem16, ctrl_i.elem32);
  assign equal_e = all_in(byte_equal, ctrl_i.elem16, ctrl_i.elem32);

  logic [VALU_WORD_W-1:0] bitwise;

  always_comb begin
    unique case (ctrl_i.logic_fn)
      VL_AND:  bitwise = a_i & b_i;
      VL_OR:   bitwise = a_i | b_i;
      VL_XOR:  bitwise = a_i ^ b_i;
      VL_ANDN: bitwise = a_i & ~b_i;
      default: bitwise = ~a_i;
    endcase
  end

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
  assign abs_keep = ~sign & {BYTES{ctrl_i.sel_abs}};
  assign use_sum = {BYTES{ctrl_i.sel_sum}} & ~arith_sat & ~abs_keep;
  assign use_a = abs_keep | ({BYTES{ctrl_i.sel_min}} & less_e) |
      ({BYTES{ctrl_i.sel_max}} & ~less_e);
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
  ) & a_i) | (to_bits(
      use_b
  ) & b_i) | ({VALU_WORD_W{ctrl_i.sel_right}} & right_result) | (to_bits(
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
