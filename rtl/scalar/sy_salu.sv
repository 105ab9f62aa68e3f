// Scalar ALU: arithmetic, logic, shifts, 16x16 multiplies, compares and predicate logic.
module sy_salu
  import sy_pkg::*;
(
    input salu_op_t op_i,
    input logic [XLEN-1:0] ra_value_i,
    input logic [XLEN-1:0] rb_value_i,
    input logic [NUM_PREDS-1:0] preds_i,
    input logic [MAX_SALU-1:0] cand_pass_i,  // plain_pass_o of every SALU
    input logic [MAX_SALU-1:0] cand_pval_i,  // pval_o of every SALU
    output salu_res_t res_o,
    output logic plain_pass_o,  // guard judged on the old predicates, 0 for a .new guard
    output logic pval_o  // predicate result apart from res_o, for the .new predicates
);

  localparam int unsigned SHAMT_W = $clog2(XLEN);
  localparam int unsigned HALF = XLEN / 2;

  // GUARDS
  logic pass;
  logic plain_pass;

  assign pass = op_i.valid && guard_pass_new(op_i.guard, preds_i, cand_pass_i, cand_pval_i);
  assign plain_pass = op_i.valid && !op_i.guard.is_new && guard_pass(op_i.guard, preds_i, preds_i);

  // OPERANDS
  logic [XLEN-1:0] a;
  logic [XLEN-1:0] b;
  logic [SHAMT_W-1:0] shamt;

  assign a = ra_value_i;
  assign b = op_i.b_imm ? op_i.imm : rb_value_i;
  assign shamt = b[SHAMT_W-1:0];

  // COMPARES
  // The predicate result feeds branch guards through .new, so the compare is
  // built as a prefix tree over bit pairs, sharing the low 31 bits between the
  // signed and unsigned forms.
  localparam int unsigned LOW_W = XLEN - 1;
  localparam int unsigned LEVELS = $clog2(LOW_W);

  logic [LEVELS:0][LOW_W-1:0] tree_eq;
  logic [LEVELS:0][LOW_W-1:0] tree_lt;
  logic sign_eq;
  logic low_eq;
  logic low_lt;
  logic equal;
  logic less_signed;
  logic less_unsigned;

  always_comb begin
    tree_eq = '0;
    tree_lt = '0;
    tree_eq[0] = ~(a[LOW_W-1:0] ^ b[LOW_W-1:0]);
    tree_lt[0] = ~a[LOW_W-1:0] & b[LOW_W-1:0];
    for (int unsigned level = 0; level < LEVELS; level++) begin
      for (int unsigned i = 0; i < LOW_W; i++) begin
        if ((i % (2 << level)) == 0) begin
          if (i + (1 << level) < LOW_W) begin
            tree_eq[level+1][i] = tree_eq[level][i+(1<<level)] && tree_eq[level][i];
            tree_lt[level+1][i] = tree_lt[level][i+(1<<level)] ||
                (tree_eq[level][i+(1<<level)] && tree_lt[level][i]);
          end else begin
            tree_eq[level+1][i] = tree_eq[level][i];
            tree_lt[level+1][i] = tree_lt[level][i];
          end
        end
      end
    end
  end

  assign sign_eq = (a[XLEN-1] == b[XLEN-1]);
  assign low_eq = tree_eq[LEVELS][0];
  assign low_lt = tree_lt[LEVELS][0];
  assign equal = sign_eq && low_eq;
  assign less_unsigned = (!a[XLEN-1] && b[XLEN-1]) || (sign_eq && low_lt);
  assign less_signed = (a[XLEN-1] && !b[XLEN-1]) || (sign_eq && low_lt);

  // MULTIPLIER
  // One 17x17 signed multiplier serves MPY and MPYU by extending each half.
  logic signed [HALF:0] mul_a;
  logic signed [HALF:0] mul_b;
  logic [XLEN-1:0] product;

  assign mul_a   = {(op_i.fn == SF_MPY) && a[HALF-1], a[HALF-1:0]};
  assign mul_b   = {(op_i.fn == SF_MPY) && b[HALF-1], b[HALF-1:0]};
  assign product = XLEN'(mul_a * mul_b);

  // RESULT
  logic [XLEN-1:0] data;
  logic pred_value;
  logic pred_a;
  logic pred_b;

  assign pred_a = preds_i[op_i.ra[PRED_AW-1:0]];
  assign pred_b = preds_i[op_i.rb[PRED_AW-1:0]];

  always_comb begin
    data = '0;
    pred_value = 1'b0;
    unique case (op_i.fn)
      SF_ADD: data = a + b;
      SF_SUB: data = a - b;
      SF_AND: data = a & b;
      SF_OR: data = a | b;
      SF_XOR: data = a ^ b;
      SF_SLL: data = a << shamt;
      SF_SRL: data = a >> shamt;
      SF_SRA: data = XLEN'($signed(a) >>> shamt);
      SF_MIN: data = less_signed ? a : b;
      SF_MAX: data = less_signed ? b : a;
      SF_MINU: data = less_unsigned ? a : b;
      SF_MAXU: data = less_unsigned ? b : a;
      SF_MPY, SF_MPYU: data = product;
      SF_ABS: data = a[XLEN-1] ? (~a + XLEN'(1)) : a;
      SF_MOVB: data = b;
      SF_MVKH: data = {op_i.imm[HALF-1:0], a[HALF-1:0]};
      SF_CMPEQ: pred_value = equal;
      SF_CMPNE: pred_value = !equal;
      SF_CMPLT: pred_value = less_signed;
      SF_CMPLE: pred_value = less_signed || equal;
      SF_CMPGT: pred_value = !(less_signed || equal);
      SF_CMPGE: pred_value = !less_signed;
      SF_CMPLTU: pred_value = less_unsigned;
      SF_CMPGEU: pred_value = !less_unsigned;
      SF_PAND: pred_value = pred_a && pred_b;
      SF_POR: pred_value = pred_a || pred_b;
      SF_PXOR: pred_value = pred_a ^ pred_b;
      SF_PANDN: pred_value = pred_a && !pred_b;
      SF_PNOT: pred_value = !pred_a;
      SF_PMOV: pred_value = pred_a;
      default: ;
    endcase
  end

  // OUTPUTS
  always_comb begin
    res_o = '0;
    res_o.pass = pass;
    res_o.wr_reg = op_i.valid && op_i.wr_reg;
    res_o.rd = op_i.rd;
    res_o.data = data;
    res_o.wr_pred = op_i.valid && op_i.wr_pred;
    res_o.pd = op_i.pd;
    res_o.pval = pred_value;
  end

  assign plain_pass_o = plain_pass;
  assign pval_o = pred_value;

endmodule
