// Vector ALU datapath of the V1 stage for int8, int16, int32 and complex int16 lanes.
`include "sy_assert.svh"

module sy_valu
  import sy_pkg::*;
#(
    parameter int unsigned VLEN = 128,
    localparam int unsigned VBYTES = VLEN / 8,
    localparam int unsigned COUNT_W = 6,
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

  localparam int unsigned WORDS = VLEN / 32;

  // DECODE
  etype_e etype;
  varith_fn_e fn;
  logic sat;
  logic shift;
  vshift_kind_e shift_kind;
  rnd_e rnd;
  cond_e cond;
  logic unsigned_op;
  logic bitwise;
  vlogic_fn_e logic_fn;

  always_comb begin
    etype      = etype_e'(body_i[6:5]);
    fn         = VA_ADD;
    sat        = 1'b0;
    shift      = 1'b0;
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
      MJ_VCMPS: begin
        etype = etype_e'(body_i[4:3]);
      end
      MJ_VLOGIC: begin
        bitwise = 1'b1;
      end
      default: ;
    endcase
  end

  // Only compares read cond, only arithmetic reads fn, so each picks its own
  // signedness here.
  assign unsigned_op = (major_i == MJ_VCMP || major_i == MJ_VCMPS) ?
      (cond == CND_LTU || cond == CND_GEU) : (fn == VA_MINU || fn == VA_MAXU);

  // LANES
  logic [VLEN-1:0] result8;
  logic [VLEN-1:0] result16;
  logic [VLEN-1:0] result32;
  logic [VLEN/8-1:0] flag8;
  logic [VLEN/16-1:0] flag16;
  logic [VLEN/32-1:0] flag32;

  for (genvar i = 0; i < VLEN / 8; i++) begin : g_lane8
    sy_valu_lane #(
        .WIDTH(8)
    ) u_lane (
        .a_i          (a_i[8*i+:8]),
        .b_i          (b_i[8*i+:8]),
        .shift_i      (shift),
        .fn_i         (fn),
        .sat_i        (sat),
        .unsigned_i   (unsigned_op),
        .imag_i       (1'b0),
        .shift_kind_i (shift_kind),
        .rnd_i        (rnd),
        .left_count_i (left_count_i[0]),
        .right_count_i(right_count_i[0]),
        .cond_i       (cond),
        .result_o     (result8[8*i+:8]),
        .flag_o       (flag8[i])
    );
  end

  // Odd int16 lanes hold the imaginary parts of complex elements.
  for (genvar i = 0; i < VLEN / 16; i++) begin : g_lane16
    sy_valu_lane #(
        .WIDTH(16)
    ) u_lane (
        .a_i          (a_i[16*i+:16]),
        .b_i          (b_i[16*i+:16]),
        .shift_i      (shift),
        .fn_i         (fn),
        .sat_i        (sat),
        .unsigned_i   (unsigned_op),
        .imag_i       (1'(i % 2)),
        .shift_kind_i (shift_kind),
        .rnd_i        (rnd),
        .left_count_i (left_count_i[1]),
        .right_count_i(right_count_i[1]),
        .cond_i       (cond),
        .result_o     (result16[16*i+:16]),
        .flag_o       (flag16[i])
    );
  end

  for (genvar i = 0; i < WORDS; i++) begin : g_lane32
    sy_valu_lane #(
        .WIDTH(32)
    ) u_lane (
        .a_i          (a_i[32*i+:32]),
        .b_i          (b_i[32*i+:32]),
        .shift_i      (shift),
        .fn_i         (fn),
        .sat_i        (sat),
        .unsigned_i   (unsigned_op),
        .imag_i       (1'b0),
        .shift_kind_i (shift_kind),
        .rnd_i        (rnd),
        .left_count_i (left_count_i[2]),
        .right_count_i(right_count_i[2]),
        .cond_i       (cond),
        .result_o     (result32[32*i+:32]),
        .flag_o       (flag32[i])
    );
  end

  // RESULT SELECT
  logic [VLEN-1:0] bitwise_result;

  always_comb begin
    unique case (logic_fn)
      VL_AND:  bitwise_result = a_i & b_i;
      VL_OR:   bitwise_result = a_i | b_i;
      VL_XOR:  bitwise_result = a_i ^ b_i;
      VL_ANDN: bitwise_result = a_i & ~b_i;
      default: bitwise_result = ~a_i;
    endcase
  end

  always_comb begin
    if (bitwise) begin
      result_o = bitwise_result;
    end else begin
      unique case (etype)
        ET_I8:   result_o = result8;
        ET_I32:  result_o = result32;
        default: result_o = result16;
      endcase
    end
  end

  // Every byte of a lane carries that lane's compare result.
  always_comb begin
    for (int k = 0; k < VBYTES; k++) begin
      unique case (etype)
        ET_I8:   flags_o[k] = flag8[k];
        ET_I32:  flags_o[k] = flag32[k/4];
        default: flags_o[k] = flag16[k/2];
      endcase
    end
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
