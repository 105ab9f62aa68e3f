// Issue control and operand staging of the vector side, from the queue head to the V1 registers.
`include "sy_assert.svh"

module sy_vissue_stage
  import sy_pkg::*;
#(
    parameter  int unsigned VLEN      = 128,
    localparam int unsigned VBYTES    = VLEN / 8,
    localparam int unsigned MAC_LANES = VLEN / 16
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // vector queue
    input  vq_entry_t                   head_i,
    input  logic                        head_valid_i,
    output logic                        pop_o,
    // vector load-store issue
    output logic                        vls_issue_o,
    output logic        [   VBYTES-1:0] vls_smask_o     [N_VLS],
    input  logic                        vls_ready_i,
    // register file reads
    output logic        [  VREG_AW-1:0] valu_va_o,
    output logic        [  VREG_AW-1:0] valu_vb_o,
    output logic        [  VREG_AW-1:0] vmac_va_o,
    output logic        [  VREG_AW-1:0] vmac_vb_o,
    output logic        [  VREG_AW-1:0] vls_vs_o        [N_VLS],
    output logic        [ LPRED_AW-1:0] valu_lpa_o,
    output logic        [ LPRED_AW-1:0] valu_lpb_o,
    output logic        [ LPRED_AW-1:0] vls_lp_o        [N_VLS],
    input  logic        [     VLEN-1:0] valu_va_data_i,
    input  logic        [     VLEN-1:0] valu_vb_data_i,
    input  logic        [   VBYTES-1:0] valu_lpa_data_i,
    input  logic        [   VBYTES-1:0] valu_lpb_data_i,
    input  logic        [   VBYTES-1:0] vls_lp_data_i   [N_VLS],
    // VALU operands (V1)
    output logic                        alu_valid_o,
    output valu_ctrl_t                  alu_ctrl_o,
    output valu_shift_t                 alu_shift_o,
    output logic        [     VLEN-1:0] alu_x_o,
    output logic        [     VLEN-1:0] alu_y_o,
    input  logic        [     VLEN-1:0] alu_result_i,
    input  logic        [   VBYTES-1:0] alu_flags_i,
    // permute operands (V1)
    output logic                        perm_valid_o,
    output logic        [          2:0] perm_major_o,
    output logic        [          6:0] perm_body_o,
    output logic        [     VLEN-1:0] perm_a_o,
    output logic        [     VLEN-1:0] perm_b_o,
    output logic        [   VBYTES-1:0] perm_lpa_o,
    output logic        [   VBYTES-1:0] perm_lpb_o,
    output logic        [     XLEN-1:0] perm_scalar_o,
    input  logic        [     VLEN-1:0] perm_result_i,
    input  logic        [   VBYTES-1:0] perm_lp_result_i,
    // VALU write-back (end of V1)
    output logic                        valu_we_o,
    output logic        [  VREG_AW-1:0] valu_idx_o,
    output logic        [NUM_VREGS-1:0] valu_sel_o,               // one-hot, zero when idle
    output logic        [     VLEN-1:0] valu_data_o,
    output logic        [    SEQ_W-1:0] valu_seq_o,
    output logic                        lp_we_o,
    output logic        [ LPRED_AW-1:0] lp_idx_o,
    output logic        [   VBYTES-1:0] lp_data_o,
    // VMAC issue
    output logic                        vmac_issue_o,
    input  logic        [NUM_VREGS-1:0] vmac_pend_i,
    input  logic                        vmac_busy_i,
    // status
    output logic        [NUM_VREGS-1:0] pend_mask_o,
    output logic                        idle_o,
    output logic                        trc_mac_issue_o
);

  localparam int unsigned COUNT_W = 6;
  localparam logic [XLEN-1:0] COUNT_LIMIT = 33;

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

  assign valu_va_o  = valu_dec.va;
  assign valu_vb_o  = valu_dec.vb;
  assign valu_lpa_o = valu_dec.lpa;
  assign valu_lpb_o = valu_dec.lpb;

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
  ) : valu_vb_data_i;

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
      .a_i    (valu_va_data_i),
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
      v1_lpa_q    <= valu_lpa_data_i;
      v1_lpb_q    <= valu_lpb_data_i;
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
      v1_perm_a_q <= valu_va_data_i;
      v1_perm_b_q <= valu_b;
    end
  end

  // VALU AND PERMUTE OPERANDS (V1)
  assign alu_valid_o   = v1_valid_q && !v1_dec_q.perm;
  assign alu_ctrl_o    = v1_alu_ctrl_q;
  assign alu_shift_o   = v1_alu_shift_q;
  assign alu_x_o       = v1_alu_a_q;
  assign alu_y_o       = v1_alu_b_q;

  assign perm_valid_o  = v1_valid_q && v1_dec_q.perm;
  assign perm_major_o  = v1_major_q;
  assign perm_body_o   = v1_body_q;
  assign perm_a_o      = v1_perm_a_q;
  assign perm_b_o      = v1_perm_b_q;
  assign perm_lpa_o    = v1_lpa_q;
  assign perm_lpb_o    = v1_lpb_q;
  assign perm_scalar_o = v1_scalar_q;

  // VALU WRITE-BACK
  assign valu_we_o     = v1_valid_q && v1_dec_q.we_v;
  assign valu_idx_o    = v1_dec_q.vd;
  assign valu_sel_o    = v1_vd_sel_q;
  assign valu_data_o   = v1_dec_q.perm ? perm_result_i : alu_result_i;
  assign valu_seq_o    = v1_seq_q;

  assign lp_we_o       = v1_valid_q && v1_dec_q.we_lp;
  assign lp_idx_o      = v1_dec_q.lpd;
  assign lp_data_o     = v1_dec_q.perm ? perm_lp_result_i : alu_flags_i;

  // VMAC SLOT (VR)
  op_t vmac_op;

  assign vmac_op = head_i.vmac.op;
  assign vmac_issue_o = issue && head_i.vmac.live;
  assign vmac_va_o = (vmac_op.major == MJ_VACCR) ? vmac_op.body[17:14] : vmac_op.body[14:11];
  assign vmac_vb_o = vmac_op.body[10:7];

  assign trc_mac_issue_o = vmac_issue_o && (vmac_op.major <= MJ_VCMUL);

  // VECTOR LOAD-STORE SLOTS
  // A store reads vs at VR, and VSTM also reads its lane predicate as the
  // byte mask. Other ops get a full mask.
  logic vls_live;

  assign vls_live = head_i.vls[0].live || head_i.vls[1].live;
  assign vls_issue_o = issue && vls_live;

  for (genvar k = 0; k < N_VLS; k++) begin : g_vls
    assign vls_vs_o[k] = head_i.vls[k].op.body[18:15];
    assign vls_lp_o[k] = head_i.vls[k].op.body[6:4];
    assign vls_smask_o[k] = (head_i.vls[k].op.major == MJ_VSTM) ? vls_lp_data_i[k] : '1;
  end

  // STATUS
  assign pend_mask_o = vmac_pend_i | v1_vd_sel_q;

  assign idle_o = !v1_valid_q && !vmac_busy_i;

  // The destination mask and memory flag serve the scalar side's SYNC, the
  // MAC takes its scalar straight from the head, and the strides and the
  // unused VALU scalar are not needed here.
  logic unused_head;
  assign unused_head = ^{head_i.dst, head_i.mem, head_i.valu.s1, head_i.vmac.s1,
                         head_i.vmac.s0, valu_op.par, valu_op.gnew, valu_op.gen,
                         valu_op.gneg, valu_op.gpred, vmac_op.par, vmac_op.gnew, vmac_op.gen,
                         vmac_op.gneg, vmac_op.gpred, vmac_op.cls};

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset only disables the checks and is never sampled as data.
  // verilator lint_off SYNCASYNCNET
  `SY_ASSERT_NEVER(PopWithoutHead, pop_o && !head_valid_i)
  `SY_ASSERT_KNOWN(IssueKnown, {head_valid_i, vls_ready_i})
  `SY_ASSERT(ValuSlotClass, !valu_issue || valu_op.cls inside {CLS_VALU, CLS_VPERM})
  `SY_ASSERT(VmacSlotClass, !vmac_issue_o || vmac_op.cls == CLS_VMAC)
  `SY_ASSERT(VlsSlotClass, !issue || !head_i.vls[0].live || head_i.vls[0].op.cls == CLS_VLS)
  `SY_ASSERT(VlsSlot1Class, !issue || !head_i.vls[1].live || head_i.vls[1].op.cls == CLS_VLS)

  `SY_ASSERT(ValuSelectMatches, v1_vd_sel_q == (valu_we_o ? NUM_VREGS'(1) << valu_idx_o : '0))
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
