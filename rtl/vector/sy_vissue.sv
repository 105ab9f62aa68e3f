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
  localparam int unsigned COUNT_W = 6;
  localparam logic [XLEN-1:0] COUNT_LIMIT = 33;
  localparam int unsigned LANE_AW = $clog2(MAC_LANES);

  // REGISTER FILES
  logic [VLEN-1:0] vreg_q[NUM_VREGS];
  logic [VBYTES-1:0] lpred_q[NUM_LPREDS];

  logic wr_we[N_VWR];
  logic [VREG_AW-1:0] wr_idx[N_VWR];
  logic [VLEN-1:0] wr_data[N_VWR];
  logic [SEQ_W-1:0] wr_seq[N_VWR];

  logic lp_we;
  logic [LPRED_AW-1:0] lp_idx;
  logic [VBYTES-1:0] lp_data;

  logic [NUM_VREGS-1:0] wr_sel[N_VWR];  // one-hot write enable of each port

  // Two ports never hit one register in a cycle under the shadow rules. The
  // higher port still wins, which keeps a broken program deterministic.
  for (genvar r = 0; r < NUM_VREGS; r++) begin : g_vreg
    always_ff @(posedge clk_i) begin
      for (int p = 0; p < N_VWR; p++) begin
        if (wr_sel[p][r]) begin
          vreg_q[r] <= wr_data[p];
        end
      end
    end
  end

  for (genvar r = 0; r < NUM_LPREDS; r++) begin : g_lpred
    always_ff @(posedge clk_i) begin
      if (lp_we && lp_idx == LPRED_AW'(r)) begin
        lpred_q[r] <= lp_data;
      end
    end
  end

  // ISSUE (VR)
  logic issue;

  assign issue = head_valid_i && vls_ready_i;
  assign pop_o = issue;

  // VALU SLOT DECODE
  typedef struct packed {
    logic                perm;   // result from the permute unit
    logic                we_v;
    logic [VREG_AW-1:0]  vd;
    logic                we_lp;
    logic [LPRED_AW-1:0] lpd;
  } valu_write_t;

  typedef struct packed {
    valu_write_t         wr;
    logic [VREG_AW-1:0]  va;
    logic [VREG_AW-1:0]  vb;
    logic                b_scalar;  // operand b is the broadcast scalar
    logic [LPRED_AW-1:0] lpa;
    logic [LPRED_AW-1:0] lpb;
  } valu_dec_t;

  op_t       valu_op;
  valu_dec_t valu_dec;

  assign valu_op = head_i.valu.op;

  always_comb begin
    valu_dec         = '0;
    valu_dec.wr.perm = valu_op.cls == CLS_VPERM;
    valu_dec.wr.vd   = valu_op.body[18:15];
    valu_dec.wr.lpd  = valu_op.body[18:16];
    valu_dec.va      = valu_op.body[14:11];
    valu_dec.vb      = valu_op.body[10:7];
    valu_dec.lpa     = valu_op.body[2:0];
    valu_dec.lpb     = valu_op.body[12:10];

    if (valu_op.cls == CLS_VALU) begin
      unique case (valu_op.major)
        MJ_VARITH, MJ_VSHI, MJ_VSHR, MJ_VLOGIC: valu_dec.wr.we_v = 1'b1;
        MJ_VARITHS: begin
          valu_dec.wr.we_v  = 1'b1;
          valu_dec.b_scalar = 1'b1;
        end
        MJ_VCMP: valu_dec.wr.we_lp = 1'b1;
        MJ_VCMPS: begin
          valu_dec.wr.we_lp = 1'b1;
          valu_dec.b_scalar = 1'b1;
        end
        default: ;
      endcase
    end else begin
      unique case (valu_op.major)
        MJ_VSEL, MJ_VSHUF, MJ_VWIN: valu_dec.wr.we_v = 1'b1;
        MJ_VBCST: begin
          valu_dec.wr.we_v = 1'b1;
          valu_dec.b_scalar = 1'b1;
        end
        MJ_VLPMOV: begin
          valu_dec.wr.we_v = !valu_op.body[18];
          valu_dec.wr.we_lp = valu_op.body[18];
          valu_dec.wr.vd  = valu_op.body[17:14];
          valu_dec.wr.lpd = valu_op.body[2:0];
          valu_dec.va    = valu_op.body[17:14];
        end
        MJ_VLPLOG: begin
          valu_dec.wr.we_lp = 1'b1;
          valu_dec.lpa   = valu_op.body[15:13];
        end
        default: ;
      endcase
    end
  end

  // VALU SLOT OPERANDS
  // The scalar operand of VARITHS, VCMPS and VBCST is broadcast here, so V1
  // sees a plain vector. A complex lane takes rs as the whole pair.
  function automatic logic [VLEN-1:0] broadcast(input logic [XLEN-1:0] value, input etype_e etype);
    unique case (etype)
      ET_I8:   return {VBYTES{value[7:0]}};
      ET_I16:  return {MAC_LANES{value[15:0]}};
      default: return {(VLEN / 32) {value}};
    endcase
  endfunction

  logic [XLEN-1:0] valu_scalar;
  logic [VLEN-1:0] valu_b;
  logic [COUNT_W-1:0] valu_count;

  assign valu_scalar = head_i.valu.s0;
  assign valu_b = valu_dec.b_scalar ? broadcast(
      valu_scalar, etype_e'(valu_op.body[4:3])
  ) : vreg_q[valu_dec.vb];

  always_comb begin
    if (valu_op.major == MJ_VSHI) begin
      valu_count = COUNT_W'(valu_op.body[10:6]);
    end else if (valu_scalar > COUNT_LIMIT) begin
      valu_count = COUNT_W'(COUNT_LIMIT);
    end else begin
      valu_count = valu_scalar[COUNT_W-1:0];
    end
  end

  // VALU V1 REGISTER
  // The ALU and the permute unit each get their own operand copy, loaded only
  // for their own class, to keep the fan-out of the V1 registers low. The
  // destination is decoded at VR for the same reason.
  logic valu_issue;
  logic alu_load;
  logic perm_load;
  logic v1_valid_q;
  valu_write_t v1_dec_q;
  logic [NUM_VREGS-1:0] v1_vd_sel_q;  // VALU destination, zero when idle
  logic [2:0] v1_major_q;
  logic [6:0] v1_body_q;
  logic [VLEN-1:0] v1_alu_a_q;
  logic [VLEN-1:0] v1_alu_b_q;
  logic [VLEN-1:0] v1_perm_a_q;
  logic [VLEN-1:0] v1_perm_b_q;
  logic [VBYTES-1:0] v1_lpa_q;
  logic [VBYTES-1:0] v1_lpb_q;
  logic [XLEN-1:0] v1_scalar_q;
  valu_ctrl_t v1_alu_ctrl_q;
  valu_shift_t v1_alu_shift_q;
  logic [SEQ_W-1:0] v1_seq_q;

  assign valu_issue = issue && head_i.valu.live;
  assign alu_load   = valu_issue && !valu_dec.wr.perm;
  assign perm_load  = valu_issue && valu_dec.wr.perm;

  // The ALU op is decoded, and its shift masks and adder operands formed,
  // here, so that V1 holds only the datapath.
  valu_ctrl_t alu_ctrl;
  valu_shift_t alu_shift;
  logic [VLEN-1:0] alu_x;
  logic [VLEN-1:0] alu_y;

  sy_valu_decode #(
      .VLEN(VLEN)
  ) u_valu_decode (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(alu_load),
      .major_i(valu_op.major),
      .body_i (valu_op.body[6:0]),
      .count_i(valu_count),
      .a_i    (vreg_q[valu_dec.va]),
      .b_i    (valu_b),
      .ctrl_o (alu_ctrl),
      .shift_o(alu_shift),
      .x_o    (alu_x),
      .y_o    (alu_y)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v1_valid_q  <= 1'b0;
      v1_vd_sel_q <= '0;
    end else begin
      v1_valid_q  <= valu_issue;
      v1_vd_sel_q <= '0;
      if (valu_issue && valu_dec.wr.we_v) begin
        v1_vd_sel_q[valu_dec.wr.vd] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valu_issue) begin
      v1_dec_q    <= valu_dec.wr;
      v1_major_q  <= valu_op.major;
      v1_body_q   <= valu_op.body[6:0];
      v1_lpa_q    <= lpred_q[valu_dec.lpa];
      v1_lpb_q    <= lpred_q[valu_dec.lpb];
      v1_scalar_q <= valu_scalar;
      v1_seq_q    <= head_i.seq;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alu_load) begin
      v1_alu_a_q <= alu_x;
      v1_alu_b_q <= alu_y;
      v1_alu_ctrl_q <= alu_ctrl;
      v1_alu_shift_q <= alu_shift;
    end
  end

  always_ff @(posedge clk_i) begin
    if (perm_load) begin
      v1_perm_a_q <= vreg_q[valu_dec.va];
      v1_perm_b_q <= valu_b;
    end
  end

  // VALU AND PERMUTE (V1)
  logic [  VLEN-1:0] alu_result;
  logic [VBYTES-1:0] alu_flags;
  logic [  VLEN-1:0] perm_result;
  logic [VBYTES-1:0] perm_lp_result;

  sy_valu #(
      .VLEN(VLEN)
  ) u_valu (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (v1_valid_q && !v1_dec_q.perm),
      .ctrl_i  (v1_alu_ctrl_q),
      .shift_i (v1_alu_shift_q),
      .x_i     (v1_alu_a_q),
      .y_i     (v1_alu_b_q),
      .result_o(alu_result),
      .flags_o (alu_flags)
  );

  sy_vperm #(
      .VLEN(VLEN)
  ) u_vperm (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (v1_valid_q && v1_dec_q.perm),
      .major_i    (v1_major_q),
      .body_i     (v1_body_q[6:0]),
      .a_i        (v1_perm_a_q),
      .b_i        (v1_perm_b_q),
      .lpa_i      (v1_lpa_q),
      .lpb_i      (v1_lpb_q),
      .scalar_i   (v1_scalar_q),
      .result_o   (perm_result),
      .lp_result_o(perm_lp_result)
  );

  assign wr_we[WR_VALU] = v1_valid_q && v1_dec_q.we_v;
  assign wr_idx[WR_VALU] = v1_dec_q.vd;
  assign wr_data[WR_VALU] = v1_dec_q.perm ? perm_result : alu_result;
  assign wr_seq[WR_VALU] = v1_seq_q;
  assign wr_sel[WR_VALU] = v1_vd_sel_q;

  assign lp_we = v1_valid_q && v1_dec_q.we_lp;
  assign lp_idx = v1_dec_q.lpd;
  assign lp_data = v1_dec_q.perm ? perm_lp_result : alu_flags;

  // VMAC SLOT (VR)
  // VMACS and VMACB reach the MAC as a vector whose every lane holds the
  // multiplier, either rs[15:0] or lane rs of vb.
  op_t vmac_op;
  logic vmac_issue;
  logic [VREG_AW-1:0] vmac_va;
  logic [VLEN-1:0] vmac_vb;
  logic [LANE_W-1:0] vmac_lane;
  logic [VLEN-1:0] vmac_b;

  assign vmac_op = head_i.vmac.op;
  assign vmac_issue = issue && head_i.vmac.live;
  assign vmac_va = (vmac_op.major == MJ_VACCR) ? vmac_op.body[17:14] : vmac_op.body[14:11];
  assign vmac_vb = vreg_q[vmac_op.body[10:7]];
  assign vmac_lane = vmac_vb[LANE_W*head_i.vmac.s0[LANE_AW-1:0]+:LANE_W];

  always_comb begin
    unique case (vmac_op.major)
      MJ_VMACS: vmac_b = {MAC_LANES{head_i.vmac.s0[LANE_W-1:0]}};
      MJ_VMACB: vmac_b = {MAC_LANES{vmac_lane}};
      default:  vmac_b = vmac_vb;
    endcase
  end

  assign trc_mac_issue_o = vmac_issue && (vmac_op.major <= MJ_VCMUL);

  logic [NUM_VREGS-1:0] vmac_pend;
  logic vmac_busy;

  sy_vmac #(
      .VLEN(VLEN)
  ) u_vmac (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .issue_i    (vmac_issue),
      .major_i    (vmac_op.major),
      .body_i     (vmac_op.body),
      .a_i        (vreg_q[vmac_va]),
      .b_i        (vmac_b),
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

  always_comb begin
    wr_sel[WR_VMAC] = '0;
    wr_sel[WR_VMAC][wr_idx[WR_VMAC]] = wr_we[WR_VMAC];
  end

  // VECTOR LOAD-STORE SLOTS
  // A store reads vs at VR, and VSTM also reads its lane predicate as the
  // byte mask. Other ops get a full mask.
  logic vls_live;

  assign vls_live = head_i.vls[0].live || head_i.vls[1].live;
  assign vls_issue_o = issue && vls_live;
  assign vls_seq_o = head_i.seq;

  for (genvar k = 0; k < N_VLS; k++) begin : g_vls
    assign vls_op_o[k] = head_i.vls[k];
    assign vls_sdata_o[k] = vreg_q[head_i.vls[k].op.body[18:15]];
    assign vls_smask_o[k] = (head_i.vls[k].op.major == MJ_VSTM) ?
        lpred_q[head_i.vls[k].op.body[6:4]] : '1;

    assign wr_we[WR_VLD0+k] = vld_we_i[k];
    assign wr_idx[WR_VLD0+k] = vld_vd_i[k];
    assign wr_data[WR_VLD0+k] = vld_data_i[k];
    assign wr_seq[WR_VLD0+k] = vld_seq_i[k];

    always_comb begin
      wr_sel[WR_VLD0+k] = '0;
      wr_sel[WR_VLD0+k][vld_vd_i[k]] = vld_we_i[k];
    end
  end

  // LANE EXTRACT
  logic [XLEN-1:0] vext_data_q;
  logic [VLEN-1:0] vext_vector;

  assign vext_vector = vreg_q[vext_vs_i];

  always_ff @(posedge clk_i) begin
    if (vext_req_i) begin
      vext_data_q <= vext_vector[XLEN*vext_word_i+:XLEN];
    end
  end

  assign vext_data_o = vext_data_q;

  // STATUS
  assign pend_mask_o = vmac_pend | v1_vd_sel_q;

  assign idle_o = !v1_valid_q && !vmac_busy;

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
  assign trc_lp_seq_o  = v1_seq_q;

  // The destination mask and memory flag serve the scalar side's SYNC, and
  // the strides and unused scalars of the compute slots are not needed here.
  logic unused_head;
  assign unused_head = ^{head_i.dst, head_i.mem, head_i.valu.s1, head_i.vmac.s1,
                         head_i.vmac.s0[XLEN-1:LANE_W], valu_op.par, valu_op.gnew, valu_op.gen,
                         valu_op.gneg, valu_op.gpred, vmac_op.par, vmac_op.gnew, vmac_op.gen,
                         vmac_op.gneg, vmac_op.gpred, vmac_op.cls};

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset only disables the checks and is never sampled as data.
  // verilator lint_off SYNCASYNCNET
  `SY_ASSERT_NEVER(PopWithoutHead, pop_o && !head_valid_i)
  `SY_ASSERT_KNOWN(IssueKnown, {head_valid_i, vls_ready_i})
  `SY_ASSERT(ValuSlotClass, !valu_issue || valu_op.cls inside {CLS_VALU, CLS_VPERM})
  `SY_ASSERT(VmacSlotClass, !vmac_issue || vmac_op.cls == CLS_VMAC)
  `SY_ASSERT(VlsSlotClass, !issue || !head_i.vls[0].live || head_i.vls[0].op.cls == CLS_VLS)
  `SY_ASSERT(VlsSlot1Class, !issue || !head_i.vls[1].live || head_i.vls[1].op.cls == CLS_VLS)

  `SY_ASSERT(ValuSelectMatches,
             v1_vd_sel_q == (wr_we[WR_VALU] ? NUM_VREGS'(1) << wr_idx[WR_VALU] : '0))

  for (genvar p = 0; p < N_VWR; p++) begin : g_port_check
    for (genvar q = p + 1; q < N_VWR; q++) begin : g_pair
      `SY_ASSERT_NEVER(WritePortsCollide, wr_we[p] && wr_we[q] && wr_idx[p] == wr_idx[q])
    end
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
