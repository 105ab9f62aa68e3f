// Self-checking testbench of sy_dispatch: legality, class routing, immediates, .new candidates and collisions.
`timescale 1ns / 1ps

module tb_decode;
  import sy_pkg::*;

  parameter int unsigned ISSUE_W = 8;
  parameter int unsigned N_SALU = 2;
  parameter int unsigned ITCM_BYTES = 32768;

  logic       clk;
  logic       rst_n;
  fetch_pkt_t pkt;
  fetch_pkt_t vec_pkt;
  redirect_t  redirect;
  logic       ex_stall;
  logic       pkt_ready;
  dec_pkt_t   ex_pkt;

  sy_dispatch #(
      .ISSUE_W   (ISSUE_W),
      .N_SALU    (N_SALU),
      .ITCM_BYTES(ITCM_BYTES)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .pkt_i      (pkt),
      .pkt_ready_o(pkt_ready),
      .vec_pkt_i  (vec_pkt),
      .redirect_i (redirect),
      .ex_stall_i (ex_stall),
      .ex_pkt_o   (ex_pkt)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned seq = 0;

  // ENCODING
  function automatic op_t enc(input int cls, input int major, input int body);
    op_t op;
    op       = '0;
    op.cls   = 3'(cls);
    op.major = 3'(major);
    op.body  = 19'(body);
    return op;
  endfunction

  function automatic op_t grd(input op_t op, input int gp, input bit gz = 0, input bit gn = 0);
    op.gen   = 1'b1;
    op.gpred = 3'(gp);
    op.gneg  = gz;
    op.gnew  = gn;
    return op;
  endfunction

  function automatic op_t alu(int rd, int ra, int rb, int fn);
    return enc(0, 0, rd << 14 | ra << 9 | rb << 4 | fn);
  endfunction
  function automatic op_t cmp(int pd, int ra, int rb, int cond);
    return enc(0, 1, pd << 16 | ra << 9 | rb << 4 | cond);
  endfunction
  function automatic op_t plog(int pd, int pa, int pb, int fn);
    return enc(0, 2, pd << 16 | pa << 13 | pb << 10 | fn);
  endfunction
  function automatic op_t mvkh(int rd, int imm);
    return enc(0, 4 | rd >> 3, (rd & 7) << 16 | (imm & 'hffff));
  endfunction
  function automatic op_t addi(int rd, int ra, int imm);
    return enc(1, 0, rd << 14 | ra << 9 | (imm & 'h1ff));
  endfunction
  function automatic op_t shi(int rd, int ra, int kind, int sh);
    return enc(1, 2, rd << 14 | ra << 9 | kind << 7 | sh);
  endfunction
  function automatic op_t cmpi(int pd, int ra, int imm, int cond);
    return enc(1, 3, pd << 16 | cond << 13 | ra << 8 | (imm & 'hff));
  endfunction
  function automatic op_t movk(int rd, int imm);
    return enc(1, 4 | rd >> 3, (rd & 7) << 16 | (imm & 'hffff));
  endfunction
  function automatic op_t br_off(int off);
    return enc(2, 0, off & 'h7ffff);
  endfunction
  function automatic op_t breg(int kind, int n, int ra);
    return enc(2, 1, kind << 16 | n << 15 | ra << 9);
  endfunction
  function automatic op_t loop(int n, int rc, int start, int len);
    return enc(2, 2, n << 18 | rc << 13 | start << 8 | len);
  endfunction
  function automatic op_t loopi(int n, int count, int start, int len);
    return enc(2, 3, n << 18 | count << 11 | start << 7 | len);
  endfunction
  function automatic op_t mvc(int dir, int r, int cr);
    return enc(2, 4, dir << 18 | r << 13 | cr);
  endfunction
  function automatic op_t sync(int mask, int m);
    return enc(2, 5, m << 16 | mask);
  endfunction
  function automatic op_t nop();
    return enc(2, 6, 0);
  endfunction
  function automatic op_t ld(int rd, int ra, int size, int z, int pi, int off);
    return enc(3, 0, rd << 14 | ra << 9 | size << 7 | z << 6 | pi << 5 | (off & 31));
  endfunction
  function automatic op_t st(int rs, int ra, int size, int n, int pi, int off);
    return enc(3, 1, rs << 14 | ra << 9 | size << 7 | n << 6 | pi << 5 | (off & 31));
  endfunction
  function automatic op_t vext(int rd, int vs, int size, int z, int rb);
    return enc(3, 2, rd << 14 | vs << 10 | size << 8 | z << 7 | rb);
  endfunction
  function automatic op_t varith(int vd, int va, int vb, int t, int s, int fn);
    return enc(4, 0, vd << 15 | va << 11 | vb << 7 | t << 5 | s << 4 | fn);
  endfunction
  function automatic op_t variths(int vd, int va, int rs, int n, int t, int s, int fn);
    return enc(4, 1, vd << 15 | va << 11 | rs << 6 | n << 5 | t << 3 | s << 2 | fn);
  endfunction
  function automatic op_t vshi(int vd, int va, int sh, int t, int kind, int rnd);
    return enc(4, 2, vd << 15 | va << 11 | sh << 6 | t << 4 | kind << 2 | rnd);
  endfunction
  function automatic op_t vshr(int vd, int va, int rs, int t, int kind, int rnd);
    return enc(4, 3, vd << 15 | va << 11 | rs << 6 | t << 4 | kind << 2 | rnd);
  endfunction
  function automatic op_t vcmp(int lpd, int va, int vb, int t, int cond);
    return enc(4, 4, lpd << 16 | va << 11 | vb << 7 | t << 5 | cond);
  endfunction
  function automatic op_t vlogic(int vd, int va, int vb, int fn);
    return enc(4, 6, vd << 15 | va << 11 | vb << 7 | fn);
  endfunction
  function automatic op_t vsel(int vd, int va, int vb, int lp);
    return enc(5, 0, vd << 15 | va << 11 | vb << 7 | lp);
  endfunction
  function automatic op_t vbcst(int vd, int rs, int n, int t);
    return enc(5, 1, vd << 15 | rs << 6 | n << 5 | t << 3);
  endfunction
  function automatic op_t vshuf(int vd, int va, int vb, int t);
    return enc(5, 2, vd << 15 | va << 11 | vb << 7 | t << 5);
  endfunction
  function automatic op_t vwin(int vd, int va, int vb, int rs, int n);
    return enc(5, 3, vd << 15 | va << 11 | vb << 7 | rs << 1 | n);
  endfunction
  function automatic op_t vlpmov(int dir, int v, int lp);
    return enc(5, 4, dir << 18 | v << 14 | lp);
  endfunction
  function automatic op_t vlplog(int lpd, int lpa, int lpb, int fn);
    return enc(5, 5, lpd << 16 | lpa << 13 | lpb << 10 | fn);
  endfunction
  function automatic op_t vmac(int ac, int ow, int va, int vb);
    return enc(6, 0, ac << 16 | ow << 15 | va << 11 | vb << 7);
  endfunction
  function automatic op_t vmacs(int ac, int ow, int va, int rs, int n);
    return enc(6, 1, ac << 16 | ow << 15 | va << 11 | rs << 6 | n << 5);
  endfunction
  function automatic op_t vmacb(int ac, int ow, int va, int vb, int rs, int n);
    return enc(6, 2, ac << 16 | ow << 15 | va << 11 | vb << 7 | rs << 1 | n);
  endfunction
  function automatic op_t vcmul(int ac, int ow, int va, int vb, int cj);
    return enc(6, 4, ac << 16 | ow << 15 | va << 11 | vb << 7 | cj << 6);
  endfunction
  function automatic op_t vmova(int vd, int ac, int sh, int rnd, int s, int clr);
    return enc(6, 5, vd << 15 | ac << 12 | sh << 7 | rnd << 5 | s << 4 | clr << 3);
  endfunction
  function automatic op_t vaccr(int dir, int v, int ac, int slice);
    return enc(6, 6, dir << 18 | v << 14 | ac << 11 | slice << 9);
  endfunction
  function automatic op_t vld(int vd, int ra, int e, int pi, int off);
    return enc(7, 0, vd << 15 | ra << 10 | e << 8 | pi << 7 | (off & 127));
  endfunction
  function automatic op_t vst(int vs, int ra, int e, int pi, int off);
    return enc(7, 1, vs << 15 | ra << 10 | e << 8 | pi << 7 | (off & 127));
  endfunction
  function automatic op_t vlds(int vd, int ra, int e, int rs);
    return enc(7, 2, vd << 15 | ra << 10 | e << 8 | rs);
  endfunction
  function automatic op_t vstm(int vs, int ra, int e, int pi, int lp, int off);
    return enc(7, 4, vs << 15 | ra << 10 | e << 8 | pi << 7 | lp << 4 | (off & 15));
  endfunction

  // PACKET DRIVER
  op_t         ops   [MAX_ISSUE_W];
  int unsigned n_ops;
  dec_pkt_t    d;

  task automatic clear();
    n_ops = 0;
  endtask

  task automatic add(input op_t op);
    ops[n_ops] = op;
    n_ops++;
  endtask

  function automatic fetch_pkt_t build(input logic [XLEN-1:0] pc, input logic [1:0] dly);
    fetch_pkt_t p;
    p         = '0;
    p.valid   = 1'b1;
    p.pc      = pc;
    p.next_pc = pc + 4 * n_ops;
    p.dly     = dly;
    p.seq     = SEQ_W'(seq);
    for (int k = 0; k < n_ops; k++) begin
      p.ops[k]      = ops[k];
      p.ops[k].par  = (k + 1 < n_ops);
      p.op_valid[k] = 1'b1;
    end
    return p;
  endfunction

  // Presents the packet for one cycle and samples the EX1 register after the edge.
  task automatic run(input logic [XLEN-1:0] pc = 32'h100, input logic [1:0] dly = 2'd0);
    @(negedge clk);
    pkt      = build(pc, dly);
    ex_stall = 1'b0;
    redirect = '0;
    seq++;
    @(posedge clk);
    #1;
    d = ex_pkt;
    @(negedge clk);
    pkt = '0;
  endtask

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed: %s", what);
    end
  endtask

  task automatic expect_legal(input string what);
    check(d.valid === 1'b1 && d.exc === 1'b0, {what, ": expected legal"});
  endtask

  task automatic expect_illegal(input string what);
    check(d.valid === 1'b1 && d.exc === 1'b1, {what, ": expected illegal"});
    check(
        d.ctl.valid === 1'b0 && d.sls.valid === 1'b0 && d.salu[0].valid === 1'b0 &&
          d.vls[0].valid === 1'b0 && d.valu.valid === 1'b0 && d.vmac.valid === 1'b0,
        {what, ": illegal packet leaves every op invalid"});
  endtask

  // One-op packets
  task automatic one_legal(input op_t op, input string what);
    clear();
    add(op);
    run();
    expect_legal(what);
  endtask

  task automatic one_illegal(input op_t op, input string what);
    clear();
    add(op);
    run();
    expect_illegal(what);
  endtask

  function automatic coll_t pair(input wsrc_e i, input wsrc_e j);
    coll_t c;
    c       = '0;
    c[i][j] = 1'b1;
    return c;
  endfunction

  // TESTS
  task automatic test_fields();
    // ALU add r3 = r1 + r2
    one_legal(alu(3, 1, 2, 0), "alu add");
    check(
        d.salu[0].valid && d.salu[0].fn == SF_ADD && d.salu[0].rd == 3 && d.salu[0].ra == 1 &&
          d.salu[0].rb == 2 && d.salu[0].wr_reg && !d.salu[0].wr_pred && !d.salu[0].b_imm,
        "alu fields");

    // CMP p5 = r4 GEU r6
    one_legal(cmp(5, 4, 6, 7), "cmp");
    check(d.salu[0].fn == SF_CMPGEU && d.salu[0].pd == 5 && d.salu[0].wr_pred && !d.salu[0].wr_reg,
          "cmp fields");

    // PLOG p1 = p2 ANDN p3
    one_legal(plog(1, 2, 3, 3), "plog");
    check(d.salu[0].fn == SF_PANDN && d.salu[0].pd == 1 && d.salu[0].ra == 2 && d.salu[0].rb == 3,
          "plog fields");

    // MVKH r26, 0xbeef: rd spans the major field
    one_legal(mvkh(26, 'hbeef), "mvkh");
    check(
        d.salu[0].fn == SF_MVKH && d.salu[0].rd == 26 && d.salu[0].ra == 26 &&
          d.salu[0].b_imm && d.salu[0].imm[15:0] == 16'hbeef,
        "mvkh fields");

    // MOVK r9, -5
    one_legal(movk(9, -5), "movk");
    check(d.salu[0].fn == SF_MOVB && d.salu[0].rd == 9 && d.salu[0].imm == 32'hffff_fffb,
          "movk sign extension");

    // ADDI r2, r3, -256
    one_legal(addi(2, 3, -256), "addi");
    check(d.salu[0].fn == SF_ADD && d.salu[0].b_imm && d.salu[0].imm == 32'hffff_ff00,
          "addi immediate");

    // SHI arithmetic right by 31
    one_legal(shi(2, 3, 2, 31), "shi sra");
    check(d.salu[0].fn == SF_SRA && d.salu[0].imm == 32'd31, "shi fields");

    // CMPI p7 = r12 LT -1
    one_legal(cmpi(7, 12, -1, 2), "cmpi");
    check(
        d.salu[0].fn == SF_CMPLT && d.salu[0].pd == 7 && d.salu[0].ra == 12 &&
          d.salu[0].imm == 32'hffff_ffff,
        "cmpi fields");

    // B -3 at 0x100 goes to 0xf4
    clear();
    add(br_off(-3));
    run(32'h100);
    expect_legal("b back");
    check(d.ctl.fn == CF_B && d.ctl.target == 32'h0000_00f4, "b target backwards");

    // B +0x3ffff at 0x8000_0000 goes to 0x8000_0000 + 0xffffc
    clear();
    add(br_off('h3ffff));
    run(32'h8000_0000);
    check(d.ctl.target == 32'h800f_fffc, "b target forward");

    // LOOP1 rc r7, start 2, len 5 at 0x200: start 0x208, end 0x21c
    clear();
    add(loop(1, 7, 2, 5));
    run(32'h200);
    expect_legal("loop");
    check(
        d.ctl.fn == CF_LOOP && d.ctl.loop_n && !d.ctl.count_imm && d.ctl.count[4:0] == 7 &&
          d.ctl.loop_start == 32'h208 && d.ctl.loop_end == 32'h21c,
        "loop fields");

    // LOOPI0 count 100, start 15, len 127 at 0x1000: start 0x103c, end 0x1238
    clear();
    add(loopi(0, 100, 15, 127));
    run(32'h1000);
    expect_legal("loopi");
    check(
        d.ctl.fn == CF_LOOP && !d.ctl.loop_n && d.ctl.count_imm && d.ctl.count == 100 &&
          d.ctl.loop_start == 32'h103c && d.ctl.loop_end == 32'h1238,
        "loopi fields");

    // LOOPI0 start 3, len 3 at 16 bytes below the ITCM top: start and end wrap
    clear();
    add(loopi(0, 5, 3, 3));
    run(ITCM_BYTES - 16);
    check(d.ctl.loop_start == ITCM_BYTES - 4 && d.ctl.loop_end == 32'h8, "loopi across the top");

    // LOOP1 rc r7, start 3, len 3 at 4 bytes below the top: both past it
    clear();
    add(loop(1, 7, 3, 3));
    run(ITCM_BYTES - 4);
    check(d.ctl.loop_start == 32'h8 && d.ctl.loop_end == 32'h14, "loop past the top");

    // MVC r4 = EBT, MVC PRED = r6
    one_legal(mvc(0, 4, 18), "mvc from ebt");
    check(d.ctl.fn == CF_MVC_FROM && d.ctl.rd == 4 && d.ctl.creg == 18, "mvc from fields");
    one_legal(mvc(1, 6, 15), "mvc to pred");
    check(d.ctl.fn == CF_MVC_TO && d.ctl.ra == 6 && d.ctl.creg == 15, "mvc to fields");
    one_legal(mvc(0, 1, 2), "mvc from ifr");
    one_legal(mvc(0, 1, 16), "mvc from cyclo");

    // SYNC mask 0x8001 with m
    one_legal(sync('h8001, 1), "sync");
    check(d.ctl.fn == CF_SYNC && d.ctl.sync_mask == 16'h8001 && d.ctl.sync_mem, "sync fields");

    // BR r9 and the returns
    one_legal(breg(0, 0, 9), "br");
    check(d.ctl.fn == CF_BR && d.ctl.ra == 9 && !d.ctl.ra_new, "br fields");
    one_legal(breg(1, 0, 0), "reti");
    check(d.ctl.fn == CF_RETI, "reti");
    one_legal(breg(3, 0, 0), "rete");
    check(d.ctl.fn == CF_RETE, "rete");

    one_legal(nop(), "nop");
    check(d.ctl.valid && d.ctl.fn == CF_NOP, "nop fields");

    // LD half with offset -2 scales to -4, post-increment
    one_legal(ld(3, 4, 1, 1, 1, -2), "ld half");
    check(
        d.sls.fn == SL_LD && d.sls.size == SZ_H && d.sls.zext && d.sls.postinc && d.sls.rd == 3 &&
          d.sls.ra == 4 && d.sls.off == 32'hffff_fffc,
        "ld fields");

    // ST word with offset 15 scales to 60
    one_legal(st(8, 2, 2, 0, 0, 15), "st word");
    check(
        d.sls.fn == SL_ST && d.sls.size == SZ_W && d.sls.rs == 8 && !d.sls.postinc &&
          d.sls.off == 32'd60,
        "st fields");

    // ST byte with offset -16
    one_legal(st(8, 2, 0, 0, 0, -16), "st byte");
    check(d.sls.off == 32'hffff_fff0, "st byte offset");

    // VEXT r5 = v11 element r6, half, signed
    one_legal(vext(5, 11, 1, 0, 6), "vext");
    check(
        d.sls.fn == SL_VEXT && d.sls.rd == 5 && d.sls.vs == 11 && d.sls.ra == 6 &&
          d.sls.size == SZ_H && !d.sls.zext && !d.sls.postinc,
        "vext fields");

    // VLD v3, [r20 - 1*4] with post-increment
    one_legal(vld(3, 20, 2, 1, -1), "vld");
    check(
        d.vls[0].valid && d.vls[0].is_mem && d.vls[0].s0_used && d.vls[0].s0_reg == 20 &&
          d.vls[0].postinc && d.vls[0].off == 32'hffff_fffc && d.vls[0].wr_v &&
          d.vls[0].vd == 3 && !d.vls[0].rd_v_mask,
        "vld fields");

    // VST v1, [r2 + 63]
    one_legal(vst(1, 2, 0, 0, 63), "vst");
    check(d.vls[0].off == 32'd63 && !d.vls[0].wr_v && d.vls[0].rd_v_mask && d.vls[0].vd == 1,
          "vst fields");

    // VSTM v2, [r3 - 8*2], lp5
    one_legal(vstm(2, 3, 1, 0, 5, -8), "vstm");
    check(d.vls[0].off == 32'hffff_fff0 && !d.vls[0].wr_v && d.vls[0].rd_v_mask, "vstm fields");

    // VLDS v4, [r5], stride r6
    one_legal(vlds(4, 5, 1, 6), "vlds");
    check(
        d.vls[0].s0_reg == 5 && d.vls[0].s1_used && d.vls[0].s1_reg == 6 &&
          d.vls[0].off == '0 && !d.vls[0].postinc && d.vls[0].wr_v,
        "vlds fields");

    // scalar operands and vector destinations of VALU, permute and VMAC ops
    one_legal(varith(7, 1, 2, 1, 1, 0), "varith add sat");
    check(d.valu.valid && d.valu.wr_v && d.valu.vd == 7 && !d.valu.s0_used, "varith fields");
    check(d.valu.op == ops[0], "raw op forwarded");
    one_legal(vshr(7, 1, 30, 3, 3, 2), "vshr");
    check(d.valu.s0_used && d.valu.s0_reg == 30 && !d.valu.s0_new, "vshr scalar");
    one_legal(vcmp(3, 1, 2, 0, 4), "vcmp");
    check(!d.valu.wr_v && !d.valu.s0_used, "vcmp writes no vector register");
    one_legal(vlpmov(0, 9, 2), "vlpmov out");
    check(d.valu.wr_v && d.valu.vd == 9, "vlpmov dir 0 writes v");
    one_legal(vlpmov(1, 9, 2), "vlpmov in");
    check(!d.valu.wr_v, "vlpmov dir 1 writes a lane predicate");
    one_legal(vwin(4, 5, 6, 17, 0), "vwin");
    check(d.valu.s0_used && d.valu.s0_reg == 17, "vwin scalar");
    one_legal(vbcst(4, 21, 0, 3), "vbcst");
    check(d.valu.s0_used && d.valu.s0_reg == 21 && d.valu.wr_v && d.valu.vd == 4, "vbcst fields");
    one_legal(vmacb(2, 1, 3, 4, 29, 0), "vmacb");
    check(d.vmac.valid && d.vmac.s0_used && d.vmac.s0_reg == 29 && !d.vmac.wr_v, "vmacb fields");
    one_legal(vmacs(2, 0, 3, 13, 0), "vmacs");
    check(d.vmac.s0_used && d.vmac.s0_reg == 13, "vmacs scalar");
    one_legal(vmova(12, 3, 15, 3, 1, 1), "vmova");
    check(d.vmac.wr_v && d.vmac.vd == 12, "vmova writes vd");
    one_legal(vaccr(0, 13, 1, 2), "vaccr out");
    check(d.vmac.wr_v && d.vmac.vd == 13, "vaccr dir 0 writes v");
    one_legal(vaccr(1, 13, 1, 2), "vaccr in");
    check(!d.vmac.wr_v, "vaccr dir 1 writes no vector register");

    // guard fields
    one_legal(grd(alu(1, 2, 3, 0), 6, 1), "guarded alu");
    check(
        d.salu[0].guard.en && d.salu[0].guard.neg && !d.salu[0].guard.is_new &&
          d.salu[0].guard.idx == 6,
        "guard fields");
  endtask

  task automatic test_undefined();
    one_illegal(alu(1, 2, 3, 15), "alu fn 15");
    one_illegal(alu(1, 2, 3, 14), "abs with rb");
    one_legal(alu(1, 2, 0, 14), "abs");
    one_illegal(cmp(1, 2, 3, 0) | op_t'(1 << 3), "cmp unnamed bit 3");
    one_illegal(cmp(1, 2, 3, 0) | op_t'(1 << 14), "cmp unnamed bit 14");
    one_illegal(plog(1, 2, 3, 6), "plog fn 6");
    one_illegal(plog(1, 2, 3, 4), "plog not with pb");
    one_legal(plog(1, 2, 0, 5), "plog mov");
    one_illegal(plog(1, 2, 3, 0) | op_t'(1 << 9), "plog unnamed bit");
    one_illegal(enc(0, 3, 0), "salu major 3");
    one_illegal(shi(1, 2, 3, 4), "shi kind 3");
    one_illegal(shi(1, 2, 0, 4) | op_t'(1 << 5), "shi unnamed bit");

    // guard fields without G
    one_illegal(alu(1, 2, 3, 0) | op_t'(1 << 28), "gz without g");
    one_illegal(alu(1, 2, 3, 0) | op_t'(1 << 25), "gp without g");
    one_illegal(alu(1, 2, 3, 0) | op_t'(1 << 30), "gn without g");

    one_illegal(breg(4, 0, 0), "br kind 4");
    one_illegal(breg(0, 0, 1) | op_t'(1 << 14), "br unnamed bit 14");
    one_illegal(breg(0, 0, 1) | op_t'(1 << 0), "br unnamed bit 0");
    one_illegal(mvc(1, 1, 2), "mvc to ifr");
    one_illegal(mvc(1, 1, 16), "mvc to cyclo");
    one_illegal(mvc(1, 1, 17), "mvc to cychi");
    one_illegal(mvc(0, 1, 20), "mvc from cr 20");
    one_illegal(mvc(1, 1, 63), "mvc to cr 63");
    one_illegal(mvc(0, 1, 0) | op_t'(1 << 6), "mvc unnamed bit");
    one_legal(mvc(1, 1, 19), "mvc to ebd");
    one_illegal(sync(0, 0) | op_t'(1 << 17), "sync unnamed bit");
    one_illegal(enc(2, 6, 1), "nop with body");
    one_illegal(enc(2, 7, 0), "ctl major 7");

    one_illegal(ld(1, 2, 3, 0, 0, 0), "ld size 3");
    one_illegal(st(1, 2, 3, 0, 0, 0), "st size 3");
    one_illegal(vext(1, 2, 3, 0, 0), "vext size 3");
    one_illegal(vext(1, 2, 0, 0, 0) | op_t'(1 << 5), "vext unnamed bit");
    one_illegal(enc(3, 3, 0), "sls major 3");

    one_illegal(varith(1, 2, 3, 0, 0, 10), "varith fn 10");
    one_illegal(varith(1, 2, 3, 1, 0, 7), "conj on int16");
    one_legal(varith(1, 2, 3, 3, 1, 7), "conj on complex saturating");
    one_illegal(varith(1, 2, 3, 3, 0, 2), "min on complex");
    one_illegal(varith(1, 2, 3, 0, 1, 6), "avg saturating");
    one_illegal(varith(1, 2, 3, 0, 1, 9), "maxu saturating");
    one_legal(varith(1, 2, 3, 2, 0, 9), "maxu int32");
    one_illegal(variths(1, 2, 3, 0, 3, 0, 3), "variths max on complex");
    one_illegal(variths(1, 2, 3, 0, 1, 1, 2), "variths min saturating");
    one_legal(variths(1, 2, 3, 0, 3, 1, 1), "variths sub complex saturating");
    one_illegal(vshi(1, 2, 3, 1, 0, 1), "vshi sll with rounding");
    one_illegal(vshr(1, 2, 3, 1, 1, 2), "vshr sll sat with rounding");
    one_legal(vshi(1, 2, 3, 1, 3, 3), "vshi sra rounding");
    one_illegal(vcmp(1, 2, 3, 0, 0) | op_t'(1 << 15), "vcmp unnamed bit 15");
    one_illegal(vcmp(1, 2, 3, 0, 0) | op_t'(1 << 3), "vcmp unnamed bit 3");
    one_illegal(vlogic(1, 2, 3, 5), "vlogic fn 5");
    one_illegal(vlogic(1, 2, 3, 0) | op_t'(1 << 3), "vlogic unnamed bit");
    one_illegal(enc(4, 7, 0), "valu major 7");

    one_illegal(vsel(1, 2, 3, 0) | op_t'(1 << 6), "vsel unnamed bit");
    one_illegal(vbcst(1, 2, 0, 0) | op_t'(1 << 11), "vbcst unnamed bit 11");
    one_illegal(vbcst(1, 2, 0, 0) | op_t'(1 << 0), "vbcst unnamed bit 0");
    one_illegal(vshuf(1, 2, 3, 0) | op_t'(1 << 0), "vshuf unnamed bit");
    one_illegal(vwin(1, 2, 3, 4, 0) | op_t'(1 << 6), "vwin unnamed bit");
    one_illegal(vlpmov(0, 1, 2) | op_t'(1 << 13), "vlpmov unnamed bit");
    one_illegal(vlplog(1, 2, 3, 7), "vlplog fn 7");
    one_illegal(vlplog(1, 2, 3, 4), "vlplog not with lpb");
    one_illegal(enc(5, 6, 0), "permute major 6");

    one_illegal(vmac(1, 0, 2, 3) | op_t'(1 << 0), "vmac unnamed bit");
    one_illegal(vcmul(1, 0, 2, 3, 1) | op_t'(1 << 5), "vcmul unnamed bit");
    one_legal(vcmul(1, 0, 2, 3, 1), "vcmul conjugate");
    one_illegal(vmova(1, 2, 3, 0, 0, 0) | op_t'(1 << 2), "vmova unnamed bit");
    one_illegal(vaccr(0, 1, 2, 3), "vaccr slice 3");
    one_illegal(enc(6, 7, 0), "vmac major 7");

    one_illegal(vld(1, 2, 3, 0, 0), "vld e 3");
    one_illegal(vlds(1, 2, 0, 3) | op_t'(1 << 5), "vlds unnamed bit");
    one_illegal(enc(7, 5, 0), "vls major 5");
  endtask

  task automatic test_classes();
    // SALU routing follows class order, not slot position
    clear();
    add(nop());
    add(alu(1, 2, 3, 0));
    add(ld(4, 5, 2, 0, 0, 0));
    if (N_SALU > 1) add(alu(6, 7, 8, 1));
    run();
    expect_legal("salu ops up to N_SALU");
    check(d.salu[0].valid && d.salu[0].rd == 1, "first salu op on unit 0");
    if (N_SALU > 1) check(d.salu[1].valid && d.salu[1].rd == 6, "second salu op on unit 1");

    clear();
    for (int k = 0; k <= N_SALU; k++) add(addi(k, 0, k));
    run();
    expect_illegal("one salu op too many");

    clear();
    add(nop());
    add(br_off(4));
    run();
    expect_illegal("two ctl ops");

    clear();
    add(ld(1, 2, 2, 0, 0, 0));
    add(vext(3, 1, 0, 0, 2));
    run();
    expect_illegal("two sls ops");

    clear();
    add(varith(1, 2, 3, 0, 0, 0));
    add(vsel(4, 5, 6, 0));
    run();
    expect_illegal("valu and permute share one unit");

    clear();
    add(vmac(0, 0, 1, 2));
    add(vmova(3, 1, 0, 0, 0, 0));
    run();
    expect_illegal("two vmac ops");

    clear();
    add(vst(1, 2, 0, 0, 0));
    add(varith(1, 2, 3, 0, 0, 0));
    add(vld(5, 6, 0, 0, 0));
    run();
    expect_legal("two vls ops");
    check(d.vls[0].valid && d.vls[0].rd_v_mask && d.vls[0].vd == 1, "first vls op on slot 0");
    check(d.vls[1].valid && d.vls[1].wr_v && d.vls[1].vd == 5, "second vls op on slot 1");
    check(d.valu.valid && d.valu.vd == 1, "valu op routed");

    clear();
    add(vld(1, 2, 0, 0, 0));
    add(vld(3, 2, 0, 0, 0));
    add(vst(4, 2, 0, 0, 0));
    run();
    expect_illegal("three vls ops");

    // a full packet of every class
    if (ISSUE_W >= 7) begin
      clear();
      add(vld(1, 2, 0, 0, 0));
      add(alu(1, 2, 3, 0));
      add(vmac(0, 0, 1, 2));
      add(st(4, 2, 0, 0, 0, 0));
      add(sync(0, 0));
      add(vlogic(6, 7, 8, 1));
      add(vst(9, 2, 0, 0, 0));
      run();
      expect_legal("one op of every class");
      check(
          d.ctl.fn == CF_SYNC && d.sls.fn == SL_ST && d.vmac.valid && d.valu.vd == 6 &&
            d.vls[0].vd == 1 && d.vls[1].vd == 9 && d.salu[0].rd == 1,
          "every class routed");
    end
  endtask

  task automatic test_new();
    // ST r5.new with ADD r5 in the packet
    clear();
    add(st(5, 2, 2, 1, 0, 0));
    add(alu(5, 1, 1, 0));
    run();
    expect_legal("st data .new");
    check(d.sls.rs_new && d.sls.rs_cand == 2'b01, "st candidate");

    clear();
    add(st(5, 2, 2, 1, 0, 0));
    add(alu(6, 1, 1, 0));
    run();
    expect_illegal("st .new without producer");

    clear();
    add(st(5, 2, 2, 1, 0, 0));
    add(cmp(5, 1, 1, 0));
    run();
    expect_illegal("st .new with a predicate producer only");

    // the producer itself has a .new guard
    if (N_SALU > 1) begin
      clear();
      add(cmp(1, 2, 3, 0));
      add(grd(alu(5, 1, 1, 0), 1, 0, 1));
      add(st(5, 2, 2, 1, 0, 0));
      run();
      expect_illegal("candidate with a .new guard");

      clear();
      add(cmp(1, 2, 3, 0));
      add(grd(alu(5, 1, 1, 0), 1, 0, 1));
      run();
      expect_legal("salu with .new guard");
      check(d.salu[1].guard.is_new && d.salu[1].guard.cand == 2'b01, "salu guard candidate");

      // complementary producers
      clear();
      add(grd(alu(5, 1, 1, 0), 3, 0));
      add(grd(alu(5, 2, 2, 0), 3, 1));
      add(breg(0, 1, 5));
      run();
      expect_legal("br .new with two producers");
      check(d.ctl.ra_new && d.ctl.ra_cand == 2'b11, "br candidates");
      check(d.coll == pair(WS_SALU0, WS_SALU1), "complementary writers in the matrix");
    end

    // a producer guarded by .new on its own predicate
    clear();
    add(grd(cmp(2, 1, 1, 0), 2, 0, 1));
    run();
    expect_illegal("self .new guard");

    // guard .new
    clear();
    add(grd(ld(1, 2, 2, 0, 0, 0), 4, 1, 1));
    add(cmpi(4, 3, 0, 0));
    run();
    expect_legal("guard .new");
    check(d.sls.guard.is_new && d.sls.guard.cand == 2'b01, "guard candidate");

    clear();
    add(grd(ld(1, 2, 2, 0, 0, 0), 4, 1, 1));
    add(cmpi(5, 3, 0, 0));
    run();
    expect_illegal("guard .new on another predicate");

    clear();
    add(grd(vld(1, 2, 2, 0, 0), 4, 0, 1));
    add(addi(4, 3, 0));
    run();
    expect_illegal("guard .new with a register producer");

    // scalar operands of vector ops
    clear();
    add(variths(1, 2, 7, 1, 0, 0, 0));
    add(addi(7, 7, 1));
    add(vmacb(0, 0, 1, 2, 7, 1));
    run();
    expect_legal("variths and vmacb .new");
    check(d.valu.s0_new && d.valu.s0_cand == 2'b01 && d.vmac.s0_new && d.vmac.s0_cand == 2'b01,
          "vector scalar candidates");

    clear();
    add(vwin(1, 2, 3, 9, 1));
    add(movk(10, 1));
    run();
    expect_illegal("vwin .new without producer");

    clear();
    add(vbcst(1, 31, 1, 0));
    add(mvkh(31, 1));
    run();
    expect_legal("vbcst .new with mvkh producer");

    // a SALU op of another slot that writes a register is no predicate producer
    clear();
    add(grd(nop(), 0, 0, 1));
    run();
    expect_illegal("guard .new alone");
  endtask

  task automatic test_delay();
    clear();
    add(br_off(4));
    run(32'h100, 2'd1);
    expect_illegal("b in delay packet 1");

    clear();
    add(grd(breg(0, 0, 1), 1));
    run(32'h100, 2'd2);
    expect_illegal("guarded br in delay packet 2");

    clear();
    add(breg(2, 0, 0));
    run(32'h100, 2'd3);
    expect_illegal("retn in delay packet 3");

    clear();
    add(sync(1, 0));
    run(32'h100, 2'd1);
    expect_illegal("sync in delay packet");

    clear();
    add(ld(1, 2, 2, 0, 0, 0));
    run(32'h100, 2'd3);
    expect_illegal("ld in delay packet 3");

    clear();
    add(st(1, 2, 2, 0, 0, 0));
    run(32'h100, 2'd3);
    expect_illegal("st in delay packet 3");

    clear();
    add(ld(1, 2, 2, 0, 0, 0));
    run(32'h100, 2'd2);
    expect_legal("ld in delay packet 2");

    clear();
    add(vext(1, 2, 2, 0, 0));
    run(32'h100, 2'd3);
    expect_legal("vext in delay packet 3");

    clear();
    add(loopi(0, 4, 1, 2));
    add(vld(1, 2, 0, 0, 0));
    run(32'h100, 2'd3);
    expect_legal("loop and vector load in delay packet 3");

    clear();
    add(br_off(4));
    run(32'h100, 2'd0);
    expect_legal("b outside delay packets");
  endtask

  task automatic test_collisions();
    clear();
    add(alu(4, 1, 1, 0));
    add(ld(4, 2, 2, 0, 0, 0));
    run();
    expect_legal("alu and ld to one register");
    check(d.coll == pair(WS_SALU0, WS_SLD), "salu and load collide");

    clear();
    add(ld(4, 4, 2, 0, 1, 1));
    run();
    check(d.coll == pair(WS_SLD, WS_SINC), "load destination and post-increment collide");

    clear();
    add(ld(4, 5, 2, 0, 0, 1));
    run();
    check(d.coll == '0, "load without post-increment");

    clear();
    add(cmp(2, 1, 1, 0));
    add(mvc(1, 3, 15));
    run();
    check(d.coll == pair(WS_SALU0, WS_CTL), "cmp and mvc to pred collide");

    clear();
    add(alu(7, 1, 1, 0));
    add(mvc(0, 7, 9));
    run();
    check(d.coll == pair(WS_SALU0, WS_CTL), "alu and mvc from cr collide");

    clear();
    add(alu(7, 1, 1, 0));
    add(mvc(1, 7, 9));
    run();
    check(d.coll == '0, "mvc to lc0 writes no scalar register");

    clear();
    add(vext(9, 1, 2, 0, 3));
    add(vld(1, 9, 0, 1, 2));
    run();
    check(d.coll == pair(WS_SLD, WS_VINC0), "vext and vector post-increment collide");

    clear();
    add(st(0, 9, 2, 0, 1, 1));
    add(vst(1, 3, 0, 0, 2));
    add(vld(2, 9, 0, 1, 2));
    run();
    check(d.coll == pair(WS_SINC, WS_VINC1), "scalar and second vector post-increment collide");

    clear();
    add(varith(3, 1, 2, 0, 0, 0));
    add(vld(3, 4, 0, 0, 0));
    run();
    check(d.coll == pair(WS_VALU, WS_VLD0), "valu and vld collide");

    clear();
    add(vst(5, 4, 0, 0, 0));
    add(vmova(5, 1, 0, 0, 0, 0));
    add(vlds(5, 4, 0, 1));
    run();
    check(d.coll == pair(WS_VMAC, WS_VLD1), "vmova and second vls load collide");

    clear();
    add(vaccr(1, 5, 1, 0));
    add(vld(5, 4, 0, 0, 0));
    add(vcmp(5, 1, 2, 0, 0));
    run();
    check(d.coll == '0, "vaccr in and vcmp write no vector register");

    clear();
    add(vlpmov(0, 6, 1));
    add(vmova(6, 1, 0, 0, 0, 0));
    run();
    check(d.coll == pair(WS_VALU, WS_VMAC), "vlpmov out and vmova collide");

    if (N_SALU > 1) begin
      clear();
      add(plog(3, 1, 2, 0));
      add(cmpi(3, 1, 0, 0));
      add(mvc(1, 3, 15));
      run();
      check(d.coll == (pair(WS_SALU0, WS_SALU1) | pair(WS_SALU0, WS_CTL) | pair(WS_SALU1, WS_CTL)),
            "two predicate writers and mvc to pred");
    end

    // two vector loads into one register through both slots
    clear();
    add(vld(8, 1, 0, 0, 0));
    add(vld(8, 2, 0, 0, 0));
    run();
    check(d.coll == pair(WS_VLD0, WS_VLD1), "two vector loads collide");
  endtask

  task automatic test_register();
    fetch_pkt_t held;

    // a fetch-time illegal packet clears its ops
    clear();
    add(alu(1, 2, 3, 0));
    @(negedge clk);
    pkt     = build(32'h400, 2'd0);
    pkt.exc = 1'b1;
    @(posedge clk);
    #1;
    check(ex_pkt.valid && ex_pkt.exc && !ex_pkt.ovf && !ex_pkt.salu[0].valid,
          "fetch exception passes through");

    // a loop overflow keeps its ops and collisions
    clear();
    add(alu(1, 2, 3, 0));
    add(ld(1, 4, 2, 0, 0, 0));
    @(negedge clk);
    pkt     = build(32'h404, 2'd0);
    pkt.ovf = 1'b1;
    @(posedge clk);
    #1;
    check(ex_pkt.valid && ex_pkt.ovf && !ex_pkt.exc && ex_pkt.salu[0].valid &&
          ex_pkt.sls.valid && ex_pkt.coll == pair(WS_SALU0, WS_SLD), "loop overflow keeps its ops");

    // an illegal op beside a loop overflow makes the packet illegal
    clear();
    add(alu(1, 2, 3, 0));
    add(nop());
    add(nop());
    @(negedge clk);
    pkt     = build(32'h408, 2'd0);
    pkt.ovf = 1'b1;
    @(posedge clk);
    #1;
    check(ex_pkt.valid && ex_pkt.exc && ex_pkt.ovf && !ex_pkt.salu[0].valid,
          "illegal beside a loop overflow");

    // a stall holds the EX1 register
    clear();
    add(alu(9, 2, 3, 0));
    @(negedge clk);
    pkt  = build(32'h500, 2'd0);
    held = pkt;
    @(posedge clk);
    #1;
    check(ex_pkt.pc == 32'h500 && ex_pkt.salu[0].rd == 9, "packet loaded");
    @(negedge clk);
    clear();
    add(alu(10, 2, 3, 0));
    pkt      = build(32'h504, 2'd0);
    ex_stall = 1'b1;
    #1;
    check(!pkt_ready, "no ready while stalled");
    @(posedge clk);
    #1;
    check(ex_pkt.pc == 32'h500 && ex_pkt.salu[0].rd == 9, "stall holds EX1");
    @(negedge clk);
    ex_stall = 1'b0;
    #1;
    check(pkt_ready, "ready without stall");
    @(posedge clk);
    #1;
    check(ex_pkt.pc == 32'h504 && ex_pkt.salu[0].rd == 10, "packet moves after stall");

    // a flush empties EX1 even while stalled
    @(negedge clk);
    redirect.valid = 1'b1;
    ex_stall       = 1'b1;
    @(posedge clk);
    #1;
    check(!ex_pkt.valid, "flush clears EX1");

    // handler entry loads the side-buffer packet
    @(negedge clk);
    clear();
    add(br_off(2));
    vec_pkt = build(32'h2000, 2'd0);
    clear();
    add(alu(11, 2, 3, 0));
    pkt      = build(32'h600, 2'd0);
    ex_stall = 1'b0;

    // Control takes the entry only after the side-buffer packet has been
    // stable for a cycle, because its target sums are registered.
    @(negedge clk);
    redirect.valid = 1'b1;
    redirect.vec   = 1'b1;
    ex_stall       = 1'b0;
    @(posedge clk);
    #1;
    check(
        ex_pkt.valid && ex_pkt.pc == 32'h2000 && ex_pkt.ctl.fn == CF_B &&
          ex_pkt.ctl.target == 32'h2008 && !ex_pkt.salu[0].valid,
        "handler entry packet loaded");
    @(negedge clk);
    redirect = '0;
    vec_pkt  = '0;
    pkt      = '0;
    @(posedge clk);
    #1;
    check(!ex_pkt.valid, "bubble after entry");
  endtask

  initial begin
    rst_n    = 1'b0;
    pkt      = '0;
    vec_pkt  = '0;
    redirect = '0;
    ex_stall = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    check(!ex_pkt.valid, "EX1 empty after reset");
    rst_n = 1'b1;

    test_fields();
    test_undefined();
    test_classes();
    test_new();
    test_delay();
    test_collisions();
    test_register();

    if (errors != 0) $error("tb_decode: %0d of %0d checks failed", errors, checks);
    else $display("tb_decode: all %0d checks passed", checks);
    $finish;
  end

endmodule
