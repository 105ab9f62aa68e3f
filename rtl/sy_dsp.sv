// Stackyard-DSP core top level.
module sy_dsp
  import sy_pkg::*;
#(
    parameter int unsigned ISSUE_W = 4,
    parameter int unsigned VLEN = 128,
    parameter int unsigned N_SALU = 1,
    parameter int unsigned VQ_DEPTH = 8,
    parameter int unsigned ITCM_BYTES = 32768,
    parameter int unsigned DTCM_BYTES = 65536,
    parameter int unsigned DTCM_BANKS = 8,
    parameter int unsigned DTCM_BANK_W = 32
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic               [    XLEN-1:0] boot_addr_i,
    input  logic                              run_i,
    input  logic                              step_i,
    input  logic               [   IRQ_N-1:0] irq_i,
    input  logic                              nmi_i,
    output logic                              irq_ack_o,
    output logic               [IRQ_ID_W-1:0] irq_ack_id_o,
    output logic                              halted_o,
    output logic                              exc_valid_o,
    output logic               [ CAUSE_W-1:0] exc_cause_o,
    input  sy_axi_pkg::s_req_t                s_axi_req_i,
    output sy_axi_pkg::s_rsp_t                s_axi_rsp_o,
    output sy_axi_pkg::m_req_t                m_axi_req_o,
    input  sy_axi_pkg::m_rsp_t                m_axi_rsp_i
);

  localparam int unsigned NUM_SLOTS = 2 + N_VLS;  // VALU, VMAC, VLS0, VLS1
  localparam int unsigned N_SREG_WR = N_SALU + 5;
  localparam int unsigned N_PRED_WR = N_SALU + 1;
  localparam int unsigned FREE_W = $clog2(VQ_DEPTH + 1);
  localparam int unsigned VWORD_W = $clog2(VLEN / XLEN);
  localparam int unsigned N_VREG_PORTS = 4;
  localparam int unsigned ACC_W = (VLEN / LANE_W) * ACC_LANE_W;
  localparam int unsigned BANK_BYTES = DTCM_BANK_W / 8;
  localparam int unsigned BANK_ROW_W = $clog2(DTCM_BYTES) - $clog2(BANK_BYTES) - $clog2(DTCM_BANKS);

  // scalar register write ports
  localparam int unsigned WP_CTL = N_SALU;
  localparam int unsigned WP_SINC = N_SALU + 1;
  localparam int unsigned WP_VINC = N_SALU + 2;
  localparam int unsigned WP_SLD = N_SALU + 4;

  // scalar register read ports, SALU k reading a on port k and b on N_SALU + k
  localparam int unsigned RP_CTL = 2 * N_SALU;
  localparam int unsigned RP_SLS_A = 2 * N_SALU + 1;
  localparam int unsigned RP_SLS_S = 2 * N_SALU + 2;
  localparam int unsigned RP_S0 = 2 * N_SALU + 3;
  localparam int unsigned RP_S1 = RP_S0 + NUM_SLOTS;
  localparam int unsigned N_SREG_RD = RP_S1 + NUM_SLOTS;

  // TRACE
  // The testbench reads these hierarchically and no port depends on them.
  // verilator lint_off UNUSEDSIGNAL
  logic                         trc_commit_valid;
  logic     [        SEQ_W-1:0] trc_commit_seq;
  logic     [         XLEN-1:0] trc_commit_pc;
  op_t      [      ISSUE_W-1:0] trc_commit_ops;
  logic                         trc_exc_valid;
  logic     [        SEQ_W-1:0] trc_exc_seq;
  logic     [         XLEN-1:0] trc_exc_pc;
  logic     [      CAUSE_W-1:0] trc_exc_cause;
  logic                         trc_irq_valid;
  logic     [     IRQ_ID_W-1:0] trc_irq_id;
  logic     [         XLEN-1:0] trc_irq_pc;
  sreg_wr_t                     trc_sreg_wr      [   N_SREG_WR];
  pred_wr_t                     trc_pred_wr      [   N_PRED_WR];
  logic                         trc_creg_we;
  logic     [      CREG_AW-1:0] trc_creg_idx;
  logic     [         XLEN-1:0] trc_creg_data;
  logic     [        SEQ_W-1:0] trc_creg_seq;
  logic                         trc_vreg_we      [N_VREG_PORTS];
  logic     [      VREG_AW-1:0] trc_vreg_idx     [N_VREG_PORTS];
  logic     [         VLEN-1:0] trc_vreg_data    [N_VREG_PORTS];
  logic     [        SEQ_W-1:0] trc_vreg_seq     [N_VREG_PORTS];
  logic                         trc_lp_we;
  logic     [     LPRED_AW-1:0] trc_lp_idx;
  logic     [       VLEN/8-1:0] trc_lp_data;
  logic     [        SEQ_W-1:0] trc_lp_seq;
  logic                         trc_acc_we;
  logic     [       ACC_AW-1:0] trc_acc_idx;
  logic     [        ACC_W-1:0] trc_acc_data;
  logic     [        SEQ_W-1:0] trc_acc_seq;
  logic                         trc_mem_we       [  DTCM_BANKS];
  logic     [         XLEN-1:0] trc_mem_addr     [  DTCM_BANKS];
  logic     [  DTCM_BANK_W-1:0] trc_mem_data     [  DTCM_BANKS];
  logic     [DTCM_BANK_W/8-1:0] trc_mem_be       [  DTCM_BANKS];
  logic     [        SEQ_W-1:0] trc_mem_seq      [  DTCM_BANKS];
  logic                         trc_mac_issue;
  // verilator lint_on UNUSEDSIGNAL

  // RESET AND INPUT SYNCHRONIZERS
  logic                         rst_n;
  logic                         port_rst_n;
  logic     [        IRQ_N-1:0] irq_sync;
  logic                         nmi_sync;

  sy_rst_sync u_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_no     (rst_n),
      .port_rst_no(port_rst_n)
  );

  sy_sync #(
      .WIDTH(IRQ_N + 1)
  ) u_irq_sync (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .d_i   ({nmi_i, irq_i}),
      .q_o   ({nmi_sync, irq_sync})
  );

  // FRONT END
  fetch_pkt_t                   fetch_pkt;
  fetch_pkt_t                   vec_pkt;
  logic                         pkt_ready;
  commit_t                      commit_info;
  logic        [      XLEN-1:0] br_target;
  loop_state_t                  loop_state;
  redirect_t                    redirect;
  logic                         dly_ok;
  logic                         vec_req;
  logic        [      XLEN-1:0] vec_addr;
  logic                         vec_ready;
  logic                         fetch_idle;
  dma_req_t                     itcm_dma_req;
  logic                         itcm_dma_gnt;
  logic                         itcm_dma_rvalid;
  logic        [DMA_DATA_W-1:0] itcm_dma_rdata;
  dec_pkt_t                     ex_pkt;
  logic                         ex_valid;
  logic                         ex_stall;
  logic                         commit;

  assign ex_valid = ex_pkt.valid;
  assign ex_stall = ex_valid && !commit && !redirect.valid;

  sy_fetch #(
      .ISSUE_W   (ISSUE_W),
      .ITCM_BYTES(ITCM_BYTES)
  ) u_fetch (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .pkt_o            (fetch_pkt),
      .pkt_ready_i      (pkt_ready),
      .commit_i         (commit_info),
      .br_target_i      (br_target),
      .loop_state_i     (loop_state),
      .redirect_i       (redirect),
      .ex_valid_i       (ex_valid),
      .ex_seq_i         (ex_pkt.seq),
      .dly_ok_o         (dly_ok),
      .vec_req_i        (vec_req),
      .vec_addr_i       (vec_addr),
      .vec_ready_o      (vec_ready),
      .vec_pkt_o        (vec_pkt),
      .itcm_dma_req_i   (itcm_dma_req),
      .itcm_dma_gnt_o   (itcm_dma_gnt),
      .itcm_dma_rvalid_o(itcm_dma_rvalid),
      .itcm_dma_rdata_o (itcm_dma_rdata),
      .idle_o           (fetch_idle)
  );

  sy_dispatch #(
      .ISSUE_W   (ISSUE_W),
      .N_SALU    (N_SALU),
      .ITCM_BYTES(ITCM_BYTES)
  ) u_dispatch (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .pkt_i      (fetch_pkt),
      .pkt_ready_o(pkt_ready),
      .vec_pkt_i  (vec_pkt),
      .redirect_i (redirect),
      .ex_stall_i (ex_stall),
      .ex_pkt_o   (ex_pkt),
      .trc_ops_o  (trc_commit_ops)
  );

  // SCALAR REGISTERS
  sreg_wr_t                 sreg_wr   [N_SREG_WR];
  pred_wr_t                 pred_wr   [N_PRED_WR];
  logic     [     XLEN-1:0] regs      [NUM_SREGS];
  logic     [NUM_SREGS-1:0] rd_sel    [N_SREG_RD];
  logic     [     XLEN-1:0] rd_data   [N_SREG_RD];
  logic     [NUM_PREDS-1:0] preds;
  logic     [NUM_PREDS-1:0] preds_new;

  always_comb begin
    for (int unsigned k = 0; k < N_SALU; k++) begin
      rd_sel[k] = ex_pkt.rd_sel.salu_a[k];
      rd_sel[N_SALU+k] = ex_pkt.rd_sel.salu_b[k];
    end
    rd_sel[RP_CTL]   = ex_pkt.rd_sel.ctl_a;
    rd_sel[RP_SLS_A] = ex_pkt.rd_sel.sls_a;
    rd_sel[RP_SLS_S] = ex_pkt.rd_sel.sls_s;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      rd_sel[RP_S0+s] = ex_pkt.rd_sel.vop_s0[s];
      rd_sel[RP_S1+s] = ex_pkt.rd_sel.vop_s1[s];
    end
  end

  sy_scalar_rf #(
      .N_WR(N_SREG_WR),
      .N_RD(N_SREG_RD)
  ) u_scalar_rf (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .wr_i     (sreg_wr),
      .rd_sel_i (rd_sel),
      .rd_data_o(rd_data),
      .regs_o   (regs)
  );

  sy_pred_rf #(
      .N_WR(N_PRED_WR)
  ) u_pred_rf (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .wr_i   (pred_wr),
      .preds_o(preds)
  );

  // SCALAR ALUS
  salu_res_t                salu_res        [N_SALU];
  salu_res_t [MAX_SALU-1:0] salu_res_all;
  logic      [  N_SALU-1:0] salu_plain_pass;
  logic      [  N_SALU-1:0] salu_pval;
  logic      [MAX_SALU-1:0] cand_pass;
  logic      [MAX_SALU-1:0] cand_pval;

  for (genvar k = 0; k < N_SALU; k++) begin : g_salu
    sy_salu u_salu (
        .op_i        (ex_pkt.salu[k]),
        .ra_value_i  (rd_data[k]),
        .rb_value_i  (rd_data[N_SALU+k]),
        .preds_i     (preds),
        .cand_pass_i (cand_pass),
        .cand_pval_i (cand_pval),
        .res_o       (salu_res[k]),
        .plain_pass_o(salu_plain_pass[k]),
        .pval_o      (salu_pval[k])
    );

    assign salu_res_all[k] = salu_res[k];
    assign cand_pass[k] = salu_plain_pass[k];
    assign cand_pval[k] = salu_pval[k];

    always_comb begin
      sreg_wr[k] = '0;
      sreg_wr[k].we = commit && salu_res[k].pass && salu_res[k].wr_reg;
      sreg_wr[k].addr = salu_res[k].rd;
      sreg_wr[k].data = salu_res[k].data;
      sreg_wr[k].seq = ex_pkt.seq;
    end

    always_comb begin
      pred_wr[k] = '0;
      pred_wr[k].we[salu_res[k].pd] = commit && salu_res[k].pass && salu_res[k].wr_pred;
      pred_wr[k].data[salu_res[k].pd] = salu_res[k].pval;
      pred_wr[k].seq = ex_pkt.seq;
    end
  end

  for (genvar k = N_SALU; k < MAX_SALU; k++) begin : g_no_salu
    assign salu_res_all[k] = '0;
    assign cand_pass[k] = 1'b0;
    assign cand_pval[k] = 1'b0;
  end

  // .NEW VALUES
  // The predicates after this packet's SALU writes come only from producers
  // whose own guard is not .new, so the guards that read them form no loop.
  // Destination fields come from the op rather than the result bundle, which
  // also carries the .new-dependent pass bit. Only the branch unit reads them
  // here, and the other units take the candidates' results directly.
  always_comb begin
    preds_new = preds;
    for (int unsigned k = 0; k < N_SALU; k++) begin
      if (salu_plain_pass[k] && ex_pkt.salu[k].wr_pred) begin
        preds_new[ex_pkt.salu[k].pd] = salu_pval[k];
      end
    end
  end

  vop_t            vop          [NUM_SLOTS];
  logic [XLEN-1:0] s0_value     [NUM_SLOTS];
  logic [XLEN-1:0] s1_value     [NUM_SLOTS];
  logic [XLEN-1:0] ctl_ra_value;

  assign vop[0] = ex_pkt.valu;
  assign vop[1] = ex_pkt.vmac;
  for (genvar k = 0; k < N_VLS; k++) begin : g_vop_vls
    assign vop[2+k] = ex_pkt.vls[k];
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_s0_value
    assign s0_value[s] = new_value(vop[s].s0_new, rd_data[RP_S0+s], vop[s].s0_cand, salu_res_all);
    assign s1_value[s] = rd_data[RP_S1+s];
  end

  assign ctl_ra_value = new_value(
      ex_pkt.ctl.ra_new, rd_data[RP_CTL], ex_pkt.ctl.ra_cand, salu_res_all
  );

  // CONTROL UNIT
  logic                 ctl_pass;
  logic                 ctl_hold;
  logic [  CREG_AW-1:0] creg_raddr;
  logic [     XLEN-1:0] creg_rdata;
  logic [     XLEN-1:0] irp;
  logic [     XLEN-1:0] nrp;
  logic [     XLEN-1:0] epc;
  logic [          1:0] ebd;
  logic [     XLEN-1:0] ebt;
  logic [          1:0] br_count;
  logic [   FREE_W-1:0] vq_free;
  logic                 vq_empty;
  logic                 vq_full;
  logic [NUM_VREGS-1:0] vq_pend;
  logic                 vq_mem_pend;
  logic [NUM_VREGS-1:0] vissue_pend;
  logic [NUM_VREGS-1:0] vlsu_pend;
  logic                 vlsu_busy;
  logic [NUM_VREGS-1:0] vreg_pend;
  logic                 vmem_pend;

  assign vreg_pend = vq_pend | vissue_pend | vlsu_pend;
  assign vmem_pend = vq_mem_pend || vlsu_busy;

  sy_branch #(
      .VQ_DEPTH(VQ_DEPTH)
  ) u_branch (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .ex_valid_i  (ex_valid),
      .ex_seq_i    (ex_pkt.seq),
      .op_i        (ex_pkt.ctl),
      .regs_i      (regs),
      .ra_value_i  (ctl_ra_value),
      .preds_i     (preds),
      .preds_new_i (preds_new),
      .commit_i    (commit),
      .redirect_i  (redirect),
      .irp_i       (irp),
      .nrp_i       (nrp),
      .epc_i       (epc),
      .ebd_i       (ebd),
      .ebt_i       (ebt),
      .creg_raddr_o(creg_raddr),
      .creg_rdata_i(creg_rdata),
      .vq_free_i   (vq_free),
      .vq_empty_i  (vq_empty),
      .vreg_pend_i (vreg_pend),
      .vmem_pend_i (vmem_pend),
      .dly_ok_i    (dly_ok),
      .pass_o      (ctl_pass),
      .hold_o      (ctl_hold),
      .commit_o    (commit_info),
      .wr_o        (sreg_wr[WP_CTL]),
      .pred_wr_o   (pred_wr[N_SALU]),
      .br_count_o  (br_count),
      .br_target_o (br_target)
  );

  // SCALAR LOAD-STORE
  logic                             sls_pass;
  logic                             sls_hold;
  logic                             sls_axi_busy;
  logic                             sls_exc;
  exc_cause_e                       sls_cause;
  logic               [   XLEN-1:0] sls_eaddr;
  logic                             sls_idle;
  logic                             others_ok;
  sdtcm_req_t                       sdtcm_req;
  logic                             sdtcm_gnt;
  logic               [   XLEN-1:0] sdtcm_rdata;
  logic                             vext_req;
  logic               [VREG_AW-1:0] vext_vs;
  logic               [VWORD_W-1:0] vext_word;
  logic               [   XLEN-1:0] vext_data;
  sy_axi_pkg::m_req_t               axi_req;

  sy_sls #(
      .VLEN      (VLEN),
      .DTCM_BYTES(DTCM_BYTES)
  ) u_sls (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .op_i        (ex_pkt.sls),
      .seq_i       (ex_pkt.seq),
      .ex_valid_i  (ex_valid),
      .base_i      (rd_data[RP_SLS_A]),
      .rs_value_i  (rd_data[RP_SLS_S]),
      .preds_i     (preds),
      .cand_pass_i (cand_pass),
      .cand_pval_i (cand_pval),
      .salu_res_i  (salu_res_all),
      .commit_i    (commit),
      .redirect_i  (redirect),
      .others_ok_i (others_ok),
      .pass_o      (sls_pass),
      .hold_o      (sls_hold),
      .axi_busy_o  (sls_axi_busy),
      .exc_o       (sls_exc),
      .cause_o     (sls_cause),
      .eaddr_o     (sls_eaddr),
      .inc_wr_o    (sreg_wr[WP_SINC]),
      .ld_wr_o     (sreg_wr[WP_SLD]),
      .dtcm_req_o  (sdtcm_req),
      .dtcm_gnt_i  (sdtcm_gnt),
      .dtcm_rdata_i(sdtcm_rdata),
      .vext_req_o  (vext_req),
      .vext_vs_o   (vext_vs),
      .vext_word_o (vext_word),
      .vext_data_i (vext_data),
      .m_axi_req_o (axi_req),
      .m_axi_rsp_i (m_axi_rsp_i),
      .idle_o      (sls_idle)
  );

  // VECTOR CAPTURE
  logic      vop_pass [NUM_SLOTS];
  logic      has_vec;
  logic      vq_push;
  vq_entry_t vq_entry;
  sreg_wr_t  vinc_wr  [    N_VLS];

  sy_vcap u_vcap (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .ex_valid_i (ex_valid),
      .ex_seq_i   (ex_pkt.seq),
      .valu_i     (ex_pkt.valu),
      .vmac_i     (ex_pkt.vmac),
      .vls_i      (ex_pkt.vls),
      .s0_value_i (s0_value),
      .s1_value_i (s1_value),
      .preds_i    (preds),
      .cand_pass_i(cand_pass),
      .cand_pval_i(cand_pval),
      .commit_i   (commit),
      .pass_o     (vop_pass),
      .has_vec_o  (has_vec),
      .push_o     (vq_push),
      .entry_o    (vq_entry),
      .inc_wr_o   (vinc_wr)
  );

  for (genvar k = 0; k < N_VLS; k++) begin : g_vinc_port
    assign sreg_wr[WP_VINC+k] = vinc_wr[k];
  end

  // COMMIT AND CONTROL
  logic [  N_WSRC-1:0] wsrc_pass;
  logic                exc_take;
  logic [ CAUSE_W-1:0] exc_take_cause;
  logic                irq_take;
  logic [IRQ_ID_W-1:0] irq_take_id;
  logic                vissue_idle;
  logic                irq_ack;
  logic [IRQ_ID_W-1:0] irq_ack_id;
  logic                exc_valid;
  logic [ CAUSE_W-1:0] exc_cause;
  logic                halted;

  always_comb begin
    wsrc_pass = '0;
    wsrc_pass[WS_SALU0] = salu_res[0].pass;
    wsrc_pass[WS_SALU1] = salu_res_all[MAX_SALU-1].pass;
    wsrc_pass[WS_CTL] = ctl_pass;
    wsrc_pass[WS_SLD] = sls_pass;
    wsrc_pass[WS_SINC] = sls_pass;
    wsrc_pass[WS_VINC0] = vop_pass[2];
    wsrc_pass[WS_VINC1] = vop_pass[3];
    wsrc_pass[WS_VALU] = vop_pass[0];
    wsrc_pass[WS_VMAC] = vop_pass[1];
    wsrc_pass[WS_VLD0] = vop_pass[2];
    wsrc_pass[WS_VLD1] = vop_pass[3];
  end

  sy_ctrl #(
      .ISSUE_W   (ISSUE_W),
      .ITCM_BYTES(ITCM_BYTES)
  ) u_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .boot_addr_i     (boot_addr_i),
      .run_i           (run_i),
      .step_i          (step_i),
      .irq_i           (irq_sync),
      .nmi_i           (nmi_sync),
      .irq_ack_o       (irq_ack),
      .irq_ack_id_o    (irq_ack_id),
      .exc_valid_o     (exc_valid),
      .exc_cause_o     (exc_cause),
      .halted_o        (halted),
      .ex_pkt_i        (ex_pkt),
      .wsrc_pass_i     (wsrc_pass),
      .has_vec_i       (has_vec),
      .vq_full_i       (vq_full),
      .ctl_pass_i      (ctl_pass),
      .ctl_hold_i      (ctl_hold),
      .sls_hold_i      (sls_hold),
      .sls_exc_i       (sls_exc),
      .sls_cause_i     (sls_cause),
      .sls_eaddr_i     (sls_eaddr),
      .sls_axi_busy_i  (sls_axi_busy),
      .sls_idle_i      (sls_idle),
      .br_count_i      (br_count),
      .br_target_i     (br_target),
      .ctl_commit_i    (commit_info),
      .fetch_idle_i    (fetch_idle),
      .vq_empty_i      (vq_empty),
      .vissue_idle_i   (vissue_idle),
      .vlsu_busy_i     (vlsu_busy),
      .vec_req_o       (vec_req),
      .vec_addr_o      (vec_addr),
      .vec_ready_i     (vec_ready),
      .preds_i         (preds),
      .creg_raddr_i    (creg_raddr),
      .creg_rdata_o    (creg_rdata),
      .irp_o           (irp),
      .nrp_o           (nrp),
      .epc_o           (epc),
      .ebd_o           (ebd),
      .ebt_o           (ebt),
      .loop_state_o    (loop_state),
      .commit_o        (commit),
      .others_ok_o     (others_ok),
      .redirect_o      (redirect),
      .exc_take_o      (exc_take),
      .exc_take_cause_o(exc_take_cause),
      .irq_take_o      (irq_take),
      .irq_take_id_o   (irq_take_id)
  );

  // VECTOR QUEUE AND ISSUE
  vq_entry_t               vq_head;
  logic                    vq_head_valid;
  logic                    vq_pop;
  logic                    vls_issue;
  vq_op_t                  vls_op        [N_VLS];
  logic      [   VLEN-1:0] vls_sdata     [N_VLS];
  logic      [ VLEN/8-1:0] vls_smask     [N_VLS];
  logic      [  SEQ_W-1:0] vls_seq;
  logic                    vls_ready;
  logic                    vld_we        [N_VLS];
  logic      [VREG_AW-1:0] vld_vd        [N_VLS];
  logic      [   VLEN-1:0] vld_data      [N_VLS];
  logic      [  SEQ_W-1:0] vld_seq       [N_VLS];

  sy_vq #(
      .VQ_DEPTH(VQ_DEPTH)
  ) u_vq (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .push_i      (vq_push),
      .entry_i     (vq_entry),
      .full_o      (vq_full),
      .free_o      (vq_free),
      .head_o      (vq_head),
      .head_valid_o(vq_head_valid),
      .pop_i       (vq_pop),
      .pend_mask_o (vq_pend),
      .mem_pend_o  (vq_mem_pend),
      .empty_o     (vq_empty)
  );

  sy_vissue #(
      .VLEN(VLEN)
  ) u_vissue (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .head_i         (vq_head),
      .head_valid_i   (vq_head_valid),
      .pop_o          (vq_pop),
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
      .vext_req_i     (vext_req),
      .vext_vs_i      (vext_vs),
      .vext_word_i    (vext_word),
      .vext_data_o    (vext_data),
      .pend_mask_o    (vissue_pend),
      .idle_o         (vissue_idle),
      .trc_mac_issue_o(trc_mac_issue),
      .trc_vreg_we_o  (trc_vreg_we),
      .trc_vreg_idx_o (trc_vreg_idx),
      .trc_vreg_data_o(trc_vreg_data),
      .trc_vreg_seq_o (trc_vreg_seq),
      .trc_lp_we_o    (trc_lp_we),
      .trc_lp_idx_o   (trc_lp_idx),
      .trc_lp_data_o  (trc_lp_data),
      .trc_lp_seq_o   (trc_lp_seq),
      .trc_acc_we_o   (trc_acc_we),
      .trc_acc_idx_o  (trc_acc_idx),
      .trc_acc_data_o (trc_acc_data),
      .trc_acc_seq_o  (trc_acc_seq)
  );

  // VECTOR LOAD-STORE, DTCM AND DMA
  dma_req_t                   dtcm_dma_wr_req;
  dma_req_t                   dtcm_dma_rd_req;
  logic                       dtcm_dma_wr_gnt;
  logic                       dtcm_dma_rd_gnt;
  logic                       dtcm_dma_rvalid;
  logic     [ DMA_DATA_W-1:0] dtcm_dma_rdata;
  logic                       dtcm_idle;
  logic     [ DTCM_BANKS-1:0] vbank_req;
  logic     [ DTCM_BANKS-1:0] vbank_we;
  logic     [ BANK_ROW_W-1:0] vbank_row       [DTCM_BANKS];
  logic     [DTCM_BANK_W-1:0] vbank_wdata     [DTCM_BANKS];
  logic     [ BANK_BYTES-1:0] vbank_be        [DTCM_BANKS];
  logic     [      SEQ_W-1:0] vbank_seq;
  logic                       vbank_gnt;
  logic     [DTCM_BANK_W-1:0] vbank_rdata     [DTCM_BANKS];

  sy_vlsu #(
      .VLEN       (VLEN),
      .DTCM_BYTES (DTCM_BYTES),
      .DTCM_BANKS (DTCM_BANKS),
      .DTCM_BANK_W(DTCM_BANK_W)
  ) u_vlsu (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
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
      .pend_mask_o(vlsu_pend),
      .busy_o     (vlsu_busy),
      .v_req_o    (vbank_req),
      .v_we_o     (vbank_we),
      .v_row_o    (vbank_row),
      .v_wdata_o  (vbank_wdata),
      .v_be_o     (vbank_be),
      .v_seq_o    (vbank_seq),
      .v_gnt_i    (vbank_gnt),
      .v_rdata_i  (vbank_rdata)
  );

  sy_dtcm #(
      .DTCM_BYTES (DTCM_BYTES),
      .DTCM_BANKS (DTCM_BANKS),
      .DTCM_BANK_W(DTCM_BANK_W),
      .VLEN       (VLEN)
  ) u_dtcm (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .s_req_i       (sdtcm_req),
      .s_gnt_o       (sdtcm_gnt),
      .s_rdata_o     (sdtcm_rdata),
      .v_req_i       (vbank_req),
      .v_we_i        (vbank_we),
      .v_row_i       (vbank_row),
      .v_wdata_i     (vbank_wdata),
      .v_be_i        (vbank_be),
      .v_seq_i       (vbank_seq),
      .v_gnt_o       (vbank_gnt),
      .v_rdata_o     (vbank_rdata),
      .dma_wr_req_i  (dtcm_dma_wr_req),
      .dma_wr_gnt_o  (dtcm_dma_wr_gnt),
      .dma_rd_req_i  (dtcm_dma_rd_req),
      .dma_rd_gnt_o  (dtcm_dma_rd_gnt),
      .dma_rvalid_o  (dtcm_dma_rvalid),
      .dma_rdata_o   (dtcm_dma_rdata),
      .trc_mem_we_o  (trc_mem_we),
      .trc_mem_addr_o(trc_mem_addr),
      .trc_mem_data_o(trc_mem_data),
      .trc_mem_be_o  (trc_mem_be),
      .trc_mem_seq_o (trc_mem_seq),
      .idle_o        (dtcm_idle)
  );

  // The bank idle flag also covers DMA traffic, which must not keep the core
  // from reporting halted, so only the core units take part in halted_o.
  logic unused_dtcm_idle;
  assign unused_dtcm_idle = dtcm_idle;

  sy_axi_pkg::s_rsp_t dma_rsp;

  sy_dma_slave #(
      .ITCM_BYTES(ITCM_BYTES),
      .DTCM_BYTES(DTCM_BYTES)
  ) u_dma_slave (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .s_axi_req_i  (s_axi_req_i),
      .s_axi_rsp_o  (dma_rsp),
      .dtcm_wr_req_o(dtcm_dma_wr_req),
      .dtcm_wr_gnt_i(dtcm_dma_wr_gnt),
      .dtcm_rd_req_o(dtcm_dma_rd_req),
      .dtcm_rd_gnt_i(dtcm_dma_rd_gnt),
      .dtcm_rvalid_i(dtcm_dma_rvalid),
      .dtcm_rdata_i (dtcm_dma_rdata),
      .itcm_req_o   (itcm_dma_req),
      .itcm_gnt_i   (itcm_dma_gnt),
      .itcm_rvalid_i(itcm_dma_rvalid),
      .itcm_rdata_i (itcm_dma_rdata)
  );

  // PORT RESET
  // The core runs on until its reset edge, so the port reset holds every
  // handshake and pulse output low from the moment rst_ni falls. The inputs
  // stay unmasked, because a mask edge between clock edges would reach the
  // TCM requests.
  always_comb begin
    s_axi_rsp_o          = dma_rsp;
    s_axi_rsp_o.aw_ready = dma_rsp.aw_ready && port_rst_n;
    s_axi_rsp_o.w_ready  = dma_rsp.w_ready && port_rst_n;
    s_axi_rsp_o.b_valid  = dma_rsp.b_valid && port_rst_n;
    s_axi_rsp_o.ar_ready = dma_rsp.ar_ready && port_rst_n;
    s_axi_rsp_o.r_valid  = dma_rsp.r_valid && port_rst_n;

    m_axi_req_o          = axi_req;
    m_axi_req_o.aw_valid = axi_req.aw_valid && port_rst_n;
    m_axi_req_o.w_valid  = axi_req.w_valid && port_rst_n;
    m_axi_req_o.b_ready  = axi_req.b_ready && port_rst_n;
    m_axi_req_o.ar_valid = axi_req.ar_valid && port_rst_n;
    m_axi_req_o.r_ready  = axi_req.r_ready && port_rst_n;

    irq_ack_o            = irq_ack && port_rst_n;
    irq_ack_id_o         = port_rst_n ? irq_ack_id : '0;
    exc_valid_o          = exc_valid && port_rst_n;
    exc_cause_o          = port_rst_n ? exc_cause : CAUSE_W'(EXC_NONE);
    halted_o             = halted && port_rst_n;
  end

  // TRACE ASSIGNMENTS
  assign trc_commit_valid = commit;
  assign trc_commit_seq = ex_pkt.seq;
  assign trc_commit_pc = ex_pkt.pc;
  assign trc_exc_valid = exc_take;
  assign trc_exc_seq = ex_pkt.seq;
  assign trc_exc_pc = ex_pkt.pc;
  assign trc_exc_cause = exc_take_cause;
  assign trc_irq_valid = irq_take;
  assign trc_irq_id = irq_take_id;
  assign trc_irq_pc = ex_pkt.pc;
  assign trc_sreg_wr = sreg_wr;
  assign trc_pred_wr = pred_wr;
  assign trc_creg_we = commit_info.creg_we;
  assign trc_creg_idx = commit_info.creg;
  assign trc_creg_data = commit_info.creg_data;
  assign trc_creg_seq = commit_info.seq;

endmodule
