// Instruction fetch front end with the ITCM, the fetch buffer and the vector-table side buffer.
`include "sy_assert.svh"

module sy_fetch
  import sy_pkg::*;
#(
    parameter int unsigned ISSUE_W    = 4,
    parameter int unsigned ITCM_BYTES = 32768
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // to decode
    output fetch_pkt_t                   pkt_o,
    input  logic                         pkt_ready_i,
    // from EX1 and control
    input  commit_t                      commit_i,
    input  logic        [      XLEN-1:0] br_target_i,
    input  loop_state_t                  loop_state_i,
    input  redirect_t                    redirect_i,
    input  logic                         ex_valid_i,
    input  logic        [     SEQ_W-1:0] ex_seq_i,
    output logic                         dly_ok_o,
    // side buffer for the vector table
    input  logic                         vec_req_i,
    input  logic        [      XLEN-1:0] vec_addr_i,
    output logic                         vec_ready_o,
    output fetch_pkt_t                   vec_pkt_o,
    // DMA into the ITCM
    input  dma_req_t                     itcm_dma_req_i,
    output logic                         itcm_dma_gnt_o,
    output logic                         itcm_dma_rvalid_o,
    output logic        [DMA_DATA_W-1:0] itcm_dma_rdata_o,
    output logic                         idle_o
);

  localparam int unsigned LINE_W = ISSUE_W * OP_W;
  localparam int unsigned LINE_SHIFT = $clog2(ISSUE_W * OP_BYTES);
  localparam int unsigned LINE_AW = $clog2(ITCM_BYTES) - LINE_SHIFT;
  localparam int unsigned OFF_W = $clog2(ISSUE_W);
  localparam int unsigned CNT_W = $clog2(ISSUE_W + 1);
  localparam int unsigned FB_LINES = 8;
  localparam int unsigned FB_AW = $clog2(FB_LINES);
  localparam int unsigned KEEP_LINES = 3;  // enough for the delay packets still to leave PA

  if (ISSUE_W < 4 || ISSUE_W > MAX_ISSUE_W || 2 ** OFF_W != ISSUE_W || 2 ** $clog2(
          ITCM_BYTES
      ) != ITCM_BYTES) begin : g_bad_parameters
    $fatal(1, "sy_fetch: ISSUE_W %0d or ITCM_BYTES %0d not supported", ISSUE_W, ITCM_BYTES);
  end

  // RUN STATE
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else if (redirect_i.valid) begin
      run_q <= !redirect_i.halt;
    end
  end

  // PACKET ASSEMBLY
  logic [FB_LINES-1:0][LINE_AW-1:0] fb_tag_q;
  logic [FB_LINES-1:0]              fb_data_valid_q;
  logic [FB_LINES-1:0]              fb_written_q;  // the DMA wrote the line after its fetch
  logic [FB_LINES-1:0]              fb_dead_q;  // and a redirect has landed since
  logic [FB_LINES-1:0]              fb_before_q;  // read before the last taken branch committed
  logic [FB_LINES-1:0]              fb_dead;
  logic [FB_LINES-1:0][ LINE_W-1:0] fb_data_q;
  logic [   FB_AW-1:0]              fb_head_q;
  logic [     FB_AW:0]              fb_count_q;
  logic [ LINE_AW-1:0]              fetch_line_q;
  logic [     FB_AW:0]              pop;
  logic                             resteer;
  logic [ LINE_AW-1:0]              resteer_line;
  logic                             target_fetch;
  logic [ LINE_AW-1:0]              target_line;
  logic [         1:0]              follow_plain_ok;
  logic [         1:0]              follow_ret_ok;
  logic [         1:0]              follow_run_ok;
  logic [         1:0][LINE_AW-1:0] follow_end;
  logic [         1:0][LINE_AW-1:0] follow_last;
  logic [         1:0][LINE_AW-1:0] follow_start;
  logic                             dma_write;
  logic [ LINE_AW-1:0]              dma_line;
  logic [    XLEN-1:0]              vec_next_pc;
  logic                             vec_branch_q;
  logic [   SEQ_W-1:0]              vec_seq;
  logic                             pa_empty;
  logic                             landed;
  logic                             steer;
  logic [ LINE_AW-1:0]              steer_line;
  logic                             rest_steer;
  logic [ LINE_AW-1:0]              rest_line;
  logic                             rest_drop;
  logic                             rest_loop;
  logic [         1:0]              rearm;
  logic [         1:0]              follow_again;
  logic [         1:0]              rest_new;
  logic [         1:0]              follow_keep;
  logic [         1:0]              inner;
  logic [         1:0][FB_LINES-1:0] fb_pass_q;  // the last line before a followed pass of loop n
  logic [         1:0]              pass_live;
  logic [         1:0][LINE_AW-1:0] pass_line;
  logic [     FB_AW:0]              drop;  // spent head lines to drop while PA reads the loop buffer
  logic                             lb_read;
  logic                             follow_hold;  // F0 waits at the end lines of the next pass
  logic                             rest_wait;
  logic [ LINE_AW-1:0]              steer_wait_line;

  assign dma_line = itcm_dma_req_i.addr[LINE_SHIFT+:LINE_AW];

  sy_fetch_pa #(
      .ISSUE_W   (ISSUE_W),
      .ITCM_BYTES(ITCM_BYTES),
      .FB_LINES  (FB_LINES)
  ) u_pa (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fb_tag_i       (fb_tag_q),
      .fb_data_valid_i(fb_data_valid_q),
      .fb_dead_i      (fb_dead),
      .fb_written_i   (fb_written_q),
      .fb_data_i      (fb_data_q),
      .fb_head_i      (fb_head_q),
      .fb_count_i     (fb_count_q),
      .fb_pass_i      (fb_pass_q[0] | fb_pass_q[1]),
      .fetch_line_i   (fetch_line_q),
      .run_i          (run_q),
      .dma_write_i    (dma_write),
      .dma_line_i     (dma_line),
      .pop_o          (pop),
      .lb_read_o      (lb_read),
      .resteer_o      (resteer),
      .resteer_line_o (resteer_line),
      .target_fetch_o (target_fetch),
      .target_line_o  (target_line),
      .follow_ok_o    (follow_plain_ok),
      .follow_ret_ok_o(follow_ret_ok),
      .follow_run_ok_o(follow_run_ok),
      .follow_end_o   (follow_end),
      .follow_last_o  (follow_last),
      .follow_start_o (follow_start),
      .landed_o       (landed),
      .steer_o        (steer),
      .steer_line_o   (steer_line),
      .rest_steer_o   (rest_steer),
      .rest_line_o    (rest_line),
      .rest_drop_o    (rest_drop),
      .rest_loop_o    (rest_loop),
      .rearm_o        (rearm),
      .follow_again_o (follow_again),
      .rest_new_o     (rest_new),
      .follow_keep_o  (follow_keep),
      .inner_o        (inner),
      .rest_wait_i    (rest_wait),
      .fetch_hold_i   (follow_hold),
      .wait_line_i    (steer_wait_line),
      .vec_next_pc_i  (vec_next_pc),
      .vec_branch_i   (vec_branch_q),
      .vec_seq_o      (vec_seq),
      .pkt_o          (pkt_o),
      .pkt_ready_i    (pkt_ready_i),
      .commit_i       (commit_i),
      .br_target_i    (br_target_i),
      .loop_state_i   (loop_state_i),
      .redirect_i     (redirect_i),
      .ex_valid_i     (ex_valid_i),
      .ex_seq_i       (ex_seq_i),
      .dly_ok_o       (dly_ok_o),
      .empty_o        (pa_empty)
  );

  // F0 REQUEST
  // A taken branch target enters the line select last, because it arrives
  // late from the EX1 commit decision.
  logic               jump;
  logic [LINE_AW-1:0] jump_line;
  logic [LINE_AW-2:0] jump_row;
  logic               target_now;
  logic               flush;
  logic               truncate;
  logic               vec_pend_q;
  logic [   XLEN-1:0] vec_addr_q;
  logic               vec_new;  // a new vector-table line, requested at once
  logic               seq_room;
  logic               early_req;
  logic [LINE_AW-1:0] early_line;
  logic [LINE_AW-2:0] early_row;
  logic               early_to_buffer;
  logic               fetch_req;
  logic [LINE_AW-1:0] fetch_line;
  logic [LINE_AW-2:0] fetch_even_row;  // row of the even bank, which holds line or line + 1
  logic               fetch_to_buffer;
  logic               fetch_gnt;
  logic               steer_wait;  // a moved loop boundary or a body rest waits for F0
  logic               rest_now;
  logic               steer_now;
  logic               refill_want;  // a dead copy in the stream can be read again in place
  logic [  FB_AW-1:0] refill_entry;
  logic               refill_pair;  // and the entry after it holds the next line
  logic               refill_now;
  logic               refill_take;
  logic               branch_taken;
  logic               pend_follow;  // PA has taken the followed back-edge, so F0 follows the next
  logic [LINE_AW-1:0] pend_line;
  logic               pend_now;
  logic               keep_now;
  logic [  FB_AW-1:0] keep_entry;
  logic [  FB_AW-1:0] keep_ahead;
  logic [LINE_AW-1:0] line_after;
  logic [        1:0] follow_new;
  logic [        1:0] follow_fill;

  assign branch_taken = commit_i.valid && commit_i.br_taken;
  assign target_now   = target_fetch && !redirect_i.valid;
  assign flush        = redirect_i.valid || (resteer && !target_fetch);
  assign truncate     = target_now || steer_now;
  assign seq_room     = fb_count_q <= (FB_AW + 1)'(FB_LINES - 2);

  // The even bank reads row (L+1)/2 for the pair L, L+1. That sum is formed
  // for each line source ahead of the selects, so that the late target and
  // redirect selects drive only muxes into the ITCM address.
  function automatic logic [LINE_AW-2:0] even_row(input logic [LINE_AW-1:0] line);
    return line[LINE_AW-1:1] + (LINE_AW - 1)'(line[0]);
  endfunction

  always_comb begin
    jump      = 1'b0;
    jump_line = resteer_line;
    jump_row  = even_row(resteer_line);
    if (redirect_i.valid) begin
      jump = !redirect_i.halt;
      if (redirect_i.vec) begin
        jump_line = vec_next_pc[LINE_SHIFT+:LINE_AW];
        jump_row  = even_row(vec_next_pc[LINE_SHIFT+:LINE_AW]);
      end else begin
        jump_line = redirect_i.pc[LINE_SHIFT+:LINE_AW];
        jump_row  = even_row(redirect_i.pc[LINE_SHIFT+:LINE_AW]);
      end
    end else if (resteer) begin
      jump = 1'b1;
    end
  end

  // The vector line goes ahead of a PA refetch, which keeps its line in
  // fetch_line_q as when the DMA wins, so that entry waits only for the ITCM.
  // A moved loop boundary comes next. It keeps the lines of the packets
  // still to leave PA, as a taken branch does, and fetches from the new
  // start, or from the line of an earlier end for the loop exit.
  always_comb begin
    early_req       = 1'b0;
    early_line      = fetch_line_q;
    early_row       = even_row(fetch_line_q);
    early_to_buffer = 1'b0;
    steer_now       = 1'b0;
    refill_now      = 1'b0;
    pend_now        = 1'b0;
    if ((vec_new || vec_pend_q) && !redirect_i.valid) begin
      early_req  = 1'b1;
      if (vec_new) begin
        early_line = vec_addr_i[LINE_SHIFT+:LINE_AW];
        early_row  = even_row(vec_addr_i[LINE_SHIFT+:LINE_AW]);
      end else begin
        early_line = vec_addr_q[LINE_SHIFT+:LINE_AW];
        early_row  = even_row(vec_addr_q[LINE_SHIFT+:LINE_AW]);
      end
    end else if (jump) begin
      early_req       = 1'b1;
      early_line      = jump_line;
      early_row       = jump_row;
      early_to_buffer = 1'b1;
    end else if (steer_wait && run_q && !redirect_i.valid) begin
      early_req       = 1'b1;
      early_line      = steer_wait_line;
      early_row       = even_row(steer_wait_line);
      early_to_buffer = 1'b1;
      steer_now       = 1'b1;
    end else if (refill_want && run_q && !redirect_i.valid) begin
      early_req  = 1'b1;
      early_line = fb_tag_q[refill_entry];
      early_row  = even_row(fb_tag_q[refill_entry]);
      refill_now = 1'b1;
    end else if (pend_follow && run_q && !redirect_i.valid && seq_room) begin
      early_req       = 1'b1;
      early_line      = pend_line;
      early_row       = even_row(pend_line);
      early_to_buffer = 1'b1;
      pend_now        = 1'b1;
    end else if (run_q && !redirect_i.valid && seq_room && !follow_hold) begin
      early_req       = 1'b1;
      early_to_buffer = 1'b1;
    end
  end


  // BACK-EDGE FOLLOWING
  sy_fetch_follow #(
      .ISSUE_W   (ISSUE_W),
      .ITCM_BYTES(ITCM_BYTES),
      .FB_LINES  (FB_LINES)
  ) u_follow (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fb_tag_i       (fb_tag_q),
      .fb_head_i      (fb_head_q),
      .fb_count_i     (fb_count_q),
      .follow_ok_i    (follow_plain_ok),
      .follow_ret_ok_i(follow_ret_ok),
      .follow_run_ok_i(follow_run_ok),
      .follow_end_i   (follow_end),
      .follow_last_i  (follow_last),
      .follow_start_i (follow_start),
      .steer_i        (steer),
      .steer_line_i   (steer_line),
      .rest_steer_i   (rest_steer),
      .rest_line_i    (rest_line),
      .rest_drop_i    (rest_drop),
      .rest_loop_i    (rest_loop),
      .rearm_i        (rearm),
      .follow_again_i (follow_again),
      .rest_new_i     (rest_new),
      .follow_keep_i  (follow_keep),
      .inner_i        (inner),
      .resteer_i      (resteer),
      .target_now_i   (target_now),
      .target_line_i  (target_line),
      .early_line_i   (early_line),
      .steer_now_i    (steer_now),
      .pend_now_i     (pend_now),
      .fill_i         (fetch_gnt && fetch_to_buffer),
      .steer_o        (steer_wait),
      .steer_line_o   (steer_wait_line),
      .rest_wait_o    (rest_wait),
      .rest_now_o     (rest_now),
      .pend_o         (pend_follow),
      .pend_line_o    (pend_line),
      .hold_o         (follow_hold),
      .line_after_o   (line_after),
      .keep_now_o     (keep_now),
      .keep_entry_o   (keep_entry),
      .follow_new_o   (follow_new),
      .follow_fill_o  (follow_fill),
      .pass_live_i    (pass_live),
      .pass_line_i    (pass_line),
      .commit_i       (commit_i),
      .redirect_i     (redirect_i)
  );

  assign fetch_req       = target_now || early_req;
  assign fetch_line      = target_now ? target_line : early_line;
  assign fetch_even_row  = target_now ? even_row(target_line) : early_row;
  assign fetch_to_buffer = target_now || early_to_buffer;
  assign refill_take     = refill_now && !target_now;

  // ITCM
  logic [LINE_W-1:0] first_line;
  logic [LINE_W-1:0] second_line;

  sy_fetch_itcm #(
      .ISSUE_W   (ISSUE_W),
      .ITCM_BYTES(ITCM_BYTES)
  ) u_itcm (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fetch_req_i  (fetch_req),
      .fetch_line_i (fetch_line),
      .fetch_row_i  (fetch_even_row),
      .fetch_gnt_o  (fetch_gnt),
      .first_line_o (first_line),
      .second_line_o(second_line),
      .dma_req_i    (itcm_dma_req_i),
      .dma_gnt_o    (itcm_dma_gnt_o),
      .dma_rvalid_o (itcm_dma_rvalid_o),
      .dma_rdata_o  (itcm_dma_rdata_o),
      .dma_write_o  (dma_write)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_line_q <= '0;
    end else if (fetch_gnt && fetch_to_buffer) begin
      fetch_line_q <= line_after;
    end else if (target_now) begin
      fetch_line_q <= target_line;
    end else if (jump) begin
      fetch_line_q <= jump_line;
    end else if (steer_now) begin
      fetch_line_q <= steer_wait_line;
    end
  end

  // FETCH BUFFER
  logic [   FB_AW-1:0] head_d;
  logic [     FB_AW:0] count_base;
  logic [     FB_AW:0] count_left;
  logic [   FB_AW-1:0] tail;
  logic                f1_buffer_q;
  logic [   FB_AW-1:0] f1_entry_q;
  logic                f1_pair_q;  // the second line has an entry as well
  logic [FB_LINES-1:0] f1_write;

  assign head_d = fb_head_q + pop[FB_AW-1:0];
  assign keep_ahead = keep_entry - head_d;
  assign count_left = fb_count_q - pop;

  // In the cycle after the back-edge the packets still to leave PA come from
  // the loop buffer, and the head of the fetch buffer is the end line of the
  // pass before, so a steer to the rest of the body keeps no line. Taken
  // later, it keeps lines like any steer.
  always_comb begin
    if (flush || rest_now) begin
      count_base = '0;
    end else if (keep_now) begin
      count_base = {1'b0, keep_ahead} + (FB_AW + 1)'(1);
    end else if (truncate && count_left > (FB_AW + 1)'(KEEP_LINES)) begin
      count_base = (FB_AW + 1)'(KEEP_LINES);
    end else begin
      count_base = count_left;
    end
  end

  assign tail = head_d + count_base[FB_AW-1:0];

  // IN-PLACE REFILL
  // A copy that died at a redirect is read again into its own entry, with
  // the entry after it when that holds the next line, so that a loop exit
  // that waits behind the loop buffer finds its lines current.
  always_comb begin
    refill_want  = 1'b0;
    refill_entry = '0;
    for (int e = int'(FB_LINES) - 1; e >= 0; e--) begin
      if (fb_dead_q[e] && (FB_AW + 1)'(FB_AW'(e) - fb_head_q) < fb_count_q) begin
        refill_want  = 1'b1;
        refill_entry = FB_AW'(e);
      end
    end
    refill_pair = fb_tag_q[refill_entry+FB_AW'(1)] == fb_tag_q[refill_entry] + LINE_AW'(1) &&
                  (FB_AW + 1)'(refill_entry + FB_AW'(1) - fb_head_q) < fb_count_q;
  end

  // SPENT LINES
  // When F0 follows a back-edge of loop n, every line then in the buffer
  // belongs to the pass before it, and so does the pair of end lines that a
  // follow requests. Once PA takes that back-edge, such a line is spent. A
  // pass that replays its head from the loop buffer pops nothing, so spent
  // lines can fill the buffer while F0 still has to fetch the rest of the
  // pass. F0 then drops one or two spent head lines, to make room for a pair.
  // The marks are set and cleared a cycle after the follow, the fill or the
  // truncation, from registers, to keep them off the F0 request paths. A
  // refill rewrites the same line in place and keeps them.
  logic [         1:0][FB_LINES-1:0] fb_mark_q;  // in the buffer when loop n was followed
  logic [FB_LINES-1:0]               fb_spent_q;
  logic [         1:0]               follow_ev_q;  // loop n was followed in the last cycle
  logic                              keep_ev_q;  // by an early steer
  logic                              end_ev_q;  // by the fill of its end lines
  logic                              pend_ev_q;  // by a pend fill after other lines
  logic                              fill_q;
  logic                              wipe_q;  // the buffer was flushed or truncated
  logic                              regain_q;  // F0 had no room for a pair that it wanted
  logic                              stuck;
  logic [FB_LINES-1:0]               in_use;
  logic [FB_LINES-1:0]               f1_pair;
  logic [FB_LINES-1:0]               ev_mark;
  logic [   FB_AW-1:0]               ev_entry;
  logic                              ev_pass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      follow_ev_q <= '0;
      keep_ev_q   <= 1'b0;
      end_ev_q    <= 1'b0;
      pend_ev_q   <= 1'b0;
      fill_q      <= 1'b0;
      wipe_q      <= 1'b0;
    end else begin
      follow_ev_q <= follow_new;
      keep_ev_q   <= keep_now;
      end_ev_q    <= |follow_fill;
      pend_ev_q   <= pend_now && count_base != '0;
      fill_q      <= fetch_gnt && fetch_to_buffer;
      wipe_q      <= flush || truncate || rest_now;
    end
  end

  always_comb begin
    logic [FB_AW-1:0] rel;
    logic [FB_AW-1:0] keep_rel;
    keep_rel = keep_entry - fb_head_q;
    for (int unsigned e = 0; e < FB_LINES; e++) begin
      rel        = FB_AW'(e) - fb_head_q;
      in_use[e]  = (FB_AW + 1)'(rel) < fb_count_q;
      f1_pair[e] = fill_q && (FB_AW'(e) == f1_entry_q || FB_AW'(e) == f1_entry_q + FB_AW'(1));
      ev_mark[e] = in_use[e] && (keep_ev_q ? rel <= keep_rel : !(pend_ev_q && f1_pair[e]));
    end
  end

  // The last line before a followed pass is the last line that an early
  // steer keeps, the second line of the end pair of a follow, or the line
  // before the pair of a pend follow.
  always_comb begin
    ev_entry = keep_entry;
    ev_pass  = keep_ev_q;
    if (!keep_ev_q && end_ev_q) begin
      ev_entry = f1_entry_q + FB_AW'(1);
      ev_pass  = fill_q;
    end else if (!keep_ev_q && pend_ev_q) begin
      ev_entry = f1_entry_q - FB_AW'(1);
      ev_pass  = fill_q;
    end
    ev_pass = ev_pass && in_use[ev_entry];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    logic [1:0][FB_LINES-1:0] mark;
    logic [1:0][FB_LINES-1:0] pass;
    logic [FB_LINES-1:0]      spent;
    if (!rst_ni) begin
      fb_mark_q  <= '0;
      fb_spent_q <= '0;
      fb_pass_q  <= '0;
    end else begin
      mark  = wipe_q ? '0 : fb_mark_q;
      pass  = wipe_q ? '0 : fb_pass_q;
      spent = wipe_q ? '0 : fb_spent_q & ~f1_pair;
      for (int n = 0; n < 2; n++) begin
        mark[n] = mark[n] & ~f1_pair;
        pass[n] = pass[n] & ~f1_pair;
        if (follow_ev_q[n]) begin
          mark[n] = ev_mark;
          pass[n] = ev_pass ? FB_LINES'(1) << ev_entry : '0;
        end
        if (rearm[n]) begin
          spent   = spent | mark[n];
          mark[n] = '0;
          pass[n] = '0;
        end
      end
      fb_mark_q  <= mark;
      fb_pass_q  <= pass;
      fb_spent_q <= spent;
    end
  end

  // F0 wants a pair for the buffer, sequential or a followed back-edge, and
  // has no room. A moved boundary, a refill and the vector line go first.
  assign stuck = run_q && !redirect_i.valid && !seq_room && !vec_new && !vec_pend_q && !jump &&
                 !steer_wait && !refill_want && (pend_follow || !follow_hold);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regain_q <= 1'b0;
    end else begin
      regain_q <= stuck && !flush && !truncate;
    end
  end

  // They are dropped only while PA reads the loop buffer and pops nothing.
  logic drop_now;

  assign drop_now = lb_read && run_q && !resteer && !flush && !truncate && !rest_now && drop != '0;

  always_comb begin
    drop = '0;
    if (regain_q && !steer_wait && !wipe_q && fb_count_q > (FB_AW + 1)'(FB_LINES - 2) &&
        fb_spent_q[fb_head_q]) begin
      drop = (FB_AW + 1)'(1);
      if (fb_count_q == (FB_AW + 1)'(FB_LINES) && fb_spent_q[fb_head_q+FB_AW'(1)]) begin
        drop = (FB_AW + 1)'(2);
      end
    end
  end

  // Whether the last line before the followed pass of loop n is still in the
  // buffer, and which line it is, for the follow across a move to LE.
  always_comb begin
    for (int n = 0; n < 2; n++) begin
      pass_live[n] = |(fb_pass_q[n] & in_use);
      pass_line[n] = '0;
      for (int unsigned e = 0; e < FB_LINES; e++) begin
        pass_line[n] |= {LINE_AW{fb_pass_q[n][e] && in_use[e]}} & fb_tag_q[e];
      end
    end
  end

  // DMA WRITE MARKS
  // A DMA write marks every copy of its line, including one whose data is
  // still on its way. A copy read before a taken branch commits serves on
  // until the branch lands in PA, so that the delay packets keep their
  // lines, and is dead from then on if it was written. A copy read after the
  // commit, such as the target, is not. PA reports the landing from a
  // register, in the cycle in which the target is looked up, to keep its
  // lookup off this port. Only a later fetch into the entry clears the marks.
  assign fb_dead = fb_dead_q | (fb_written_q & fb_before_q & {FB_LINES{landed}});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fb_written_q <= '0;
      fb_dead_q    <= '0;
      fb_before_q  <= '0;
    end else begin
      if (branch_taken) begin
        fb_before_q <= '1;
      end
      for (int unsigned e = 0; e < FB_LINES; e++) begin
        logic hit;
        hit = dma_write && fb_tag_q[e] == dma_line;
        fb_written_q[e] <= fb_written_q[e] || hit;
        fb_dead_q[e]    <= fb_dead_q[e] || (landed && fb_before_q[e] && (fb_written_q[e] || hit));
      end
      if (fetch_gnt && fetch_to_buffer) begin
        fb_written_q[tail]           <= 1'b0;
        fb_written_q[tail+FB_AW'(1)] <= 1'b0;
        fb_dead_q[tail]              <= 1'b0;
        fb_dead_q[tail+FB_AW'(1)]    <= 1'b0;
        fb_before_q[tail]            <= 1'b0;
        fb_before_q[tail+FB_AW'(1)]  <= 1'b0;
      end
      if (fetch_gnt && refill_take) begin
        fb_written_q[refill_entry] <= 1'b0;
        fb_dead_q[refill_entry]    <= 1'b0;
        fb_before_q[refill_entry]  <= 1'b0;
        if (refill_pair) begin
          fb_written_q[refill_entry+FB_AW'(1)] <= 1'b0;
          fb_dead_q[refill_entry+FB_AW'(1)]    <= 1'b0;
          fb_before_q[refill_entry+FB_AW'(1)]  <= 1'b0;
        end
      end
    end
  end

  // Returning data is dropped when its entry did not survive this cycle's
  // pops, flush or truncation.
  always_comb begin
    for (int unsigned e = 0; e < FB_LINES; e++) begin
      logic [FB_AW-1:0] rel;
      rel = FB_AW'(e) - head_d;
      f1_write[e] = f1_buffer_q && (FB_AW + 1)'(rel) < count_base &&
                    (FB_AW'(e) == f1_entry_q || (f1_pair_q && FB_AW'(e) == f1_entry_q + FB_AW'(1)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fb_head_q       <= '0;
      fb_count_q      <= '0;
      fb_tag_q        <= '0;
      fb_data_valid_q <= '0;
      f1_buffer_q     <= 1'b0;
      f1_entry_q      <= '0;
      f1_pair_q       <= 1'b0;
    end else begin
      fb_head_q   <= drop_now ? fb_head_q + drop[FB_AW-1:0] : head_d;
      fb_count_q  <= drop_now ? fb_count_q - drop :
                     count_base + ((fetch_gnt && fetch_to_buffer) ? (FB_AW + 1)'(2) : '0);
      f1_buffer_q <= fetch_gnt && (fetch_to_buffer || refill_take);
      for (int unsigned e = 0; e < FB_LINES; e++) begin
        if (f1_write[e]) begin
          fb_data_valid_q[e] <= 1'b1;
        end
      end
      if (fetch_gnt && refill_take) begin
        f1_entry_q                    <= refill_entry;
        f1_pair_q                     <= refill_pair;
        fb_data_valid_q[refill_entry] <= 1'b0;
        if (refill_pair) begin
          fb_data_valid_q[refill_entry+FB_AW'(1)] <= 1'b0;
        end
      end
      if (fetch_gnt && fetch_to_buffer) begin
        f1_entry_q                      <= tail;
        f1_pair_q                       <= 1'b1;
        fb_tag_q[tail]                  <= fetch_line;
        fb_tag_q[tail+FB_AW'(1)]        <= fetch_line + LINE_AW'(1);
        fb_data_valid_q[tail]           <= 1'b0;
        fb_data_valid_q[tail+FB_AW'(1)] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < FB_LINES; e++) begin
      if (f1_write[e]) begin
        fb_data_q[e] <= (FB_AW'(e) == f1_entry_q) ? first_line : second_line;
      end
    end
  end

  // SIDE BUFFER
  logic               vec_have_q;
  logic               f1_vec_q;
  logic [LINE_AW-1:0] f1_vec_line_q;
  logic               vec_issue;
  logic               vec_arrive;
  op_t  [ISSUE_W-1:0] vec_ops;
  logic [ISSUE_W-1:0] vec_valid;
  logic [  CNT_W-1:0] vec_count;
  // The first vector-table packet may run into the next entry's line, so
  // both lines are read and the crossing flag is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic               vec_cross;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               vec_long;
  op_t  [ISSUE_W-1:0] vec_ops_q;
  logic [  CNT_W-1:0] vec_count_q;
  logic               vec_long_q;

  sy_fetch_align #(
      .ISSUE_W(ISSUE_W)
  ) u_vec_align (
      .lines_i ({second_line, first_line}),
      .offset_i(vec_addr_q[2+:OFF_W]),
      .ops_o   (vec_ops),
      .valid_o (vec_valid),
      .count_o (vec_count),
      .cross_o (vec_cross),
      .long_o  (vec_long)
  );

  // Only the line bits decide a new read, so the full address compare stays
  // off the F0 request. The address register follows the request.
  assign vec_new = vec_req_i &&
                   (vec_addr_i[LINE_SHIFT+:LINE_AW] != vec_addr_q[LINE_SHIFT+:LINE_AW] ||
                    (!vec_pend_q && !f1_vec_q && !vec_have_q));
  assign vec_issue = fetch_gnt && !fetch_to_buffer && !refill_take;
  assign vec_arrive = f1_vec_q && f1_vec_line_q == vec_addr_q[LINE_SHIFT+:LINE_AW] && !vec_new;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vec_addr_q    <= '0;
      vec_pend_q    <= 1'b0;
      vec_have_q    <= 1'b0;
      f1_vec_q      <= 1'b0;
      f1_vec_line_q <= '0;
      vec_branch_q  <= 1'b0;
      vec_count_q   <= '0;
      vec_long_q    <= 1'b0;
    end else begin
      f1_vec_q <= vec_issue && vec_req_i;
      if (vec_issue) begin
        f1_vec_line_q <= fetch_line;
      end

      if (vec_req_i) begin
        vec_addr_q <= vec_addr_i;
      end

      if (vec_new) begin
        vec_pend_q <= !vec_issue;
      end else if (vec_issue || !vec_req_i) begin
        vec_pend_q <= 1'b0;
      end else if (f1_vec_q && !vec_arrive) begin
        vec_pend_q <= 1'b1;
      end

      // A DMA write after the read is not seen, as in the fetch buffer, so
      // that DMA traffic cannot hold off entry. The copy lives only as long
      // as the request, so a later request reads the line again.
      if (vec_new || !vec_req_i || (redirect_i.valid && redirect_i.vec)) begin
        vec_have_q <= 1'b0;
      end else if (vec_arrive) begin
        vec_have_q <= 1'b1;
      end

      if (vec_arrive) begin
        vec_count_q  <= vec_count;
        vec_long_q   <= vec_long;
        vec_branch_q <= 1'b0;
        for (int unsigned k = 0; k < ISSUE_W; k++) begin
          if (vec_valid[k] && vec_ops[k].cls == CLS_CTL &&
              (vec_ops[k].major == MJ_B || vec_ops[k].major == MJ_BREG)) begin
            vec_branch_q <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (vec_arrive) begin
      vec_ops_q <= vec_ops;
    end
  end

  // The vector line is aligned, so the next packet address is either inside
  // it or the start of the next line.
  logic vec_full;

  assign vec_full = vec_count_q == CNT_W'(ISSUE_W);
  assign vec_next_pc = vec_full ? {vec_addr_q[XLEN-1:LINE_SHIFT] + 1'b1, LINE_SHIFT'(0)} :
                                  {vec_addr_q[XLEN-1:LINE_SHIFT], LINE_SHIFT'({vec_count_q, 2'b00})};
  assign vec_ready_o = vec_have_q && vec_req_i && vec_addr_i == vec_addr_q;

  always_comb begin
    vec_pkt_o       = '0;
    vec_pkt_o.valid = vec_have_q;
    vec_pkt_o.ops   = (MAX_ISSUE_W * OP_W)'(vec_ops_q);
    for (int unsigned k = 0; k < ISSUE_W; k++) begin
      vec_pkt_o.op_valid[k] = CNT_W'(k) < vec_count_q;
    end
    vec_pkt_o.pc      = vec_addr_q;
    vec_pkt_o.next_pc = vec_next_pc;
    vec_pkt_o.exc     = vec_long_q;
    vec_pkt_o.seq     = vec_seq;
  end

  assign idle_o = !run_q && !f1_buffer_q && !f1_vec_q && pa_empty;

  // ASSERTIONS
`ifndef SYNTHESIS
  `SY_ASSERT_KNOWN(control_known, {run_q, fb_count_q, fb_head_q, fetch_req})
  `SY_ASSERT(buffer_in_range, fb_count_q <= (FB_AW + 1)'(FB_LINES))
  `SY_ASSERT(room_for_pair,
             fetch_gnt && fetch_to_buffer |-> count_base <= (FB_AW + 1)'(FB_LINES - 2))
  `SY_ASSERT(vec_held, vec_ready_o && !redirect_i.valid |=> !vec_have_q || $stable(vec_ops_q))
  `SY_ASSERT(vec_taken_when_ready, redirect_i.valid && redirect_i.vec |-> vec_have_q)
  `SY_ASSERT(vec_table_aligned, vec_req_i |-> vec_addr_i[LINE_SHIFT-1:0] == '0)
  `SY_ASSERT(
      vec_next_exact,
      vec_have_q |-> vec_next_pc == vec_addr_q + {{(XLEN - CNT_W - 2) {1'b0}}, vec_count_q, 2'b00})
  `SY_ASSERT(vec_kept, vec_ready_o && !(redirect_i.valid && redirect_i.vec) |=> vec_have_q)
  // Only ITCM arbitration may hold the vector line: a merge cycle, one lost
  // contention and a second merge cycle.
  logic vec_lost;

  assign vec_lost = (vec_new || vec_pend_q) && !redirect_i.valid && !target_now && !vec_issue;

  `SY_ASSERT(vec_grant_bound, vec_lost ##1 vec_lost ##1 vec_lost |=> !vec_lost)
  `SY_ASSERT_NEVER(idle_with_packet, idle_o && pkt_o.valid)
  `SY_ASSERT_NEVER(mark_with_fetch, dma_write && fetch_gnt)
  `SY_ASSERT_NEVER(refill_with_allocation, refill_take && fetch_to_buffer)
  `SY_ASSERT(one_pass_line, $onehot0(fb_pass_q[0] & in_use) && $onehot0(fb_pass_q[1] & in_use))
  `SY_ASSERT(drop_within_buffer, drop < fb_count_q || drop == '0)
  `SY_COVER(dead_copy_refilled, fetch_gnt && refill_take)
  `SY_COVER(moved_boundary_fetched, fetch_gnt && steer_now && !target_now)
  `SY_COVER(fetch_waits_for_back_edge, follow_hold && run_q && seq_room && !early_req)
`endif

endmodule
