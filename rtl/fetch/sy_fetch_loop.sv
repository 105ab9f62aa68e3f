// Hardware loop decisions of packet assembly: back-edges, capture slots and hints for F0.
`include "sy_assert.svh"

module sy_fetch_loop
  import sy_pkg::*;
#(
    parameter  int unsigned ISSUE_W    = 4,
    parameter  int unsigned ITCM_BYTES = 32768,
    localparam int unsigned LINE_SHIFT = $clog2(ISSUE_W * OP_BYTES),
    localparam int unsigned LINE_AW    = $clog2(ITCM_BYTES) - LINE_SHIFT,
    localparam int unsigned SP_W       = LOOP_SLOT_W + 1
) (
    input logic clk_i,
    input logic rst_ni,
    // packet in PA
    input logic [XLEN-1:0] pc_i,
    input logic [SEQ_W-1:0] seq_i,
    input logic emit_i,  // the packet leaves PA
    input logic buffered_i,  // it was read from the loop buffer
    input logic branch_lands_i,  // a branch target follows it
    input logic branch_open_i,  // a taken branch has delay packets left
    input logic setup_i,  // pre-decoded LOOP or LOOPI
    input logic setup_n_i,
    input logic setup_imm_i,
    input logic [XLEN-1:0] setup_start_i,
    input logic [XLEN-1:0] setup_last_i,
    input logic [XLEN-1:0] setup_count_i,
    input logic move_i,  // pre-decoded move to a loop register
    input logic move_n_i,
    input logic move_start_i,  // the move writes LS and has no guard
    input logic move_guarded_start_i,  // the move writes LS and has a guard
    input logic jump_i,  // a pre-decoded B left PA in the last cycle
    input logic [XLEN-1:0] jump_dest_i,
    // decisions for the packet
    output logic [1:0] count_write_o,
    output logic [1:0][XLEN-1:0] count_o,
    output logic back_o,
    output logic [XLEN-1:0] back_pc_o,
    output logic end_o,  // end packet of a live loop
    output logic stall_o,  // the decision waits for EX1
    output logic jump_in_body_o,  // that B's target sits in the held body it left
    // capture
    output logic [SP_W-1:0] slot_o,
    output logic slot_zero_o,  // slot_o is zero because a start opens a fresh region
    output logic [SP_W-1:0] slot_q_o,
    output logic in_region_o,
    output logic tail_o,  // read the buffer past a loop exit, nothing captured
    output logic slot_free_o,

    output logic restart_o,  // a moved start waits for the back-edge, nothing is captured
    output logic stand_in_o,  // a capture only stands in for fetch, the pass records nothing
    output logic fetch_pass_o,  // the pass reads no recorded packet
    output logic fetch_pass_next_o,  // and in the next cycle
    output logic discard_o,  // a move to LS commits, the captures behind it record nothing
    input logic stale_i,  // the slot of the packet holds words that fetch no longer reads
    output logic hold_o,  // a setup or loop-register move is in flight
    // F0
    output logic [1:0] follow_ok_o,  // no return commits this cycle
    output logic [1:0] follow_ret_ok_o,  // a return commits this cycle
    output logic [1:0] follow_run_ok_o,  // follow_ok_o outside a flush, from the loop registers
    output logic [1:0][LINE_AW-1:0] follow_end_o,
    output logic [1:0][LINE_AW-1:0] follow_last_o,  // line of the end packet
    output logic [1:0][LINE_AW-1:0] follow_start_o,
    output logic steer_o,  // a committed move sends F0 to a new loop boundary
    output logic [LINE_AW-1:0] steer_line_o,
    output logic rest_steer_o,  // a back-edge sends F0 to the unrecorded rest of the body
    output logic [LINE_AW-1:0] rest_line_o,
    output logic rest_drop_o,  // a setup leaves PA, so a waiting steer to the rest is dropped
    output logic rest_loop_o,  // loop whose back-edge gives that steer
    output logic [1:0] rearm_o,  // loop n took a back-edge in the last cycle
    output logic [1:0] follow_again_o,  // F0 follows every back-edge of loop n, not only the next
    output logic [1:0] rest_new_o,  // loop n ran the first packet of its rest in the last cycle
    output logic [1:0] follow_keep_o,  // F0 keeps its follow of loop n, whose hint a move ended
    output logic [1:0] inner_o,  // loop n runs inside the body of the other
    // pipeline
    // The branch fields of the commit bundle are used by packet assembly.
    /* verilator lint_off UNUSEDSIGNAL */
    input commit_t commit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input loop_state_t loop_state_i,
    input logic flush_i,
    input logic flush_vec_i,
    input logic flush_keep_i,  // a halt, or leaving one, keeps the capture position
    input logic [XLEN-1:0] resume_pc_i,  // where the flushed program goes on
    input logic [XLEN-1:0] entry_pc_i,  // that address for handler entry
    input logic [XLEN-1:0] redirect_pc_i,
    input logic [SEQ_W-1:0] restart_seq_i
);

  // STATE
  logic [SP_W-1:0] slot_q;  // capture pointer
  fetch_loop_t [1:0] loop_q;
  fetch_loop_t [1:0] saved_q;
  fetch_loop_t [1:0] middle_q;
  logic [1:0][1:0] pend_count_q;
  logic [1:0] hold_q;
  logic move_wait;
  logic move_flight;
  logic start_flight;  // an unguarded move to LS has left PA and not committed
  logic start_flight_n;
  logic guard_flight;  // a guarded move to LS has left PA and not committed
  logic start_flight_next;
  logic start_moved;
  logic end_moved;
  logic restart_q;  // a start moved, the pass runs on to its end
  logic restart_n_q;
  logic [XLEN-1:0] restart_from_q;  // the start before the move
  logic restart_end;
  logic [1:0][XLEN-1:0] body_from;
  logic [1:0] restarting;
  logic suspend_q;  // a return landed in a body, nothing is recorded
  logic suspend_n_q;  // in the body of this loop, the outermost live one
  logic [1:0] rest_q;  // a packet of the pass of loop n ran unrecorded from the fetch buffer
  logic [1:0][XLEN-1:0] rest_from_q;  // whose start was this before the move
  logic [1:0][LINE_AW-1:0] rest_line_q;  // line of the first such packet
  logic [1:0] rest_hint_q;  // the passes of loop n replay a head and then need that line
  logic [1:0] suspended;
  fetch_place_t place;  // capture position before the packet in PA
  fetch_place_t kept;  // and before the oldest packet that a flush discards
  logic [1:0] body_held;
  logic ret;
  logic [1:0] ret_fresh;
  logic restore_q;  // a return goes on at the position an entry kept
  logic [SP_W-1:0] restore_slot_q;

  // LOOP WINDOWS
  // While a setup is provisional, the copies it may fall back to still see
  // their start packets, and their end packets wait for the outcome.
  logic [1:0] setup_pend;
  logic [1:0] live;
  logic [1:0] saved_live;
  logic [1:0] middle_live;
  logic [1:0] start_hit;
  logic [1:0] saved_start_hit;
  logic [1:0] middle_start_hit;
  logic [1:0] any_start;
  logic [1:0] end_hit;
  logic [1:0] old_end_hit;
  logic [1:0] in_body;
  logic [1:0] any_in_body;
  logic [1:0][SP_W-1:0] base_slot;
  logic [SP_W-1:0] cur_slot;
  logic in_region;
  logic slot_free;
  logic [1:0] held_unrecorded;  // an outer loop whose pass records nothing holds loop n
  logic unrecorded;  // the packet runs after a committed move to LS and is not captured
  logic no_record;  // and neither is this one, nor does it raise an overflow
  logic [1:0] unrecorded_pass;  // loop n runs a pass that it does not record

  always_comb begin
    for (int n = 0; n < 2; n++) begin
      restarting[n] = restart_q && restart_n_q == 1'(n);
      suspended[n] = suspend_q && suspend_n_q == 1'(n);
      body_from[n] = restarting[n] ? restart_from_q : loop_q[n].start;
      setup_pend[n] = pend_count_q[n] != 2'd0;
      live[n] = loop_q[n].count != '0 || !loop_q[n].known;
      saved_live[n] = setup_pend[n] && (saved_q[n].count != '0 || !saved_q[n].known);
      middle_live[n] = pend_count_q[n] == 2'd2 && (middle_q[n].count != '0 || !middle_q[n].known);
      start_hit[n] = live[n] && pc_i == loop_q[n].start && !restarting[n] && !suspended[n];
      saved_start_hit[n] = saved_live[n] && pc_i == saved_q[n].start && !suspended[n];
      middle_start_hit[n] = middle_live[n] && pc_i == middle_q[n].start && !suspended[n];
      any_start[n] = start_hit[n] || saved_start_hit[n] || middle_start_hit[n];
      end_hit[n] = live[n] && pc_i == loop_q[n].last;
      old_end_hit[n]      = (saved_live[n] && pc_i == saved_q[n].last) ||
                            (middle_live[n] && pc_i == middle_q[n].last);
      in_body[n] = live[n] && loop_q[n].started && !suspended[n] &&
          within_body(pc_i, body_from[n], loop_q[n].last);
      any_in_body[n] = in_body[n] ||
          (saved_live[n] && saved_q[n].started && !suspended[n] &&
           within_body(pc_i, saved_q[n].start, saved_q[n].last)) ||
          (middle_live[n] && middle_q[n].started && !suspended[n] &&
           within_body(pc_i, middle_q[n].start, middle_q[n].last));
    end
  end

  // An inner start inside a running outer body continues at the capture
  // pointer, any other start opens a fresh region at slot 0. An inner start
  // in an outer pass that records nothing continues at the pointer as well,
  // so that the inner loop never records over the head of the outer pass.
  assign base_slot[0] = ((any_in_body[1] || held_unrecorded[0]) && !any_start[1]) ? slot_q : '0;
  assign base_slot[1] = ((any_in_body[0] || held_unrecorded[1]) && !any_start[0]) ? slot_q : '0;
  assign cur_slot = any_start[0] ? base_slot[0] : any_start[1] ? base_slot[1] : slot_q;

  // The slot is either the capture pointer or zero, so the loop buffer reads
  // both from registers and this select comes last.
  logic slot_zero;

  always_comb begin
    if (any_start[0]) begin
      slot_zero = !((any_in_body[1] || held_unrecorded[0]) && !any_start[1]);
    end else if (any_start[1]) begin
      slot_zero = !(any_in_body[0] || held_unrecorded[1]);
    end else begin
      slot_zero = 1'b0;
    end
  end
  assign in_region = |any_in_body || |any_start;
  assign slot_free = !cur_slot[SP_W-1];

  // LOOP DECISIONS
  logic [     1:0]           count_write;
  logic [     1:0][XLEN-1:0] count_dec;
  logic                      back0;
  logic                      take1;
  logic                      back1;
  logic                      back;
  logic [XLEN-1:0]           back_pc;
  logic [SP_W-1:0]           back_slot;

  assign back0 = end_hit[0] && loop_q[0].count > XLEN'(1);
  assign take1 = end_hit[1] && !back0;
  assign back1 = take1 && loop_q[1].count > XLEN'(1);
  assign back = back0 || back1;
  assign count_write[0] = end_hit[0] && loop_q[0].count != '0;
  assign count_write[1] = take1 && loop_q[1].count != '0;
  assign count_dec[0] = loop_q[0].count - XLEN'(1);
  assign count_dec[1] = loop_q[1].count - XLEN'(1);
  assign back_pc = back0 ? loop_q[0].start : loop_q[1].start;

  always_comb begin
    if (back0) begin
      back_slot = start_hit[0] ? base_slot[0] : {1'b0, loop_q[0].slot};
    end else begin
      back_slot = start_hit[1] ? base_slot[1] : {1'b0, loop_q[1].slot};
    end
  end

  // An end packet waits while a setup or a move that can still change its
  // loop is in flight, because the queue runs up to three packets ahead of EX1.
  // A packet past the last slot waits for the moves in flight as well,
  // because one of them may be a move to LS, after which it raises no overflow.
  // It need not wait for an unguarded move to LS, which commits before it or
  // is discarded with it. A packet whose slot is stale waits for a guarded
  // move to LS in flight, because it comes from fetch if the move commits and
  // from the slot if not.
  assign stall_o = |(end_hit & (hold_q | ~{loop_q[1].known, loop_q[0].known})) || |old_end_hit ||
                   (setup_i && pend_count_q[setup_n_i] == 2'd2) || move_wait ||
                   (in_region && !slot_free && !no_record && move_flight) ||
                   (in_region && stale_i && guard_flight && !fetch_pass_o);

  assign count_write_o = count_write;
  assign count_o = count_dec;
  assign back_o = back;
  assign back_pc_o = back_pc;
  assign end_o = |end_hit;
  assign slot_o = cur_slot;
  assign slot_zero_o = slot_zero;
  assign slot_q_o = slot_q;
  assign in_region_o = in_region;
  assign slot_free_o = slot_free;
  assign hold_o = |hold_q;

  // A B whose target lies inside a body held in the buffer will find the
  // target there, so its commit leaves the fetch buffer and the exit lines alone.
  logic [1:0] held_q;  // the packet in PA last cycle sat in a held body

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= in_body & {loop_q[1].body, loop_q[0].body};
    end
  end

  always_comb begin
    jump_in_body_o = 1'b0;
    for (int n = 0; n < 2; n++) begin
      if (jump_i && held_q[n] && within_body(jump_dest_i, loop_q[n].start, loop_q[n].last)) begin
        jump_in_body_o = 1'b1;
      end
    end
  end

  // RETURNS
  // A return reloads nothing, so each loop is judged again against the return
  // target, as a flush judges it against the resume address. After a nested
  // handler the flush judged it against the outer handler instead.
  assign ret = commit_i.valid && commit_i.br_taken && commit_i.br_ret;

  always_comb begin
    for (int n = 0; n < 2; n++) begin
      ret_fresh[n] = start_ahead(commit_i.br_target, loop_q[n].start, loop_q[n].last);
    end
  end

  // UNRECORDED PASS
  // A return into a body, and a move to LS once the pass it came in has
  // ended, leave the pass unrecorded. The outermost live loop neither reads
  // nor captures until its next back-edge, which restarts capture at its
  // start slot, or until a setup. F0 follows that back-edge. LOOP1 is the
  // outer loop when its body holds that of LOOP0.
  logic       suspend;
  logic       outer;
  logic [1:0] lands_in;  // the return target lies in the body of live loop n
  logic [1:0] unfollowed;  // the loop whose start that return leaves uncaptured

  assign outer = live[1] && (!live[0] || body_holds(
      loop_q[1].start, loop_q[1].last, loop_q[0].start, loop_q[0].last
  ));
  always_comb begin
    for (int n = 0; n < 2; n++) begin
      lands_in[n] = live[n] && within_body(commit_i.br_target, loop_q[n].start, loop_q[n].last);
    end
  end

  always_comb begin
    for (int n = 0; n < 2; n++) begin
      unrecorded_pass[n] = live[n] && !loop_q[n].started && !loop_q[n].fresh;
    end
  end
  assign held_unrecorded = {unrecorded_pass[0] && live[1] && !outer, unrecorded_pass[1] && outer};

  assign suspend    = ret && |lands_in;
  assign unfollowed = {|lands_in && outer, |lands_in && !outer};
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      suspend_q   <= 1'b0;
      suspend_n_q <= 1'b0;
    end else if (flush_i) begin
      suspend_q   <= flush_keep_i && kept.suspend;
      suspend_n_q <= kept.suspend_n;
    end else if (suspend || (restart_end && !(emit_i && ((outer ? back1 : back0) || setup_i)))) begin
      suspend_q   <= 1'b1;
      suspend_n_q <= outer;
    end else if ((emit_i && ((suspend_n_q ? back1 : back0) || setup_i)) || !live[suspend_n_q]) begin
      suspend_q <= 1'b0;
    end
  end

  // FLUSH HINTS
  // In a flush cycle the follow reads the hint of a loop only where F0
  // requests its end hint line or the line after it. Outside handler entry
  // that request is the line of the redirect pc, which is also the resume
  // address. The start compare therefore takes the pc's line
  // as whichever of the two it matches and reads only the upper and offset
  // bits of the pc, in place of a full compare behind the resume mux.

  // addr <= bound, for an addr that lies in the given line
  function automatic logic below_in_line(input logic [XLEN-1:0] addr,
                                         input logic [LINE_AW-1:0] line,
                                         input logic [XLEN-1:0] bound);
    logic [XLEN-1:0] addr_high;
    logic [XLEN-1:0] bound_high;
    logic [LINE_AW-1:0] bound_line;
    addr_high  = addr >> (LINE_SHIFT + LINE_AW);
    bound_high = bound >> (LINE_SHIFT + LINE_AW);
    bound_line = bound[LINE_SHIFT+:LINE_AW];
    return addr_high < bound_high ||
           (addr_high == bound_high &&
            (line < bound_line ||
             (line == bound_line && addr[LINE_SHIFT-1:0] <= bound[LINE_SHIFT-1:0])));
  endfunction

  logic [1:0] flush_ahead;

  always_comb begin
    logic [LINE_SHIFT+LINE_AW-1:2] last;
    logic [           LINE_AW-1:0] end_line;
    logic [           LINE_AW-1:0] pc_line;
    logic                          wrapped;
    for (int n = 0; n < 2; n++) begin
      last     = loop_state_i.last[n][LINE_SHIFT+LINE_AW-1:2];
      end_line = last[LINE_SHIFT+:LINE_AW] - LINE_AW'(last[LINE_SHIFT-1:2] == '0);
      pc_line  = end_line + LINE_AW'(redirect_pc_i[LINE_SHIFT+:LINE_AW] != end_line);
      wrapped  = loop_state_i.last[n] < loop_state_i.start[n];
      if (flush_vec_i) begin
        flush_ahead[n] = start_ahead(entry_pc_i, loop_state_i.start[n], loop_state_i.last[n]);
      end else begin
        flush_ahead[n] = below_in_line(redirect_pc_i, pc_line, loop_state_i.start[n]) &&
                         !(wrapped && below_in_line(redirect_pc_i, pc_line, loop_state_i.last[n]));
      end
    end
  end

  // PASS FROM FETCH
  // The pass reads no recorded packet from the commit of a move to LS or a
  // return into a live body up to the next back-edge of the outermost live
  // loop, a setup outside the body of the other live loop, or the end of the
  // last live loop. An inner setup keeps it. The flag is a register of its
  // own, so that the loop-buffer hit sees no pc compare through it.
  logic       fetch_pass_q;
  logic       setup_outside;
  logic [2**FLIGHT_W-1:0] fetch_pass_place_q;  // the flag before each packet in flight

  // Both loops are judged before the pre-decoded loop number picks one, which
  // keeps that late select to a single gate.
  logic [1:0] pc_inside;

  always_comb begin
    for (int n = 0; n < 2; n++) begin
      pc_inside[n] = live[n] && within_body(pc_i, loop_q[n].start, loop_q[n].last);
    end
  end

  assign setup_outside = setup_n_i ? !pc_inside[0] : !pc_inside[1];

  logic fetch_pass_d;

  always_comb begin
    fetch_pass_d = fetch_pass_q;
    if (start_moved && (!flush_i || flush_keep_i)) begin
      fetch_pass_d = 1'b1;
    end else if (flush_i) begin
      fetch_pass_d = flush_keep_i && ((seq_i != restart_seq_i) ?
                                      fetch_pass_place_q[restart_seq_i[FLIGHT_W-1:0]] :
                                      fetch_pass_q);
    end else if (suspend) begin
      fetch_pass_d = 1'b1;
    end else if ((emit_i && ((outer ? back1 : back0) || (setup_i && setup_outside))) ||
                 !(live[0] || live[1])) begin
      fetch_pass_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_pass_q <= 1'b0;
    end else begin
      fetch_pass_q <= fetch_pass_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit_i) begin
      fetch_pass_place_q[seq_i[FLIGHT_W-1:0]] <= fetch_pass_q;
    end
  end

  // BACK-EDGE HINTS
  // F0 follows once it has requested the pair that starts at the hint line or
  // the pair after it. An end packet that starts its line fits in that line,
  // so the hint is the line before and the pair that ends with the end line
  // is enough. Otherwise the end line and the line after it are needed.
  // In a flush cycle F0 already requests the restart lines, so the hints come
  // from the committed loop registers that the flush loads.
  // Both outcomes of a return commit are given, and F0 picks one in its last
  // mux level, because the commit decision arrives late.
  always_comb begin
    logic [LINE_SHIFT+LINE_AW-1:2] last;
    logic [           LINE_AW-1:0] start;
    logic                          base;
    for (int n = 0; n < 2; n++) begin
      base = live[n] && loop_q[n].known && loop_q[n].count > XLEN'(1) && !loop_q[n].body &&
             !setup_pend[n];
      follow_run_ok_o[n] = base && ((!loop_q[n].started && !loop_q[n].fresh) || rest_hint_q[n]);
      if (flush_i) begin
        last = loop_state_i.last[n][LINE_SHIFT+LINE_AW-1:2];
        start = loop_state_i.start[n][LINE_SHIFT+:LINE_AW];
        follow_ok_o[n] = loop_state_i.count[n] > XLEN'(1) && !flush_ahead[n];
        follow_ret_ok_o[n] = follow_ok_o[n];
      end else begin
        last = loop_q[n].last[LINE_SHIFT+LINE_AW-1:2];
        start = loop_q[n].start[LINE_SHIFT+:LINE_AW];
        follow_ok_o[n] = follow_run_ok_o[n];
        follow_ret_ok_o[n] = base && !loop_q[n].started && (!ret_fresh[n] || unfollowed[n]);
        if (rest_hint_q[n]) begin
          start = rest_line_q[n];
        end
      end
      follow_end_o[n]   = last[LINE_SHIFT+:LINE_AW] - LINE_AW'(last[LINE_SHIFT-1:2] == '0);
      follow_last_o[n]  = last[LINE_SHIFT+:LINE_AW];
      follow_start_o[n] = start;
    end
  end

  // EXIT THROUGH THE HELD TRACE
  // After a held body falls through, the slots after the end packet hold the
  // packets that followed it when it was captured. PA reads them while they
  // match its address and no other body surrounds it, which covers the lines
  // that an earlier end left behind the fetch stream mark. The loop buffer
  // keeps such released slots only until the next redirect.
  logic fall;
  logic tail_q;
  logic tail_d;

  assign fall = !back && ((end_hit[0] && in_body[0]) || (end_hit[1] && in_body[1]));

  always_comb begin
    tail_d = tail_q;
    if (emit_i) begin
      tail_d = !branch_lands_i && (fall || (tail_q && buffered_i && !in_region));
    end
    if (restart_end || flush_i) begin
      tail_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= 1'b0;
    end else begin
      tail_q <= tail_d;
    end
  end

  assign tail_o = tail_q;

  // CAPTURE POINTER
  // Capture follows execution order. A branch target that replaces a
  // back-edge is captured in the next slot, like any other packet. In an
  // outer pass that records nothing the pointer still counts the outer
  // packets, so that an inner loop takes the slots it has in a recorded pass
  // and replays them, and leaves the slots of the outer packets alone.
  logic [SP_W-1:0] slot_d;
  logic [     1:0] counted;  // the packet lies in the body of loop n, whose pass records nothing

  always_comb begin
    for (int n = 0; n < 2; n++) begin
      counted[n] = unrecorded_pass[n] && within_body(pc_i, loop_q[n].start, loop_q[n].last);
    end
  end

  always_comb begin
    slot_d = slot_q;
    if (emit_i) begin
      if (in_region) begin
        slot_d = (back && !branch_lands_i) ? back_slot : slot_free ? cur_slot + SP_W'(1) : cur_slot;
      end else if ((tail_q && buffered_i) || (|counted && slot_free)) begin
        slot_d = slot_q + SP_W'(1);
      end
    end
    // A return target that leaves PA in the cycle that restores the position
    // is not counted, which shifts the stand-ins of that pass by a slot. They
    // then meet recordings that they may not replace, and cost cycles but no
    // words.
    if (restore_q) begin
      slot_d = restore_slot_q;
    end
    if (flush_i) begin
      slot_d = flush_keep_i ? kept.slot : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_d;
    end
  end

  always_comb begin
    for (int n = 0; n < 2; n++) begin
      body_held[n] = end_hit[n] && in_body[n] && slot_free;
    end
  end

  // CAPTURE POSITION ACROSS A HALT
  // A halt discards the packets that have left PA, and the pass goes on
  // after it at the same slots, so the position before each packet in
  // flight is kept by its sequence tag. The flush that leaves the halt
  // keeps the position that the halt restored.
  fetch_place_t [2**FLIGHT_W-1:0] place_q;

  always_comb begin
    place.slot      = slot_q;
    place.suspend   = suspend_q;
    place.suspend_n = suspend_n_q;
    place.restart   = restart_q;
    place.restart_n = restart_n_q;
    place.rest      = rest_q;
    for (int n = 0; n < 2; n++) begin
      place.started[n]    = loop_q[n].started;
      place.start_slot[n] = loop_q[n].slot;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit_i) begin
      place_q[seq_i[FLIGHT_W-1:0]] <= place;
    end
  end

  assign kept = (seq_i != restart_seq_i) ? place_q[restart_seq_i[FLIGHT_W-1:0]] : place;

  // CAPTURE POSITION ACROSS A HANDLER
  // A return into a body goes on at the capture position of the packet that
  // the entry discarded, so that the stand-ins of an inner loop in that pass
  // take the slots of its recorded passes. Two entries cover a nested
  // handler. Every return drops the youngest entry, or both when it matches
  // the older one, and a return that matches none keeps the pointer.
  localparam int unsigned PC_W = $clog2(ITCM_BYTES);

  typedef struct packed {
    logic                        valid;
    logic [PC_W-1:2]             pc;
    logic [SP_W-1:0]             slot;
    logic [1:0][LOOP_SLOT_W-1:0] start_slot;
  } entry_place_t;

  entry_place_t [1:0]                  entry_q;
  logic         [1:0]                  entry_match;
  logic         [1:0][LOOP_SLOT_W-1:0] restore_start_q;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      entry_match[i] = entry_q[i].valid && commit_i.br_target[PC_W-1:2] == entry_q[i].pc;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q         <= '0;
      restore_q       <= 1'b0;
      restore_slot_q  <= '0;
      restore_start_q <= '0;
    end else begin
      restore_q <= ret && suspend && |entry_match && !flush_i;
      if (entry_match[0]) begin
        restore_slot_q  <= entry_q[0].slot;
        restore_start_q <= entry_q[0].start_slot;
      end else begin
        restore_slot_q  <= entry_q[1].slot;
        restore_start_q <= entry_q[1].start_slot;
      end
      if (flush_i && flush_vec_i) begin
        entry_q[1] <= entry_q[0];
        entry_q[0] <= '{
            valid: 1'b1,
            pc: resume_pc_i[PC_W-1:2],
            slot: kept.slot,
            start_slot: kept.start_slot
        };
      end else if (ret && entry_match[1] && !entry_match[0]) begin
        entry_q <= '0;
      end else if (ret) begin
        entry_q[0]       <= entry_q[1];
        entry_q[1].valid <= 1'b0;
      end
    end
  end

  // LOOP REGISTERS
  sy_fetch_loop_state u_state (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .emit_i            (emit_i),
      .seq_i             (seq_i),
      .start_hit_i       (start_hit),
      .saved_start_hit_i (saved_start_hit),
      .middle_start_hit_i(middle_start_hit),
      .base_slot_i       (base_slot),
      .count_write_i     (count_write),
      .count_i           (count_dec),
      .body_held_i       (body_held),
      .setup_i           (setup_i),
      .setup_n_i         (setup_n_i),
      .setup_imm_i       (setup_imm_i),
      .setup_start_i     (setup_start_i),
      .setup_last_i      (setup_last_i),
      .setup_count_i     (setup_count_i),
      .move_i            (move_i),
      .move_n_i          (move_n_i),
      .move_start_i      (move_start_i),
      .move_guarded_start_i(move_guarded_start_i),
      .commit_i          (commit_i),
      .ret_i             (ret),
      .suspend_i         (unfollowed & {2{suspend}}),
      .ret_fresh_i       (ret_fresh),
      .end_moved_i       (end_moved || start_moved),
      .restart_i         (restart_end),
      .flush_i           (flush_i),
      .flush_vec_i       (flush_vec_i),
      .flush_keep_i      (flush_keep_i),
      .restore_i         (restore_q),
      .restore_slot_i    (restore_start_q),
      .keep_started_i    (kept.started),
      .keep_slot_i       (kept.start_slot),
      .loop_state_i      (loop_state_i),
      .resume_pc_i       (resume_pc_i),
      .restart_seq_i     (restart_seq_i),
      .loop_o            (loop_q),
      .saved_o           (saved_q),
      .middle_o          (middle_q),
      .pend_count_o      (pend_count_q),
      .hold_o            (hold_q),
      .move_wait_o       (move_wait),
      .move_flight_o     (move_flight),
      .start_flight_o    (start_flight),
      .start_flight_n_o  (start_flight_n),
      .start_flight_next_o(start_flight_next),
      .guard_flight_o    (guard_flight)
  );

  // FETCH STREAM MARK
  // Line of the last packet taken from the fetch buffer. While a body runs
  // from the loop buffer, the fetch buffer holds this line and the lines
  // after it, so an exit at or past it needs no refetch.
  logic [LINE_AW-1:0] stream_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_line_q <= '0;
    end else if (flush_i) begin
      stream_line_q <= resume_pc_i[LINE_SHIFT+:LINE_AW];
    end else if (emit_i && !buffered_i) begin
      stream_line_q <= pc_i[LINE_SHIFT+:LINE_AW];
    end
  end

  // MOVED LOOP BOUNDARIES
  // After a move to LS commits, the rest of the pass still runs from the
  // loop buffer against the old start, without capture, and F0 fetches the
  // new start a cycle after the commit. The next pass is then recorded from
  // the slot of the new start, and a slot that holds another packet is
  // fetched again. A new end keeps the buffer, and capture runs on past the
  // old end packet if the body grows. An end that the pass of the outermost
  // live loop reaches before the fetch stream mark sends F0 to the lines of
  // the new exit, because the slots after the new end may hold other packets.
  logic steer;
  logic moved_loop;
  logic [XLEN-1:0] moved_from;
  logic [1:0] end_first;  // a pass of loop n reaches a new end before the stream mark

  // Lines are ranked in the order of the pass, so one below the start line
  // of the pass comes after the top. A mark in the gap of the body lies
  // before the start of the pass and gives no steer.
  always_comb begin
    logic [LINE_AW-1:0] end_line;
    logic [LINE_AW-1:0] start_line;
    logic [LINE_AW-1:0] last_line;
    logic               end_low;
    logic               mark_low;
    logic               mark_gap;
    end_line = commit_i.creg_data[LINE_SHIFT+:LINE_AW];
    for (int n = 0; n < 2; n++) begin
      start_line = body_from[n][LINE_SHIFT+:LINE_AW];
      last_line = loop_q[n].last[LINE_SHIFT+:LINE_AW];
      end_low = end_line < start_line;
      mark_low = stream_line_q < start_line;
      mark_gap = mark_low && !(last_line < start_line && stream_line_q <= last_line);
      end_first[n] = !mark_gap && (end_low == mark_low ? end_line < stream_line_q : mark_low);
    end
  end

  always_comb begin
    logic            move_loop;
    logic [     1:0] move_field;
    logic [XLEN-1:0] old_start;
    logic [XLEN-1:0] old_last;
    logic            settled;
    logic            pass_loop;  // the outermost live loop around the move

    move_loop   = commit_i.creg >= CR_LC1;
    move_field  = move_loop ? 2'(commit_i.creg - CR_LC1) : 2'(commit_i.creg - CR_LC0);
    old_start   = setup_pend[move_loop] ? saved_q[move_loop].start : loop_q[move_loop].start;
    old_last    = setup_pend[move_loop] ? saved_q[move_loop].last : loop_q[move_loop].last;
    settled     = live[move_loop] && loop_q[move_loop].known && !setup_pend[move_loop];
    pass_loop   = move_loop || outer;
    moved_loop  = move_loop;
    moved_from  = old_start;
    start_moved = 1'b0;
    end_moved   = 1'b0;
    steer       = 1'b0;
    if (commit_i.valid && commit_i.creg_we && commit_i.creg >= CR_LC0 &&
        commit_i.creg <= CR_LE1) begin
      if (move_field == 2'd1) begin
        start_moved = 1'b1;
        steer = settled && loop_q[move_loop].count > XLEN'(1) && commit_i.creg_data != old_start;
      end else if (move_field == 2'd2 && commit_i.creg_data != old_last) begin
        end_moved = 1'b1;
        steer = settled && loop_q[move_loop].body && end_first[pass_loop];
      end
    end
  end

  assign restart_end = restart_q && emit_i &&
                       (end_hit[restart_n_q] || !in_body[restart_n_q] ||
                        (setup_i && setup_n_i == restart_n_q));

  // A halt does not end the pass, so its flush and the one that leaves it
  // restore the restart of the oldest discarded packet. A move that commits
  // in the cycle of a halt is older than every packet that it discards.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q      <= 1'b0;
      restart_n_q    <= 1'b0;
      restart_from_q <= '0;
    end else if (start_moved && (!flush_i || flush_keep_i)) begin
      restart_q      <= 1'b1;
      restart_n_q    <= moved_loop;
      restart_from_q <= moved_from;
    end else if (flush_i) begin
      restart_q   <= flush_keep_i && kept.restart;
      restart_n_q <= kept.restart_n;
    end else if (restart_end) begin
      restart_q <= 1'b0;
    end
  end


  // An inner loop that runs in the rest of the pass, or in an outer pass that
  // records nothing, records nothing either. It still leaves stand-ins for
  // fetch at the capture pointer, the slots that it has in a recorded pass,
  // so that its back-edges read them. The pass raises no overflow until the
  // outer back-edge, so a stand-in is left only while a slot is free.
  logic inner_kept;

  assign inner_kept = restart_n_q == outer && (in_body[!restart_n_q] || start_hit[!restart_n_q]);
  // A packet past the last slot that leaves behind an unguarded move to LS
  // runs after its commit, so it raises no overflow either.
  logic past_move;
  logic [1:0] free_inner;
  logic inner_full;

  assign free_inner = ((in_body | start_hit) & held_unrecorded) |
                      ({2{restart_q && inner_kept}} & {!restart_n_q, restart_n_q});
  assign inner_full = in_region && !slot_free && |free_inner;
  assign unrecorded = restart_q && !inner_kept;
  assign past_move = in_region && !slot_free && start_flight;
  assign no_record = unrecorded || past_move || inner_full;
  assign restart_o = no_record;
  assign stand_in_o = |free_inner;
  assign fetch_pass_o = fetch_pass_q || start_flight;
  assign fetch_pass_next_o = fetch_pass_d || start_flight_next;
  assign discard_o = start_moved;
  assign steer_o = steer;
  assign steer_line_o = commit_i.creg_data[LINE_SHIFT+:LINE_AW];

  // UNRECORDED REST OF THE BODY
  // A move to LS that keeps the start leaves its pass recorded only up to the
  // first packet that ran from the fetch buffer after the commit. The next
  // pass replays that head and then needs the lines of the rest, which this
  // pass has popped. Each loop keeps its own record, because an inner loop
  // can move LS in the rest of an outer pass that moved LS as well.
  // The end packet of the loop, a setup of it and a setup outside its body
  // end the record, but a setup of the inner loop inside it does not.
  logic                 rest_owner;  // loop whose rest this packet belongs to
  logic [1:0]           rest_first;
  logic [1:0]           rest_done;
  logic [1:0][XLEN-1:0] rest_from_d;

  always_comb begin
    if (unrecorded) begin
      rest_owner = restart_n_q;
    end else if (past_move) begin
      rest_owner = start_flight_n;
    end else begin
      rest_owner = free_inner[1];
    end
    for (int n = 0; n < 2; n++) begin
      rest_first[n] = emit_i && in_region && no_record && !buffered_i && rest_owner == 1'(n) &&
                      !rest_q[n];
      rest_from_d[n] = (restart_q && restart_n_q == 1'(n)) ? restart_from_q : loop_q[n].start;
    end
    rest_done[0] = emit_i && (end_hit[0] || (setup_i && (!setup_n_i || !in_body[0])));
    rest_done[1] = emit_i && (take1 || (setup_i && (setup_n_i || !in_body[1])));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rest_q      <= '0;
      rest_from_q <= '0;
      rest_line_q <= '0;
    end else begin
      for (int n = 0; n < 2; n++) begin
        if (flush_i) begin
          rest_q[n] <= flush_keep_i && kept.rest[n];
        end else if (rest_done[n]) begin
          rest_q[n] <= 1'b0;
        end else if (rest_first[n]) begin
          rest_q[n] <= 1'b1;
        end
        if (rest_first[n]) begin
          rest_from_q[n] <= rest_from_d[n];
          rest_line_q[n] <= pc_i[LINE_SHIFT+:LINE_AW];
        end
      end
    end
  end

  // Only a committed taken branch with delay packets left blocks the steer.
  // A rest that starts in the line of the end packet needs none, because PA
  // pops no line up to that packet and the line waits at the head of the
  // fetch buffer.
  logic [1:0] rest_kept;  // the record of loop n still fits its loop
  logic       back_loop;
  logic       rest_back;

  always_comb begin
    for (int n = 0; n < 2; n++) begin
      rest_kept[n] = rest_q[n] && loop_q[n].start == rest_from_q[n] &&
                     rest_line_q[n] != loop_q[n].last[LINE_SHIFT+:LINE_AW];
    end
  end
  assign back_loop = !back0;
  assign rest_back = emit_i && back && !setup_i && !branch_open_i && rest_kept[back_loop];

  // The back-edge of a pass that records nothing needs the start line, which
  // F0 missed when the pass stopped recording after it had passed the end
  // lines. F0 takes either steer only when it has not followed that back-edge.
  logic rest_pass;
  logic unrecorded_back;

  assign rest_pass = rest_back && !(suspend_q && suspend_n_q == back_loop);
  assign unrecorded_back = emit_i && back && !setup_i && !branch_open_i &&
                           follow_ok_o[back_loop] && !loop_q[back_loop].started &&
                           !start_hit[back_loop];
  assign rest_steer_o = rest_pass || unrecorded_back;
  assign rest_line_o = rest_pass ? rest_line_q[back_loop] :
                                   loop_q[back_loop].start[LINE_SHIFT+:LINE_AW];
  assign rest_drop_o = emit_i && setup_i;
  assign rest_loop_o = back_loop;

  // FOLLOWING THE REST
  // A loop that moves LS in every pass replays the same head each time, so
  // from the first packet of its rest on, F0 follows its back-edges to the
  // rest line ahead of PA, as for a pass that runs from the fetch buffer. The
  // steer above then serves only a back-edge that F0 has not followed. A pass
  // that ends with no unrecorded rest, a setup of that loop, a taken branch
  // out of its body, a return, a flush and a moved boundary end the hint. An
  // inner setup leaves the hint of the outer loop, whose passes it does not
  // change, but a move to LS of the other loop ends it: the passes of that
  // loop then read their rest from the fetch buffer, whose lookup would find
  // the copies fetched for the next outer pass first.
  logic [1:0] hint_first;
  logic [1:0] hint_end;
  logic [1:0] hint_move;  // the other loop moves LS to its own start

  always_comb begin
    for (int n = 0; n < 2; n++) begin
      hint_first[n] = rest_first[n] && loop_q[n].start == rest_from_d[n] &&
                      pc_i[LINE_SHIFT+:LINE_AW] != loop_q[n].last[LINE_SHIFT+:LINE_AW];
      hint_move[n] = start_moved && moved_loop != 1'(n) && commit_i.creg_data == moved_from;
      hint_end[n] = (emit_i && setup_i && setup_n_i == 1'(n)) ||
                    (commit_i.valid && commit_i.br_taken && !lands_in[n]) || end_moved ||
                    (start_moved && (commit_i.creg_data != moved_from || moved_loop != 1'(n))) ||
                    (emit_i && (n == 1 ? back1 : back0)) || !live[n];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rest_hint_q <= '0;
    end else begin
      for (int n = 0; n < 2; n++) begin
        if (flush_i || ret) begin
          rest_hint_q[n] <= 1'b0;
        end else if ((rest_back && back_loop == 1'(n)) || hint_first[n]) begin
          rest_hint_q[n] <= 1'b1;
        end else if (hint_end[n]) begin
          rest_hint_q[n] <= 1'b0;
        end
      end
    end
  end

  assign follow_again_o = rest_hint_q;
  assign inner_o = {live[0] && live[1] && !outer, live[0] && outer};

  // F0 may have requested the end lines before the first rest packet ran, so
  // it hears of that packet and can go back for the rest line long before
  // the back-edge.
  logic [1:0] rest_new_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rest_new_q <= '0;
    end else begin
      rest_new_q <= (flush_i || ret) ? 2'b00 : hint_first & ~hint_end;
    end
  end

  assign rest_new_o = rest_new_q;

  // A move to LS of the other loop that keeps its start leaves the lines
  // that F0 has already fetched for the next pass of loop n valid, so F0
  // keeps the record of that follow up to the end packet of the pass. Every
  // other end of the hint in the same cycle wins over the set.
  logic [1:0] follow_keep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      follow_keep_q <= '0;
    end else begin
      for (int n = 0; n < 2; n++) begin
        if (flush_i || ret || (emit_i && ((n == 1 ? take1 : end_hit[0]) || setup_i)) || !live[n] ||
            (commit_i.valid && commit_i.br_taken && !lands_in[n]) || end_moved ||
            (start_moved && moved_loop == 1'(n))) begin
          follow_keep_q[n] <= 1'b0;
        end else if (rest_hint_q[n] && hint_move[n]) begin
          follow_keep_q[n] <= 1'b1;
        end
      end
    end
  end

  assign follow_keep_o = follow_keep_q;

  // F0 follows at most one back-edge of a loop ahead of PA, so it learns of
  // each back-edge that PA takes.
  logic [1:0] rearm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rearm_q <= '0;
    end else begin
      rearm_q <= {emit_i && back1, emit_i && back0};
    end
  end

  assign rearm_o = rearm_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [1:0] known;

  assign known = {loop_q[1].known, loop_q[0].known};

  `SY_ASSERT_KNOWN(state_known, {slot_q, stream_line_q, tail_q, restart_q, rest_q, rest_hint_q,
                                 rearm_q, rest_new_q, follow_keep_q})
  `SY_ASSERT(pointer_in_range, slot_q <= SP_W'(LOOP_SLOTS))
  `SY_ASSERT(slot_from_two, cur_slot == (slot_zero ? SP_W'(0) : slot_q))
  `SY_ASSERT_NEVER(decision_while_held, emit_i && stall_o)
  `SY_ASSERT(decrement_from_known, emit_i |-> (count_write_o & ~known) == 2'b00)
  `SY_ASSERT(setup_inside_itcm,
             setup_i |-> setup_start_i < XLEN'(ITCM_BYTES) && setup_last_i < XLEN'(ITCM_BYTES))
  `SY_ASSERT(commit_inside_itcm,
             commit_i.valid && commit_i.loop_set |->
             commit_i.loop_start < XLEN'(ITCM_BYTES) && commit_i.loop_end < XLEN'(ITCM_BYTES))
  `SY_COVER(exit_through_trace, tail_q && buffered_i && emit_i)
  `SY_COVER(end_move_keeps_body, end_moved && (loop_q[0].started || loop_q[1].started))
  `SY_COVER(start_move_steers, steer && start_moved)
  `SY_COVER(restart_at_back_edge, restart_end && emit_i && back)
  `SY_COVER(end_move_steers, steer && end_moved)
  `SY_COVER(return_into_body, ret && (live[0] || live[1]))
  `SY_COVER(suspended_back_edge, suspend_q && emit_i && back)
  `SY_COVER(rest_of_body_steers, rest_steer_o)
  `SY_COVER(inner_start_at_pointer, emit_i && |(any_start & held_unrecorded) && !slot_zero)
  `SY_COVER(inner_recorded_after_move, emit_i && restart_q && inner_kept && !buffered_i)
  `SY_COVER(past_last_slot_behind_move, emit_i && past_move)
  `SY_COVER(return_restores_position, restore_q)
  `SY_COVER(restore_under_counted_packet, restore_q && emit_i && |counted)
  `SY_COVER(restore_under_region_packet, restore_q && emit_i && in_region)
  `SY_COVER(rest_followed_ahead, |(rest_hint_q & follow_ok_o))
  `SY_COVER(unrecorded_back_edge_steers, unrecorded_back)
  `SY_COVER(inner_rest_steers, rest_pass && !back_loop && outer)
  `SY_COVER(both_rests_kept, &rest_q)
  `SY_COVER(follow_kept_to_back_edge, emit_i && back && follow_keep_q[back_loop])
  `SY_ASSERT(keep_ends_at_flush, (flush_i || ret) |=> follow_keep_q == 2'b00)
  // The flush hint equals the full compare wherever the follow reads it.
  for (genvar n = 0; n < 2; n++) begin : g_flush_hint
    `SY_ASSERT(flush_hint_exact,
               flush_i && (redirect_pc_i[LINE_SHIFT+:LINE_AW] == follow_end_o[n] ||
                           redirect_pc_i[LINE_SHIFT+:LINE_AW] == follow_end_o[n] + LINE_AW'(1)) |->
               flush_ahead[n] == start_ahead(resume_pc_i, loop_state_i.start[n],
                                             loop_state_i.last[n]))
  end
`endif

endmodule
