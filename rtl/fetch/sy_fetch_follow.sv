// F0 follow of loop back-edges and steers to loop boundaries and body rests.
`include "sy_assert.svh"

module sy_fetch_follow
  import sy_pkg::*;
#(
    parameter  int unsigned ISSUE_W    = 4,
    parameter  int unsigned ITCM_BYTES = 32768,
    parameter  int unsigned FB_LINES   = 8,
    localparam int unsigned LINE_SHIFT = $clog2(ISSUE_W * OP_BYTES),
    localparam int unsigned LINE_AW    = $clog2(ITCM_BYTES) - LINE_SHIFT,
    localparam int unsigned FB_AW      = $clog2(FB_LINES)
) (
    input logic clk_i,
    input logic rst_ni,
    // fetch buffer
    input logic [FB_LINES-1:0][LINE_AW-1:0] fb_tag_i,
    input logic [FB_AW-1:0] fb_head_i,
    input logic [FB_AW:0] fb_count_i,
    // hints from PA
    input logic [1:0] follow_ok_i,
    input logic [1:0] follow_ret_ok_i,
    input logic [1:0] follow_run_ok_i,  // follow_ok_i without its flush term, for what a flush stops
    input logic [1:0][LINE_AW-1:0] follow_end_i,
    input logic [1:0][LINE_AW-1:0] follow_last_i,
    input logic [1:0][LINE_AW-1:0] follow_start_i,
    input logic steer_i,
    input logic [LINE_AW-1:0] steer_line_i,
    input logic rest_steer_i,
    input logic [LINE_AW-1:0] rest_line_i,
    input logic rest_drop_i,
    input logic rest_loop_i,
    input logic [1:0] rearm_i,
    input logic [1:0] follow_again_i,
    input logic [1:0] rest_new_i,
    input logic [1:0] follow_keep_i,
    input logic [1:0] inner_i,
    input logic resteer_i,
    // F0 request
    input logic target_now_i,  // the taken branch target wins the request
    input logic [LINE_AW-1:0] target_line_i,
    input logic [LINE_AW-1:0] early_line_i,  // request line without the target
    input logic steer_now_i,
    input logic pend_now_i,
    input logic fill_i,  // the ITCM granted a pair for the fetch buffer
    output logic steer_o,  // a steer waits for F0
    output logic [LINE_AW-1:0] steer_line_o,
    output logic rest_wait_o,  // and goes to the rest of a body
    output logic rest_now_o,
    output logic pend_o,  // F0 follows the next back-edge now
    output logic [LINE_AW-1:0] pend_line_o,
    output logic hold_o,  // F0 waits at the end lines of the next pass
    output logic [LINE_AW-1:0] line_after_o,
    output logic keep_now_o,  // the steer keeps the lines up to keep_entry_o
    output logic [FB_AW-1:0] keep_entry_o,
    output logic [1:0] follow_new_o,  // F0 follows a back-edge of loop n now
    output logic [1:0] follow_fill_o,  // by the pair of its end lines, the start comes next
    input logic [1:0] pass_live_i,  // the last line before the followed pass is in the buffer
    input logic [1:0][LINE_AW-1:0] pass_line_i,
    // pipeline
    // Only the branch and control-register fields of the commit bundle are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input commit_t commit_i,
    input redirect_t redirect_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic               branch_taken;
  logic               ret;
  logic               steer_q;
  logic               steer_rest_q;  // the steer goes to the rest of a body after a back-edge
  logic               rest_fresh_q;  // and was raised in the last cycle
  logic [LINE_AW-1:0] steer_line_q;
  logic               rest_followed;  // F0 has followed the back-edge that steers to the rest
  logic [        1:0] pend_go;  // PA has taken the followed back-edge, so F0 follows the next
  logic               pend_loop;
  logic               early_ok;  // F0 goes back for the rest line before the back-edge
  logic               early_loop;
  logic [  FB_AW-1:0] early_entry;
  logic               keep_end_q;  // the steer keeps the lines up to the end line of its loop
  logic [  FB_AW-1:0] keep_entry_q;
  logic               keep_loop_q;
  logic               keep_steer;
  logic               keep_now;
  logic [        1:0] follow_seen;

  assign branch_taken = commit_i.valid && commit_i.br_taken;
  assign ret          = commit_i.valid && commit_i.br_taken && commit_i.br_ret;

  // STEER REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rest_fresh_q <= 1'b0;
    end else begin
      rest_fresh_q <= rest_steer_i && !rest_followed && !steer_q && !steer_i && !redirect_i.valid;
    end
  end

  // A steer to the rest of a loop body yields to a committed move. A taken
  // branch, whose target lines it would flush, and a setup drop it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      steer_q      <= 1'b0;
      steer_rest_q <= 1'b0;
      steer_line_q <= '0;
    end else if (redirect_i.valid) begin
      steer_q <= 1'b0;
    end else if (steer_i) begin
      steer_q      <= 1'b1;
      steer_rest_q <= 1'b0;
      steer_line_q <= steer_line_i;
    end else if (rest_steer_i && !rest_followed && !steer_q) begin
      steer_q      <= 1'b1;
      steer_rest_q <= 1'b1;
      steer_line_q <= rest_line_i;
    end else if (early_ok) begin
      steer_q      <= 1'b1;
      steer_rest_q <= 1'b1;
      steer_line_q <= follow_start_i[early_loop];
    end else if ((steer_now_i && !target_now_i) ||
                 (steer_rest_q && (branch_taken || rest_drop_i)) || keep_end_q) begin
      steer_q <= 1'b0;
    end
  end

  // EARLY STEER TO THE REST
  // When the first rest packet of a pass runs after F0 has requested the end
  // lines, F0 keeps the lines up to the one after the end line, which the
  // pass may still read, drops those past it and fetches the rest line at
  // once. That counts as the follow of the next back-edge. The kept lines
  // must leave room for the pair. The count is taken from the entry found a
  // cycle before, so a steer that is not taken then is tried again.
  logic [1:0] early_want_q;  // loop n still waits to be steered to its rest
  logic [1:0] early_want;

  assign early_want = early_want_q | rest_new_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_want_q <= '0;
    end else if (redirect_i.valid || resteer_i || steer_i || branch_taken || rest_drop_i) begin
      early_want_q <= '0;
    end else begin
      early_want_q <= early_want & follow_run_ok_i & ~follow_seen & ~rearm_i &
                      ~({1'b0, keep_now} << keep_loop_q);
    end
  end

  always_comb begin
    logic             found;
    logic [FB_AW-1:0] entry;
    early_loop  = !early_want[0];
    found       = 1'b0;
    early_entry = '0;
    for (int k = int'(FB_LINES) - 3; k >= 0; k--) begin
      entry = fb_head_i + FB_AW'(k);
      if ((FB_AW + 1)'(k) < fb_count_i &&
          fb_tag_i[entry] == follow_last_i[early_loop] + LINE_AW'(1)) begin
        found       = 1'b1;
        early_entry = entry;
      end
    end
    early_ok = |early_want && found && follow_run_ok_i[early_loop] &&
               !follow_seen[early_loop] && !steer_q && !keep_end_q && !steer_i && !rest_steer_i &&
               !redirect_i.valid && !resteer_i && !branch_taken;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_end_q   <= 1'b0;
      keep_entry_q <= '0;
      keep_loop_q  <= 1'b0;
    end else begin
      keep_end_q <= early_ok;
      if (early_ok) begin
        keep_entry_q <= early_entry;
        keep_loop_q  <= early_loop;
      end
    end
  end

  // The target comes late, so the follow select sees the steer without it.
  assign keep_steer   = steer_now_i && keep_end_q;
  assign keep_now     = keep_steer && !target_now_i;

  assign steer_o      = steer_q;
  assign steer_line_o = steer_line_q;
  assign rest_wait_o  = steer_q && steer_rest_q;
  assign rest_now_o   = steer_now_i && steer_rest_q && rest_fresh_q && !target_now_i;
  assign keep_now_o   = keep_now;
  assign keep_entry_o = keep_entry_q;

  // BACK-EDGE FOLLOWING
  // Without the body in the loop buffer, F0 jumps to the start lines once the
  // lines of the end packet are requested, then leaves the next pass to the
  // buffer.
  // The next line is worked out for the target and for the other request,
  // each with and without a return commit, and the late commit decision only
  // picks among them.
  typedef struct packed {
    logic [1:0]         now;
    logic [LINE_AW-1:0] after;
  } follow_t;

  function automatic follow_t follow_pick(
      input logic [LINE_AW-1:0] line, input logic [1:0] ok, input logic [1:0] done,
      input logic [1:0][LINE_AW-1:0] end_line, input logic [1:0][LINE_AW-1:0] start_line);
    follow_t r;
    r.now   = '0;
    r.after = line + LINE_AW'(2);
    for (int n = 1; n >= 0; n--) begin
      if (ok[n] && !done[n] && (line == end_line[n] || line == end_line[n] + LINE_AW'(1))) begin
        r.now    = '0;
        r.now[n] = 1'b1;
        r.after  = start_line[n];
      end
    end
    return r;
  endfunction

  logic    [1:0] follow_ok;
  logic    [1:0] followed_q;
  logic    [1:0] followed;
  logic    [1:0] early_followed;
  logic    [1:0] early_done;
  logic    [1:0] pend_q;  // the end lines of the pass after the followed one are fetched
  logic    [1:0] release_q;  // and PA has taken the followed back-edge
  logic    [1:0] pend_live;
  logic    [1:0] pend_taken;
  logic    [1:0] second_now;
  logic    [1:0] follow_now;
  follow_t       early_plain;
  follow_t       early_ret;
  follow_t       target_plain;
  follow_t       target_ret;
  follow_t       follow_sel;

  assign follow_ok = ret ? follow_ret_ok_i : follow_ok_i;

  // A taken branch truncates the buffer and may drop followed start lines, so
  // a back-edge can be followed again after it, as after a refetch or a steer.
  // A pass that records nothing is followed once, because the pass after it
  // records. A loop that replays a head in every pass is followed at every
  // back-edge, and each back-edge that PA takes lets F0 follow the next one.
  assign early_followed = (redirect_i.valid || resteer_i || steer_now_i) ? 2'b00 :
                          followed_q & ~(rearm_i & follow_again_i);
  assign followed = target_now_i ? 2'b00 : early_followed;

  // F0 stays one pass ahead of PA. Once it has followed a back-edge, it
  // fetches the lines of the next pass up to its end lines and waits there
  // until PA takes the followed back-edge. It then follows the next one, or
  // goes on to the exit lines when the count has run out.
  logic [1:0] pend_base;

  assign pend_base = (redirect_i.valid || resteer_i) ? 2'b00 : pend_q;
  assign pend_live = steer_now_i ? 2'b00 : pend_base;
  assign pend_go = pend_base & (rearm_i | release_q) & follow_run_ok_i;
  assign pend_loop = !pend_go[0];
  assign pend_o = |pend_go;
  assign pend_line_o = follow_start_i[pend_loop];
  assign hold_o = |(pend_base & follow_run_ok_i);
  assign early_done = early_followed | ({1'b0, pend_now_i} << pend_loop) |
                      ({1'b0, keep_steer} << keep_loop_q);

  // The report of the back-edge before does not clear this view, because in
  // a one-packet body it arrives in the cycle of the next back-edge.
  assign follow_seen = (redirect_i.valid || resteer_i || steer_now_i) ? 2'b00 : followed_q | pend_q;
  assign rest_followed = follow_seen[rest_loop_i];

  // F0 waits only once it has requested the line after the end packet too,
  // which a pass that falls through early or a later end would need. End
  // lines that both loops share are held only for the inner loop, whose
  // back-edges come first. For the outer loop F0 cannot tell whose pass it
  // is fetching there, so those lines are left to the follow of one pass.
  logic [1:0] end_match;

  always_comb begin
    for (int n = 0; n < 2; n++) begin
      end_match[n] = follow_ok_i[n] &&
          (early_line_i == follow_last_i[n] || early_line_i == follow_last_i[n] + LINE_AW'(1));
    end
    second_now = end_match & early_done & follow_again_i & (~{end_match[0], end_match[1]} | inner_i);
  end

  assign pend_taken = {2{fill_i && !target_now_i}} &
                      (({1'b0, pend_now_i} << pend_loop) | second_now);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q    <= '0;
      release_q <= '0;
    end else begin
      pend_q    <= ((pend_live & ~pend_taken & {2{!target_now_i}}) | (second_now & pend_taken)) &
                   follow_run_ok_i;
      release_q <= pend_live & (rearm_i | release_q) & ~pend_taken & {2{!target_now_i}} &
                   follow_run_ok_i;
    end
  end

  assign early_plain = follow_pick(
      early_line_i, follow_ok_i, early_done, follow_end_i, follow_start_i
  );
  assign early_ret = follow_pick(
      early_line_i, follow_ret_ok_i, early_done, follow_end_i, follow_start_i
  );
  assign target_plain = follow_pick(
      target_line_i, follow_ok_i, 2'b00, follow_end_i, follow_start_i
  );
  assign target_ret = follow_pick(
      target_line_i, follow_ret_ok_i, 2'b00, follow_end_i, follow_start_i
  );

  always_comb begin
    case ({
      target_now_i, ret
    })
      2'b00:   follow_sel = early_plain;
      2'b01:   follow_sel = early_ret;
      2'b10:   follow_sel = target_plain;
      default: follow_sel = target_ret;
    endcase
  end

  assign follow_now   = follow_sel.now;
  assign line_after_o = follow_sel.after;

  // A follow of one loop drops the record of the other, whose followed
  // lines the passes in between pop, so that its back-edge is followed or
  // steered again.
  logic [1:0] new_follow;

  assign new_follow = (follow_now & {2{fill_i}}) |
                      (({1'b0, pend_now_i} << pend_loop) & {2{fill_i && !target_now_i}}) |
                      ({1'b0, keep_now} << keep_loop_q);
  assign follow_new_o = new_follow;
  assign follow_fill_o = follow_now & {2{fill_i}};

  // A move to LE ends the rest hint, but the copies that F0 has fetched for
  // the next pass stay valid while the new end line lies at or before the
  // last line in front of them, which the end packet then pops no further.
  // F0 keeps the record of that follow up to the back-edge, so that PA does
  // not steer it back to the rest line there. Every move to LE or LC of the
  // loop judges the record again, and it ends once those lines are gone.
  logic [1:0] end_keep_q;
  logic [1:0] end_keep;
  logic [1:0] end_keep_set;
  logic [1:0] end_keep_drop;

  always_comb begin
    for (int n = 0; n < 2; n++) begin
      logic le_move;
      logic lc_move;
      le_move = commit_i.valid && commit_i.creg_we && commit_i.creg == (n == 0 ? CR_LE0 : CR_LE1);
      lc_move = commit_i.valid && commit_i.creg_we && commit_i.creg == (n == 0 ? CR_LC0 : CR_LC1);
      end_keep_set[n] = le_move && follow_seen[n] && (follow_again_i[n] || end_keep_q[n]) &&
                        pass_live_i[n] &&
                        pass_line_i[n] - commit_i.creg_data[LINE_SHIFT+:LINE_AW] <
                        LINE_AW'(FB_LINES);
      end_keep_drop[n] = le_move || lc_move || rearm_i[n] || !pass_live_i[n] || new_follow[1-n];
    end
  end

  assign end_keep = (redirect_i.valid || resteer_i || steer_now_i || branch_taken || rest_drop_i) ?
                    2'b00 : (end_keep_q & ~end_keep_drop) | end_keep_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_keep_q <= '0;
    end else begin
      end_keep_q <= end_keep;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      followed_q <= '0;
    end else begin
      followed_q <= ((followed & ~{new_follow[0], new_follow[1]} & ~(end_keep_q & rearm_i)) |
                     new_follow) & (follow_ok | follow_keep_i | end_keep);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  `SY_ASSERT_KNOWN(follow_known, {followed_q, pend_q, release_q, early_want_q, keep_end_q})
  `SY_ASSERT(released_while_pending, (release_q & ~pend_q) == 2'b00)
  `SY_COVER(rest_of_body_fetched, fill_i && steer_now_i && steer_rest_q && !target_now_i)
  `SY_COVER(back_edge_followed_again, fill_i && pend_now_i && !target_now_i)
  `SY_COVER(followed_back_edge_not_steered, rest_steer_i && rest_followed)
`endif

endmodule
