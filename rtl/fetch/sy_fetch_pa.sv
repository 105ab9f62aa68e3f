// Packet assembly stage in front of decode.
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
    input logic [FB_LINES-1:0] fb_dead_i,
    input logic [FB_LINES-1:0] fb_written_i,  // the DMA wrote the line after its fetch
    input logic [FB_LINES-1:0][LINE_W-1:0] fb_data_i,
    input logic [FB_AW-1:0] fb_head_i,
    input logic [FB_AW:0] fb_count_i,
    input logic [LINE_AW-1:0] fetch_line_i,  // next line F0 fetches in sequence
    input logic run_i,
    input logic [FB_LINES-1:0] fb_pass_i,  // the entry is the last line before a followed pass
    // DMA writes into the ITCM
    input logic dma_write_i,
    input logic [LINE_AW-1:0] dma_line_i,
    output logic [FB_AW:0] pop_o,  // head lines the packet left behind
    output logic lb_read_o,  // the packet comes from the loop buffer and pops nothing
    output logic resteer_o,  // refetch from resteer_line_o
    output logic [LINE_AW-1:0] resteer_line_o,
    output logic target_fetch_o,  // taken branch, target to F0 now
    output logic [LINE_AW-1:0] target_line_o,
    output logic landed_o,  // the packet in PA is a branch target, first cycle
    // hints for F0
    output logic [1:0] follow_ok_o,
    output logic [1:0] follow_ret_ok_o,
    output logic [1:0] follow_run_ok_o,
    output logic [1:0][LINE_AW-1:0] follow_end_o,
    output logic [1:0][LINE_AW-1:0] follow_last_o,
    output logic [1:0][LINE_AW-1:0] follow_start_o,
    output logic steer_o,
    output logic [LINE_AW-1:0] steer_line_o,
    output logic rest_steer_o,
    output logic [LINE_AW-1:0] rest_line_o,
    output logic rest_drop_o,
    output logic rest_loop_o,
    output logic [1:0] rearm_o,  // loop n took a back-edge in the last cycle
    output logic [1:0] follow_again_o,
    output logic [1:0] rest_new_o,  // loop n ran the first packet of its rest in the last cycle
    output logic [1:0] follow_keep_o,  // F0 keeps its follow of loop n, whose hint a move ended
    output logic [1:0] inner_o,  // loop n runs inside the body of the other
    input logic rest_wait_i,  // F0 has yet to take a steer to the rest of a body
    input logic fetch_hold_i,  // F0 waits at the end lines of a pass for a back-edge
    input logic [LINE_AW-1:0] wait_line_i,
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
    input redirect_t redirect_i,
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
  logic       [   XLEN-1:0] pc_q;
  logic       [  SEQ_W-1:0] seq_q;
  logic       [  SEQ_W-1:0] last_seq_q;
  logic       [        1:0] dly_q;
  logic       [        1:0] branch_left_q;
  logic       [   XLEN-1:0] branch_target_q;
  logic                     resteer_q;
  logic                     block_q;  // a refetch or an undo of the loop buffer holds PA
  logic       [    Q_W-1:0] queue_count;
  fetch_pkt_t               queue_head;

  // FETCH BUFFER LOOKUP
  logic       [LINE_AW-1:0] pc_line;
  logic       [  OFF_W-1:0] pc_offset;
  logic                     found;
  logic       [  FB_AW-1:0] hit_rel;

  assign pc_line   = pc_q[LINE_SHIFT+:LINE_AW];
  assign pc_offset = pc_q[2+:OFF_W];

  logic [2*LINE_W-1:0] window;
  logic                line_valid;
  logic                next_valid;
  logic                next_in_use;
  logic                next_tag_ok;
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
      .fb_dead_i       (fb_dead_i),
      .fb_data_i       (fb_data_i),
      .fb_head_i       (fb_head_i),
      .fb_count_i      (fb_count_i),
      .fb_pass_i       (fb_pass_i),
      .pc_line_i       (pc_line),
      .pc_offset_i     (pc_offset),
      .found_o         (found),
      .hit_rel_o       (hit_rel),
      .lines_o         (window),
      .line_valid_o    (line_valid),
      .next_valid_o    (next_valid),
      .next_in_use_o   (next_in_use),
      .next_tag_ok_o   (next_tag_ok),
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

  logic fifo_ok;

  assign fifo_ok = found && line_valid && (!crosses || (next_in_use && next_tag_ok && next_valid));

  // LOOP DECISIONS
  logic [        1:0]           count_write;
  logic [        1:0][XLEN-1:0] count_dec;
  logic                         back;
  logic [   XLEN-1:0]           back_pc;
  logic                         end_packet;
  logic                         loop_stall;
  logic                         jump_in_body;
  logic [   SP_W-1:0]           cur_slot;
  logic                         in_region;
  logic                         slot_free;
  logic                         emit;
  logic [        1:0]           eff_left;
  logic                         landed;

  // LOOP BUFFER
  op_t  [ISSUE_W-1:0]           lb_ops;
  logic [  CNT_W-1:0]           lb_count;
  logic                         lb_long;
  logic                         lb_hit;
  logic                         lb_next_ok;

  logic                         restart;
  logic                         stand_in;
  logic                         fetch_pass;
  logic                         fetch_pass_next;
  logic                         discard;
  logic                         lb_recorded;
  logic                         lb_kept;
  logic                         lb_stale;
  logic                         lb_busy;
  logic                         loop_hold;
  logic                         lb_tail;
  logic                         slot_zero;
  logic [   SP_W-1:0]           slot_reg;
  op_t  [ISSUE_W-1:0]           first_ops;
  logic [  CNT_W-1:0]           first_count;
  op_t  [ISSUE_W-1:0]           rest_ops;
  logic [  CNT_W-1:0]           rest_count;
  logic                         capture;
  op_t  [ISSUE_W-1:0]           src_ops;
  logic [  CNT_W-1:0]           src_count;
  logic                         src_long;

  sy_loop_buffer #(
      .ISSUE_W (ISSUE_W),
      .TAG_W   (TAG_W),
      .FB_LINES(FB_LINES)
  ) u_loop_buffer (
      .clk_i (clk_i),
      .rst_ni(rst_ni),

      .flush_i        (redirect_i.valid),
      .discard_i      (discard),
      .commit_i       (commit_i.valid),
      .commit_seq_i   (commit_i.seq[FLIGHT_W-1:0]),
      .redirect_i     (landed || redirect_i.valid),
      .hold_i         (loop_hold || restart),
      .loop_state_i   (loop_state_i),
      .dma_write_i    (dma_write_i),
      .dma_line_i     (dma_line_i),
      .fb_tag_i       (fb_tag_i),
      .fb_written_i   (fb_written_i),
      .capture_i      (capture),
      .capture_record_i (!stand_in),
      .capture_slot_i (cur_slot[LOOP_SLOT_W-1:0]),
      .capture_ops_i  (src_ops),
      .capture_count_i(src_count),
      .capture_long_i (src_long),
      .capture_seq_i  (seq_q[FLIGHT_W-1:0]),
      .pc_tag_i       (pc_q[2+:TAG_W]),
      .region_i       (in_region),
      .trace_i        (lb_tail),
      .fetch_pass_i   (fetch_pass_next),
      .slot_i         (slot_reg),
      .slot_zero_i    (slot_zero),
      .hit_o          (lb_hit),
      .ops_o          (lb_ops),
      .count_o        (lb_count),
      .long_o         (lb_long),
      .next_ok_o      (lb_next_ok),
      .recorded_o     (lb_recorded),
      .kept_o         (lb_kept),
      .stale_o        (lb_stale),
      .busy_o         (lb_busy),
      .first_ops_o    (first_ops),
      .first_count_o  (first_count),
      .rest_ops_o     (rest_ops),
      .rest_count_o   (rest_count)
  );

  // PACKET SOURCE
  logic [ISSUE_W-1:0] src_valid;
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
  logic            is_branch;
  logic            is_jump;
  logic [    18:0] ctl_body;
  logic            is_setup;
  logic            setup_n;
  logic            setup_imm;
  logic [XLEN-1:0] setup_start;
  logic [XLEN-1:0] setup_last;
  logic [XLEN-1:0] setup_count;
  logic            is_loop_move;
  logic            move_n;
  logic            move_start;
  logic            move_guarded_start;

  sy_fetch_predecode #(
      .ISSUE_W   (ISSUE_W),
      .ITCM_BYTES(ITCM_BYTES)
  ) u_predecode (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .pc_i            (pc_q),
      .valid_i         (avail),
      .buffered_i      (lb_hit),
      .slot_zero_i     (slot_zero),
      .first_ops_i     (first_ops),
      .first_count_i   (first_count),
      .rest_ops_i      (rest_ops),
      .rest_count_i    (rest_count),
      .align_ops_i     (align_ops),
      .align_valid_i   (align_valid),
      .fifo_ctl_i      (fifo_ctl),
      .fifo_ctl_major_i(fifo_ctl_major),
      .fifo_ctl_n_i    (fifo_ctl_n),
      .branch_o        (is_branch),
      .jump_o          (is_jump),
      .body_o          (ctl_body),
      .setup_o         (is_setup),
      .setup_n_o       (setup_n),
      .setup_imm_o     (setup_imm),
      .setup_start_o   (setup_start),
      .setup_last_o    (setup_last),
      .setup_count_o   (setup_count),
      .move_o          (is_loop_move),
      .move_n_o        (move_n),
      .move_start_o    (move_start),
      .move_guarded_start_o(move_guarded_start)
  );

  // HARDWARE LOOPS
  logic             jump_q;  // a B left PA in the last cycle
  logic [ XLEN-1:0] jump_pc_q;
  logic [     18:0] jump_offset_q;
  logic [ XLEN-1:0] branch_dest;
  logic [SEQ_W-1:0] seq_base;
  logic [ XLEN-1:0] restart_pc;
  logic [ XLEN-1:0] resume_pc;
  logic [ XLEN-1:0] entry_pc;

  assign branch_dest = jump_pc_q + {{(XLEN - 21) {jump_offset_q[18]}}, jump_offset_q, 2'b00};
  assign seq_base    = (commit_i.valid ? commit_i.seq : last_seq_q) + SEQ_W'(1);
  assign restart_pc  = (redirect_i.vec ? vec_next_pc_i : redirect_i.pc) & PC_MASK;
  assign vec_seq_o   = seq_base;

  sy_fetch_loop #(
      .ISSUE_W   (ISSUE_W),
      .ITCM_BYTES(ITCM_BYTES)
  ) u_loop (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pc_i          (pc_q),
      .seq_i         (seq_q),
      .emit_i        (emit),
      .buffered_i    (lb_hit),
      .branch_lands_i(eff_left == 2'd1),
      .branch_open_i (eff_left != 2'd0),
      .setup_i       (is_setup),
      .setup_n_i     (setup_n),
      .setup_imm_i   (setup_imm),
      .setup_start_i (setup_start),
      .setup_last_i  (setup_last),
      .setup_count_i (setup_count),
      .move_i        (is_loop_move),
      .move_n_i      (move_n),
      .move_start_i  (move_start),
      .move_guarded_start_i(move_guarded_start),
      .jump_i        (jump_q),
      .jump_dest_i   (branch_dest),
      .count_write_o (count_write),
      .count_o       (count_dec),
      .back_o        (back),
      .back_pc_o     (back_pc),
      .end_o         (end_packet),
      .stall_o       (loop_stall),
      .jump_in_body_o(jump_in_body),
      .slot_o        (cur_slot),
      .slot_zero_o   (slot_zero),
      .slot_q_o      (slot_reg),
      .in_region_o   (in_region),
      .tail_o        (lb_tail),
      .slot_free_o   (slot_free),

      .restart_o      (restart),
      .stand_in_o     (stand_in),
      .fetch_pass_o   (fetch_pass),
      .fetch_pass_next_o(fetch_pass_next),
      .discard_o      (discard),
      .stale_i        (lb_stale),
      .hold_o         (loop_hold),
      .follow_ok_o    (follow_ok_o),
      .follow_ret_ok_o(follow_ret_ok_o),
      .follow_run_ok_o(follow_run_ok_o),
      .follow_end_o   (follow_end_o),
      .follow_last_o  (follow_last_o),
      .follow_start_o (follow_start_o),
      .steer_o        (steer_o),
      .steer_line_o   (steer_line_o),
      .rest_steer_o   (rest_steer_o),
      .rest_line_o    (rest_line_o),
      .rest_drop_o    (rest_drop_o),
      .rest_loop_o    (rest_loop_o),
      .rearm_o        (rearm_o),
      .follow_again_o (follow_again_o),
      .rest_new_o     (rest_new_o),
      .follow_keep_o  (follow_keep_o),
      .inner_o        (inner_o),
      .commit_i       (commit_i),
      .loop_state_i   (loop_state_i),
      .flush_i        (redirect_i.valid),
      .flush_vec_i    (redirect_i.vec),
      .flush_keep_i   (redirect_i.halt || !run_i),
      .resume_pc_i    (resume_pc),
      .entry_pc_i     (entry_pc),
      .redirect_pc_i  (redirect_i.pc),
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

  // RE-ARMED BRANCH
  // A RETE with EBD set re-arms the branch that its exception cut short. The
  // packets from its target on are that branch's last EBD delay packets, so
  // the count and target of that branch take over when the RETE lands. The
  // target joins the branch target a cycle later, which keeps the emit
  // decision off its 32 bits. It is fetched once the packet in PA is the
  // last owed one, or the last but one, with their lines in the fetch
  // buffer, from a register a cycle later to keep the lookup off the fetch
  // port.
  logic [     1:0] owed_q;  // owed packets of a RETE that has yet to land
  logic [XLEN-1:0] owed_to_q;
  logic [     1:0] owed;
  logic            owed_land;
  logic            owed_now_q;  // the RETE landed in the last cycle
  logic            owed_wait_q;  // the re-armed target is still to be fetched
  logic            owed_fetch_q;

  assign owed = branch_commit ? commit_i.br_owed : owed_q;

  always_comb begin
    if (branch_commit) begin
      eff_target = commit_i.br_target;
    end else if (late_q) begin
      eff_target = br_target_i;
    end else if (owed_now_q) begin
      eff_target = owed_to_q;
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q       <= '0;
      owed_to_q    <= '0;
      owed_now_q   <= 1'b0;
      owed_wait_q  <= 1'b0;
      owed_fetch_q <= 1'b0;
    end else if (redirect_i.valid) begin
      owed_q       <= '0;
      owed_now_q   <= 1'b0;
      owed_wait_q  <= 1'b0;
      owed_fetch_q <= 1'b0;
    end else begin
      if (branch_commit) begin
        owed_to_q <= commit_i.br_owed_to;
      end
      if (owed_land) begin
        owed_q <= '0;
      end else if (branch_commit) begin
        owed_q <= commit_i.br_owed;
      end
      owed_now_q <= owed_land;
      owed_fetch_q <= owed_wait_q && !owed_fetch_q && fifo_ok &&
                      (branch_left_q == 2'd1 || (branch_left_q == 2'd2 && delay_lines_ok));
      if (owed_land) begin
        owed_wait_q <= 1'b1;
      end else if (owed_fetch_q || landed) begin
        owed_wait_q <= 1'b0;
      end
    end
  end

  // EMISSION
  logic emit_ok;
  logic overflow;
  logic [XLEN-1:0] pc_after;
  fetch_pkt_t pkt_new;

  assign emit_ok = run_i && !block_q && avail && !loop_stall;
  assign emit = emit_ok && !redirect_i.valid && queue_count < Q_W'(Q_DEPTH) &&
                !(branch_commit && remaining == 2'd0) &&
                !(late_commit && remaining == 2'd1) && !late_pc_q;
  assign overflow = in_region && !lb_hit && !slot_free && !restart;
  // A recording pass records a stand-in that it reads as well. A stand-in
  // never replaces a recording that a live loop covers.
  assign capture = emit && in_region && slot_free && !restart &&
                   (stand_in ? !lb_hit && !lb_kept : !lb_hit || !lb_recorded);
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
    pkt_new.exc   = src_long;
    pkt_new.ovf   = overflow;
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
      jump_q           <= emit && is_jump;
      if (emit && is_branch) begin
        jump_pc_q     <= pc_q;
        jump_offset_q <= ctl_body;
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
  // its line may sit behind lines that the loop exit still needs. Nor does a
  // packet of a pass that records nothing while its slot is stale, because
  // it is read from the fetch buffer in place of the slot and the next pass
  // needs its line again. The flags come from registers, to keep the pc
  // compares off this port. A branch
  // target is the exception. The lines kept for its delay packets are dead,
  // and they would hold back the fetch of the start lines of a back-edge.
  // The landing of a branch is the redirect that ends the copies the DMA
  // has written since their fetch, in both buffers.
  logic at_target_q;
  logic landed_q;
  logic miss_first;
  logic miss_next;
  logic resteer_d;

  assign landed = !redirect_i.valid &&
                  (emit ? eff_left == 2'd1 :
                          late_pc_q || (branch_commit && !commit_i.br_late && remaining == 2'd0));
  assign owed_land = landed && owed != 2'd0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_target_q <= 1'b0;
      landed_q    <= 1'b0;
    end else begin
      landed_q <= landed;
      if (redirect_i.valid) begin
        at_target_q <= 1'b0;
      end else if (emit || landed) begin
        at_target_q <= landed;
      end
    end
  end

  assign pop_o = (run_i && !resteer_q && (!lb_hit || at_target_q) && !(lb_stale && fetch_pass) &&
                  found) ?
                 (FB_AW + 1)'(hit_rel) : '0;
  assign lb_read_o = lb_hit && !at_target_q;
  // F0 may wait at the line that PA misses only for a back-edge that PA has
  // yet to reach, so PA fetches again rather than waiting for it.
  assign miss_first = !found && (fetch_line_i != pc_line || fetch_hold_i ||
                                 fb_count_i > (FB_AW + 1)'(FB_LINES - 2));
  assign miss_next = found && line_valid && crosses &&
                     (next_in_use ? !next_tag_ok : fetch_line_i != pc_line + LINE_AW'(1) ||
                                    fetch_hold_i);
  // A packet whose line a waiting steer to the rest of a body will bring
  // waits for it, because a refetch would flush that line again.
  logic rest_wait;

  assign rest_wait = rest_wait_i &&
                     (pc_line == wait_line_i || pc_line == wait_line_i + LINE_AW'(1));
  assign resteer_d = run_i && !resteer_q && !redirect_i.valid && !branch_commit && !late_pc_q &&
                     !owed_fetch_q &&
                     !lb_hit && !rest_wait && (miss_first || miss_next);
  assign resteer_o = resteer_q;
  assign resteer_line_o = pc_line;
  assign target_fetch_o = !redirect_i.valid &&
                          ((branch_commit && !commit_i.br_late && !target_in_body_q) || late_q ||
                           owed_fetch_q);
  always_comb begin
    if (late_q) begin
      target_line_o = br_target_i[LINE_SHIFT+:LINE_AW];
    end else if (owed_fetch_q) begin
      target_line_o = branch_target_q[LINE_SHIFT+:LINE_AW];
    end else begin
      target_line_o = commit_i.br_target[LINE_SHIFT+:LINE_AW];
    end
  end
  assign landed_o = landed_q;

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
      block_q         <= 1'b0;
    end else begin
      resteer_q <= resteer_d;
      block_q   <= resteer_d || lb_busy;
      if (commit_i.valid) begin
        last_seq_q <= commit_i.seq;
      end

      if (redirect_i.valid) begin
        pc_q          <= restart_pc;
        seq_q         <= seq_base + SEQ_W'(redirect_i.vec);
        branch_left_q <= '0;
        dly_q         <= (redirect_i.vec && vec_branch_i) ? 2'd1 : 2'd0;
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
        if (owed_land) begin
          branch_left_q <= owed;
          dly_q         <= 2'(BR_DELAY + 1) - owed;
        end
      end
    end
  end

  // BRANCH COMMIT RULE
  // The packet in PA and the one after it can leave without waiting for fetch.
  logic two_ready;

  assign two_ready = emit_ok && !end_packet && branch_left_q == 2'd0 &&
                     (lb_hit ? lb_next_ok && cur_slot < SP_W'(LOOP_SLOTS - 1) : delay_lines_ok);

  // QUEUE TO DECODE
  sy_fetch_queue #(
      .DEPTH(Q_DEPTH)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .redirect_i   (redirect_i),
      .vec_next_pc_i(vec_next_pc_i),
      .push_i       (emit),
      .pkt_i        (pkt_new),
      .count_o      (queue_count),
      .pkt_o        (queue_head),
      .pkt_ready_i  (pkt_ready_i),
      .resume_pc_o  (resume_pc),
      .entry_pc_o   (entry_pc),
      .ex_valid_i   (ex_valid_i),
      .ex_seq_i     (ex_seq_i),
      .next_ready_i (emit_ok),
      .two_ready_i  (two_ready),
      .held_i       (run_i && !resteer_q && avail && loop_stall),
      .dly_ok_o     (dly_ok_o)
  );

  assign pkt_o   = queue_head;
  assign empty_o = queue_count == '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  `SY_ASSERT(delays_queued_at_branch,
             branch_commit && remaining == 2'd0 |-> queue_count == Q_W'(Q_DEPTH))
  `SY_ASSERT(pop_within_buffer, pop_o <= fb_count_i)
  `SY_ASSERT(cross_matches_align, found && line_valid |-> crosses == align_cross)
  `SY_ASSERT(capture_slot_legal, capture |-> slot_free)
  `SY_ASSERT(overflow_raised, emit && overflow |-> pkt_new.ovf)
  `SY_ASSERT_NEVER(refetch_with_emit, emit && resteer_d)
  `SY_ASSERT_NEVER(owed_fetch_beside_branch, owed_fetch_q && (branch_commit || late_q))
  `SY_COVER(owed_target_fetched, owed_fetch_q && !redirect_i.valid)
  `SY_COVER(landing_on_target, landed && !emit)
  `SY_COVER(one_packet_body_repeat, emit && back && back_pc == pc_q ##1 emit && lb_hit)
  `SY_COVER(back_edge_from_buffer, emit && back ##1 emit && lb_hit)
  `SY_COVER(loop_overflow, emit && overflow)
`endif

endmodule
