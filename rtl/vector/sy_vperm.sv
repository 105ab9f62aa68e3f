// Permute datapath of the V1 stage: select, broadcast, shuffle, window and lane-predicate moves.
`include "sy_assert.svh"

module sy_vperm
  import sy_pkg::*;
#(
    parameter  int unsigned VLEN   = 128,
    localparam int unsigned VBYTES = VLEN / 8
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              valid_i,     // a permute-class op is in V1
    input  logic [       2:0] major_i,
    input  logic [       6:0] body_i,
    input  logic [  VLEN-1:0] a_i,
    input  logic [  VLEN-1:0] b_i,         // vb, or the broadcast scalar for VBCST
    input  logic [VBYTES-1:0] lpa_i,
    input  logic [VBYTES-1:0] lpb_i,
    input  logic [  XLEN-1:0] scalar_i,
    output logic [  VLEN-1:0] result_o,
    output logic [VBYTES-1:0] lp_result_o
);

  localparam int unsigned BYTE_AW = $clog2(VBYTES);

  // SHUFFLE
  // Every output byte picks one byte of va through a flat mux. Its index is
  // the lane index from vb, masked to the lane count, with the byte offset
  // inside the lane below it.
  etype_e shuffle_type;
  logic [VBYTES-1:0][BYTE_AW-1:0] source;
  logic [VBYTES-1:0][7:0] a_bytes;
  logic [VLEN-1:0] shuffled;

  assign shuffle_type = etype_e'(body_i[6:5]);
  assign a_bytes = a_i;

  for (genvar k = 0; k < VBYTES; k++) begin : g_shuffle
    localparam int unsigned LANE8 = k;
    localparam int unsigned LANE16 = k / 2;
    localparam int unsigned LANE32 = k / 4;

    always_comb begin
      unique case (shuffle_type)
        ET_I8:   source[k] = b_i[8*LANE8+:BYTE_AW];
        ET_I32:  source[k] = {b_i[32*LANE32+:BYTE_AW-2], 2'(k % 4)};
        default: source[k] = {b_i[16*LANE16+:BYTE_AW-1], 1'(k % 2)};
      endcase
    end

    assign shuffled[8*k+:8] = a_bytes[source[k]];
  end

  // WINDOW
  logic [BYTE_AW-1:0] window_start;
  logic [VLEN-1:0] window;

  assign window_start = scalar_i[BYTE_AW-1:0];
  assign window = VLEN'({b_i, a_i} >> {window_start, 3'b000});

  // SELECT
  logic [VLEN-1:0] selected;

  for (genvar k = 0; k < VBYTES; k++) begin : g_select
    assign selected[8*k+:8] = lpa_i[k] ? a_i[8*k+:8] : b_i[8*k+:8];
  end

  // VECTOR RESULT
  always_comb begin
    unique case (major_i)
      MJ_VSEL:   result_o = selected;
      MJ_VSHUF:  result_o = shuffled;
      MJ_VWIN:   result_o = window;
      MJ_VLPMOV: result_o = VLEN'(lpa_i);
      default:   result_o = b_i;
    endcase
  end

  // LANE PREDICATE RESULT
  plog_fn_e lp_fn;

  assign lp_fn = plog_fn_e'(body_i[2:0]);

  always_comb begin
    if (major_i == MJ_VLPMOV) begin
      lp_result_o = a_i[VBYTES-1:0];
    end else begin
      unique case (lp_fn)
        PLOG_AND:  lp_result_o = lpa_i & lpb_i;
        PLOG_OR:   lp_result_o = lpa_i | lpb_i;
        PLOG_XOR:  lp_result_o = lpa_i ^ lpb_i;
        PLOG_ANDN: lp_result_o = lpa_i & ~lpb_i;
        PLOG_NOT:  lp_result_o = ~lpa_i;
        default:   lp_result_o = lpa_i;
      endcase
    end
  end

  logic unused_bits;
  assign unused_bits = ^{scalar_i[XLEN-1:BYTE_AW], body_i[4:3]};

  // ASSERTIONS
`ifndef SYNTHESIS
  `SY_ASSERT_NEVER(UndefinedMajor, valid_i && major_i > MJ_VLPLOG)
  `SY_ASSERT_NEVER(UndefinedPlog, valid_i && major_i == MJ_VLPLOG && body_i[2:0] > PLOG_MOV)
`endif

endmodule
