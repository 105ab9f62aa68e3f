// Operand capture with its queue entry shown as the consumers see it.
module m028_capture
  import sy_pkg::*;
#(
    localparam int unsigned NUM_SLOTS = 2 + N_VLS
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   ex_valid_i,
    input  logic [      SEQ_W-1:0] ex_seq_i,
    input  vop_t                   valu_i,
    input  vop_t                   vmac_i,
    input  vop_t [      N_VLS-1:0] vls_i,
    input  logic [       XLEN-1:0] s0_value_i [NUM_SLOTS],
    input  logic [       XLEN-1:0] s1_value_i [NUM_SLOTS],
    input  logic [  NUM_PREDS-1:0] preds_i,
    input  logic [   MAX_SALU-1:0] cand_pass_i,
    input  logic [   MAX_SALU-1:0] cand_pval_i,
    input  logic                   commit_i,
    output logic                   pass_o     [NUM_SLOTS],
    output logic                   has_vec_o,
    output logic                   push_o,
    output vq_entry_t              entry_o,
    output sreg_wr_t               inc_wr_o   [N_VLS]
);

  vq_entry_t entry;

  sy_vcap u_vcap (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ex_valid_i (ex_valid_i),
      .ex_seq_i   (ex_seq_i),
      .valu_i     (valu_i),
      .vmac_i     (vmac_i),
      .vls_i      (vls_i),
      .s0_value_i (s0_value_i),
      .s1_value_i (s1_value_i),
      .preds_i    (preds_i),
      .cand_pass_i(cand_pass_i),
      .cand_pval_i(cand_pval_i),
      .commit_i   (commit_i),
      .pass_o     (pass_o),
      .has_vec_o  (has_vec_o),
      .push_o     (push_o),
      .entry_o    (entry),
      .inc_wr_o   (inc_wr_o)
  );

  m028_scrub u_scrub (
      .entry_i(entry),
      .entry_o(entry_o)
  );

  // DISPATCHED OPS
  // Only ops that dispatch can place in the EX1 register are applied, which
  // the dispatch part of the proof shows from reset.
  logic [NUM_SLOTS-1:0] decoded;

  m028_decoded #(
      .SLOT(0)
  ) u_valu (
      .vop_i(valu_i),
      .ok_o (decoded[0])
  );

  m028_decoded #(
      .SLOT(1)
  ) u_vmac (
      .vop_i(vmac_i),
      .ok_o (decoded[1])
  );

  for (genvar k = 0; k < N_VLS; k++) begin : g_vls
    m028_decoded #(
        .SLOT(2)
    ) u_vls (
        .vop_i(vls_i[k]),
        .ok_o (decoded[2+k])
    );
  end

  always_comb assume (decoded == '1);

endmodule
