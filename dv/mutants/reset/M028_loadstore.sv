// Vector load-store unit fed with its scalar fields cleared where they are not read.
module m028_loadstore
  import sy_pkg::*;
#(
    parameter bit SCRUB = 1'b0,
    parameter int unsigned VLEN = 128,
    parameter int unsigned DTCM_BYTES = 65536,
    parameter int unsigned DTCM_BANKS = 8,
    parameter int unsigned DTCM_BANK_W = 32,
    localparam int unsigned ADDR_W = $clog2(DTCM_BYTES),
    localparam int unsigned STRIPE = DTCM_BANKS * DTCM_BANK_W / 8,
    localparam int unsigned POS_W = $clog2(STRIPE),
    localparam int unsigned ROW_W = ADDR_W - POS_W
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   issue_i,
    input  vq_op_t                 op_i     [N_VLS],
    input  logic [       VLEN-1:0] sdata_i  [N_VLS],
    input  logic [     VLEN/8-1:0] smask_i  [N_VLS],
    input  logic [      SEQ_W-1:0] seq_i,
    output logic                   ready_o,
    output logic                   vld_we_o [N_VLS],
    output logic [    VREG_AW-1:0] vld_vd_o [N_VLS],
    output logic [       VLEN-1:0] vld_data_o[N_VLS],
    output logic [      SEQ_W-1:0] vld_seq_o[N_VLS],
    output logic [  NUM_VREGS-1:0] pend_mask_o,
    output logic                   busy_o,
    output logic [ DTCM_BANKS-1:0] v_req_o,
    output logic [ DTCM_BANKS-1:0] v_we_o,
    output logic [      ROW_W-1:0] v_row_o  [DTCM_BANKS],
    output logic [DTCM_BANK_W-1:0] v_wdata_o[DTCM_BANKS],
    output logic [DTCM_BANK_W/8-1:0] v_be_o [DTCM_BANKS],
    output logic [      SEQ_W-1:0] v_seq_o,
    input  logic                   v_gnt_i,
    input  logic [DTCM_BANK_W-1:0] v_rdata_i[DTCM_BANKS],
    // views of the registers loaded from the scalar fields
    output logic [POS_W-1:0] view_byte_pos_o[VLEN/8],
    output logic [ROW_W-1:0] view_byte_row_o[VLEN/8],
    output logic [ADDR_W-1:0] view_base_o[N_VLS],
    output logic [ADDR_W-1:0] view_stride_o[N_VLS],
    output logic [DTCM_BANKS-1:0] view_bank_o[N_VLS],
    output logic [ROW_W-1:0] view_row_o[N_VLS][DTCM_BANKS],
    output logic [STRIPE-1:0] view_be_o[N_VLS],
    output logic [POS_W-1:0] view_pos_o[N_VLS],
    output logic [POS_W-1:0] view_v2_pos_o[N_VLS]
);

  vq_op_t op[N_VLS];

  for (genvar k = 0; k < N_VLS; k++) begin : g_op
    vq_op_t scrubbed;

    m028_scrub_op #(
        .SLOT(2)
    ) u_scrub (
        .op_i(op_i[k]),
        .op_o(scrubbed)
    );

    assign op[k] = SCRUB ? scrubbed : op_i[k];
  end

  sy_vlsu #(
      .VLEN       (VLEN),
      .DTCM_BYTES (DTCM_BYTES),
      .DTCM_BANKS (DTCM_BANKS),
      .DTCM_BANK_W(DTCM_BANK_W)
  ) u_vlsu (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .issue_i    (issue_i),
      .op_i       (op),
      .sdata_i    (sdata_i),
      .smask_i    (smask_i),
      .seq_i      (seq_i),
      .ready_o    (ready_o),
      .vld_we_o   (vld_we_o),
      .vld_vd_o   (vld_vd_o),
      .vld_data_o (vld_data_o),
      .vld_seq_o  (vld_seq_o),
      .pend_mask_o(pend_mask_o),
      .busy_o     (busy_o),
      .v_req_o    (v_req_o),
      .v_we_o     (v_we_o),
      .v_row_o    (v_row_o),
      .v_wdata_o  (v_wdata_o),
      .v_be_o     (v_be_o),
      .v_seq_o    (v_seq_o),
      .v_gnt_i    (v_gnt_i),
      .v_rdata_i  (v_rdata_i)
  );

  // PROOF VIEWS
  // Each register loaded from a scalar field is shown only while it is read,
  // and the miter compares these views like any other output.
  assign view_byte_pos_o = u_vlsu.eng_free ? '{default: '0} : u_vlsu.expand_pos;
  assign view_byte_row_o = u_vlsu.eng_free ? '{default: '0} : u_vlsu.expand_row;

  for (genvar k = 0; k < N_VLS; k++) begin : g_view
    logic pending;
    assign pending = u_vlsu.slot_pend_q[k];
    assign view_base_o[k] = pending ? u_vlsu.slot_base_q[k] : '0;
    assign view_stride_o[k] = pending && u_vlsu.slot_strided_q[k] ? u_vlsu.slot_stride_q[k] : '0;
    assign view_bank_o[k] = pending ? u_vlsu.c_bank_q[k] : '0;
    assign view_row_o[k] = pending ? u_vlsu.c_row_q[k] : '{default: '0};
    assign view_be_o[k] = pending ? u_vlsu.c_be_q[k] : '0;
    assign view_pos_o[k] = pending ? u_vlsu.c_pos_q[k] : '0;
    assign view_v2_pos_o[k] = u_vlsu.v2_load_q[k] ? u_vlsu.v2_pos_q[k] : '0;
  end

  // STATE INVARIANTS
  // Induction from an arbitrary state needs these two facts of every state
  // reached from reset. A filling engine holds a fresh strided op, so it never
  // finishes, and pending slots belong to a packet in V1.
  logic engine_state;
  logic packet_state;

  assign engine_state = !u_vlsu.eng_fill_q ||
      (u_vlsu.eng_pend_q == '1 && u_vlsu.eng_sel_q == '0 &&
       u_vlsu.slot_pend_q[u_vlsu.eng_slot_q] && u_vlsu.slot_strided_q[u_vlsu.eng_slot_q]);
  assign packet_state = u_vlsu.v1_valid_q || u_vlsu.slot_pend_q == '0;

  always_comb begin
    assert (engine_state);
    assert (packet_state);
  end

endmodule
