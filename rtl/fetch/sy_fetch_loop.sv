// Hardware loop state and back-edge decisions of packet assembly.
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
    input logic setup_i,  // pre-decoded LOOP or LOOPI
    input logic setup_n_i,
    input logic setup_imm_i,
    input logic [XLEN-1:0] setup_start_i,
    input logic [XLEN-1:0] setup_last_i,
    input logic [XLEN-1:0] setup_count_i,
    input logic move_i,  // pre-decoded move to a loop register
    input logic move_n_i,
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
    input logic dma_write_i,
    input logic [LINE_AW-1:0] dma_line_i,
    input logic dma_hit_i,  // the loop buffer holds a packet of that line
    output logic [1:0] region_o,  // the packet lies in the capture region of loop n
    output logic [1:0] settled_o,  // loop n is live on a committed setup
    output logic [1:0] pending_o,  // loop n is live on a setup still in flight
    output logic inval_o,
    output logic capture_off_o,  // body packets count but are not captured
    // back-edge hints for F0
    output logic [1:0] follow_ok_o,  // no return commits this cycle
    output logic [1:0] follow_ret_ok_o,  // a return commits this cycle
    output logic [1:0][LINE_AW-1:0] follow_end_o,
    output logic [1:0][LINE_AW-1:0] follow_start_o,
    // pipeline
    // The branch fields of the commit bundle are used by packet assembly.
    /* verilator lint_off UNUSEDSIGNAL */
    input commit_t commit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input loop_state_t loop_state_i,
    input logic flush_i,
    input logic flush_vec_i,
    input logic [XLEN-1:0] resume_pc_i,  // where the flushed program goes on
    input logic [SEQ_W-1:0] restart_seq_i
);

  typedef struct packed {
    logic [XLEN-1:0]        start;
    logic [XLEN-1:0]        last;     // address of the end packet
    logic [XLEN-1:0]        count;
    logic                   known;    // count final, no register-form setup waiting
    logic [LOOP_SLOT_W-1:0] slot;     // loop-buffer slot of the start packet
    logic                   fresh;    // the start packet is still ahead, capture will follow
    logic                   started;  // capture has run since the start packet
    logic                   body;     // body held in the loop buffer, a hint for F0
  } loop_t;

  // STATE
  logic  [SP_W-1:0]                       slot_q;  // capture pointer
  loop_t [     1:0]                       loop_q;
  loop_t [     1:0]                       saved_q;  // state before the oldest provisional setup
  loop_t [     1:0]                       middle_q;  // state between two provisional setups
  logic  [     1:0][      1:0]            pend_count_q;  // provisional setups per loop, at most two
  logic  [     1:0][      1:0][SEQ_W-1:0] pend_seq_q;  // oldest first
  logic  [     1:0]                       hold_q;  // a setup or move in flight may change the loop
  logic  [     1:0][SEQ_W-1:0]            hold_seq_q;
  logic                                   creg_inval;
  logic                                   end_moved;
  logic                                   dma_inval;
  logic                                   inval;
  logic                                   capture_off_q;

  assign inval   = dma_inval || creg_inval;
  assign inval_o = inval;

  // LOOP WINDOWS
  // While a setup is provisional, the copies it may fall back to still see
  // their start packets, and their end packets wait for the outcome.
  logic [     1:0]           setup_pend;
  logic [     1:0]           live;
  logic [     1:0]           saved_live;
  logic [     1:0]           middle_live;
  logic [     1:0]           start_hit;
  logic [     1:0]           saved_start_hit;
  logic [     1:0]           middle_start_hit;
  logic [     1:0]           any_start;
  logic [     1:0]           end_hit;
  logic [     1:0]           old_end_hit;
  logic [     1:0]           in_body;
  logic [     1:0]           any_in_body;
  logic [     1:0][SP_W-1:0] base_slot;
  logic [SP_W-1:0]           cur_slot;
  logic                      in_region;
  logic                      slot_free;

  always_comb begin
    for (int n = 0; n < 2; n++) begin
      setup_pend[n] = pend_count_q[n] != 2'd0;
      live[n] = loop_q[n].count != '0 || !loop_q[n].known;
      saved_live[n] = setup_pend[n] && (saved_q[n].count != '0 || !saved_q[n].known);
      middle_live[n] = pend_count_q[n] == 2'd2 && (middle_q[n].count != '0 || !middle_q[n].known);
      start_hit[n] = live[n] && pc_i == loop_q[n].start;
      saved_start_hit[n] = saved_live[n] && pc_i == saved_q[n].start;
      middle_start_hit[n] = middle_live[n] && pc_i == middle_q[n].start;
      any_start[n] = start_hit[n] || saved_start_hit[n] || middle_start_hit[n];
      end_hit[n] = live[n] && pc_i == loop_q[n].last;
      old_end_hit[n]      = (saved_live[n] && pc_i == saved_q[n].last) ||
                            (middle_live[n] && pc_i == middle_q[n].last);
      in_body[n]          = live[n] && loop_q[n].started && pc_i >= loop_q[n].start &&
                            pc_i <= loop_q[n].last;
      any_in_body[n]      = in_body[n] ||
                            (saved_live[n] && saved_q[n].started && pc_i >= saved_q[n].start &&
                             pc_i <= saved_q[n].last) ||
                            (middle_live[n] && middle_q[n].started &&
                             pc_i >= middle_q[n].start && pc_i <= middle_q[n].last);
    end
  end

  // An inner start inside a running outer body continues at the capture
  // pointer, any other start opens a fresh region at slot 0.
  assign base_slot[0] = (any_in_body[1] && !any_start[1]) ? slot_q : '0;
  assign base_slot[1] = (any_in_body[0] && !any_start[0]) ? slot_q : '0;
  assign cur_slot = any_start[0] ? base_slot[0] : any_start[1] ? base_slot[1] : slot_q;

  // The slot is either the capture pointer or zero, so the loop buffer reads
  // both from registers and this select comes last.
  logic slot_zero;

  always_comb begin
    if (any_start[0]) begin
      slot_zero = !(any_in_body[1] && !any_start[1]);
    end else if (any_start[1]) begin
      slot_zero = !any_in_body[0];
    end else begin
      slot_zero = 1'b0;
    end
  end
  assign in_region = |any_in_body || |any_start;
  assign region_o  = any_in_body | any_start;

  always_comb begin
    for (int n = 0; n < 2; n++) begin
      settled_o[n] = live[n] && loop_q[n].known && !setup_pend[n];
      pending_o[n] = live[n] && !settled_o[n];
    end
  end
  assign slot_free = !cur_slot[SP_W-1];

  // DMA RELEASE
  // A DMA write releases the buffer when its line holds a captured packet,
  // the packet in PA that may be captured now, or any line of a live loop.
  // The last case covers body lines that sit in the fetch buffer and will be
  // captured from their old copy.
  logic [LINE_AW-1:0]              pc_line;
  logic [LINE_AW-1:0]              dma_line_before;
  logic [        5:0]              copy_live;  // loop, saved and middle copies of both loops
  logic [        5:0][LINE_AW-1:0] copy_first;
  logic [        5:0][LINE_AW-1:0] copy_last;
  logic [        5:0]              range_hit;

  assign pc_line         = pc_i[LINE_SHIFT+:LINE_AW];
  assign dma_line_before = dma_line_i - LINE_AW'(1);

  // The end packet may run into the line after its own.
  always_comb begin
    for (int n = 0; n < 2; n++) begin
      copy_live[n]    = live[n];
      copy_live[n+2]  = saved_live[n];
      copy_live[n+4]  = middle_live[n];
      copy_first[n]   = loop_q[n].start[LINE_SHIFT+:LINE_AW];
      copy_first[n+2] = saved_q[n].start[LINE_SHIFT+:LINE_AW];
      copy_first[n+4] = middle_q[n].start[LINE_SHIFT+:LINE_AW];
      copy_last[n]    = loop_q[n].last[LINE_SHIFT+:LINE_AW];
      copy_last[n+2]  = saved_q[n].last[LINE_SHIFT+:LINE_AW];
      copy_last[n+4]  = middle_q[n].last[LINE_SHIFT+:LINE_AW];
    end
    for (int c = 0; c < 6; c++) begin
      range_hit[c] = copy_live[c] && dma_line_i >= copy_first[c] &&
                     {1'b0, dma_line_i} <= {1'b0, copy_last[c]} + (LINE_AW + 1)'(1);
    end
  end

  assign dma_inval = dma_write_i &&
                     (dma_hit_i || |range_hit ||
                      dma_line_i == pc_line || dma_line_before == pc_line);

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

  // A move to LE or LC can make any packet from the third one after it an
  // end packet, so those packets wait until the move commits.
  localparam int unsigned MOVE_LEAD = 3;  // packets from a loop-register move to its end packet
  localparam int unsigned MOVE_WIN = 8;  // sequence tags that can be in flight after PA
  localparam int unsigned MOVE_AW = $clog2(MOVE_WIN);

  logic [MOVE_WIN-1:0] move_flight_q;  // uncommitted moves, by sequence tag
  logic [MOVE_WIN-1:0] move_flight_d;
  logic                move_wait;

  always_comb begin
    move_wait = 1'b0;
    for (int unsigned k = 0; k < MOVE_WIN; k++) begin
      if (move_flight_q[k] && seq_i[MOVE_AW-1:0] - MOVE_AW'(k) >= MOVE_AW'(MOVE_LEAD)) begin
        move_wait = 1'b1;
      end
    end
  end

  // An end packet waits while a setup or a move that can still change its
  // loop is in flight, because the queue runs up to three packets ahead of EX1.
  assign stall_o = |(end_hit & (hold_q | ~{loop_q[1].known, loop_q[0].known})) || |old_end_hit ||
                   (setup_i && pend_count_q[setup_n_i] == 2'd2) || move_wait;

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
      if (jump_i && held_q[n] && jump_dest_i >= loop_q[n].start &&
          jump_dest_i <= loop_q[n].last) begin
        jump_in_body_o = 1'b1;
      end
    end
  end

  // RETURNS
  // A return reloads nothing, so each loop is judged again against the return
  // target, as a flush judges it against the resume address. After a nested
  // handler the flush judged it against the outer handler instead.
  logic       ret;
  logic [1:0] ret_fresh;
  logic [1:0] follow_base;

  assign ret = commit_i.valid && commit_i.br_taken && commit_i.br_ret;

  always_comb begin
    for (int n = 0; n < 2; n++) begin
      ret_fresh[n] = commit_i.br_target <= loop_q[n].start;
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
    for (int n = 0; n < 2; n++) begin
      follow_base[n] = live[n] && loop_q[n].known && loop_q[n].count > XLEN'(1) &&
                       (!loop_q[n].started || capture_off_q) && !loop_q[n].body &&
                       !setup_pend[n];
      if (flush_i) begin
        last = loop_state_i.last[n][LINE_SHIFT+LINE_AW-1:2];
        start = loop_state_i.start[n][LINE_SHIFT+:LINE_AW];
        follow_ok_o[n] = loop_state_i.count[n] > XLEN'(1) && resume_pc_i > loop_state_i.start[n];
        follow_ret_ok_o[n] = follow_ok_o[n];
      end else begin
        last = loop_q[n].last[LINE_SHIFT+LINE_AW-1:2];
        start = loop_q[n].start[LINE_SHIFT+:LINE_AW];
        follow_ok_o[n] = follow_base[n] && !loop_q[n].fresh;
        follow_ret_ok_o[n] = follow_base[n] && !ret_fresh[n];
      end
      follow_end_o[n]   = last[LINE_SHIFT+:LINE_AW] - LINE_AW'(last[LINE_SHIFT-1:2] == '0);
      follow_start_o[n] = start;
    end
  end

  // EXIT THROUGH THE HELD TRACE
  // After a held body falls through, the slots after the end packet hold the
  // packets that followed it when it was captured. PA reads them while they
  // match its address and no other body surrounds it, which covers the lines
  // that an earlier end left behind the fetch stream mark.
  logic fall;
  logic tail_q;
  logic tail_d;
  logic trace_jump_q;  // a branch landed in a region since the trace started
  logic trace_jump_d;

  assign fall = !back && ((end_hit[0] && in_body[0]) || (end_hit[1] && in_body[1]));

  always_comb begin
    tail_d       = tail_q;
    trace_jump_d = trace_jump_q;
    if (emit_i) begin
      tail_d = !branch_lands_i && (fall || (tail_q && buffered_i && !in_region));
      if (branch_lands_i && (in_region || tail_q)) begin
        trace_jump_d = 1'b1;
      end else if (setup_i && !in_region) begin
        trace_jump_d = 1'b0;
      end
    end
    if (inval || flush_i) begin
      tail_d = 1'b0;
    end
    if (inval) begin
      trace_jump_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q       <= 1'b0;
      trace_jump_q <= 1'b0;
    end else begin
      tail_q       <= tail_d;
      trace_jump_q <= trace_jump_d;
    end
  end

  assign tail_o = tail_q;

  // CAPTURE AFTER A DMA RELEASE
  // A DMA release keeps the capture pointer and the started bodies, so the
  // overflow count still runs from the setup. Until the next back-edge the
  // body packets only move the pointer, because the fetch buffer may hold
  // copies read before the write, and the next pass fills the empty slots.
  // A fall-through out of every body and anything that arms a loop also end
  // the window, so that a loop armed after the write is judged by the stale
  // marks.
  logic capture_off_d;
  logic loop_armed;

  assign loop_armed = (emit_i && (setup_i || move_i)) ||
                      (commit_i.valid && commit_i.loop_set) ||
                      (commit_i.valid && commit_i.creg_we && commit_i.creg >= CR_LC0 &&
                       commit_i.creg <= CR_LE1);

  always_comb begin
    capture_off_d = capture_off_q;
    if (emit_i && (back || (fall && !(in_body[0] && in_body[1])))) begin
      capture_off_d = 1'b0;
    end
    if (loop_armed || flush_i) begin
      capture_off_d = 1'b0;
    end
    if (dma_inval && !flush_i) begin
      capture_off_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_off_q <= 1'b0;
    end else begin
      capture_off_q <= capture_off_d;
    end
  end

  assign capture_off_o = capture_off_q;

  // LOOP STATE UPDATE
  loop_t [     1:0]                       loop_d;
  loop_t [     1:0]                       saved_d;
  loop_t [     1:0]                       middle_d;
  logic  [     1:0][      1:0]            pend_count_d;
  logic  [     1:0][      1:0][SEQ_W-1:0] pend_seq_d;
  logic  [     1:0]                       hold_d;
  logic  [     1:0][SEQ_W-1:0]            hold_seq_d;
  logic  [SP_W-1:0]                       slot_d;

  function automatic loop_t loop_start(input loop_t l, input logic [LOOP_SLOT_W-1:0] slot);
    loop_t r;
    r         = l;
    r.slot    = slot;
    r.fresh   = 1'b0;
    r.started = 1'b1;
    return r;
  endfunction

  function automatic loop_t loop_new(input logic [XLEN-1:0] start, input logic [XLEN-1:0] last,
                                     input logic [XLEN-1:0] count, input logic known);
    loop_t r;
    r       = '0;
    r.start = start;
    r.last  = last;
    r.count = count;
    r.known = known;
    r.fresh = 1'b1;
    return r;
  endfunction

  always_comb begin
    logic       loop_n;
    logic       tracked;
    logic       move_commit;
    logic       move_loop;
    logic [1:0] move_field;
    logic       into_saved;

    loop_d        = loop_q;
    saved_d       = saved_q;
    middle_d      = middle_q;
    pend_count_d  = pend_count_q;
    pend_seq_d    = pend_seq_q;
    hold_d        = hold_q;
    hold_seq_d    = hold_seq_q;
    move_flight_d = move_flight_q;
    slot_d        = slot_q;

    // decisions of the packet leaving PA, on every copy they concern
    if (emit_i) begin
      for (int n = 0; n < 2; n++) begin
        if (start_hit[n]) begin
          loop_d[n] = loop_start(loop_d[n], base_slot[n][LOOP_SLOT_W-1:0]);
        end
        if (saved_start_hit[n]) begin
          saved_d[n] = loop_start(saved_d[n], base_slot[n][LOOP_SLOT_W-1:0]);
        end
        if (middle_start_hit[n]) begin
          middle_d[n] = loop_start(middle_d[n], base_slot[n][LOOP_SLOT_W-1:0]);
        end
        if (count_write[n]) begin
          loop_d[n].count = count_dec[n];
        end
        if (end_hit[n] && in_body[n] && slot_free && !capture_off_q) begin
          loop_d[n].body = 1'b1;
        end
      end

      // Capture follows execution order. A branch target that replaces a
      // back-edge is captured in the next slot, like any other packet.
      if (in_region) begin
        slot_d = (back && !branch_lands_i) ? back_slot : slot_free ? cur_slot + SP_W'(1) : cur_slot;
      end else if (tail_q && buffered_i) begin
        slot_d = slot_q + SP_W'(1);
      end
    end

    // outcome of the oldest provisional setup
    loop_n  = commit_i.loop_n;
    tracked = setup_pend[loop_n] && commit_i.seq == pend_seq_q[loop_n][0];
    if (commit_i.valid && (commit_i.loop_set || commit_i.loop_drop)) begin
      if (tracked && pend_count_q[loop_n] == 2'd2) begin
        if (commit_i.loop_set) begin
          saved_d[loop_n]       = middle_d[loop_n];
          saved_d[loop_n].count = commit_i.loop_count;
          saved_d[loop_n].known = 1'b1;
        end
        pend_seq_d[loop_n][0] = pend_seq_q[loop_n][1];
        pend_count_d[loop_n]  = 2'd1;
      end else if (tracked) begin
        if (commit_i.loop_set) begin
          loop_d[loop_n].count = commit_i.loop_count;
          loop_d[loop_n].known = 1'b1;
        end else begin
          loop_d[loop_n] = saved_d[loop_n];
        end
        pend_count_d[loop_n] = 2'd0;
      end else if (commit_i.loop_set) begin
        // a setup that PA never saw, such as one in the side-buffer packet
        if (setup_pend[loop_n]) begin
          saved_d[loop_n] =
              loop_new(commit_i.loop_start, commit_i.loop_end, commit_i.loop_count, 1'b1);
        end else begin
          loop_d[loop_n] =
              loop_new(commit_i.loop_start, commit_i.loop_end, commit_i.loop_count, 1'b1);
        end
      end
    end

    // new provisional setup
    if (emit_i && setup_i) begin
      if (pend_count_d[setup_n_i] == 2'd0) begin
        saved_d[setup_n_i]       = loop_d[setup_n_i];
        pend_seq_d[setup_n_i][0] = seq_i;
        pend_count_d[setup_n_i]  = 2'd1;
      end else begin
        middle_d[setup_n_i]      = loop_d[setup_n_i];
        pend_seq_d[setup_n_i][1] = seq_i;
        pend_count_d[setup_n_i]  = 2'd2;
      end
      loop_d[setup_n_i] = loop_new(setup_start_i, setup_last_i, setup_count_i, setup_imm_i);
    end

    // A move to a loop register writes only its own field. It lands in the
    // saved copy while a younger setup of that loop is still provisional.
    move_commit = commit_i.valid && commit_i.creg_we && commit_i.creg >= CR_LC0 &&
                  commit_i.creg <= CR_LE1;
    move_loop = commit_i.creg >= CR_LC1;
    move_field = move_loop ? 2'(commit_i.creg - CR_LC1) : 2'(commit_i.creg - CR_LC0);
    into_saved = pend_count_d[move_loop] != 2'd0;
    if (move_commit) begin
      case (move_field)
        2'd0: begin
          if (into_saved) begin
            saved_d[move_loop].count = commit_i.creg_data;
            saved_d[move_loop].known = 1'b1;
          end else begin
            loop_d[move_loop].count = commit_i.creg_data;
            loop_d[move_loop].known = 1'b1;
          end
        end
        2'd1: begin
          if (into_saved) begin
            saved_d[move_loop].start = commit_i.creg_data;
          end else begin
            loop_d[move_loop].start = commit_i.creg_data;
          end
        end
        default: begin
          if (into_saved) begin
            saved_d[move_loop].last = commit_i.creg_data;
          end else begin
            loop_d[move_loop].last = commit_i.creg_data;
          end
        end
      endcase
    end

    // holds: new ones win over releases
    for (int n = 0; n < 2; n++) begin
      if (hold_q[n] && commit_i.valid && commit_i.seq == hold_seq_q[n]) begin
        hold_d[n] = 1'b0;
      end
    end
    if (emit_i && setup_i) begin
      hold_d[setup_n_i]     = 1'b1;
      hold_seq_d[setup_n_i] = seq_i;
    end
    if (emit_i && move_i) begin
      hold_d[move_n_i]     = 1'b1;
      hold_seq_d[move_n_i] = seq_i;
    end

    // moves in flight
    if (commit_i.valid) begin
      move_flight_d[commit_i.seq[MOVE_AW-1:0]] = 1'b0;
    end
    if (emit_i && move_i) begin
      move_flight_d[seq_i[MOVE_AW-1:0]] = 1'b1;
    end

    if (ret) begin
      for (int n = 0; n < 2; n++) begin
        loop_d[n].fresh = ret_fresh[n];
      end
    end

    if (end_moved) begin
      for (int n = 0; n < 2; n++) begin
        loop_d[n].body   = 1'b0;
        saved_d[n].body  = 1'b0;
        middle_d[n].body = 1'b0;
      end
    end

    if (inval) begin
      for (int n = 0; n < 2; n++) begin
        loop_d[n].body   = 1'b0;
        saved_d[n].body  = 1'b0;
        middle_d[n].body = 1'b0;
      end
    end

    if (creg_inval) begin
      for (int n = 0; n < 2; n++) begin
        loop_d[n].started   = 1'b0;
        saved_d[n].started  = 1'b0;
        middle_d[n].started = 1'b0;
      end
    end

    // A flush reloads the committed registers and restarts capture at the
    // next start packet, so no flushed decision is counted twice.
    if (flush_i) begin
      for (int n = 0; n < 2; n++) begin
        loop_d[n] =
            loop_new(loop_state_i.start[n], loop_state_i.last[n], loop_state_i.count[n], 1'b1);
        loop_d[n].fresh = resume_pc_i <= loop_state_i.start[n];
        hold_seq_d[n] = restart_seq_i;
      end
      pend_count_d  = '0;
      hold_d        = flush_vec_i ? 2'b11 : 2'b00;
      move_flight_d = '0;
      slot_d        = '0;
    end
  end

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
      stream_line_q <= pc_line;
    end
  end

  // A move that changes a start address drops the loop buffer, because the
  // slot of the new start packet is not known. A new end keeps it, and
  // capture runs on past the old end packet if the body grows. An end before
  // the fetch stream mark relies on the exit read through the held trace,
  // so it drops the buffer if a branch may have left a gap in that trace.
  always_comb begin
    logic            move_loop;
    logic [     1:0] move_field;
    logic [XLEN-1:0] old_start;
    logic [XLEN-1:0] old_last;

    move_loop  = commit_i.creg >= CR_LC1;
    move_field = move_loop ? 2'(commit_i.creg - CR_LC1) : 2'(commit_i.creg - CR_LC0);
    old_start  = setup_pend[move_loop] ? saved_q[move_loop].start : loop_q[move_loop].start;
    old_last   = setup_pend[move_loop] ? saved_q[move_loop].last : loop_q[move_loop].last;
    creg_inval = 1'b0;
    end_moved  = 1'b0;
    if (commit_i.valid && commit_i.creg_we && commit_i.creg >= CR_LC0 &&
        commit_i.creg <= CR_LE1) begin
      if (move_field == 2'd1) begin
        creg_inval = commit_i.creg_data != old_start;
      end else if (move_field == 2'd2 && commit_i.creg_data != old_last) begin
        if (commit_i.creg_data[LINE_SHIFT+:LINE_AW] >= stream_line_q || !trace_jump_q) begin
          end_moved = 1'b1;
        end else begin
          creg_inval = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q        <= '0;
      loop_q        <= '0;
      saved_q       <= '0;
      middle_q      <= '0;
      pend_count_q  <= '0;
      pend_seq_q    <= '0;
      hold_q        <= '0;
      hold_seq_q    <= '0;
      move_flight_q <= '0;
    end else begin
      slot_q        <= slot_d;
      loop_q        <= loop_d;
      saved_q       <= saved_d;
      middle_q      <= middle_d;
      pend_count_q  <= pend_count_d;
      pend_seq_q    <= pend_seq_d;
      hold_q        <= hold_d;
      hold_seq_q    <= hold_seq_d;
      move_flight_q <= move_flight_d;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [1:0] known;

  assign known = {loop_q[1].known, loop_q[0].known};

  `SY_ASSERT_KNOWN(state_known, {slot_q, pend_count_q, hold_q, move_flight_q, stream_line_q,
                                 capture_off_q})
  `SY_ASSERT(pointer_in_range, slot_q <= SP_W'(LOOP_SLOTS))
  `SY_ASSERT(slot_from_two, cur_slot == (slot_zero ? SP_W'(0) : slot_q))
  `SY_ASSERT(at_most_two_pending, pend_count_q[0] != 2'd3 && pend_count_q[1] != 2'd3)
  `SY_ASSERT(move_window, emit_i && move_i |-> !move_flight_q[seq_i[MOVE_AW-1:0]])
  `SY_ASSERT_NEVER(decision_while_held, emit_i && stall_o)
  `SY_ASSERT(decrement_from_known, emit_i |-> (count_write_o & ~known) == 2'b00)
  `SY_COVER(two_provisional_setups, pend_count_q[0] == 2'd2 || pend_count_q[1] == 2'd2)
  `SY_COVER(setup_dropped, commit_i.valid && commit_i.loop_drop)
  `SY_COVER(packet_waits_for_move, move_wait)
  `SY_COVER(exit_through_trace, tail_q && buffered_i && emit_i)
  `SY_COVER(end_move_keeps_body, end_moved && (loop_q[0].started || loop_q[1].started))
  `SY_COVER(end_move_before_mark, creg_inval && commit_i.creg inside {CR_LE0, CR_LE1})
  `SY_COVER(dma_release_counts_on, emit_i && in_region && capture_off_q && slot_free)
  `SY_COVER(dma_write_keeps_body,
            dma_write_i && !dma_inval && (loop_q[0].started || loop_q[1].started))
`endif

endmodule
