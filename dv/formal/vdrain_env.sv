// Vector queue and vector load-store unit under the prover, joined by the issue rule, with the bank grant left free.
module sy_vdrain_env
  import sy_pkg::*;
#(
    parameter int unsigned VLEN = 64,
    parameter int unsigned VQ_DEPTH = 1,
    parameter int unsigned DTCM_BYTES = 256,
    parameter int unsigned DTCM_BANKS = 8,
    parameter int unsigned DTCM_BANK_W = 32
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      push,
    input vq_entry_t entry,
    input logic      v_gnt
);

  // RESET
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  ResetFirst : assume property (@(posedge clk_i) !first_q || !rst_ni);

  // ENQUEUE RULES
  // Decode places only load-store ops in the load-store slots. Addresses,
  // strides, sizes and masks stay free.
  VlsSlotsHoldVls : assume property (@(posedge clk_i)
      (!entry.vls[0].live || entry.vls[0].op.cls == CLS_VLS) &&
      (!entry.vls[1].live || entry.vls[1].op.cls == CLS_VLS));

  // QUEUE
  logic                 vq_full;
  vq_entry_t            head;
  logic                 head_valid;
  logic                 pop;

  sy_vq #(
      .VQ_DEPTH(VQ_DEPTH)
  ) u_vq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push),
      .entry_i     (entry),
      .full_o      (vq_full),
      .free_o      (),
      .head_o      (head),
      .head_valid_o(head_valid),
      .pop_i       (pop),
      .pend_mask_o (),
      .mem_pend_o  (),
      .empty_o     ()
  );

  // ISSUE
  // The issue rule of sy_vissue, which the vissue proof shows at its ports.
  logic                 vls_issue;
  vq_op_t               vls_op   [N_VLS];
  logic [     VLEN-1:0] vls_sdata[N_VLS];
  logic [   VLEN/8-1:0] vls_smask[N_VLS];
  logic                 vls_ready;
  logic                 head_vls;

  assign head_vls  = head.vls[0].live || head.vls[1].live;
  assign pop       = head_valid && vls_ready;
  assign vls_issue = pop && head_vls;

  for (genvar k = 0; k < N_VLS; k++) begin : g_slot
    assign vls_op[k]    = head.vls[k];
    assign vls_sdata[k] = '0;
    assign vls_smask[k] = '1;
  end

  // LOAD-STORE
  logic [DTCM_BANKS-1:0] v_req;
  logic [DTCM_BANK_W-1:0] v_rdata[DTCM_BANKS];

  assign v_rdata = '{default: '0};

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
      .seq_i      ('0),
      .ready_o    (vls_ready),
      .vld_we_o   (),
      .vld_vd_o   (),
      .vld_data_o (),
      .vld_seq_o  (),
      .pend_mask_o(),
      .busy_o     (),
      .v_req_o    (v_req),
      .v_we_o     (),
      .v_row_o    (),
      .v_wdata_o  (),
      .v_be_o     (),
      .v_seq_o    (),
      .v_gnt_i    (v_gnt),
      .v_rdata_i  (v_rdata)
  );

  // BOUNDS
  tb_vdrain_checks #(
      .VLEN       (VLEN),
      .DTCM_BANKS (DTCM_BANKS),
      .PACKET_COVER(1'b0),
      .FULL_COVER  (1'b1)
  ) u_checks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .vq_full_i   (vq_full),
      .head_valid_i(head_valid),
      .pop_i       (pop),
      .head_vls_i  (head_vls),
      .vls_issue_i (vls_issue),
      .vls_ready_i (vls_ready),
      .v_req_i     (v_req),
      .v_gnt_i     (v_gnt)
  );

endmodule
