// Vector issue stage fed with its scalar fields cleared where they are not read.
module m028_issue
  import sy_pkg::*;
#(
    parameter bit SCRUB = 1'b0,
    parameter int unsigned VLEN = 128,
    localparam int unsigned VBYTES = VLEN / 8
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  vq_entry_t                   head_i,
    input  logic                        head_valid_i,
    output logic                        pop_o,
    output logic                        vls_issue_o,
    output logic        [   VBYTES-1:0] vls_smask_o       [N_VLS],
    input  logic                        vls_ready_i,
    output logic        [  VREG_AW-1:0] valu_va_o,
    output logic        [  VREG_AW-1:0] valu_vb_o,
    output logic        [  VREG_AW-1:0] vmac_va_o,
    output logic        [  VREG_AW-1:0] vmac_vb_o,
    output logic        [  VREG_AW-1:0] vls_vs_o          [N_VLS],
    output logic        [ LPRED_AW-1:0] valu_lpa_o,
    output logic        [ LPRED_AW-1:0] valu_lpb_o,
    output logic        [ LPRED_AW-1:0] vls_lp_o          [N_VLS],
    input  logic        [     VLEN-1:0] valu_va_data_i,
    input  logic        [     VLEN-1:0] valu_vb_data_i,
    input  logic        [   VBYTES-1:0] valu_lpa_data_i,
    input  logic        [   VBYTES-1:0] valu_lpb_data_i,
    input  logic        [   VBYTES-1:0] vls_lp_data_i     [N_VLS],
    output logic                        alu_valid_o,
    output valu_ctrl_t                  alu_ctrl_o,
    output logic        [     VLEN-1:0] alu_x_o,
    output logic        [     VLEN-1:0] alu_y_o,
    input  logic        [     VLEN-1:0] alu_result_i,
    input  logic        [   VBYTES-1:0] alu_flags_i,
    output logic                        perm_valid_o,
    output logic        [          2:0] perm_major_o,
    output logic        [          6:0] perm_body_o,
    output logic        [     VLEN-1:0] perm_a_o,
    output logic        [     VLEN-1:0] perm_b_o,
    output logic        [   VBYTES-1:0] perm_lpa_o,
    output logic        [   VBYTES-1:0] perm_lpb_o,
    input  logic        [     VLEN-1:0] perm_result_i,
    input  logic        [   VBYTES-1:0] perm_lp_result_i,
    output logic                        valu_we_o,
    output logic        [  VREG_AW-1:0] valu_idx_o,
    output logic        [NUM_VREGS-1:0] valu_sel_o,
    output logic        [     VLEN-1:0] valu_data_o,
    output logic        [    SEQ_W-1:0] valu_seq_o,
    output logic                        lp_we_o,
    output logic        [ LPRED_AW-1:0] lp_idx_o,
    output logic        [   VBYTES-1:0] lp_data_o,
    output logic                        vmac_issue_o,
    input  logic        [NUM_VREGS-1:0] vmac_pend_i,
    input  logic                        vmac_busy_i,
    output logic        [NUM_VREGS-1:0] pend_mask_o,
    output logic                        idle_o,
    output logic                        trc_mac_issue_o,
    // views of the outputs taken from the scalar fields
    output valu_shift_t                 view_shift_o,
    output logic        [     XLEN-1:0] view_scalar_o,
    output logic        [   LANE_W-1:0] view_vmac_scalar_o
);

  vq_entry_t              scrubbed;
  vq_entry_t              head;
  valu_shift_t            alu_shift;
  logic                   shift;
  logic        [XLEN-1:0] perm_scalar;
  logic                   scalar_read;

  m028_scrub u_scrub (
      .entry_i(head_i),
      .entry_o(scrubbed)
  );

  assign head = SCRUB ? scrubbed : head_i;

  sy_vissue_stage #(
      .VLEN(VLEN)
  ) u_stage (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .head_i          (head),
      .head_valid_i    (head_valid_i),
      .pop_o           (pop_o),
      .vls_issue_o     (vls_issue_o),
      .vls_smask_o     (vls_smask_o),
      .vls_ready_i     (vls_ready_i),
      .valu_va_o       (valu_va_o),
      .valu_vb_o       (valu_vb_o),
      .vmac_va_o       (vmac_va_o),
      .vmac_vb_o       (vmac_vb_o),
      .vls_vs_o        (vls_vs_o),
      .valu_lpa_o      (valu_lpa_o),
      .valu_lpb_o      (valu_lpb_o),
      .vls_lp_o        (vls_lp_o),
      .valu_va_data_i  (valu_va_data_i),
      .valu_vb_data_i  (valu_vb_data_i),
      .valu_lpa_data_i (valu_lpa_data_i),
      .valu_lpb_data_i (valu_lpb_data_i),
      .vls_lp_data_i   (vls_lp_data_i),
      .alu_valid_o     (alu_valid_o),
      .alu_ctrl_o      (alu_ctrl_o),
      .alu_shift_o     (alu_shift),
      .alu_x_o         (alu_x_o),
      .alu_y_o         (alu_y_o),
      .alu_result_i    (alu_result_i),
      .alu_flags_i     (alu_flags_i),
      .perm_valid_o    (perm_valid_o),
      .perm_major_o    (perm_major_o),
      .perm_body_o     (perm_body_o),
      .perm_a_o        (perm_a_o),
      .perm_b_o        (perm_b_o),
      .perm_lpa_o      (perm_lpa_o),
      .perm_lpb_o      (perm_lpb_o),
      .perm_scalar_o   (perm_scalar),
      .perm_result_i   (perm_result_i),
      .perm_lp_result_i(perm_lp_result_i),
      .valu_we_o       (valu_we_o),
      .valu_idx_o      (valu_idx_o),
      .valu_sel_o      (valu_sel_o),
      .valu_data_o     (valu_data_o),
      .valu_seq_o      (valu_seq_o),
      .lp_we_o         (lp_we_o),
      .lp_idx_o        (lp_idx_o),
      .lp_data_o       (lp_data_o),
      .vmac_issue_o    (vmac_issue_o),
      .vmac_pend_i     (vmac_pend_i),
      .vmac_busy_i     (vmac_busy_i),
      .pend_mask_o     (pend_mask_o),
      .idle_o          (idle_o),
      .trc_mac_issue_o (trc_mac_issue_o)
  );

  // PROOF VIEWS
  // Each view is shown under exactly the condition in which its unit reads
  // the output, as the valu, permute and mac parts state it on their inputs.
  // The MAC scalar is no stage output. It goes from the head to the MAC as a
  // wire, so its view is taken from the head that the stage sees.
  assign shift = alu_ctrl_o.sel_right || alu_ctrl_o.sel_left;
  assign view_shift_o = shift ? alu_shift : '0;
  assign view_scalar_o = (perm_major_o == MJ_VWIN) ? perm_scalar : '0;
  assign scalar_read = vmac_issue_o && (head.vmac.op.major inside {MJ_VMACS, MJ_VMACB});
  assign view_vmac_scalar_o = scalar_read ? head.vmac.s0[LANE_W-1:0] : '0;

endmodule
