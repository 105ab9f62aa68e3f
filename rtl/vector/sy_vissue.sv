// Vector issue stage with the vector and lane-predicate register files and the VALU and VMAC pipes.
`include "sy_assert.svh"

module sy_vissue
  import sy_pkg::*;
#(
    parameter int unsigned VLEN = 128,
    localparam int unsigned VBYTES = VLEN / 8,
    localparam int unsigned MAC_LANES = VLEN / 16,
    localparam int unsigned ACC_W = MAC_LANES * ACC_LANE_W,
    localparam int unsigned WORD_AW = $clog2(VLEN / 32)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // vector queue
    input  vq_entry_t                 head_i,
    input  logic                      head_valid_i,
    output logic                      pop_o,
    // vector load-store issue
    output logic                      vls_issue_o,
    output vq_op_t                    vls_op_o       [N_VLS],
    output logic      [     VLEN-1:0] vls_sdata_o    [N_VLS],
    output logic      [   VBYTES-1:0] vls_smask_o    [N_VLS],
    output logic      [    SEQ_W-1:0] vls_seq_o,
    input  logic                      vls_ready_i,
    // vector load write-back
    input  logic                      vld_we_i       [N_VLS],
    input  logic      [  VREG_AW-1:0] vld_vd_i       [N_VLS],
    input  logic      [     VLEN-1:0] vld_data_i     [N_VLS],
    input  logic      [    SEQ_W-1:0] vld_seq_i      [N_VLS],
    // lane extract for the scalar side
    input  logic                      vext_req_i,
    input  logic      [  VREG_AW-1:0] vext_vs_i,
    input  logic      [  WORD_AW-1:0] vext_word_i,
    output logic      [     XLEN-1:0] vext_data_o,
    // status
    output logic      [NUM_VREGS-1:0] pend_mask_o,
    output logic                      idle_o,
    output logic                      trc_mac_issue_o,
    // trace: vector register ports VALU, VMAC, VLD0, VLD1
    output logic                      trc_vreg_we_o  [    4],
    output logic      [  VREG_AW-1:0] trc_vreg_idx_o [    4],
    output logic      [     VLEN-1:0] trc_vreg_data_o[    4],
    output logic      [    SEQ_W-1:0] trc_vreg_seq_o [    4],
    // trace: lane predicate and accumulator ports
    output logic                      trc_lp_we_o,
    output logic      [ LPRED_AW-1:0] trc_lp_idx_o,
    output logic      [   VBYTES-1:0] trc_lp_data_o,
    output logic      [    SEQ_W-1:0] trc_lp_seq_o,
    output logic                      trc_acc_we_o,
    output logic      [   ACC_AW-1:0] trc_acc_idx_o,
    output logic      [    ACC_W-1:0] trc_acc_data_o,
    output logic      [    SEQ_W-1:0] trc_acc_seq_o
);

  localparam int unsigned N_VWR = 4;
  localparam int unsigned WR_VALU = 0;
  localparam int unsigned WR_VMAC = 1;
  localparam int unsigned WR_VLD0 = 2;

  // LOAD-STORE OPS
  // The queue head goes to the load-store unit straight from the input, not
  // through the issue stage, because a wire across that block alone misses
  // hold in its own layout.
  for (genvar k = 0; k < N_VLS; k++) begin : g_vls_op
    assign vls_op_o[k] = head_i.vls[k];
  end

  assign vls_seq_o = head_i.seq;

  // ISSUE STAGE (VR TO V1)
  logic [VREG_AW-1:0] valu_va;
  logic [VREG_AW-1:0] valu_vb;
  logic [VREG_AW-1:0] vmac_va;
  logic [VREG_AW-1:0] vmac_vb;
  logic [VREG_AW-1:0] vls_vs[N_VLS];
  logic [LPRED_AW-1:0] valu_lpa;
  logic [LPRED_AW-1:0] valu_lpb;
  logic [LPRED_AW-1:0] vls_lp[N_VLS];
  logic [VLEN-1:0] valu_va_data;
  logic [VLEN-1:0] valu_vb_data;
  logic [VLEN-1:0] vmac_va_data;
  logic [VLEN-1:0] vmac_vb_data;
  logic [VBYTES-1:0] valu_lpa_data;
  logic [VBYTES-1:0] valu_lpb_data;
  logic [VBYTES-1:0] vls_lp_data[N_VLS];

  logic alu_valid;
  valu_ctrl_t alu_ctrl;
  valu_shift_t alu_shift;
  logic [VLEN-1:0] alu_x;
  logic [VLEN-1:0] alu_y;
  logic [VLEN-1:0] alu_result;
  logic [VBYTES-1:0] alu_flags;

  logic perm_valid;
  logic [2:0] perm_major;
  logic [6:0] perm_body;
  logic [VLEN-1:0] perm_a;
  logic [VLEN-1:0] perm_b;
  logic [VBYTES-1:0] perm_lpa;
  logic [VBYTES-1:0] perm_lpb;
  logic [XLEN-1:0] perm_scalar;
  logic [VLEN-1:0] perm_result;
  logic [VBYTES-1:0] perm_lp_result;

  logic wr_we[N_VWR];
  logic [VREG_AW-1:0] wr_idx[N_VWR];
  logic [VLEN-1:0] wr_data[N_VWR];
  logic [SEQ_W-1:0] wr_seq[N_VWR];
  logic [NUM_VREGS-1:0] valu_sel;

  logic lp_we;
  logic [LPRED_AW-1:0] lp_idx;
  logic [VBYTES-1:0] lp_data;

  logic vmac_issue;
  logic [NUM_VREGS-1:0] vmac_pend;
  logic vmac_busy;

  sy_vissue_stage #(
      .VLEN(VLEN)
  ) u_stage (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .head_i          (head_i),
      .head_valid_i    (head_valid_i),
      .pop_o           (pop_o),
      .vls_issue_o     (vls_issue_o),
      .vls_smask_o     (vls_smask_o),
      .vls_ready_i     (vls_ready_i),
      .valu_va_o       (valu_va),
      .valu_vb_o       (valu_vb),
      .vmac_va_o       (vmac_va),
      .vmac_vb_o       (vmac_vb),
      .vls_vs_o        (vls_vs),
      .valu_lpa_o      (valu_lpa),
      .valu_lpb_o      (valu_lpb),
      .vls_lp_o        (vls_lp),
      .valu_va_data_i  (valu_va_data),
      .valu_vb_data_i  (valu_vb_data),
      .valu_lpa_data_i (valu_lpa_data),
      .valu_lpb_data_i (valu_lpb_data),
      .vls_lp_data_i   (vls_lp_data),
      .alu_valid_o     (alu_valid),
      .alu_ctrl_o      (alu_ctrl),
      .alu_shift_o     (alu_shift),
      .alu_x_o         (alu_x),
      .alu_y_o         (alu_y),
      .alu_result_i    (alu_result),
      .alu_flags_i     (alu_flags),
      .perm_valid_o    (perm_valid),
      .perm_major_o    (perm_major),
      .perm_body_o     (perm_body),
      .perm_a_o        (perm_a),
      .perm_b_o        (perm_b),
      .perm_lpa_o      (perm_lpa),
      .perm_lpb_o      (perm_lpb),
      .perm_scalar_o   (perm_scalar),
      .perm_result_i   (perm_result),
      .perm_lp_result_i(perm_lp_result),
      .valu_we_o       (wr_we[WR_VALU]),
      .valu_idx_o      (wr_idx[WR_VALU]),
      .valu_sel_o      (valu_sel),
      .valu_data_o     (wr_data[WR_VALU]),
      .valu_seq_o      (wr_seq[WR_VALU]),
      .lp_we_o         (lp_we),
      .lp_idx_o        (lp_idx),
      .lp_data_o       (lp_data),
      .vmac_issue_o    (vmac_issue),
      .vmac_pend_i     (vmac_pend),
      .vmac_busy_i     (vmac_busy),
      .pend_mask_o     (pend_mask_o),
      .idle_o          (idle_o),
      .trc_mac_issue_o (trc_mac_issue_o)
  );

  // REGISTER FILES
  sy_vissue_rf #(
      .VLEN(VLEN)
  ) u_rf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valu_sel_i     (valu_sel),
      .valu_data_i    (wr_data[WR_VALU]),
      .vmac_we_i      (wr_we[WR_VMAC]),
      .vmac_idx_i     (wr_idx[WR_VMAC]),
      .vmac_data_i    (wr_data[WR_VMAC]),
      .vld_we_i       (vld_we_i),
      .vld_vd_i       (vld_vd_i),
      .vld_data_i     (vld_data_i),
      .valu_va_i      (valu_va),
      .valu_vb_i      (valu_vb),
      .vmac_va_i      (vmac_va),
      .vmac_vb_i      (vmac_vb),
      .vls_vs_i       (vls_vs),
      .valu_va_data_o (valu_va_data),
      .valu_vb_data_o (valu_vb_data),
      .vmac_va_data_o (vmac_va_data),
      .vmac_vb_data_o (vmac_vb_data),
      .vls_vs_data_o  (vls_sdata_o),
      .lp_we_i        (lp_we),
      .lp_idx_i       (lp_idx),
      .lp_data_i      (lp_data),
      .valu_lpa_i     (valu_lpa),
      .valu_lpb_i     (valu_lpb),
      .vls_lp_i       (vls_lp),
      .valu_lpa_data_o(valu_lpa_data),
      .valu_lpb_data_o(valu_lpb_data),
      .vls_lp_data_o  (vls_lp_data),
      .vext_req_i     (vext_req_i),
      .vext_vs_i      (vext_vs_i),
      .vext_word_i    (vext_word_i),
      .vext_data_o    (vext_data_o)
  );

  // VALU AND PERMUTE (V1)
  sy_valu #(
      .VLEN(VLEN)
  ) u_valu (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (alu_valid),
      .ctrl_i  (alu_ctrl),
      .shift_i (alu_shift),
      .x_i     (alu_x),
      .y_i     (alu_y),
      .result_o(alu_result),
      .flags_o (alu_flags)
  );

  sy_vperm #(
      .VLEN(VLEN)
  ) u_vperm (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (perm_valid),
      .major_i    (perm_major),
      .body_i     (perm_body),
      .a_i        (perm_a),
      .b_i        (perm_b),
      .lpa_i      (perm_lpa),
      .lpb_i      (perm_lpb),
      .scalar_i   (perm_scalar),
      .result_o   (perm_result),
      .lp_result_o(perm_lp_result)
  );

  // VMAC (V1 TO V3)
  sy_vmac #(
      .VLEN(VLEN)
  ) u_vmac (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .issue_i    (vmac_issue),
      .major_i    (head_i.vmac.op.major),
      .body_i     (head_i.vmac.op.body),
      .a_i        (vmac_va_data),
      .b_i        (vmac_vb_data),
      .scalar_i   (head_i.vmac.s0[LANE_W-1:0]),
      .seq_i      (head_i.seq),
      .vreg_we_o  (wr_we[WR_VMAC]),
      .vreg_idx_o (wr_idx[WR_VMAC]),
      .vreg_data_o(wr_data[WR_VMAC]),
      .vreg_seq_o (wr_seq[WR_VMAC]),
      .acc_we_o   (trc_acc_we_o),
      .acc_idx_o  (trc_acc_idx_o),
      .acc_data_o (trc_acc_data_o),
      .acc_seq_o  (trc_acc_seq_o),
      .pend_mask_o(vmac_pend),
      .busy_o     (vmac_busy)
  );

  // VECTOR LOAD WRITE-BACK
  for (genvar k = 0; k < N_VLS; k++) begin : g_vls
    assign wr_we[WR_VLD0+k]   = vld_we_i[k];
    assign wr_idx[WR_VLD0+k]  = vld_vd_i[k];
    assign wr_data[WR_VLD0+k] = vld_data_i[k];
    assign wr_seq[WR_VLD0+k]  = vld_seq_i[k];
  end

  // TRACE
  for (genvar p = 0; p < N_VWR; p++) begin : g_trace
    assign trc_vreg_we_o[p]   = wr_we[p];
    assign trc_vreg_idx_o[p]  = wr_idx[p];
    assign trc_vreg_data_o[p] = wr_data[p];
    assign trc_vreg_seq_o[p]  = wr_seq[p];
  end

  assign trc_lp_we_o   = lp_we;
  assign trc_lp_idx_o  = lp_idx;
  assign trc_lp_data_o = lp_data;
  assign trc_lp_seq_o  = wr_seq[WR_VALU];

endmodule
