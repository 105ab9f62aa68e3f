// Vector issue under the prover, with the queue head and the load-store ready left free.
module sy_vissue_env
  import sy_pkg::*;
#(
    parameter int unsigned VLEN = 64
) (
    input logic      clk_i,
    input logic      rst_ni,
    input vq_entry_t head,
    input logic      head_valid,
    input logic      vls_ready
);

  // RESET
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  ResetFirst : assume property (@(posedge clk_i) !first_q || !rst_ni);

  // DEVICE
  logic                 pop;
  logic                 vls_issue;
  logic                 vld_we   [N_VLS];
  logic [  VREG_AW-1:0] vld_vd   [N_VLS];
  logic [     VLEN-1:0] vld_data [N_VLS];
  logic [    SEQ_W-1:0] vld_seq  [N_VLS];

  assign vld_we   = '{default: 1'b0};
  assign vld_vd   = '{default: '0};
  assign vld_data = '{default: '0};
  assign vld_seq  = '{default: '0};

  sy_vissue #(
      .VLEN(VLEN)
  ) u_vissue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .head_i         (head),
      .head_valid_i   (head_valid),
      .pop_o          (pop),
      .vls_issue_o    (vls_issue),
      .vls_op_o       (),
      .vls_sdata_o    (),
      .vls_smask_o    (),
      .vls_seq_o      (),
      .vls_ready_i    (vls_ready),
      .vld_we_i       (vld_we),
      .vld_vd_i       (vld_vd),
      .vld_data_i     (vld_data),
      .vld_seq_i      (vld_seq),
      .vext_req_i     (1'b0),
      .vext_vs_i      ('0),
      .vext_word_i    ('0),
      .vext_data_o    (),
      .pend_mask_o    (),
      .idle_o         (),
      .trc_mac_issue_o(),
      .trc_vreg_we_o  (),
      .trc_vreg_idx_o (),
      .trc_vreg_data_o(),
      .trc_vreg_seq_o (),
      .trc_lp_we_o    (),
      .trc_lp_idx_o   (),
      .trc_lp_data_o  (),
      .trc_lp_seq_o   (),
      .trc_acc_we_o   (),
      .trc_acc_idx_o  (),
      .trc_acc_data_o (),
      .trc_acc_seq_o  ()
  );

  // BOUNDS
  // Only the issue rule applies here. Every cycle is given as a bank wait
  // and the queue is never full, so the counted bounds hold trivially.
  tb_vdrain_checks #(
      .VLEN      (VLEN),
      .DTCM_BANKS(1)
  ) u_checks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .vq_full_i   (1'b0),
      .head_valid_i(head_valid),
      .pop_i       (pop),
      .head_vls_i  (head.vls[0].live || head.vls[1].live),
      .vls_issue_i (vls_issue),
      .vls_ready_i (vls_ready),
      .v_req_i     (1'b1),
      .v_gnt_i     (1'b0)
  );

endmodule
