// DC stage: packet decode, class crossbar, legality, .new candidates, collision matrix and the EX1 register.
`include "sy_assert.svh"

module sy_dispatch
  import sy_pkg::*;
#(
    parameter int unsigned ISSUE_W    = 4,
    parameter int unsigned N_SALU     = 1,
    parameter int unsigned ITCM_BYTES = 32768
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  fetch_pkt_t pkt_i,
    output logic       pkt_ready_o,
    input  fetch_pkt_t vec_pkt_i,    // handler entry packet from the side buffer
    // verilator lint_off UNUSEDSIGNAL
    // Only the flush and handler entry flags concern the EX1 register.
    input  redirect_t  redirect_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       ex_stall_i,
    output dec_pkt_t   ex_pkt_o,
    output op_t [ISSUE_W-1:0] trc_ops_o  // op words of the packet in EX1
);

  localparam int unsigned N_SRC = 2;  // program order packet and handler entry packet
  localparam logic [XLEN-1:0] PC_MASK = XLEN'(ITCM_BYTES - 1);
  localparam int unsigned N_PICK = 2;  // most ops of one class that a packet may hold

  // Writers of one packet, indexed by wsrc_e
  typedef struct packed {
    logic                 sreg_we;
    logic [SREG_AW-1:0]   sreg;
    logic [NUM_PREDS-1:0] preds;
    logic                 vreg_we;
    logic [VREG_AW-1:0]   vreg;
  } writer_t;

  // Slot selects of the first and second op of a class. Flags of the ops seen
  // so far replace a count, so that the selects need no adder.
  function automatic logic [N_PICK-1:0][ISSUE_W-1:0] pick_of(input logic [ISSUE_W-1:0] flags);
    logic [N_PICK-1:0][ISSUE_W-1:0] pick;
    logic                           seen_one;
    logic                           seen_two;
    pick     = '0;
    seen_one = 1'b0;
    seen_two = 1'b0;
    for (int i = 0; i < ISSUE_W; i++) begin
      pick[0][i] = flags[i] && !seen_one;
      pick[1][i] = flags[i] && seen_one && !seen_two;
      seen_two   = seen_two || (seen_one && flags[i]);
      seen_one   = seen_one || flags[i];
    end
    return pick;
  endfunction

  // Slot select of the first op of a class
  function automatic logic [ISSUE_W-1:0] first_of(input logic [ISSUE_W-1:0] flags);
    logic [ISSUE_W-1:0] first;
    logic               seen;
    seen = 1'b0;
    for (int i = 0; i < ISSUE_W; i++) begin
      first[i] = flags[i] && !seen;
      seen     = seen || flags[i];
    end
    return first;
  endfunction

  // More than limit ops of a class
  function automatic logic more_than(input logic [ISSUE_W-1:0] flags, input int unsigned limit);
    logic [N_PICK+1:0] seen;  // seen[k]: at least k ops so far
    seen    = '0;
    seen[0] = 1'b1;
    for (int i = 0; i < ISSUE_W; i++) begin
      for (int k = N_PICK + 1; k > 0; k--) begin
        seen[k] = seen[k] || (seen[k-1] && flags[i]);
      end
    end
    return seen[limit+1];
  endfunction

  // Illegal .new: no candidate, or a candidate with a .new guard of its own
  function automatic logic new_bad(input logic is_new, input logic [MAX_SALU-1:0] cand,
                                   input logic [MAX_SALU-1:0] cand_gnew);
    return is_new && (cand == '0 || (cand & cand_gnew) != '0);
  endfunction

  function automatic logic [NUM_PREDS-1:0] pred_bit(input logic [PRED_AW-1:0] idx);
    return NUM_PREDS'(1) << idx;
  endfunction

  function automatic logic [NUM_SREGS-1:0] reg_bit(input logic [SREG_AW-1:0] idx);
    return NUM_SREGS'(1) << idx;
  endfunction

  // The address sums are written as a parallel prefix adder. Synthesis shares
  // a plain sum behind the late slot select and builds it as a ripple chain.
  function automatic logic [XLEN-1:0] add_prefix(input logic [XLEN-1:0] a,
                                                 input logic [XLEN-1:0] b);
    logic [XLEN-1:0] generate_bits;
    logic [XLEN-1:0] propagate_bits;
    logic [XLEN-1:0] half_sum;
    generate_bits  = a & b;
    propagate_bits = a ^ b;
    half_sum       = propagate_bits;
    for (int unsigned span = 1; span < XLEN; span = span * 2) begin
      for (int i = XLEN - 1; i >= int'(span); i--) begin
        generate_bits[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-span]);
        propagate_bits[i] = propagate_bits[i] & propagate_bits[i-span];
      end
    end
    return half_sum ^ {generate_bits[XLEN-2:0], 1'b0};
  endfunction

  fetch_pkt_t src_pkt     [N_SRC];
  dec_pkt_t   dec_pkt     [N_SRC];
  logic       src_exc_now [N_SRC];  // packet exception as decoded this cycle
  coll_t      src_coll_now[N_SRC];
  logic       src_exc     [N_SRC];  // the same, registered for the handler entry packet
  coll_t      src_coll    [N_SRC];

  assign src_pkt[0] = pkt_i;
  assign src_pkt[1] = vec_pkt_i;

  // PACKET DECODE
  // The handler entry packet has its own decoders because it is selected by
  // the redirect, which is settled late in the cycle.
  for (genvar s = 0; s < N_SRC; s++) begin : g_src
    fetch_pkt_t                pkt;
    logic       [ ISSUE_W-1:0] is_salu;
    logic       [ ISSUE_W-1:0] is_ctl;
    logic       [ ISSUE_W-1:0] is_sls;
    logic       [ ISSUE_W-1:0] is_valu;
    logic       [ ISSUE_W-1:0] is_vmac;
    logic       [ ISSUE_W-1:0] is_vls;
    logic       [ ISSUE_W-1:0] undef;
    logic       [ ISSUE_W-1:0] branch;
    logic       [ ISSUE_W-1:0] sync;
    logic       [ ISSUE_W-1:0] mem;
    logic       [ ISSUE_W-1:0] istp_write;
    salu_op_t                  slot_salu     [ISSUE_W];
    ctl_op_t                   slot_ctl      [ISSUE_W];
    sls_op_t                   slot_sls      [ISSUE_W];
    vop_t                      slot_vop      [ISSUE_W];

    salu_op_t   [MAX_SALU-1:0] salu;
    ctl_op_t                   ctl;
    sls_op_t                   sls;
    vop_t                      valu;
    vop_t                      vmac;
    vop_t       [   N_VLS-1:0] vls;
    logic                      overflow;
    logic                      placement_bad;
    logic                      new_illegal;
    logic                      illegal;
    logic       [MAX_SALU-1:0] salu_gnew;
    writer_t    [  N_WSRC-1:0] writer;
    coll_t                     coll;
    rd_sel_t                   rd_sel;

    assign pkt = src_pkt[s];

    for (genvar i = 0; i < ISSUE_W; i++) begin : g_slot
      sy_decode u_decode (
          .valid_i  (pkt.valid && pkt.op_valid[i]),
          .op_i     (pkt.ops[i]),
          .is_salu_o(is_salu[i]),
          .is_ctl_o (is_ctl[i]),
          .is_sls_o (is_sls[i]),
          .is_valu_o(is_valu[i]),
          .is_vmac_o(is_vmac[i]),
          .is_vls_o (is_vls[i]),
          .undef_o  (undef[i]),
          .branch_o (branch[i]),
          .sync_o   (sync[i]),
          .mem_o    (mem[i]),
          .salu_o   (slot_salu[i]),
          .ctl_o    (slot_ctl[i]),
          .sls_o    (slot_sls[i]),
          .vop_o    (slot_vop[i])
      );

      // An ISTP move in a delay packet could restart the vector-line read
      // after the interrupt was prioritized, past the entry limit.
      assign istp_write[i] = is_ctl[i] && slot_ctl[i].fn == CF_MVC_TO &&
                             slot_ctl[i].creg == CR_ISTP;
    end

    // CLASS CROSSBAR
    // Slot selects are one-hot per unit, so the routing is an AND-OR tree.
    logic [N_PICK-1:0][ISSUE_W-1:0] pick_salu;
    logic [N_PICK-1:0][ISSUE_W-1:0] pick_vls;
    logic [     ISSUE_W-1:0]        pick_ctl;
    logic [     ISSUE_W-1:0]        pick_sls;
    logic [     ISSUE_W-1:0]        pick_valu;
    logic [     ISSUE_W-1:0]        pick_vmac;

    assign pick_salu = pick_of(is_salu);
    assign pick_vls  = pick_of(is_vls);
    assign pick_ctl  = first_of(is_ctl);
    assign pick_sls  = first_of(is_sls);
    assign pick_valu = first_of(is_valu);
    assign pick_vmac = first_of(is_vmac);

    always_comb begin
      salu = '0;
      ctl  = '0;
      sls  = '0;
      valu = '0;
      vmac = '0;
      vls  = '0;
      for (int i = 0; i < ISSUE_W; i++) begin
        for (int u = 0; u < N_SALU; u++) begin
          if (pick_salu[u][i]) salu[u] = salu_op_t'(salu[u] | slot_salu[i]);
        end
        for (int u = 0; u < N_VLS; u++) begin
          if (pick_vls[u][i]) vls[u] = vop_t'(vls[u] | slot_vop[i]);
        end
        if (pick_ctl[i]) ctl = ctl_op_t'(ctl | slot_ctl[i]);
        if (pick_sls[i]) sls = sls_op_t'(sls | slot_sls[i]);
        if (pick_valu[i]) valu = vop_t'(valu | slot_vop[i]);
        if (pick_vmac[i]) vmac = vop_t'(vmac | slot_vop[i]);
      end

      // .new candidates
      for (int k = 0; k < MAX_SALU; k++) begin
        salu_gnew[k] = salu[k].guard.is_new;
      end
      for (int u = 0; u < MAX_SALU; u++) begin
        for (int k = 0; k < MAX_SALU; k++) begin
          salu[u].guard.cand[k] = salu[k].wr_pred && salu[k].pd == salu[u].guard.idx;
        end
      end
      for (int k = 0; k < MAX_SALU; k++) begin
        ctl.guard.cand[k]  = salu[k].wr_pred && salu[k].pd == ctl.guard.idx;
        ctl.ra_cand[k]     = salu[k].wr_reg && salu[k].rd == ctl.ra;
        sls.guard.cand[k]  = salu[k].wr_pred && salu[k].pd == sls.guard.idx;
        sls.rs_cand[k]     = salu[k].wr_reg && salu[k].rd == sls.rs;
        valu.guard.cand[k] = salu[k].wr_pred && salu[k].pd == valu.guard.idx;
        valu.s0_cand[k]    = salu[k].wr_reg && salu[k].rd == valu.s0_reg;
        vmac.guard.cand[k] = salu[k].wr_pred && salu[k].pd == vmac.guard.idx;
        vmac.s0_cand[k]    = salu[k].wr_reg && salu[k].rd == vmac.s0_reg;
        for (int u = 0; u < N_VLS; u++) begin
          vls[u].guard.cand[k] = salu[k].wr_pred && salu[k].pd == vls[u].guard.idx;
          vls[u].s0_cand[k]    = salu[k].wr_reg && salu[k].rd == vls[u].s0_reg;
        end
      end
    end

    // LEGALITY
    always_comb begin
      overflow = more_than(is_salu, N_SALU) || more_than(is_ctl, 1) || more_than(is_sls, 1) ||
          more_than(is_valu, 1) || more_than(is_vmac, 1) || more_than(is_vls, N_VLS);

      placement_bad = (pkt.dly != '0 && (branch != '0 || sync != '0 || istp_write != '0)) ||
                      (pkt.dly == 2'(BR_DELAY) && mem != '0);

      new_illegal = 1'b0;
      for (int u = 0; u < MAX_SALU; u++) begin
        new_illegal |= new_bad(salu[u].guard.is_new, salu[u].guard.cand, salu_gnew);
      end
      new_illegal |= new_bad(ctl.guard.is_new, ctl.guard.cand, salu_gnew);
      new_illegal |= new_bad(ctl.ra_new, ctl.ra_cand, salu_gnew);
      new_illegal |= new_bad(sls.guard.is_new, sls.guard.cand, salu_gnew);
      new_illegal |= new_bad(sls.rs_new, sls.rs_cand, salu_gnew);
      new_illegal |= new_bad(valu.guard.is_new, valu.guard.cand, salu_gnew);
      new_illegal |= new_bad(valu.s0_new, valu.s0_cand, salu_gnew);
      new_illegal |= new_bad(vmac.guard.is_new, vmac.guard.cand, salu_gnew);
      new_illegal |= new_bad(vmac.s0_new, vmac.s0_cand, salu_gnew);
      for (int u = 0; u < N_VLS; u++) begin
        new_illegal |= new_bad(vls[u].guard.is_new, vls[u].guard.cand, salu_gnew);
        new_illegal |= new_bad(vls[u].s0_new, vls[u].s0_cand, salu_gnew);
      end

      illegal = undef != '0 || overflow || placement_bad || new_illegal;
    end

    // WRITE COLLISIONS
    always_comb begin
      writer = '0;
      for (int k = 0; k < MAX_SALU; k++) begin
        writer[int'(WS_SALU0)+k].sreg_we = salu[k].wr_reg;
        writer[int'(WS_SALU0)+k].sreg    = salu[k].rd;
        writer[int'(WS_SALU0)+k].preds   = salu[k].wr_pred ? pred_bit(salu[k].pd) : '0;
      end

      writer[WS_CTL].sreg_we = ctl.valid && ctl.fn == CF_MVC_FROM;
      writer[WS_CTL].sreg = ctl.rd;
      writer[WS_CTL].preds = {NUM_PREDS{ctl.valid && ctl.fn == CF_MVC_TO && ctl.creg == CR_PRED}};

      writer[WS_SLD].sreg_we = sls.valid && sls.fn != SL_ST;
      writer[WS_SLD].sreg = sls.rd;
      writer[WS_SINC].sreg_we = sls.valid && sls.postinc;
      writer[WS_SINC].sreg = sls.ra;

      for (int u = 0; u < N_VLS; u++) begin
        writer[int'(WS_VINC0)+u].sreg_we = vls[u].valid && vls[u].postinc;
        writer[int'(WS_VINC0)+u].sreg    = vls[u].s0_reg;
        writer[int'(WS_VLD0)+u].vreg_we  = vls[u].wr_v;
        writer[int'(WS_VLD0)+u].vreg     = vls[u].vd;
      end

      writer[WS_VALU].vreg_we = valu.wr_v;
      writer[WS_VALU].vreg    = valu.vd;
      writer[WS_VMAC].vreg_we = vmac.wr_v;
      writer[WS_VMAC].vreg    = vmac.vd;

      coll = '0;
      for (int i = 0; i < N_WSRC; i++) begin
        for (int j = i + 1; j < N_WSRC; j++) begin
          coll[i][j] = (writer[i].sreg_we && writer[j].sreg_we && writer[i].sreg == writer[j].sreg) ||
                       (writer[i].preds & writer[j].preds) != '0 ||
                       (writer[i].vreg_we && writer[j].vreg_we && writer[i].vreg == writer[j].vreg);
        end
      end
    end

    // READ SELECTS
    // The EX1 read ports take one-hot selects, so that the register read
    // starts from a flop and one AND-OR level rather than a 5-bit mux tree.
    always_comb begin
      rd_sel = '0;
      for (int u = 0; u < MAX_SALU; u++) begin
        rd_sel.salu_a[u] = reg_bit(salu[u].ra);
        rd_sel.salu_b[u] = reg_bit(salu[u].rb);
      end
      rd_sel.ctl_a     = reg_bit(ctl.ra);
      rd_sel.sls_a     = reg_bit(sls.ra);
      rd_sel.sls_s     = reg_bit(sls.rs);
      rd_sel.vop_s0[0] = reg_bit(valu.s0_reg);
      rd_sel.vop_s1[0] = reg_bit(valu.s1_reg);
      rd_sel.vop_s0[1] = reg_bit(vmac.s0_reg);
      rd_sel.vop_s1[1] = reg_bit(vmac.s1_reg);
      for (int u = 0; u < N_VLS; u++) begin
        rd_sel.vop_s0[2+u] = reg_bit(vls[u].s0_reg);
        rd_sel.vop_s1[2+u] = reg_bit(vls[u].s1_reg);
      end
    end

    // ADDRESS SUMS
    // The loop addresses drop the carry out of the ITCM, as the PC does.
    logic [XLEN-1:0] target;
    logic [XLEN-1:0] loop_start;
    logic [XLEN-1:0] loop_end;

    assign target     = add_prefix(pkt.pc, ctl.target);
    assign loop_start = add_prefix(pkt.pc, ctl.loop_start) & PC_MASK;
    assign loop_end   = add_prefix(pkt.pc, ctl.loop_end) & PC_MASK;

    assign src_exc_now[s]  = pkt.valid && (pkt.exc || illegal);
    assign src_coll_now[s] = coll;

    // DECODED PACKET
    // An illegal packet leaves every op invalid, so no unit acts on it. A loop
    // overflow keeps the ops and the collision matrix, because a collision or
    // a misaligned access of the same packet outranks it.
    always_comb begin
      dec_pkt[s]                = '0;
      dec_pkt[s].valid          = pkt.valid;
      dec_pkt[s].pc             = pkt.pc;
      dec_pkt[s].next_pc        = pkt.next_pc;
      dec_pkt[s].seq            = pkt.seq;
      dec_pkt[s].dly            = pkt.dly;
      dec_pkt[s].loop           = pkt.loop;
      dec_pkt[s].exc            = src_exc[s];
      dec_pkt[s].ovf            = pkt.valid && pkt.ovf;
      dec_pkt[s].salu           = salu;
      dec_pkt[s].ctl            = ctl;
      dec_pkt[s].ctl.target     = target;
      dec_pkt[s].ctl.loop_start = loop_start;
      dec_pkt[s].ctl.loop_end   = loop_end;
      dec_pkt[s].sls            = sls;
      dec_pkt[s].valu           = valu;
      dec_pkt[s].vmac           = vmac;
      dec_pkt[s].vls            = vls;
      dec_pkt[s].coll           = src_coll[s];
      dec_pkt[s].rd_sel         = rd_sel;
      if (dec_pkt[s].exc) begin
        for (int u = 0; u < MAX_SALU; u++) dec_pkt[s].salu[u].valid = 1'b0;
        for (int u = 0; u < N_VLS; u++) dec_pkt[s].vls[u].valid = 1'b0;
        dec_pkt[s].ctl.valid  = 1'b0;
        dec_pkt[s].sls.valid  = 1'b0;
        dec_pkt[s].valu.valid = 1'b0;
        dec_pkt[s].vmac.valid = 1'b0;
        dec_pkt[s].coll       = '0;
      end
    end
  end

  // HANDLER ENTRY CHECKS AND SUMS
  // The side buffer packet holds still while fetch reports it ready, and the
  // control unit takes an interrupt only after a full cycle of ready. The
  // packet's exception, collision matrix and address sums are therefore
  // registered, which keeps them off the path from the side buffer and stops
  // synthesis from sharing one adder between the two decoders behind the late
  // handler select.
  logic                 vec_exc_q;
  coll_t                vec_coll_q;
  logic [2:0][XLEN-1:0] vec_sums_q;
  dec_pkt_t             vec_dec;

  assign src_exc[0]  = src_exc_now[0];
  assign src_coll[0] = src_coll_now[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vec_exc_q  <= 1'b0;
      vec_coll_q <= '0;
    end else begin
      vec_exc_q  <= src_exc_now[1];
      vec_coll_q <= src_coll_now[1];
    end
  end

  always_ff @(posedge clk_i) begin
    vec_sums_q <= {dec_pkt[1].ctl.target, dec_pkt[1].ctl.loop_start, dec_pkt[1].ctl.loop_end};
  end

  assign src_exc[1]  = vec_exc_q;
  assign src_coll[1] = vec_coll_q;

  always_comb begin
    vec_dec = dec_pkt[1];
    {vec_dec.ctl.target, vec_dec.ctl.loop_start, vec_dec.ctl.loop_end} = vec_sums_q;
  end

  // EX1 REGISTER
  dec_pkt_t ex_pkt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_pkt_q <= '0;
    end else if (redirect_i.valid) begin
      ex_pkt_q <= redirect_i.vec ? vec_dec : '0;
    end else if (!ex_stall_i) begin
      ex_pkt_q <= dec_pkt[0];
    end
  end

  assign ex_pkt_o    = ex_pkt_q;
  assign pkt_ready_o = !ex_stall_i || !ex_pkt_q.valid;

  // TRACE WORDS
  // Kept beside the EX1 register for the commit monitor only. Nothing else
  // reads them, so synthesis removes them.
  op_t [ISSUE_W-1:0] trc_ops_q;

  always_ff @(posedge clk_i) begin
    if (redirect_i.valid) begin
      trc_ops_q <= vec_pkt_i.ops[ISSUE_W-1:0];
    end else if (!ex_stall_i) begin
      trc_ops_q <= pkt_i.ops[ISSUE_W-1:0];
    end
  end

  assign trc_ops_o = trc_ops_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam logic [MAX_ISSUE_W-1:0] SLOT_MASK = MAX_ISSUE_W'((64'd1 << ISSUE_W) - 1);

  // selects of the EX1 register against its index fields
  logic rd_sel_match;

  always_comb begin
    rd_sel_match = ex_pkt_q.rd_sel.ctl_a == reg_bit(ex_pkt_q.ctl.ra);
    rd_sel_match &= ex_pkt_q.rd_sel.sls_a == reg_bit(ex_pkt_q.sls.ra);
    rd_sel_match &= ex_pkt_q.rd_sel.sls_s == reg_bit(ex_pkt_q.sls.rs);
    rd_sel_match &= ex_pkt_q.rd_sel.vop_s0[0] == reg_bit(ex_pkt_q.valu.s0_reg);
    rd_sel_match &= ex_pkt_q.rd_sel.vop_s1[0] == reg_bit(ex_pkt_q.valu.s1_reg);
    rd_sel_match &= ex_pkt_q.rd_sel.vop_s0[1] == reg_bit(ex_pkt_q.vmac.s0_reg);
    rd_sel_match &= ex_pkt_q.rd_sel.vop_s1[1] == reg_bit(ex_pkt_q.vmac.s1_reg);
    for (int u = 0; u < N_SALU; u++) begin
      rd_sel_match &= ex_pkt_q.rd_sel.salu_a[u] == reg_bit(ex_pkt_q.salu[u].ra);
      rd_sel_match &= ex_pkt_q.rd_sel.salu_b[u] == reg_bit(ex_pkt_q.salu[u].rb);
    end
    for (int u = 0; u < N_VLS; u++) begin
      rd_sel_match &= ex_pkt_q.rd_sel.vop_s0[2+u] == reg_bit(ex_pkt_q.vls[u].s0_reg);
      rd_sel_match &= ex_pkt_q.rd_sel.vop_s1[2+u] == reg_bit(ex_pkt_q.vls[u].s1_reg);
    end
  end

  `SY_ASSERT_KNOWN(ex_valid_known, ex_pkt_q.valid)
  `SY_ASSERT_KNOWN(pkt_valid_known, pkt_i.valid)
  `SY_ASSERT(op_valid_contiguous,
             pkt_i.valid && !pkt_i.exc |-> (pkt_i.op_valid & (pkt_i.op_valid + 1'b1)) == '0)
  `SY_ASSERT(op_valid_in_width, pkt_i.valid && !pkt_i.exc |-> (pkt_i.op_valid & ~SLOT_MASK) == '0)
  `SY_ASSERT(vec_pkt_present, redirect_i.valid && redirect_i.vec |-> vec_pkt_i.valid)
  `SY_ASSERT(vec_held_current,
             redirect_i.valid && redirect_i.vec |-> vec_exc_q == src_exc_now[1] &&
             vec_coll_q == src_coll_now[1] && vec_dec == dec_pkt[1])
  `SY_ASSERT(stall_only_with_packet, ex_stall_i |-> ex_pkt_q.valid)
  `SY_ASSERT(stall_holds, ex_stall_i && !redirect_i.valid |=> $stable(ex_pkt_q))
  `SY_ASSERT(rd_sel_current, ex_pkt_q.valid |-> rd_sel_match)
`endif

endmodule
