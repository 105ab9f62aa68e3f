// Vector side from operand capture to the DTCM bank ports, fed by decoded ops.
module m028_side
  import sy_pkg::*;
#(
    parameter int unsigned VLEN = 128,
    parameter int unsigned VQ_DEPTH = 2,
    parameter int unsigned DTCM_BYTES = 65536,
    parameter int unsigned DTCM_BANKS = 8,
    parameter int unsigned DTCM_BANK_W = 32,
    localparam int unsigned NUM_SLOTS = 2 + N_VLS,
    localparam int unsigned ROW_W = $clog2(DTCM_BYTES) - $clog2(DTCM_BANK_W / 8) - $clog2(DTCM_BANKS)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  ex_valid_i,
    input  logic        [              SEQ_W-1:0] ex_seq_i,
    input  logic        [          NUM_SLOTS-1:0] op_valid_i,
    input  op_t                                   op_i            [NUM_SLOTS],
    input  logic        [           MAX_SALU-1:0] guard_cand_i    [NUM_SLOTS],
    input  logic        [           MAX_SALU-1:0] s0_cand_i       [NUM_SLOTS],
    input  logic        [               XLEN-1:0] s0_value_i      [NUM_SLOTS],
    input  logic        [               XLEN-1:0] s1_value_i      [NUM_SLOTS],
    input  logic        [          NUM_PREDS-1:0] preds_i,
    input  logic        [           MAX_SALU-1:0] cand_pass_i,
    input  logic        [           MAX_SALU-1:0] cand_pval_i,
    input  logic                                  commit_i,
    input  logic                                  vext_req_i,
    input  logic        [            VREG_AW-1:0] vext_vs_i,
    input  logic        [  $clog2(VLEN / 32)-1:0] vext_word_i,
    input  logic                                  v_gnt_i,
    input  logic        [        DTCM_BANK_W-1:0] v_rdata_i       [DTCM_BANKS],
    output logic                                  pass_o          [NUM_SLOTS],
    output logic                                  push_o,
    output sreg_wr_t                              inc_wr_o        [N_VLS],
    output logic                                  full_o,
    output logic        [$clog2(VQ_DEPTH + 1)-1:0] free_o,
    output logic        [          NUM_VREGS-1:0] queue_pend_o,
    output logic                                  mem_pend_o,
    output logic                                  empty_o,
    output logic        [               XLEN-1:0] vext_data_o,
    output logic        [          NUM_VREGS-1:0] issue_pend_o,
    output logic                                  issue_idle_o,
    output logic                                  mac_issue_o,
    output logic                                  vreg_we_o       [4],
    output logic        [            VREG_AW-1:0] vreg_idx_o      [4],
    output logic        [               VLEN-1:0] vreg_data_o     [4],
    output logic                                  lp_we_o,
    output logic        [           LPRED_AW-1:0] lp_idx_o,
    output logic        [             VLEN/8-1:0] lp_data_o,
    output logic                                  acc_we_o,
    output logic        [             ACC_AW-1:0] acc_idx_o,
    output logic        [VLEN / 16 * ACC_LANE_W-1:0] acc_data_o,
    output logic        [          NUM_VREGS-1:0] vlsu_pend_o,
    output logic                                  vlsu_busy_o,
    output logic        [         DTCM_BANKS-1:0] v_req_o,
    output logic        [         DTCM_BANKS-1:0] v_we_o,
    output logic        [              ROW_W-1:0] v_row_o         [DTCM_BANKS],
    output logic        [        DTCM_BANK_W-1:0] v_wdata_o       [DTCM_BANKS],
    output logic        [      DTCM_BANK_W/8-1:0] v_be_o          [DTCM_BANKS]
);

  // DECODED OPS
  // Slot order: VALU, VMAC, then the load-store slots. A slot holds an op of
  // its own class or nothing, and an undefined op makes the packet illegal,
  // so that it never commits.
  vop_t vop[NUM_SLOTS];
  logic [NUM_SLOTS-1:0] undefined;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_decode
    vop_t decoded;
    logic is_valu;
    logic is_vmac;
    logic is_vls;
    logic own_class;

    sy_decode u_decode (
        .valid_i  (op_valid_i[s]),
        .op_i     (op_i[s]),
        .is_salu_o(),
        .is_ctl_o (),
        .is_sls_o (),
        .is_valu_o(is_valu),
        .is_vmac_o(is_vmac),
        .is_vls_o (is_vls),
        .undef_o  (undefined[s]),
        .branch_o (),
        .sync_o   (),
        .mem_o    (),
        .salu_o   (),
        .ctl_o    (),
        .sls_o    (),
        .vop_o    (decoded)
    );

    assign own_class = (s == 0) ? is_valu : (s == 1) ? is_vmac : is_vls;

    always_comb begin
      vop[s] = own_class ? decoded : '0;
      vop[s].guard.cand = guard_cand_i[s];
      vop[s].s0_cand = s0_cand_i[s];
    end
  end

  // CAPTURE AND QUEUE
  logic commit;
  logic has_vec;
  vq_entry_t entry;
  vq_entry_t head;
  logic head_valid;
  logic pop;
  vop_t vls_ops[N_VLS];

  assign commit = commit_i && !(|(undefined & op_valid_i));

  for (genvar k = 0; k < N_VLS; k++) begin : g_vls
    assign vls_ops[k] = vop[2+k];
  end

  sy_vcap u_vcap (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ex_valid_i (ex_valid_i),
      .ex_seq_i   (ex_seq_i),
      .valu_i     (vop[0]),
      .vmac_i     (vop[1]),
      .vls_i      ({vls_ops[1], vls_ops[0]}),
      .s0_value_i (s0_value_i),
      .s1_value_i (s1_value_i),
      .preds_i    (preds_i),
      .cand_pass_i(cand_pass_i),
      .cand_pval_i(cand_pval_i),
      .commit_i   (commit),
      .pass_o     (pass_o),
      .has_vec_o  (has_vec),
      .push_o     (push_o),
      .entry_o    (entry),
      .inc_wr_o   (inc_wr_o)
  );

  sy_vq #(
      .VQ_DEPTH(VQ_DEPTH)
  ) u_vq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push_o),
      .entry_i     (entry),
      .full_o      (full_o),
      .free_o      (free_o),
      .head_o      (head),
      .head_valid_o(head_valid),
      .pop_i       (pop),
      .pend_mask_o (queue_pend_o),
      .mem_pend_o  (mem_pend_o),
      .empty_o     (empty_o)
  );

  // ISSUE AND LOAD-STORE
  logic vls_issue;
  vq_op_t vls_op[N_VLS];
  logic [VLEN-1:0] vls_sdata[N_VLS];
  logic [VLEN/8-1:0] vls_smask[N_VLS];
  logic [SEQ_W-1:0] vls_seq;
  logic vls_ready;
  logic vld_we[N_VLS];
  logic [VREG_AW-1:0] vld_vd[N_VLS];
  logic [VLEN-1:0] vld_data[N_VLS];
  logic [SEQ_W-1:0] vld_seq[N_VLS];
  logic [SEQ_W-1:0] vreg_seq[4];
  logic [SEQ_W-1:0] lp_seq;
  logic [SEQ_W-1:0] acc_seq;
  logic [SEQ_W-1:0] v_seq;

  sy_vissue #(
      .VLEN(VLEN)
  ) u_vissue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .head_i         (head),
      .head_valid_i   (head_valid),
      .pop_o          (pop),
      .vls_issue_o    (vls_issue),
      .vls_op_o       (vls_op),
      .vls_sdata_o    (vls_sdata),
      .vls_smask_o    (vls_smask),
      .vls_seq_o      (vls_seq),
      .vls_ready_i    (vls_ready),
      .vld_we_i       (vld_we),
      .vld_vd_i       (vld_vd),
      .vld_data_i     (vld_data),
      .vld_seq_i      (vld_seq),
      .vext_req_i     (vext_req_i),
      .vext_vs_i      (vext_vs_i),
      .vext_word_i    (vext_word_i),
      .vext_data_o    (vext_data_o),
      .pend_mask_o    (issue_pend_o),
      .idle_o         (issue_idle_o),
      .trc_mac_issue_o(mac_issue_o),
      .trc_vreg_we_o  (vreg_we_o),
      .trc_vreg_idx_o (vreg_idx_o),
      .trc_vreg_data_o(vreg_data_o),
      .trc_vreg_seq_o (vreg_seq),
      .trc_lp_we_o    (lp_we_o),
      .trc_lp_idx_o   (lp_idx_o),
      .trc_lp_data_o  (lp_data_o),
      .trc_lp_seq_o   (lp_seq),
      .trc_acc_we_o   (acc_we_o),
      .trc_acc_idx_o  (acc_idx_o),
      .trc_acc_data_o (acc_data_o),
      .trc_acc_seq_o  (acc_seq)
  );

  sy_vlsu #(
      .VLEN       (VLEN),
      .DTCM_BYTES (DTCM_BYTES),
      .DTCM_BANKS (DTCM_BANKS),
      .DTCM_BANK_W(DTCM_BANK_W)
  ) u_vlsu (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .issue_i    (vls_issue),
      .op_i       (vls_op),
      .sdata_i    (vls_sdata),
      .smask_i    (vls_smask),
      .seq_i      (vls_seq),
      .ready_o    (vls_ready),
      .vld_we_o   (vld_we),
      .vld_vd_o   (vld_vd),
      .vld_data_o (vld_data),
      .vld_seq_o  (vld_seq),
      .pend_mask_o(vlsu_pend_o),
      .busy_o     (vlsu_busy_o),
      .v_req_o    (v_req_o),
      .v_we_o     (v_we_o),
      .v_row_o    (v_row_o),
      .v_wdata_o  (v_wdata_o),
      .v_be_o     (v_be_o),
      .v_seq_o    (v_seq),
      .v_gnt_i    (v_gnt_i),
      .v_rdata_i  (v_rdata_i)
  );

endmodule
