// Decode of one op into the bundle of its unit class.
module sy_decode
  import sy_pkg::*;
(
    input  logic                valid_i,
    input  op_t                 op_i,
    output logic                is_salu_o,
    output logic                is_ctl_o,
    output logic                is_sls_o,
    output logic                is_valu_o,
    output logic                is_vmac_o,
    output logic                is_vls_o,
    output logic                undef_o,    // undefined encoding or bad control register access
    output logic                branch_o,   // B, BR or a return
    output logic                sync_o,
    output logic                mem_o,      // scalar LD or ST
    output salu_op_t            salu_o,
    output ctl_op_t             ctl_o,
    output sls_op_t             sls_o,
    output vop_t                vop_o
);

  logic   [18:0] body;
  guard_t        guard;
  logic          guard_bad;
  logic          body_bad;

  // GUARD
  assign body         = op_i.body;
  assign guard.en     = op_i.gen;
  assign guard.neg    = op_i.gneg;
  assign guard.is_new = op_i.gen && op_i.gnew;
  assign guard.idx    = op_i.gpred;
  assign guard.cand   = '0;
  assign guard_bad    = !op_i.gen && (op_i.gnew || op_i.gneg || op_i.gpred != '0);

  // CLASS
  always_comb begin
    is_salu_o = 1'b0;
    is_ctl_o  = 1'b0;
    is_sls_o  = 1'b0;
    is_valu_o = 1'b0;
    is_vmac_o = 1'b0;
    is_vls_o  = 1'b0;
    unique case (cls_e'(op_i.cls))
      CLS_SALU_R, CLS_SALU_I: is_salu_o = valid_i;
      CLS_CTL:                is_ctl_o = valid_i;
      CLS_SLS:                is_sls_o = valid_i;
      CLS_VALU, CLS_VPERM:    is_valu_o = valid_i;
      CLS_VMAC:               is_vmac_o = valid_i;
      default:                is_vls_o = valid_i;
    endcase
  end

  // IMMEDIATES
  // The branch and loop addresses leave here as byte offsets from the packet
  // address. Dispatch adds the address once after the class crossbar, with an
  // adder that is not shared behind the late slot select.
  logic [XLEN-1:0] branch_offset;
  logic [     8:0] loop_start_words;
  logic [     8:0] loop_end_words;
  logic [XLEN-1:0] loop_start_offset;
  logic [XLEN-1:0] loop_end_offset;
  logic [XLEN-1:0] sls_off;
  logic [XLEN-1:0] vls_off;
  logic [XLEN-1:0] vstm_off;

  // The loop end is formed as one add of (start + len) words to keep a single
  // address adder on the DC path.
  always_comb begin
    if (op_i.major == MJ_LOOPI) begin
      loop_start_words = {5'd0, body[10:7]};
      loop_end_words   = {5'd0, body[10:7]} + {2'd0, body[6:0]};
    end else begin
      loop_start_words = {4'd0, body[12:8]};
      loop_end_words   = {4'd0, body[12:8]} + {1'd0, body[7:0]};
    end
  end

  assign branch_offset     = {{11{body[18]}}, body[18:0], 2'b00};
  assign loop_start_offset = {21'd0, loop_start_words, 2'b00};
  assign loop_end_offset   = {21'd0, loop_end_words, 2'b00};
  assign sls_off           = {{27{body[4]}}, body[4:0]} << body[8:7];
  assign vls_off           = {{25{body[6]}}, body[6:0]} << body[9:8];
  assign vstm_off          = {{28{body[3]}}, body[3:0]} << body[9:8];

  // SALU
  always_comb begin
    salu_o       = '0;
    salu_o.valid = is_salu_o;
    salu_o.guard = guard;
    salu_o.fn    = SF_ADD;
    salu_o.rd    = body[18:14];
    salu_o.ra    = body[13:9];
    salu_o.rb    = body[8:4];
    salu_o.pd    = body[18:16];
    if (op_i.cls == CLS_SALU_R) begin
      if (op_i.major[2]) begin
        // MVKH keeps the low half, so rd is also read as ra
        salu_o.fn     = SF_MVKH;
        salu_o.wr_reg = 1'b1;
        salu_o.rd     = {op_i.major[1:0], body[18:16]};
        salu_o.ra     = {op_i.major[1:0], body[18:16]};
        salu_o.b_imm  = 1'b1;
        salu_o.imm    = {16'd0, body[15:0]};
      end else begin
        unique case (op_i.major)
          MJ_ALU: begin
            salu_o.fn     = salu_fn_e'({1'b0, body[3:0]});
            salu_o.wr_reg = 1'b1;
          end
          MJ_CMP: begin
            salu_o.fn      = salu_fn_e'(SF_CMPEQ + 5'(body[2:0]));
            salu_o.wr_pred = 1'b1;
          end
          default: begin
            salu_o.fn      = salu_fn_e'(SF_PAND + 5'(body[2:0]));
            salu_o.wr_pred = 1'b1;
            salu_o.ra      = {2'd0, body[15:13]};
            salu_o.rb      = {2'd0, body[12:10]};
          end
        endcase
      end
    end else begin
      salu_o.b_imm = 1'b1;
      if (op_i.major[2]) begin
        salu_o.fn     = SF_MOVB;
        salu_o.wr_reg = 1'b1;
        salu_o.rd     = {op_i.major[1:0], body[18:16]};
        salu_o.ra     = '0;
        salu_o.imm    = {{16{body[15]}}, body[15:0]};
      end else begin
        unique case (op_i.major)
          MJ_ADDI, MJ_ANDI: begin
            salu_o.fn     = (op_i.major == MJ_ADDI) ? SF_ADD : SF_AND;
            salu_o.wr_reg = 1'b1;
            salu_o.imm    = {{23{body[8]}}, body[8:0]};
          end
          MJ_SHI: begin
            salu_o.fn     = salu_fn_e'(SF_SLL + 5'(body[8:7]));
            salu_o.wr_reg = 1'b1;
            salu_o.imm    = {27'd0, body[4:0]};
          end
          default: begin
            salu_o.fn      = salu_fn_e'(SF_CMPEQ + 5'(body[15:13]));
            salu_o.wr_pred = 1'b1;
            salu_o.ra      = body[12:8];
            salu_o.imm     = {{24{body[7]}}, body[7:0]};
          end
        endcase
      end
    end
  end

  // CTL
  always_comb begin
    ctl_o            = '0;
    ctl_o.valid      = is_ctl_o;
    ctl_o.guard      = guard;
    ctl_o.fn         = CF_NOP;
    ctl_o.target     = branch_offset;
    ctl_o.loop_n     = body[18];
    ctl_o.loop_start = loop_start_offset;
    ctl_o.loop_end   = loop_end_offset;
    ctl_o.creg       = body[5:0];
    ctl_o.sync_mask  = body[15:0];
    ctl_o.sync_mem   = body[16];
    unique case (op_i.major)
      MJ_B:    ctl_o.fn = CF_B;
      MJ_BREG: begin
        unique case (body[18:16])
          BRK_BR: begin
            ctl_o.fn     = CF_BR;
            ctl_o.ra     = body[13:9];
            ctl_o.ra_new = body[15];
          end
          BRK_RETI: ctl_o.fn = CF_RETI;
          BRK_RETN: ctl_o.fn = CF_RETN;
          default:  ctl_o.fn = CF_RETE;
        endcase
      end
      MJ_LOOP: begin
        ctl_o.fn    = CF_LOOP;
        ctl_o.ra    = body[17:13];
        ctl_o.count = {27'd0, body[17:13]};
      end
      MJ_LOOPI: begin
        ctl_o.fn        = CF_LOOP;
        ctl_o.count_imm = 1'b1;
        ctl_o.count     = {25'd0, body[17:11]};
      end
      MJ_MVC: begin
        ctl_o.fn = body[18] ? CF_MVC_TO : CF_MVC_FROM;
        ctl_o.rd = body[17:13];
        ctl_o.ra = body[17:13];
      end
      MJ_SYNC: ctl_o.fn = CF_SYNC;
      default: ctl_o.fn = CF_NOP;
    endcase
  end

  // SLS
  always_comb begin
    sls_o         = '0;
    sls_o.valid   = is_sls_o;
    sls_o.guard   = guard;
    sls_o.rd      = body[18:14];
    sls_o.rs      = body[18:14];
    sls_o.ra      = body[13:9];
    sls_o.size    = size_e'(body[8:7]);
    sls_o.postinc = body[5];
    sls_o.off     = sls_off;
    unique case (op_i.major)
      MJ_LD: begin
        sls_o.fn   = SL_LD;
        sls_o.zext = body[6];
      end
      MJ_ST: begin
        sls_o.fn     = SL_ST;
        sls_o.rs_new = body[6];
      end
      default: begin
        sls_o.fn      = SL_VEXT;
        sls_o.ra      = body[4:0];
        sls_o.vs      = body[13:10];
        sls_o.size    = size_e'(body[9:8]);
        sls_o.zext    = body[7];
        sls_o.postinc = 1'b0;
        sls_o.off     = '0;
      end
    endcase
  end

  // VECTOR OPS
  always_comb begin
    vop_o       = '0;
    vop_o.valid = is_valu_o || is_vmac_o || is_vls_o;
    vop_o.guard = guard;
    vop_o.op    = op_i;
    vop_o.vd    = body[18:15];
    unique case (cls_e'(op_i.cls))
      CLS_VALU: begin
        vop_o.wr_v = !(op_i.major inside {MJ_VCMP, MJ_VCMPS});
        if (op_i.major inside {MJ_VARITHS, MJ_VSHR, MJ_VCMPS}) begin
          vop_o.s0_used = 1'b1;
          vop_o.s0_reg  = body[10:6];
          vop_o.s0_new  = (op_i.major != MJ_VSHR) && body[5];
        end
      end
      CLS_VPERM: begin
        vop_o.wr_v = (op_i.major != MJ_VLPLOG) && !(op_i.major == MJ_VLPMOV && body[18]);
        if (op_i.major == MJ_VLPMOV) vop_o.vd = body[17:14];
        if (op_i.major == MJ_VBCST) begin
          vop_o.s0_used = 1'b1;
          vop_o.s0_reg  = body[10:6];
          vop_o.s0_new  = body[5];
        end
        if (op_i.major == MJ_VWIN) begin
          vop_o.s0_used = 1'b1;
          vop_o.s0_reg  = body[5:1];
          vop_o.s0_new  = body[0];
        end
      end
      CLS_VMAC: begin
        vop_o.wr_v = (op_i.major == MJ_VMOVA) || (op_i.major == MJ_VACCR && !body[18]);
        if (op_i.major == MJ_VACCR) vop_o.vd = body[17:14];
        if (op_i.major == MJ_VMACS) begin
          vop_o.s0_used = 1'b1;
          vop_o.s0_reg  = body[10:6];
          vop_o.s0_new  = body[5];
        end
        if (op_i.major == MJ_VMACB) begin
          vop_o.s0_used = 1'b1;
          vop_o.s0_reg  = body[5:1];
          vop_o.s0_new  = body[0];
        end
      end
      CLS_VLS: begin
        vop_o.s0_used   = 1'b1;
        vop_o.s0_reg    = body[14:10];
        vop_o.is_mem    = 1'b1;
        vop_o.wr_v      = op_i.major inside {MJ_VLD, MJ_VLDS};
        vop_o.rd_v_mask = op_i.major inside {MJ_VST, MJ_VSTS, MJ_VSTM};
        unique case (op_i.major)
          MJ_VLDS, MJ_VSTS: begin
            vop_o.s1_used = 1'b1;
            vop_o.s1_reg  = body[4:0];
          end
          MJ_VSTM: begin
            vop_o.postinc = body[7];
            vop_o.off     = vstm_off;
          end
          default: begin
            vop_o.postinc = body[7];
            vop_o.off     = vls_off;
          end
        endcase
      end
      default: ;
    endcase
  end

  // FLAGS
  assign branch_o = is_ctl_o && (op_i.major == MJ_B || (op_i.major == MJ_BREG && !body[18]));
  assign sync_o   = is_ctl_o && op_i.major == MJ_SYNC;
  assign mem_o    = is_sls_o && (op_i.major == MJ_LD || op_i.major == MJ_ST);

  // UNDEFINED ENCODINGS
  function automatic logic varith_bad(input logic [3:0] fn, input logic [1:0] etype,
                                      input logic sat);
    logic defined;
    defined = fn <= VA_MAXU;
    if (etype == ET_C16) defined = fn inside {VA_ADD, VA_SUB, VA_NEG, VA_CONJ};
    else if (fn == VA_CONJ) defined = 1'b0;
    if (sat && fn inside {VA_MIN, VA_MAX, VA_MINU, VA_MAXU, VA_AVG}) defined = 1'b0;
    return !defined;
  endfunction

  function automatic logic plog_bad(input logic [2:0] fn, input logic [2:0] second);
    return fn > PLOG_MOV || (fn inside {PLOG_NOT, PLOG_MOV} && second != '0);
  endfunction

  always_comb begin
    body_bad = 1'b0;
    unique case (cls_e'(op_i.cls))
      CLS_SALU_R: begin
        unique case (op_i.major)
          MJ_ALU:  body_bad = body[3:0] > ALU_ABS || (body[3:0] == ALU_ABS && body[8:4] != '0);
          MJ_CMP:  body_bad = body[15:14] != '0 || body[3];
          MJ_PLOG: body_bad = body[9:3] != '0 || plog_bad(body[2:0], body[12:10]);
          3'd3:    body_bad = 1'b1;
          default: body_bad = 1'b0;
        endcase
      end
      CLS_SALU_I: body_bad = op_i.major == MJ_SHI && (body[6:5] != '0 || body[8:7] > SHK_SRA);
      CLS_CTL: begin
        unique case (op_i.major)
          MJ_B, MJ_LOOP, MJ_LOOPI: body_bad = 1'b0;
          MJ_BREG: body_bad = body[18] || body[14] || body[8:0] != '0;
          MJ_MVC:
          body_bad = body[12:6] != '0 || body[5:0] > CR_EBD ||
                     (body[18] && body[5:0] inside {CR_IFR, CR_CYCLO, CR_CYCHI});
          MJ_SYNC: body_bad = body[18:17] != '0;
          MJ_NOP: body_bad = body != '0;
          default: body_bad = 1'b1;
        endcase
      end
      CLS_SLS: begin
        unique case (op_i.major)
          MJ_LD, MJ_ST: body_bad = body[8:7] > SZ_W;
          MJ_VEXT: body_bad = body[9:8] > SZ_W || body[6:5] != '0;
          default: body_bad = 1'b1;
        endcase
      end
      CLS_VALU: begin
        unique case (op_i.major)
          MJ_VARITH: body_bad = varith_bad(body[3:0], body[6:5], body[4]);
          MJ_VARITHS: body_bad = varith_bad({2'd0, body[1:0]}, body[4:3], body[2]);
          MJ_VSHI, MJ_VSHR: body_bad = !body[3] && body[1:0] != '0;
          MJ_VCMP: body_bad = body[15] || body[4:3] != '0;
          MJ_VCMPS: body_bad = body[15];
          MJ_VLOGIC: body_bad = body[6:3] != '0 || body[2:0] > VL_NOT;
          default: body_bad = 1'b1;
        endcase
      end
      CLS_VPERM: begin
        unique case (op_i.major)
          MJ_VSEL:   body_bad = body[6:3] != '0;
          MJ_VBCST:  body_bad = body[14:11] != '0 || body[2:0] != '0;
          MJ_VSHUF:  body_bad = body[4:0] != '0;
          MJ_VWIN:   body_bad = body[6];
          MJ_VLPMOV: body_bad = body[13:3] != '0;
          MJ_VLPLOG: body_bad = body[9:3] != '0 || plog_bad(body[2:0], body[12:10]);
          default:   body_bad = 1'b1;
        endcase
      end
      CLS_VMAC: begin
        unique case (op_i.major)
          MJ_VMAC, MJ_VDOT8: body_bad = body[6:0] != '0;
          MJ_VMACS: body_bad = body[4:0] != '0;
          MJ_VMACB: body_bad = body[6];
          MJ_VCMUL: body_bad = body[5:0] != '0;
          MJ_VMOVA: body_bad = body[2:0] != '0;
          MJ_VACCR: body_bad = body[8:0] != '0 || body[10:9] == 2'd3;
          default: body_bad = 1'b1;
        endcase
      end
      default: begin
        unique case (op_i.major)
          MJ_VLD, MJ_VST, MJ_VSTM: body_bad = body[9:8] > SZ_W;
          MJ_VLDS, MJ_VSTS: body_bad = body[9:8] > SZ_W || body[7:5] != '0;
          default: body_bad = 1'b1;
        endcase
      end
    endcase
  end

  assign undef_o = valid_i && (guard_bad || body_bad);

endmodule
