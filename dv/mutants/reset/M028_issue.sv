// Vector issue stage fed with its scalar fields cleared where they are not read.
module m028_issue
  import sy_pkg::*;
#(
    parameter bit SCRUB = 1'b0,
    parameter int unsigned VLEN = 128,
    localparam int unsigned VBYTES = VLEN / 8,
    localparam int unsigned ACC_W = VLEN / 16 * ACC_LANE_W,
    localparam int unsigned WORD_AW = $clog2(VLEN / 32)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  vq_entry_t                 head_i,
    input  logic                      head_valid_i,
    output logic                      pop_o,
    output logic                      vls_issue_o,
    output vq_op_t                    vls_op_o       [N_VLS],
    output logic      [     VLEN-1:0] vls_sdata_o    [N_VLS],
    output logic      [   VBYTES-1:0] vls_smask_o    [N_VLS],
    output logic      [    SEQ_W-1:0] vls_seq_o,
    input  logic                      vls_ready_i,
    input  logic                      vld_we_i       [N_VLS],
    input  logic      [  VREG_AW-1:0] vld_vd_i       [N_VLS],
    input  logic      [     VLEN-1:0] vld_data_i     [N_VLS],
    input  logic      [    SEQ_W-1:0] vld_seq_i      [N_VLS],
    input  logic                      vext_req_i,
    input  logic      [  VREG_AW-1:0] vext_vs_i,
    input  logic      [  WORD_AW-1:0] vext_word_i,
    output logic      [     XLEN-1:0] vext_data_o,
    output logic      [NUM_VREGS-1:0] pend_mask_o,
    output logic                      idle_o,
    output logic                      trc_mac_issue_o,
    output logic                      trc_vreg_we_o  [    4],
    output logic      [  VREG_AW-1:0] trc_vreg_idx_o [    4],
    output logic      [     VLEN-1:0] trc_vreg_data_o[    4],
    output logic      [    SEQ_W-1:0] trc_vreg_seq_o [    4],
    output logic                      trc_lp_we_o,
    output logic      [ LPRED_AW-1:0] trc_lp_idx_o,
    output logic      [   VBYTES-1:0] trc_lp_data_o,
    output logic      [    SEQ_W-1:0] trc_lp_seq_o,
    output logic                      trc_acc_we_o,
    output logic      [   ACC_AW-1:0] trc_acc_idx_o,
    output logic      [    ACC_W-1:0] trc_acc_data_o,
    output logic      [    SEQ_W-1:0] trc_acc_seq_o,
    // views of the registers loaded from the scalar fields
    output logic      [     XLEN-1:0] view_scalar_o,
    output valu_shift_t               view_shift_o
);

  vq_entry_t scrubbed;
  vq_entry_t head;
  vq_op_t    vls_op [N_VLS];

  m028_scrub u_scrub (
      .entry_i(head_i),
      .entry_o(scrubbed)
  );

  assign head = SCRUB ? scrubbed : head_i;

  sy_vissue #(
      .VLEN(VLEN)
  ) u_vissue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .head_i         (head),
      .head_valid_i   (head_valid_i),
      .pop_o          (pop_o),
      .vls_issue_o    (vls_issue_o),
      .vls_op_o       (vls_op),
      .vls_sdata_o    (vls_sdata_o),
      .vls_smask_o    (vls_smask_o),
      .vls_seq_o      (vls_seq_o),
      .vls_ready_i    (vls_ready_i),
      .vld_we_i       (vld_we_i),
      .vld_vd_i       (vld_vd_i),
      .vld_data_i     (vld_data_i),
      .vld_seq_i      (vld_seq_i),
      .vext_req_i     (vext_req_i),
      .vext_vs_i      (vext_vs_i),
      .vext_word_i    (vext_word_i),
      .vext_data_o    (vext_data_o),
      .pend_mask_o    (pend_mask_o),
      .idle_o         (idle_o),
      .trc_mac_issue_o(trc_mac_issue_o),
      .trc_vreg_we_o  (trc_vreg_we_o),
      .trc_vreg_idx_o (trc_vreg_idx_o),
      .trc_vreg_data_o(trc_vreg_data_o),
      .trc_vreg_seq_o (trc_vreg_seq_o),
      .trc_lp_we_o    (trc_lp_we_o),
      .trc_lp_idx_o   (trc_lp_idx_o),
      .trc_lp_data_o  (trc_lp_data_o),
      .trc_lp_seq_o   (trc_lp_seq_o),
      .trc_acc_we_o   (trc_acc_we_o),
      .trc_acc_idx_o  (trc_acc_idx_o),
      .trc_acc_data_o (trc_acc_data_o),
      .trc_acc_seq_o  (trc_acc_seq_o)
  );

  // The load-store ops leave with the same fields cleared on both sides.
  for (genvar k = 0; k < N_VLS; k++) begin : g_vls
    m028_scrub_op #(
        .SLOT(2)
    ) u_scrub_vls (
        .op_i(vls_op[k]),
        .op_o(vls_op_o[k])
    );
  end

  // PROOF VIEWS
  // The V1 scalar is read only by VWIN, and the shift masks only by shifts.
  logic         window;
  logic         shift;
  valu_ctrl_t   alu_ctrl;

  assign window = u_vissue.v1_dec_q.perm && u_vissue.v1_major_q == MJ_VWIN;
  assign alu_ctrl = u_vissue.v1_alu_ctrl_q;
  assign shift = alu_ctrl.sel_right || alu_ctrl.sel_left;
  assign view_scalar_o = window ? u_vissue.v1_scalar_q : '0;
  assign view_shift_o = shift ? u_vissue.v1_alu_shift_q : '0;

endmodule
