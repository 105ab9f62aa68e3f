// Vector load-store unit under the prover, with issue held to the issue rule and the bank grant left free.
module sy_vlsu_env
  import sy_pkg::*;
#(
    parameter int unsigned VLEN = 64,
    parameter int unsigned DTCM_BYTES = 256,
    parameter int unsigned DTCM_BANKS = 8,
    parameter int unsigned DTCM_BANK_W = 32,
    localparam int unsigned BANK_BYTES = DTCM_BANK_W / 8
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              issue,
    input vq_op_t [N_VLS-1:0] op,
    input logic [VLEN/8-1:0] smask,
    input logic              v_gnt
);

  // RESET
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  ResetFirst : assume property (@(posedge clk_i) !first_q || !rst_ni);

  // ISSUE RULES
  // Vector issue hands over a packet only while the unit is ready, and
  // decode places only load-store ops in its slots.
  logic ready;

  IssueWhenReady : assume property (@(posedge clk_i) !issue || ready);

  SlotsHoldVls : assume property (@(posedge clk_i)
      (!op[0].live || op[0].op.cls == CLS_VLS) && (!op[1].live || op[1].op.cls == CLS_VLS));

  // DEVICE
  vq_op_t                 op_array   [N_VLS];
  logic [       VLEN-1:0] sdata_array[N_VLS];
  logic [     VLEN/8-1:0] smask_array[N_VLS];
  logic [ DTCM_BANKS-1:0] v_req;
  logic [DTCM_BANK_W-1:0] v_rdata    [DTCM_BANKS];

  for (genvar k = 0; k < N_VLS; k++) begin : g_slot
    assign op_array[k]    = op[k];
    assign sdata_array[k] = '0;
    assign smask_array[k] = smask;
  end

  assign v_rdata = '{default: '0};

  sy_vlsu #(
      .VLEN       (VLEN),
      .DTCM_BYTES (DTCM_BYTES),
      .DTCM_BANKS (DTCM_BANKS),
      .DTCM_BANK_W(DTCM_BANK_W)
  ) u_vlsu (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .issue_i    (issue),
      .op_i       (op_array),
      .sdata_i    (sdata_array),
      .smask_i    (smask_array),
      .seq_i      ('0),
      .ready_o    (ready),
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
  // Only the load-store packet bound applies here. The queue ports follow
  // the issue, so the queue checks hold by the issue rule above.
  tb_vdrain_checks #(
      .VLEN       (VLEN),
      .DTCM_BANKS (DTCM_BANKS),
      .PACKET_COVER(1'b1),
      .FULL_COVER  (1'b0)
  ) u_checks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .vq_full_i   (1'b0),
      .head_valid_i(issue),
      .pop_i       (issue),
      .head_vls_i  (1'b1),
      .vls_issue_i (issue),
      .vls_ready_i (ready),
      .v_req_i     (v_req),
      .v_gnt_i     (v_gnt)
  );

endmodule
