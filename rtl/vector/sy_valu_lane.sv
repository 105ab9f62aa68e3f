// One integer lane of the vector ALU: arithmetic, shifts and compares.
module sy_valu_lane
  import sy_pkg::*;
#(
    parameter  int unsigned WIDTH   = 16,
    localparam int unsigned COUNT_W = 6
) (
    input  logic         [  WIDTH-1:0] a_i,
    input  logic         [  WIDTH-1:0] b_i,
    input  logic                       shift_i,        // result from the shifter
    input  varith_fn_e                 fn_i,
    input  logic                       sat_i,
    input  logic                       unsigned_i,     // MINU, MAXU, LTU, GEU
    input  logic                       imag_i,         // odd lane of a complex pair
    input  vshift_kind_e               shift_kind_i,
    input  rnd_e                       rnd_i,
    input  logic         [COUNT_W-1:0] left_count_i,   // at most WIDTH
    input  logic         [COUNT_W-1:0] right_count_i,  // at most WIDTH + 1
    input  cond_e                      cond_i,
    output logic         [  WIDTH-1:0] result_o,
    output logic                       flag_o
);

  localparam logic [WIDTH-1:0] MAX_VALUE = {1'b0, {(WIDTH - 1) {1'b1}}};
  localparam logic [WIDTH-1:0] MIN_VALUE = {1'b1, {(WIDTH - 1) {1'b0}}};
  localparam logic [COUNT_W-1:0] LEFT_LIMIT = COUNT_W'(WIDTH);

  function automatic logic [WIDTH-1:0] saturate(input logic [WIDTH:0] value, input logic sat);
    if (sat && (value[WIDTH] != value[WIDTH-1])) begin
      return value[WIDTH] ? MIN_VALUE : MAX_VALUE;
    end
    return value[WIDTH-1:0];
  endfunction

  // ADDERS
  logic [WIDTH:0] a_ext;
  logic [WIDTH:0] b_ext;
  logic [WIDTH:0] sum;
  logic [WIDTH:0] sum_round;
  logic [WIDTH:0] diff;
  logic [WIDTH:0] negated;
  logic less;
  logic equal;

  // Unsigned compares run on the same subtractor with zero-extended lanes.
  assign a_ext = {a_i[WIDTH-1] & !unsigned_i, a_i};
  assign b_ext = {b_i[WIDTH-1] & !unsigned_i, b_i};
  assign sum = a_ext + b_ext;
  assign sum_round = a_ext + b_ext + 1'b1;
  assign diff = a_ext - b_ext;
  assign negated = '0 - a_ext;
  assign less = diff[WIDTH];
  assign equal = a_i == b_i;

  // ARITHMETIC
  logic [WIDTH-1:0] arith;

  always_comb begin
    unique case (fn_i)
      VA_ADD: arith = saturate(sum, sat_i);
      VA_SUB: arith = saturate(diff, sat_i);
      VA_MIN, VA_MINU: arith = less ? a_i : b_i;
      VA_MAX, VA_MAXU: arith = less ? b_i : a_i;
      VA_ABS: arith = a_i[WIDTH-1] ? saturate(negated, sat_i) : a_i;
      VA_NEG: arith = saturate(negated, sat_i);
      VA_AVG: arith = sum_round[WIDTH:1];
      VA_CONJ: arith = imag_i ? saturate(negated, sat_i) : a_i;
      default: arith = a_i;
    endcase
  end

  // LEFT SHIFT
  logic [WIDTH-1:0] left_wrapped;
  logic [WIDTH-1:0] top_mask;
  logic left_overflow;
  logic [WIDTH-1:0] left_result;

  // The top left_count_i + 1 bits must all equal the sign for the saturating
  // shift to be exact. A count at or above the width overflows unless a is 0.
  assign left_wrapped = a_i << left_count_i;
  assign top_mask = ({WIDTH{1'b1}} << (COUNT_W'(WIDTH - 1) - left_count_i)) & MAX_VALUE;
  assign left_overflow = (left_count_i == LEFT_LIMIT) ? (a_i != '0) :
      (((a_i ^ {WIDTH{a_i[WIDTH-1]}}) & top_mask) != '0);

  always_comb begin
    if (shift_kind_i == VSK_SLLSAT && left_overflow) begin
      left_result = a_i[WIDTH-1] ? MIN_VALUE : MAX_VALUE;
    end else begin
      left_result = left_wrapped;
    end
  end

  // RIGHT SHIFT WITH ROUNDING
  // Counts above WIDTH + 1 give the same result as WIDTH + 1 in every
  // rounding mode, so the count arrives clamped there.
  logic [WIDTH:0] right_in;
  logic [WIDTH:0] shifted;
  logic [WIDTH:0] below_count;
  logic [WIDTH:0] below_half;
  logic half_bit;
  logic sticky;
  logic round_up;
  logic [WIDTH-1:0] right_result;

  assign right_in = {(shift_kind_i == VSK_SRA) & a_i[WIDTH-1], a_i};
  assign shifted = $signed(right_in) >>> right_count_i;
  assign below_count = ~({(WIDTH + 1) {1'b1}} << right_count_i);
  assign below_half = below_count >> 1;
  assign half_bit = (right_in & below_count & ~below_half) != '0;
  assign sticky = (right_in & below_half) != '0;

  always_comb begin
    unique case (rnd_i)
      RND_HUP:   round_up = half_bit;
      RND_HEVEN: round_up = half_bit && (sticky || shifted[0]);
      RND_HAWAY: round_up = half_bit && (sticky || !right_in[WIDTH]);
      default:   round_up = 1'b0;
    endcase
  end

  assign right_result = shifted[WIDTH-1:0] + WIDTH'(round_up);

  logic unused_bits;
  assign unused_bits = ^{sum_round[0], shifted[WIDTH]};

  // RESULT
  always_comb begin
    if (!shift_i) begin
      result_o = arith;
    end else if (shift_kind_i == VSK_SRL || shift_kind_i == VSK_SRA) begin
      result_o = right_result;
    end else begin
      result_o = left_result;
    end
  end

  // COMPARE
  always_comb begin
    unique case (cond_i)
      CND_EQ: flag_o = equal;
      CND_NE: flag_o = !equal;
      CND_LT, CND_LTU: flag_o = less;
      CND_LE: flag_o = less || equal;
      CND_GT: flag_o = !less && !equal;
      default: flag_o = !less;
    endcase
  end

endmodule
