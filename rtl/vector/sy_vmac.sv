// Vector multiply-accumulate unit with the eight accumulators, stages V1 to V3.
`include "sy_assert.svh"

module sy_vmac
  import sy_pkg::*;
#(
    parameter  int unsigned VLEN    = 128,
    localparam int unsigned LANES   = VLEN / 16,
    localparam int unsigned LANE_AW = $clog2(LANES),
    localparam int unsigned ACC_W   = LANES * ACC_LANE_W
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // VR: a live VMAC-class op issues
    input  logic                 issue_i,
    input  logic [          2:0] major_i,
    input  logic [         18:0] body_i,
    input  logic [     VLEN-1:0] a_i,          // va, or v of VACCR
    input  logic [     VLEN-1:0] b_i,          // vb
    input  logic [   LANE_W-1:0] scalar_i,     // rs of VMACS and VMACB
    input  logic [    SEQ_W-1:0] seq_i,
    // end of V3: vector register write
    output logic                 vreg_we_o,
    output logic [  VREG_AW-1:0] vreg_idx_o,
    output logic [     VLEN-1:0] vreg_data_o,
    output logic [    SEQ_W-1:0] vreg_seq_o,
    // end of V3: accumulator write
    output logic                 acc_we_o,
    output logic [   ACC_AW-1:0] acc_idx_o,
    output logic [    ACC_W-1:0] acc_data_o,
    output logic [    SEQ_W-1:0] acc_seq_o,
    output logic [NUM_VREGS-1:0] pend_mask_o,  // VMOVA and VACCR out destinations in V1 to V3
    output logic                 busy_o
);

  localparam int unsigned X_W = 17;  // multiplicand, one bit wider to hold a negated int16
  localparam int unsigned Y_W = 16;
  localparam int unsigned HALF_W = Y_W / 2;
  localparam int unsigned PART_W = X_W + HALF_W;  // x times one byte of y
  localparam int unsigned SUM_W = 33;
  localparam int unsigned SLICE_W = 16;
  localparam int unsigned SLICES = ACC_LANE_W / SLICE_W;

  typedef enum logic [1:0] {
    MM_PLAIN,  // one int16 product
    MM_DOT8,   // two int8 products, summed
    MM_CMUL,   // two int16 products of a complex pair
    MM_MOVE    // a passes through the multiplier for VACCR in
  } mul_mode_e;

  typedef struct packed {
    logic               mac;        // accumulating form, VMAC to VCMUL
    logic               wr_vreg;    // VMOVA or VACCR out
    logic               ow;
    mul_mode_e          mode;
    logic               conj;
    logic               movea;
    logic               read_out;   // VACCR out
    logic               write_in;   // VACCR in
    logic [ACC_AW-1:0]  ac;
    logic [VREG_AW-1:0] vd;
    logic [4:0]         shift;
    rnd_e               rnd;
    logic               sat;
    logic               clear;
    logic [1:0]         slice;
    logic               acc_write;
  } mac_ctrl_t;

  // DECODE (VR)
  mac_ctrl_t ctrl;

  always_comb begin
    ctrl       = '0;
    ctrl.ac    = body_i[18:16];
    ctrl.ow    = body_i[15];
    ctrl.conj  = body_i[6];
    ctrl.vd    = body_i[18:15];
    ctrl.shift = body_i[11:7];
    ctrl.rnd   = rnd_e'(body_i[6:5]);
    ctrl.sat   = body_i[4];
    ctrl.clear = body_i[3];
    ctrl.slice = body_i[10:9];
    ctrl.mode  = MM_PLAIN;

    unique case (major_i)
      MJ_VMAC, MJ_VMACS, MJ_VMACB: ctrl.mac = 1'b1;
      MJ_VDOT8: begin
        ctrl.mac  = 1'b1;
        ctrl.mode = MM_DOT8;
      end
      MJ_VCMUL: begin
        ctrl.mac  = 1'b1;
        ctrl.mode = MM_CMUL;
      end
      MJ_VMOVA: begin
        ctrl.movea   = 1'b1;
        ctrl.wr_vreg = 1'b1;
        ctrl.ac    = body_i[14:12];
      end
      MJ_VACCR: begin
        ctrl.read_out = !body_i[18];
        ctrl.wr_vreg  = !body_i[18];
        ctrl.write_in = body_i[18];
        ctrl.mode     = MM_MOVE;
        ctrl.vd       = body_i[17:14];
        ctrl.ac       = body_i[13:11];
      end
      default:                     ;
    endcase

    ctrl.acc_write = ctrl.mac || ctrl.write_in || (ctrl.movea && ctrl.clear);
  end

  // MULTIPLIER SELECT (VR)
  // VMACS and VMACB multiply every lane by one value, rs[15:0] or lane rs of
  // vb. The select is made here and not in the issue stage, which is laid out
  // alone and would carry it from port to port.
  logic [LANE_W-1:0] lane_b;
  logic [  VLEN-1:0] operand_b;

  assign lane_b = b_i[LANE_W*scalar_i[LANE_AW-1:0]+:LANE_W];

  always_comb begin
    unique case (major_i)
      MJ_VMACS: operand_b = {LANES{scalar_i}};
      MJ_VMACB: operand_b = {LANES{lane_b}};
      default:  operand_b = b_i;
    endcase
  end

  // OPERANDS (VR)
  // Lane i has two multipliers. For a complex pair the even lane forms
  // ar*br and ai*bi, the odd lane ar*bi and ai*br. The operands are chosen
  // and, for the subtracting forms of VCMUL, negated here, so that V1 holds
  // only the multiplier array and V2 only adds the two products.
  logic [LANES-1:0][X_W-1:0] x0;
  logic [LANES-1:0][Y_W-1:0] y0;
  logic [LANES-1:0][X_W-1:0] x1;
  logic [LANES-1:0][Y_W-1:0] y1;

  for (genvar i = 0; i < LANES; i++) begin : g_operands
    localparam int unsigned PAIR = i - (i % 2);

    logic signed [X_W-1:0] real_a;
    logic signed [X_W-1:0] imag_a;

    assign real_a = X_W'($signed(a_i[16*PAIR+:16]));
    assign imag_a = X_W'($signed(a_i[16*(PAIR+1)+:16]));

    always_comb begin
      x0[i] = X_W'($signed(a_i[16*i+:16]));
      y0[i] = operand_b[16*i+:16];
      x1[i] = '0;
      y1[i] = '0;
      unique case (ctrl.mode)
        MM_DOT8: begin
          x0[i] = X_W'($signed(a_i[16*i+:8]));
          y0[i] = Y_W'($signed(b_i[16*i+:8]));
          x1[i] = X_W'($signed(a_i[16*i+8+:8]));
          y1[i] = Y_W'($signed(b_i[16*i+8+:8]));
        end
        MM_CMUL: begin
          if (i % 2 == 0) begin
            x0[i] = real_a;
            x1[i] = ctrl.conj ? imag_a : -imag_a;
            y0[i] = b_i[16*PAIR+:16];
            y1[i] = b_i[16*(PAIR+1)+:16];
          end else begin
            x0[i] = ctrl.conj ? -real_a : real_a;
            x1[i] = imag_a;
            y0[i] = b_i[16*(PAIR+1)+:16];
            y1[i] = b_i[16*PAIR+:16];
          end
        end
        MM_MOVE: y0[i] = Y_W'(1);
        default: ;
      endcase
    end
  end

  // V1 REGISTER
  logic                           v1_valid_q;
  mac_ctrl_t                      v1_ctrl_q;
  logic      [LANES-1:0][X_W-1:0] v1_x0_q;
  logic      [LANES-1:0][Y_W-1:0] v1_y0_q;
  logic      [LANES-1:0][X_W-1:0] v1_x1_q;
  logic      [LANES-1:0][Y_W-1:0] v1_y1_q;
  logic      [SEQ_W-1:0]          v1_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v1_valid_q <= 1'b0;
    end else begin
      v1_valid_q <= issue_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      v1_ctrl_q <= ctrl;
      v1_x0_q   <= x0;
      v1_y0_q   <= y0;
      v1_x1_q   <= x1;
      v1_y1_q   <= y1;
      v1_seq_q  <= seq_i;
    end
  end

  // V1 MULTIPLY
  // Each product is split at the middle of y. V1 forms x times the unsigned
  // low byte and x times the signed high byte, and V2 adds the four parts of
  // a lane, so the final carry chain of each multiplier moves out of V1.
  logic [LANES-1:0][PART_W-1:0] low0;
  logic [LANES-1:0][PART_W-1:0] high0;
  logic [LANES-1:0][PART_W-1:0] low1;
  logic [LANES-1:0][PART_W-1:0] high1;

  for (genvar i = 0; i < LANES; i++) begin : g_multiply
    assign low0[i]  = $signed(v1_x0_q[i]) * $signed({1'b0, v1_y0_q[i][HALF_W-1:0]});
    assign high0[i] = $signed(v1_x0_q[i]) * $signed(v1_y0_q[i][Y_W-1:HALF_W]);
    assign low1[i]  = $signed(v1_x1_q[i]) * $signed({1'b0, v1_y1_q[i][HALF_W-1:0]});
    assign high1[i] = $signed(v1_x1_q[i]) * $signed(v1_y1_q[i][Y_W-1:HALF_W]);
  end

  // V2 REGISTER
  logic                              v2_valid_q;
  mac_ctrl_t                         v2_ctrl_q;
  logic      [LANES-1:0][PART_W-1:0] v2_low0_q;
  logic      [LANES-1:0][PART_W-1:0] v2_high0_q;
  logic      [LANES-1:0][PART_W-1:0] v2_low1_q;
  logic      [LANES-1:0][PART_W-1:0] v2_high1_q;
  logic      [SEQ_W-1:0]             v2_seq_q;
  logic                              v2_forward_q;  // V3 writes the accumulator that V2 reads

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v2_valid_q <= 1'b0;
    end else begin
      v2_valid_q <= v1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v1_valid_q) begin
      v2_ctrl_q    <= v1_ctrl_q;
      v2_low0_q    <= low0;
      v2_high0_q   <= high0;
      v2_low1_q    <= low1;
      v2_high1_q   <= high1;
      v2_seq_q     <= v1_seq_q;
      v2_forward_q <= v2_valid_q && v2_ctrl_q.acc_write && v2_ctrl_q.ac == v1_ctrl_q.ac;
    end
  end

  // V2 PARTIAL SUMS
  // Product 1 is zero outside VDOT8 and VCMUL.
  logic [LANES-1:0][SUM_W-1:0] partial;

  for (genvar i = 0; i < LANES; i++) begin : g_partial
    logic [SUM_W-1:0] low_part;
    logic [SUM_W-1:0] high_part;

    assign low_part   = SUM_W'($signed(v2_low0_q[i])) + SUM_W'($signed(v2_low1_q[i]));
    assign high_part  = SUM_W'($signed(v2_high0_q[i])) + SUM_W'($signed(v2_high1_q[i]));
    assign partial[i] = low_part + (high_part << HALF_W);
  end

  // ACCUMULATOR READ (V2)
  // The accumulator is read a cycle ahead of its V3 update. When the op now
  // in V3 writes the same accumulator, its result is taken instead, so MACs
  // and moves on one accumulator can follow each other in every packet. An
  // overwriting MAC reads zero, which leaves V3 a plain add.
  logic [LANES-1:0][ACC_LANE_W-1:0] acc_q   [NUM_ACCS];
  logic [LANES-1:0][ACC_LANE_W-1:0] acc_read;
  logic [LANES-1:0][ACC_LANE_W-1:0] acc_new;

  always_comb begin
    if (v2_ctrl_q.mac && v2_ctrl_q.ow) begin
      acc_read = '0;
    end else if (v2_forward_q) begin
      acc_read = acc_new;
    end else begin
      acc_read = acc_q[v2_ctrl_q.ac];
    end
  end

  // V3 REGISTER
  logic                                  v3_valid_q;
  mac_ctrl_t                             v3_ctrl_q;
  logic      [LANES-1:0][     SUM_W-1:0] v3_partial_q;
  logic      [LANES-1:0][ACC_LANE_W-1:0] v3_acc_q;
  logic      [SEQ_W-1:0]                 v3_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v3_valid_q <= 1'b0;
    end else begin
      v3_valid_q <= v2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v2_valid_q) begin
      v3_ctrl_q    <= v2_ctrl_q;
      v3_partial_q <= partial;
      v3_acc_q     <= acc_read;
      v3_seq_q     <= v2_seq_q;
    end
  end

  logic [LANES-1:0][SLICE_W-1:0] moved;

  // V3 ACCUMULATE OR MOVE
  for (genvar i = 0; i < LANES; i++) begin : g_accumulate
    logic [SUM_W:0] low_sum;
    logic [ACC_LANE_W-SUM_W-1:0] high_acc;
    logic [ACC_LANE_W-SUM_W-1:0] high_sum;
    logic [1:0] high_step;  // carry out of the low add, sign of the partial sum
    logic signed [ACC_LANE_W-1:0] shifted;
    logic [ACC_LANE_W-1:0] below_shift;
    logic [ACC_LANE_W-1:0] below_half;
    logic half_bit;
    logic sticky;
    logic round_up;
    logic signed [ACC_LANE_W-1:0] rounded;
    logic fits;
    logic [SLICE_W-1:0] slice_out;

    // The partial sum only adds its sign above bit SUM_W-1, so the high bits
    // of the accumulator step by one at most. Both steps are formed beside the
    // low add and picked by its carry, which keeps the carry chain at SUM_W bits.
    assign low_sum   = {1'b0, v3_acc_q[i][SUM_W-1:0]} + {1'b0, v3_partial_q[i]};
    assign high_acc  = v3_acc_q[i][ACC_LANE_W-1:SUM_W];
    assign high_step = {low_sum[SUM_W], v3_partial_q[i][SUM_W-1]};

    always_comb begin
      unique case (high_step)
        2'b10:   high_sum = high_acc + 1'b1;
        2'b01:   high_sum = high_acc - 1'b1;
        default: high_sum = high_acc;
      endcase
    end

    always_comb begin
      acc_new[i] = v3_acc_q[i];
      if (v3_ctrl_q.mac) begin
        acc_new[i] = {high_sum, low_sum[SUM_W-1:0]};
      end else if (v3_ctrl_q.write_in) begin
        for (int s = 0; s < SLICES; s++) begin
          if (v3_ctrl_q.slice == 2'(s)) begin
            acc_new[i][SLICE_W*s+:SLICE_W] = v3_partial_q[i][SLICE_W-1:0];
          end
        end
      end else if (v3_ctrl_q.movea && v3_ctrl_q.clear) begin
        acc_new[i] = '0;
      end
    end

    // VMOVA: arithmetic shift, round, then saturate or wrap to int16
    assign shifted = $signed(v3_acc_q[i]) >>> v3_ctrl_q.shift;
    assign below_shift = ~({ACC_LANE_W{1'b1}} << v3_ctrl_q.shift);
    assign below_half = below_shift >> 1;
    assign half_bit = (v3_acc_q[i] & below_shift & ~below_half) != '0;
    assign sticky = (v3_acc_q[i] & below_half) != '0;

    always_comb begin
      unique case (v3_ctrl_q.rnd)
        RND_HUP:   round_up = half_bit;
        RND_HEVEN: round_up = half_bit && (sticky || shifted[0]);
        RND_HAWAY: round_up = half_bit && (sticky || !v3_acc_q[i][ACC_LANE_W-1]);
        default:   round_up = 1'b0;
      endcase
    end

    assign rounded = shifted + ACC_LANE_W'(round_up);
    assign fits = (rounded[ACC_LANE_W-1:SLICE_W-1] == '0) ||
        (rounded[ACC_LANE_W-1:SLICE_W-1] == '1);

    // slice 3 is undefined and reads as zero
    always_comb begin
      slice_out = '0;
      for (int s = 0; s < SLICES; s++) begin
        if (v3_ctrl_q.slice == 2'(s)) begin
          slice_out = v3_acc_q[i][SLICE_W*s+:SLICE_W];
        end
      end
    end

    always_comb begin
      if (v3_ctrl_q.read_out) begin
        moved[i] = slice_out;
      end else if (v3_ctrl_q.sat && !fits) begin
        moved[i] = rounded[ACC_LANE_W-1] ? 16'h8000 : 16'h7fff;
      end else begin
        moved[i] = rounded[SLICE_W-1:0];
      end
    end
  end

  logic acc_we;

  assign acc_we = v3_valid_q && v3_ctrl_q.acc_write;

  for (genvar a = 0; a < NUM_ACCS; a++) begin : g_acc
    always_ff @(posedge clk_i) begin
      if (acc_we && v3_ctrl_q.ac == ACC_AW'(a)) begin
        acc_q[a] <= acc_new;
      end
    end
  end

  // OUTPUTS
  assign vreg_we_o   = v3_valid_q && v3_ctrl_q.wr_vreg;
  assign vreg_idx_o  = v3_ctrl_q.vd;
  assign vreg_data_o = moved;
  assign vreg_seq_o  = v3_seq_q;

  assign acc_we_o    = acc_we;
  assign acc_idx_o   = v3_ctrl_q.ac;
  assign acc_data_o  = acc_new;
  assign acc_seq_o   = v3_seq_q;

  always_comb begin
    pend_mask_o = '0;
    if (v1_valid_q && v1_ctrl_q.wr_vreg) begin
      pend_mask_o[v1_ctrl_q.vd] = 1'b1;
    end
    if (v2_valid_q && v2_ctrl_q.wr_vreg) begin
      pend_mask_o[v2_ctrl_q.vd] = 1'b1;
    end
    if (v3_valid_q && v3_ctrl_q.wr_vreg) begin
      pend_mask_o[v3_ctrl_q.vd] = 1'b1;
    end
  end

  assign busy_o = v1_valid_q || v2_valid_q || v3_valid_q;

  logic unused_bits;
  assign unused_bits = ^{body_i[2:0], v3_ctrl_q.mode, v3_ctrl_q.conj, v3_ctrl_q.ow};

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset only disables the checks and is never sampled as data.
  // verilator lint_off SYNCASYNCNET
  `SY_ASSERT_NEVER(UndefinedMajor, issue_i && major_i == 3'd7)
  `SY_ASSERT_NEVER(UndefinedSlice, issue_i && major_i == MJ_VACCR && body_i[10:9] == 2'd3)
  `SY_ASSERT_KNOWN(ValidKnown, {v1_valid_q, v2_valid_q, v3_valid_q})
  `SY_ASSERT(OneWriteKind, !v3_valid_q || $countones
             ({v3_ctrl_q.mac, v3_ctrl_q.movea, v3_ctrl_q.read_out, v3_ctrl_q.write_in}) == 1)
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
