// Packet assembly stage and the packet queue in front of decode.
`include "sy_assert.svh"

module sy_fetch_pa
  import sy_pkg::*;
#(
    parameter  int unsigned ISSUE_W    = 4,
    parameter  int unsigned ITCM_BYTES = 32768,
    parameter  int unsigned FB_LINES   = 8,
    localparam int unsigned LINE_W     = ISSUE_W * OP_W,
    localparam int unsigned LINE_SHIFT = $clog2(ISSUE_W * OP_BYTES),
    localparam int unsigned LINE_AW    = $clog2(ITCM_BYTES) - LINE_SHIFT,
    localparam int unsigned FB_AW      = $clog2(FB_LINES)
) (
    input logic clk_i,
    input logic rst_ni,
    // fetch buffer, in stream order from the head
    input logic [FB_LINES-1:0][LINE_AW-1:0] fb_tag_i,
    input logic [FB_LINES-1:0] fb_data_valid_i,
    input logic [FB_LINES-1:0][1:0] fb_stale_i,
    input logic [FB_LINES-1:0][LINE_W-1:0] fb_data_i,
    input logic [FB_AW-1:0] fb_head_i,
    input logic [FB_AW:0] fb_count_i,
    input logic [LINE_AW-1:0] fetch_line_i,  // next line F0 fetches in sequence
    input logic run_i,
    output logic [FB_AW:0] pop_o,  // head lines the packet left behind
    output logic resteer_o,  // refetch from resteer_line_o
    output logic [LINE_AW-1:0] resteer_line_o,
    output logic target_fetch_o,  // taken branch, target to F0 now
    output logic [LINE_AW-1:0] target_line_o,
    // back-edge hints for F0
    output logic [1:0] follow_ok_o,
    output logic [1:0] follow_ret_ok_o,
    output logic [1:0][LINE_AW-1:0] follow_end_o,
    output logic [1:0][LINE_AW-1:0] follow_start_o,
    input logic lb_inval_i,  // DMA write into the ITCM
    input logic [LINE_AW-1:0] lb_dma_line_i,
    output logic [1:0] settled_o,  // loop n runs on a committed setup
    output logic [1:0] setup_o,  // a setup of loop n leaves PA or commits
    // side-buffer packet
    input logic [XLEN-1:0] vec_next_pc_i,
    input logic vec_branch_i,
    output logic [SEQ_W-1:0] vec_seq_o,
    // pipeline
    output fetch_pkt_t pkt_o,
    input logic pkt_ready_i,
    input commit_t commit_i,
    input logic [XLEN-1:0] br_target_i,  // pending-branch register, a BR target after its commit
    input loop_state_t loop_state_i,
    // The halt bit is handled by the run state in sy_fetch.
    /* verilator lint_off UNUSEDSIGNAL */
    input redirect_t redirect_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic ex_valid_i,
    input logic [SEQ_W-1:0] ex_seq_i,
    output logic dly_ok_o,
    output logic empty_o
);

  localparam int unsigned PC_W = $clog2(ITCM_BYTES);
  localparam int unsigned TAG_W = PC_W - 2;
  localparam logic [XLEN-1:0] PC_MASK = XLEN'(ITCM_BYTES - 1);  // the PC wraps at the ITCM top
  localparam int unsigned OFF_W = $clog2(ISSUE_W);
  localparam int unsigned CNT_W = $clog2(ISSUE_W + 1);
  localparam int unsigned SP_W = LOOP_SLOT_W + 1;
  localparam int unsigned Q_DEPTH = 3;  // PA register and two packets behind it
  localparam int unsigned Q_W = 2;

  // STATE
  logic       [       XLEN-1:0] pc_q;
  logic       [      SEQ_W-1:0] seq_q;
  logic       [      SEQ_W-1:0] last_seq_q;
  logic       [            1:0] dly_q;
  logic       [            1:0] branch_left_q;
  logic       [       XLEN-1:0] branch_target_q;
  logic                         resteer_q;
  fetch_pkt_t [    Q_DEPTH-1:0] queue_q;
  logic       [        Q_W-1:0] queue_count_q;

  logic                         capture_q;
  logic       [LOOP_SLOT_W-1:0] capture_slot_q;
  op_t        [    ISSUE_W-1:0] capture_ops_q;
  logic       [      CNT_W-1:0] capture_count_q;
  logic                         capture_long_q;
  logic       [      TAG_W-1:0] capture_tag_q;

  // FETCH BUFFER LOOKUP
  logic       [    LINE_AW-1:0] pc_line;
  logic       [      OFF_W-1:0] pc_offset;
  logic                         found;
  logic       [      FB_AW-1:0] hit_rel;

  assign pc_line   = pc_q[LINE_SHIFT+:LINE_AW];
  assign pc_offset = pc_q[2+:OFF_W];

  logic [2*LINE_W-1:0] window;
  logic                line_valid;
  logic                next_valid;
  logic                next_in_use;
  logic                next_tag_ok;
  logic [         1:0] line_stale;
  logic [         1:0] next_stale;
  logic                crosses;
  logic                delay_lines_ok;
  logic                fifo_ctl;
  logic [         2:0] fifo_ctl_major;
  logic                fifo_ctl_n;

  sy_fetch_lookup #(
      .ISSUE_W   (ISSUE_W),
      .ITCM_BYTES(ITCM_BYTES),
      .FB_LINES  (FB_LINES)
  ) u_lookup (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fb_tag_i        (fb_tag_i),
      .fb_data_valid_i (fb_data_valid_i),
      .fb_stale_i      (fb_stale_i),
      .fb_data_i       (fb_data_i),
      .fb_head_i       (fb_head_i),
      .fb_count_i      (fb_count_i),
      .pc_line_i       (pc_line),
      .pc_offset_i     (pc_offset),
      .found_o         (found),
      .hit_rel_o       (hit_rel),
      .lines_o         (window),
      .line_valid_o    (line_valid),
      .next_valid_o    (next_valid),
      .next_in_use_o   (next_in_use),
      .next_tag_ok_o   (next_tag_ok),
      .line_stale_o    (line_stale),
      .next_stale_o    (next_stale),
      .cross_o         (crosses),
      .delay_lines_ok_o(delay_lines_ok),
      .ctl_o           (fifo_ctl),
      .ctl_major_o     (fifo_ctl_major),
      .ctl_n_o         (fifo_ctl_n)
  );

  op_t  [ISSUE_W-1:0] align_ops;
  logic [ISSUE_W-1:0] align_valid;
  logic [  CNT_W-1:0] align_count;
  logic               align_cross;
  logic               align_long;

  sy_fetch_align #(
      .ISSUE_W(ISSUE_W)
  ) u_align (
      .lines_i (window),
      .offset_i(pc_offset),
      .ops_o   (align_ops),
      .valid_o (align_valid),
      .count_o (align_count),
      .cross_o (align_cross),
      .long_o  (align_long)
  );

  logic fifo_first_ok;
  logic fifo_ok;

  assign fifo_first_ok = found && line_valid;
  assign fifo_ok = fifo_first_ok && (!crosses || (next_in_use && next_tag_ok && next_valid));

  // LOOP DECISIONS
  logic [            1:0]           count_write;
  logic [            1:0][XLEN-1:0] count_dec;
  logic                             back;
  logic [       XLEN-1:0]           back_pc;
  logic                             end_packet;
  logic                             loop_stall;
  logic                             jump_in_body;
  logic [       SP_W-1:0]           cur_slot;
  logic                             in_region;
  logic                             slot_free;
  logic                             emit;
  logic [            1:0]           eff_left;

  // LOOP BUFFER
  op_t  [    ISSUE_W-1:0]           lb_ops;
  logic [      CNT_W-1:0]           lb_count;
  logic                             lb_long;
  logic [LOOP_SLOT_W-1:0]           peek_slot;
  logic                             lb_hit;
  logic                             inval;
  logic                             capture_off;
  logic [            1:0]           loop_region;
  logic [            1:0]           loop_pending;
  logic                             lb_dma_hit;
  logic                             lb_tail;
  logic                             slot_zero;
  logic [       SP_W-1:0]           slot_reg;
  logic                             rest_valid;
  op_t  [    ISSUE_W-1:0]           rest_ops;
  logic [      CNT_W-1:0]           rest_count;
  logic                             rest_long;
  logic [      TAG_W-1:0]           rest_tag;
  logic                             rest_peek_valid;
  logic [      TAG_W-1:0]           rest_peek_tag;
  logic                             first_valid;
  op_t  [    ISSUE_W-1:0]           first_ops;
  logic [      CNT_W-1:0]           first_count;
  logic                             first_long;
  logic [      TAG_W-1:0]           first_tag;
  logic                             first_peek_valid;
  logic [      TAG_W-1:0]           first_peek_tag;
  logic                             first_hit;
  logic                             rest_hit;

  assign peek_slot = slot_reg[LOOP_SLOT_W-1:0] + LOOP_SLOT_W'(1);

  sy_loop_buffer #(
      .ISSUE_W(ISSUE_W),
      .TAG_W  (TAG_W)
  ) u_loop_buffer (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .inval_i           (inval),
      .dma_line_i        (lb_dma_line_i),
      .dma_hit_o         (lb_dma_hit),
      .write_i           (capture_q),
      .write_slot_i      (capture_slot_q),
      .write_ops_i       (capture_ops_q),
      .write_count_i     (capture_count_q),
      .write_long_i      (capture_long_q),
      .write_tag_i       (capture_tag_q),
      .read_slot_i       (slot_reg[LOOP_SLOT_W-1:0]),
      .read_valid_o      (rest_valid),
      .read_ops_o        (rest_ops),
      .read_count_o      (rest_count),
      .read_long_o       (rest_long),
      .read_tag_o        (rest_tag),
      .peek_slot_i       (peek_slot),
      .peek_valid_o      (rest_peek_valid),
      .peek_tag_o        (rest_peek_tag),
      .first_valid_o     (first_valid),
      .first_ops_o       (first_ops),
      .first_count_o     (first_count),
      .first_long_o      (first_long),
      .first_tag_o       (first_tag),
      .first_peek_valid_o(first_peek_valid),
      .first_peek_tag_o  (first_peek_tag)
  );

  // Slot 0 and the capture pointer are both read and matched against the pc,
  // and the start compares only pick the result.
  assign first_hit = first_valid && first_tag == pc_q[2+:TAG_W];
  assign rest_hit = !slot_reg[SP_W-1] && rest_valid && rest_tag == pc_q[2+:TAG_W];
  assign lb_hit = (in_region || lb_tail) && (slot_zero ? first_hit : rest_hit);
  assign lb_ops = slot_zero ? first_ops : rest_ops;
  assign lb_count = slot_zero ? first_count : rest_count;
  assign lb_long = slot_zero ? first_long : rest_long;

  // PACKET SOURCE
  op_t  [ISSUE_W-1:0] src_ops;
  logic [ISSUE_W-1:0] src_valid;
  logic [  CNT_W-1:0] src_count;
  logic               src_long;
  logic               avail;
  logic [   XLEN-1:0] seq_pc;

  always_comb begin
    src_ops   = lb_hit ? lb_ops : align_ops;
    src_count = lb_hit ? lb_count : align_count;
    src_long  = lb_hit ? lb_long : align_long;
    for (int unsigned k = 0; k < ISSUE_W; k++) begin
      src_valid[k] = lb_hit ? CNT_W'(k) < lb_count : align_valid[k];
    end
  end

  assign avail  = lb_hit || fifo_ok;
  assign seq_pc = pc_q + {{(XLEN - CNT_W - 2) {1'b0}}, src_count, 2'b00};

  // PRE-DECODE
  // Only the major and body fields of the picked control op are read.
  /* verilator lint_off UNUSEDSIGNAL */
  op_t                ctl_op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               has_ctl;
  logic               is_branch;
  logic               is_setup;
  logic               setup_imm;
  logic               setup_n;
  logic [   XLEN-1:0] setup_start;
  logic [   XLEN-1:0] setup_last;
  logic [   XLEN-1:0] setup_count;
  logic               is_loop_move;
  logic               move_n;
  logic [CREG_AW-1:0] move_creg;

  // Each source is reduced to its control op before the source is picked,
  // so the late loop-buffer hit selects one op rather than the packet.
  op_t                first_ctl_op;
  logic               first_ctl;
  op_t                rest_ctl_op;
  logic               rest_ctl;
  op_t                align_ctl_op;
  logic               align_ctl;
  op_t                lb_ctl_op;
  logic               lb_ctl;

  always_comb begin
    first_ctl_op = '0;
    first_ctl    = 1'b0;
    rest_ctl_op  = '0;
    rest_ctl     = 1'b0;
    align_ctl_op = '0;
    align_ctl    = 1'b0;
    for (int unsigned k = 0; k < ISSUE_W; k++) begin
      if (CNT_W'(k) < first_count && first_ops[k].cls == CLS_CTL) begin
        first_ctl_op = first_ctl_op | first_ops[k];
        first_ctl    = 1'b1;
      end
      if (CNT_W'(k) < rest_count && rest_ops[k].cls == CLS_CTL) begin
        rest_ctl_op = rest_ctl_op | rest_ops[k];
        rest_ctl    = 1'b1;
      end
      if (align_valid[k] && align_ops[k].cls == CLS_CTL) begin
        align_ctl_op = align_ctl_op | align_ops[k];
        align_ctl    = 1'b1;
      end
    end
  end

  assign lb_ctl_op = slot_zero ? first_ctl_op : rest_ctl_op;
  assign lb_ctl    = slot_zero ? first_ctl : rest_ctl;
  assign ctl_op    = lb_hit ? lb_ctl_op : align_ctl_op;
  assign has_ctl   = lb_hit ? lb_ctl : align_ctl;

  // A setup can hold the packet, which the delay-packet check waits on, so
  // it is found from the flags of each buffer entry rather than from the
  // assembled packet.
  logic       setup_ctl;
  logic [2:0] setup_major;

  assign setup_ctl   = lb_hit ? lb_ctl : fifo_ctl;
  assign setup_major = lb_hit ? lb_ctl_op.major : fifo_ctl_major;
  assign is_branch   = has_ctl && (ctl_op.major == MJ_B || ctl_op.major == MJ_BREG);
  assign is_setup    = setup_ctl && (setup_major == MJ_LOOP || setup_major == MJ_LOOPI);
  assign setup_imm   = ctl_op.major == MJ_LOOPI;
  assign setup_n     = lb_hit ? lb_ctl_op.body[18] : fifo_ctl_n;

  // Both addresses are added to the pc side by side, to keep one adder on the
  // path from the fetch buffer to the loop state.
  logic [4:0] setup_offset;  // ops from the setup to the start packet
  logic [8:0] setup_span;  // ops from the setup to the end packet

  always_comb begin
    if (setup_imm) begin
      setup_offset = {1'b0, ctl_op.body[10:7]};
      setup_span   = 9'(ctl_op.body[10:7]) + 9'(ctl_op.body[6:0]);
      setup_count  = {{(XLEN - 7) {1'b0}}, ctl_op.body[17:11]};
    end else begin
      setup_offset = ctl_op.body[12:8];
      setup_span   = 9'(ctl_op.body[12:8]) + 9'(ctl_op.body[7:0]);
      setup_count  = '0;
    end
  end

  assign setup_start = pc_q + {{(XLEN - 7) {1'b0}}, setup_offset, 2'b00};
  assign setup_last = pc_q + {{(XLEN - 11) {1'b0}}, setup_span, 2'b00};

  assign move_creg = ctl_op.body[CREG_AW-1:0];
  assign is_loop_move = has_ctl && ctl_op.major == MJ_MVC && ctl_op.body[18] &&
                        move_creg >= CR_LC0 && move_creg <= CR_LE1;
  assign move_n = move_creg >= CR_LC1;

  // HARDWARE LOOPS
  logic             jump_q;  // a B left PA in the last cycle
  logic [ XLEN-1:0] jump_pc_q;
  logic [     18:0] jump_offset_q;
  logic [ XLEN-1:0] branch_dest;
  logic [SEQ_W-1:0] seq_base;
  logic [ XLEN-1:0] restart_pc;
  logic [ XLEN-1:0] issued_pc_q;  // packet last handed to decode
  logic [SEQ_W-1:0] issued_seq_q;
  logic             issued_in_ex_q;  // that packet sits in EX1
  logic [ XLEN-1:0] resume_pc;

  assign branch_dest = jump_pc_q + {{(XLEN - 21) {jump_offset_q[18]}}, jump_offset_q, 2'b00};
  assign seq_base    = (commit_i.valid ? commit_i.seq : last_seq_q) + SEQ_W'(1);
  assign restart_pc  = (redirect_i.vec ? vec_next_pc_i : redirect_i.pc) & PC_MASK;
  assign vec_seq_o   = seq_base;

  sy_fetch_loop #(
      .ISSUE_W   (ISSUE_W),
      .ITCM_BYTES(ITCM_BYTES)
  ) u_loop (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pc_i           (pc_q),
      .seq_i          (seq_q),
      .emit_i         (emit),
      .buffered_i     (lb_hit),
      .branch_lands_i (eff_left == 2'd1),
      .setup_i        (is_setup),
      .setup_n_i      (setup_n),
      .setup_imm_i    (setup_imm),
      .setup_start_i  (setup_start),
      .setup_last_i   (setup_last),
      .setup_count_i  (setup_count),
      .move_i         (is_loop_move),
      .move_n_i       (move_n),
      .jump_i         (jump_q),
      .jump_dest_i    (branch_dest),
      .count_write_o  (count_write),
      .count_o        (count_dec),
      .back_o         (back),
      .back_pc_o      (back_pc),
      .end_o          (end_packet),
      .stall_o        (loop_stall),
      .jump_in_body_o (jump_in_body),
      .slot_o         (cur_slot),
      .slot_zero_o    (slot_zero),
      .slot_q_o       (slot_reg),
      .in_region_o    (in_region),
      .tail_o         (lb_tail),
      .slot_free_o    (slot_free),
      .dma_write_i    (lb_inval_i),
      .dma_line_i     (lb_dma_line_i),
      .dma_hit_i      (lb_dma_hit),
      .region_o       (loop_region),
      .settled_o      (settled_o),
      .pending_o      (loop_pending),
      .inval_o        (inval),
      .capture_off_o  (capture_off),
      .follow_ok_o    (follow_ok_o),
      .follow_ret_ok_o(follow_ret_ok_o),
      .follow_end_o   (follow_end_o),
      .follow_start_o (follow_start_o),
      .commit_i       (commit_i),
      .loop_state_i   (loop_state_i),
      .flush_i        (redirect_i.valid),
      .flush_vec_i    (redirect_i.vec),
      .resume_pc_i    (resume_pc),
      .restart_seq_i  (seq_base)
  );

  // BRANCH REDIRECT
  // A BR target arrives a cycle after the commit. In the commit cycle PA
  // holds back the packet that would need it, and in the next cycle it takes
  // the target from the pending-branch register. A flush in that cycle wins.
  logic                branch_commit;
  logic                late_commit;
  logic                late_q;  // a BR committed in the last cycle
  logic                late_pc_q;  // and its target is the next packet
  logic [BR_DELAY-1:0] commit_behind;  // the commit is k+1 packets behind PA
  logic [         1:0] remaining;
  logic [    XLEN-1:0] eff_target;

  assign branch_commit = commit_i.valid && commit_i.br_taken;
  assign late_commit   = branch_commit && commit_i.br_late;

  // The commit tag is matched against the few distances that leave delay
  // packets to assemble, to keep a subtraction off the commit path.
  always_comb begin
    remaining = 2'd0;
    for (int unsigned k = 0; k < BR_DELAY; k++) begin
      commit_behind[k] = commit_i.seq == seq_q - SEQ_W'(k + 1);
      if (commit_behind[k]) begin
        remaining = 2'(BR_DELAY - k);
      end
    end
  end

  assign eff_left = branch_commit ? remaining : branch_left_q;

  always_comb begin
    if (branch_commit) begin
      eff_target = commit_i.br_target;
    end else if (late_q) begin
      eff_target = br_target_i;
    end else begin
      eff_target = branch_target_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_q    <= 1'b0;
      late_pc_q <= 1'b0;
    end else begin
      late_q    <= late_commit && !redirect_i.valid;
      late_pc_q <= late_commit && !redirect_i.valid && remaining == 2'd0;
    end
  end

  // DMA-WRITTEN LINES
  // A packet that would be captured from a line the DMA wrote after its fetch
  // refetches the line instead, so that no pass replays the old words. The
  // delay packets of a branch and the packet after them cannot wait without
  // delaying the branch or an interrupt take, and a packet refetched once
  // goes on whatever the DMA did since, to avoid starving fetch. Such a packet
  // runs uncaptured and leaves its slot empty for a later pass, and the next
  // packet outside the shadow refetches, because the marked copy could still
  // be the one a later pass finds. A write while a setup is in flight does
  // the same for copies that PA has already passed.
  logic stale;
  logic stale_capture;
  logic stale_exempt;
  logic stale_hold;
  logic drain_hold;
  logic stale_refetch;
  logic stale_skip;
  logic after_shadow_q;  // the packet in PA follows a third delay packet
  logic retry_q;  // the packet in PA was refetched for a mark
  logic drain_q;
  logic resteer_d;

  assign stale = fifo_first_ok && |(loop_region & (line_stale | (crosses ? next_stale : 2'b00)));
  assign stale_capture = in_region && !lb_hit && stale;
  assign stale_exempt = dly_q != 2'd0 || after_shadow_q;
  assign stale_hold = stale_capture && !stale_exempt && !retry_q;
  assign drain_hold = drain_q && !stale_exempt;
  assign stale_refetch = stale_hold || drain_hold;
  assign stale_skip = emit && stale_capture;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_shadow_q <= 1'b0;
      retry_q        <= 1'b0;
      drain_q        <= 1'b0;
    end else begin
      if (redirect_i.valid) begin
        after_shadow_q <= 1'b0;
      end else if (emit) begin
        after_shadow_q <= dly_q == 2'(BR_DELAY);
      end

      if (redirect_i.valid || emit) begin
        retry_q <= 1'b0;
      end else if (resteer_d && stale_refetch) begin
        retry_q <= 1'b1;
      end

      if (redirect_i.valid || resteer_d) begin
        drain_q <= 1'b0;
      end else if (stale_skip || (lb_inval_i && |loop_pending)) begin
        drain_q <= 1'b1;
      end
    end
  end

  // Setups and loop-register moves take over the earlier DMA writes.
  logic commit_move_n;

  assign commit_move_n = commit_i.creg >= CR_LC1;

  always_comb begin
    setup_o = '0;
    if (emit && is_setup) begin
      setup_o[setup_n] = 1'b1;
    end
    if (emit && is_loop_move) begin
      setup_o[move_n] = 1'b1;
    end
    if (commit_i.valid && commit_i.loop_set) begin
      setup_o[commit_i.loop_n] = 1'b1;
    end
    if (commit_i.valid && commit_i.creg_we && commit_i.creg >= CR_LC0 &&
        commit_i.creg <= CR_LE1) begin
      setup_o[commit_move_n] = 1'b1;
    end
  end

  // EMISSION
  logic emit_ok;
  logic overflow;
  logic capture;
  logic [XLEN-1:0] pc_after;
  fetch_pkt_t pkt_new;

  assign emit_ok = run_i && !resteer_q && avail && !loop_stall;
  assign emit = emit_ok && !redirect_i.valid && queue_count_q < Q_W'(Q_DEPTH) &&
                !(branch_commit && remaining == 2'd0) &&
                !(late_commit && remaining == 2'd1) && !late_pc_q &&
                !stale_refetch;
  assign overflow = in_region && !lb_hit && !slot_free;
  assign capture = emit && in_region && !lb_hit && slot_free && !stale && !capture_off;
  assign pc_after = ((eff_left == 2'd1) ? eff_target : back ? back_pc : seq_pc) & PC_MASK;

  always_comb begin
    pkt_new          = '0;
    pkt_new.valid    = 1'b1;
    pkt_new.ops      = (MAX_ISSUE_W * OP_W)'(src_ops);
    pkt_new.op_valid = MAX_ISSUE_W'(src_valid);
    pkt_new.pc       = pc_q;
    pkt_new.next_pc  = pc_after;
    pkt_new.dly      = dly_q;
    pkt_new.loop.wr  = count_write;
    for (int n = 0; n < 2; n++) begin
      pkt_new.loop.cnt[n] = count_write[n] ? count_dec[n] : '0;
    end
    pkt_new.exc   = src_long || overflow;
    pkt_new.cause = src_long ? EXC_ILLEGAL : overflow ? EXC_LOOP_OVF : EXC_NONE;
    pkt_new.seq   = seq_q;
  end

  // A B into a body held in the loop buffer leaves the fetch buffer alone.
  // The target is judged a cycle after the B leaves PA, from registers, which
  // is still a cycle before the B can commit.
  logic branch_left_pa_q;
  logic target_in_body_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      branch_left_pa_q <= 1'b0;
      jump_q           <= 1'b0;
      jump_pc_q        <= '0;
      jump_offset_q    <= '0;
      target_in_body_q <= 1'b0;
    end else begin
      branch_left_pa_q <= emit && is_branch;
      jump_q           <= emit && has_ctl && ctl_op.major == MJ_B;
      if (emit && is_branch) begin
        jump_pc_q     <= pc_q;
        jump_offset_q <= ctl_op.body;
      end

      if (redirect_i.valid) begin
        target_in_body_q <= 1'b0;
      end else if (branch_left_pa_q) begin
        target_in_body_q <= jump_in_body;
      end
    end
  end

  // FETCH BUFFER CONTROL
  // A packet read from the loop buffer pops nothing, because a later copy of
  // its line may sit behind lines that the loop exit still needs. A branch
  // target is the exception. The lines kept for its delay packets are dead,
  // and they would hold back the fetch of the start lines of a back-edge.
  logic at_target_q;
  logic miss_first;
  logic miss_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_target_q <= 1'b0;
    end else if (redirect_i.valid) begin
      at_target_q <= 1'b0;
    end else if (emit) begin
      at_target_q <= eff_left == 2'd1;
    end else if (late_pc_q || (branch_commit && !commit_i.br_late && remaining == 2'd0)) begin
      at_target_q <= 1'b1;
    end
  end

  assign pop_o = (run_i && !resteer_q && (!lb_hit || at_target_q) && found) ?
                 (FB_AW + 1)'(hit_rel) : '0;
  assign miss_first = !found &&
                      (fetch_line_i != pc_line || fb_count_i > (FB_AW + 1)'(FB_LINES - 2));
  assign miss_next = fifo_first_ok && crosses &&
                     (next_in_use ? !next_tag_ok : fetch_line_i != pc_line + LINE_AW'(1));
  assign resteer_d = run_i && !resteer_q && !redirect_i.valid && !branch_commit && !late_pc_q &&
                     ((!lb_hit && (miss_first || miss_next || stale_hold)) || drain_hold);
  assign resteer_o = resteer_q;
  assign resteer_line_o = pc_line;
  assign target_fetch_o = !redirect_i.valid &&
                          ((branch_commit && !commit_i.br_late && !target_in_body_q) || late_q);
  assign target_line_o = late_q ? br_target_i[LINE_SHIFT+:LINE_AW] :
                                  commit_i.br_target[LINE_SHIFT+:LINE_AW];

  // SEQUENCE, PC AND BRANCH STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_q            <= '0;
      seq_q           <= '0;
      last_seq_q      <= '1;
      dly_q           <= '0;
      branch_left_q   <= '0;
      branch_target_q <= '0;
      resteer_q       <= 1'b0;
    end else begin
      resteer_q <= resteer_d;
      if (commit_i.valid) begin
        last_seq_q <= commit_i.seq;
      end

      if (redirect_i.valid) begin
        pc_q            <= restart_pc;
        seq_q           <= seq_base + SEQ_W'(redirect_i.vec);
        branch_left_q   <= redirect_i.vec ? 2'd0 : redirect_i.br_pending;
        branch_target_q <= redirect_i.br_target;
        if (redirect_i.vec) begin
          dly_q <= vec_branch_i ? 2'd1 : 2'd0;
        end else begin
          dly_q <= (redirect_i.br_pending == 2'd0) ? 2'd0 :
                   2'(BR_DELAY) - redirect_i.br_pending + 2'd1;
        end
      end else begin
        branch_target_q <= eff_target;
        if (emit) begin
          pc_q          <= pc_after;
          seq_q         <= seq_q + SEQ_W'(1);
          branch_left_q <= (eff_left == 2'd0) ? 2'd0 : eff_left - 2'd1;
          if (is_branch) begin
            dly_q <= 2'd1;
          end else if (dly_q == 2'd0 || dly_q == 2'(BR_DELAY)) begin
            dly_q <= 2'd0;
          end else begin
            dly_q <= dly_q + 2'd1;
          end
        end else begin
          branch_left_q <= eff_left;
          if (branch_commit && !commit_i.br_late && remaining == 2'd0) begin
            pc_q <= commit_i.br_target & PC_MASK;
          end else if (late_pc_q) begin
            pc_q <= br_target_i & PC_MASK;
          end
        end
      end
    end
  end

  // CAPTURE STAGING
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q      <= 1'b0;
      capture_slot_q <= '0;
    end else begin
      capture_q <= capture && !inval && !redirect_i.valid;
      if (capture) begin
        capture_slot_q <= cur_slot[LOOP_SLOT_W-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture) begin
      capture_ops_q   <= src_ops;
      capture_count_q <= src_count;
      capture_long_q  <= src_long;
      capture_tag_q   <= pc_q[2+:TAG_W];
    end
  end

  // QUEUE TO DECODE
  logic           q_pop;
  logic [Q_W-1:0] write_pos;

  assign q_pop = queue_q[0].valid && pkt_ready_i;
  assign write_pos = queue_count_q - Q_W'(q_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q       <= '0;
      queue_count_q <= '0;
    end else if (redirect_i.valid) begin
      for (int i = 0; i < Q_DEPTH; i++) begin
        queue_q[i].valid <= 1'b0;
      end
      queue_count_q <= '0;
    end else begin
      for (int i = 0; i < Q_DEPTH; i++) begin
        if (emit && Q_W'(i) == write_pos) begin
          queue_q[i] <= pkt_new;
        end else if (q_pop) begin
          if (i + 1 < Q_DEPTH) begin
            queue_q[i] <= queue_q[i+1];
          end else begin
            queue_q[i].valid <= 1'b0;
          end
        end
      end
      queue_count_q <= queue_count_q - Q_W'(q_pop) + Q_W'(emit);
    end
  end

  assign pkt_o   = queue_q[0];
  assign empty_o = queue_count_q == '0;

  // RESUME ADDRESS
  // Handler entry judges the loops against the packet it discards, because
  // the return to that packet is a branch and reloads nothing. EX1 is
  // tracked here rather than compared with ex_seq_i, which arrives late.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_pc_q    <= '0;
      issued_seq_q   <= '0;
      issued_in_ex_q <= 1'b0;
    end else begin
      if (q_pop) begin
        issued_pc_q  <= queue_q[0].pc;
        issued_seq_q <= queue_q[0].seq;
      end

      if (redirect_i.valid) begin
        issued_in_ex_q <= 1'b0;
      end else if (pkt_ready_i) begin
        issued_in_ex_q <= q_pop;
      end
    end
  end

  // A re-armed branch lands at most three packets after the restart, so the
  // loops are judged against its target.
  always_comb begin
    if (redirect_i.vec) begin
      resume_pc = issued_in_ex_q ? issued_pc_q : vec_next_pc_i;
    end else if (redirect_i.br_pending != 2'd0) begin
      resume_pc = redirect_i.br_target;
    end else begin
      resume_pc = redirect_i.pc;
    end
  end

  // BRANCH COMMIT RULE
  // The three packets after EX1 are in the queue, or the rest can leave PA
  // without waiting for fetch. A packet held by a loop decision that waits for
  // EX1 also lets the branch go, because only a commit can release that hold.
  logic first_follows;
  logic first_peek_ok;
  logic rest_peek_ok;
  logic peek_ok;
  logic two_ready;
  logic held_by_ex1;

  assign first_follows = ex_valid_i && queue_q[0].valid && ex_seq_i == queue_q[0].seq - SEQ_W'(1);
  assign first_peek_ok = first_peek_valid && first_peek_tag == pc_q[2+:TAG_W] + TAG_W'(first_count);
  assign rest_peek_ok = rest_peek_valid && rest_peek_tag == pc_q[2+:TAG_W] + TAG_W'(rest_count);
  assign peek_ok = (slot_zero ? first_peek_ok : rest_peek_ok) && cur_slot < SP_W'(LOOP_SLOTS - 1);
  assign two_ready = emit_ok && !end_packet && branch_left_q == 2'd0 &&
                     (lb_hit ? peek_ok : delay_lines_ok);
  assign held_by_ex1 = run_i && !resteer_q && avail && loop_stall;
  assign dly_ok_o = first_follows && (queue_count_q == Q_W'(3) ||
                                      (queue_count_q == Q_W'(2) && emit_ok) ||
                                      (queue_count_q == Q_W'(1) && two_ready) || held_by_ex1);

  // ASSERTIONS
`ifndef SYNTHESIS
  `SY_ASSERT_KNOWN(queue_count_known, queue_count_q)
  `SY_ASSERT_NEVER(queue_overrun, queue_count_q == Q_W'(Q_DEPTH) && emit)
  `SY_ASSERT(queue_valid_matches_count, queue_q[0].valid == (queue_count_q != '0))
  `SY_ASSERT(output_held_under_stall,
             pkt_o.valid && !pkt_ready_i && !redirect_i.valid |=> pkt_o.valid && $stable(pkt_o))
  `SY_ASSERT(sequence_dense,
             q_pop && queue_q[1].valid |-> queue_q[1].seq == queue_q[0].seq + SEQ_W'(1))
  `SY_ASSERT(delays_queued_at_branch,
             branch_commit && remaining == 2'd0 |-> queue_count_q == Q_W'(Q_DEPTH))
  `SY_ASSERT(pop_within_buffer, pop_o <= fb_count_i)
  `SY_ASSERT(cross_matches_align, fifo_first_ok |-> crosses == align_cross)
  `SY_ASSERT(setup_matches_packet,
             avail |-> is_setup == (has_ctl && ctl_op.major inside {MJ_LOOP, MJ_LOOPI}))
  `SY_ASSERT(setup_loop_matches_packet, avail |-> setup_n == ctl_op.body[18])
  `SY_ASSERT(issued_tracks_ex1, issued_in_ex_q |-> ex_valid_i && ex_seq_i == issued_seq_q)
  `SY_ASSERT(capture_slot_legal, capture |-> slot_free)
  `SY_ASSERT(overflow_raised, emit && overflow |-> pkt_new.exc)
  `SY_ASSERT_NEVER(stale_refetch_with_emit, emit && resteer_d)
  `SY_COVER(stale_line_refetched, resteer_d && stale_hold)
  `SY_COVER(stale_packet_skipped, stale_skip)
  `SY_COVER(stale_skip_in_shadow, stale_skip && stale_exempt)
  `SY_COVER(stale_skip_after_retry, stale_skip && retry_q)
  `SY_COVER(stale_line_drained, resteer_d && drain_hold)
  `SY_COVER(one_packet_body_repeat, emit && back && back_pc == pc_q ##1 emit && lb_hit)
  `SY_COVER(back_edge_from_buffer, emit && back ##1 emit && lb_hit)
  `SY_COVER(loop_overflow, emit && overflow)
`endif

endmodule
