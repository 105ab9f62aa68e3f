// Loop registers of packet assembly, with provisional setups and moves in flight.
`include "sy_assert.svh"

module sy_fetch_loop_state
  import sy_pkg::*;
#(
    localparam int unsigned SP_W = LOOP_SLOT_W + 1
) (
    input logic clk_i,
    input logic rst_ni,
    // decisions of the packet leaving PA
    input logic emit_i,
    input logic [SEQ_W-1:0] seq_i,
    input logic [1:0] start_hit_i,
    input logic [1:0] saved_start_hit_i,
    input logic [1:0] middle_start_hit_i,
    input logic [1:0][SP_W-1:0] base_slot_i,
    input logic [1:0] count_write_i,
    input logic [1:0][XLEN-1:0] count_i,
    input logic [1:0] body_held_i,  // the end packet closes a captured pass
    input logic setup_i,
    input logic setup_n_i,
    input logic setup_imm_i,
    input logic [XLEN-1:0] setup_start_i,
    input logic [XLEN-1:0] setup_last_i,
    input logic [XLEN-1:0] setup_count_i,
    input logic move_i,
    input logic move_n_i,
    input logic move_start_i,
    input logic move_guarded_start_i,
    // committed packet and its effects on the loop buffer
    // The branch fields of the commit bundle are used by packet assembly.
    /* verilator lint_off UNUSEDSIGNAL */
    input commit_t commit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic ret_i,
    input logic [1:0] suspend_i,  // the return lands in this live body
    input logic [1:0] ret_fresh_i,
    input logic end_moved_i,
    input logic restart_i,  // the pass after a move to LS ends
    input logic flush_i,
    input logic flush_vec_i,
    input logic flush_keep_i,  // the capture position survives it
    input logic restore_i,  // a return goes on at the start slots of the packet an entry discarded
    input logic [1:0][LOOP_SLOT_W-1:0] restore_slot_i,
    input logic [1:0] keep_started_i,  // the position to keep
    input logic [1:0][LOOP_SLOT_W-1:0] keep_slot_i,
    input loop_state_t loop_state_i,
    input logic [XLEN-1:0] resume_pc_i,
    input logic [SEQ_W-1:0] restart_seq_i,
    // state
    output fetch_loop_t [1:0] loop_o,
    output fetch_loop_t [1:0] saved_o,  // before the oldest provisional setup
    output fetch_loop_t [1:0] middle_o,  // between two provisional setups
    output logic [1:0][1:0] pend_count_o,
    output logic [1:0] hold_o,  // a setup or move in flight may change the loop
    output logic move_wait_o,  // the packet in PA waits for a move
    output logic move_flight_o,  // a loop-register move has left PA and not committed
    output logic start_flight_o,  // and one of them is an unguarded move to LS
    output logic start_flight_n_o,  // of this loop, the youngest if several
    output logic start_flight_next_o,  // one is in flight in the next cycle
    output logic guard_flight_o  // a guarded move to LS has left PA and not committed
);

  fetch_loop_t [1:0] loop_q;
  fetch_loop_t [1:0] saved_q;
  fetch_loop_t [1:0] middle_q;
  logic [1:0][1:0] pend_count_q;  // provisional setups per loop, at most two
  logic [1:0][1:0][SEQ_W-1:0] pend_seq_q;  // oldest first
  logic [1:0] hold_q;
  logic [1:0][SEQ_W-1:0] hold_seq_q;
  logic [1:0] setup_pend;

  assign setup_pend[0] = pend_count_q[0] != 2'd0;
  assign setup_pend[1] = pend_count_q[1] != 2'd0;

  // MOVES IN FLIGHT
  // A move to LE or LC can make any packet from the third one after it an
  // end packet, so those packets wait until the move commits.
  localparam int unsigned MOVE_LEAD = 3;  // packets from a loop-register move to its end packet
  localparam int unsigned MOVE_WIN = 8;  // sequence tags that can be in flight after PA
  localparam int unsigned MOVE_AW = $clog2(MOVE_WIN);

  logic [MOVE_WIN-1:0] move_flight_q;  // uncommitted moves, by sequence tag
  logic [MOVE_WIN-1:0] move_flight_d;
  logic [MOVE_WIN-1:0] start_flight_q;  // the unguarded moves to LS among them
  logic [MOVE_WIN-1:0] start_flight_d;
  logic [MOVE_WIN-1:0] guard_flight_q;  // and the guarded ones
  logic [MOVE_WIN-1:0] guard_flight_d;
  logic                start_flight_n_q;

  always_comb begin
    move_wait_o = 1'b0;
    for (int unsigned k = 0; k < MOVE_WIN; k++) begin
      if (move_flight_q[k] && seq_i[MOVE_AW-1:0] - MOVE_AW'(k) >= MOVE_AW'(MOVE_LEAD)) begin
        move_wait_o = 1'b1;
      end
    end
  end

  // UPDATE
  fetch_loop_t [1:0]                       loop_d;
  fetch_loop_t [1:0]                       saved_d;
  fetch_loop_t [1:0]                       middle_d;
  logic        [1:0][      1:0]            pend_count_d;
  logic        [1:0][      1:0][SEQ_W-1:0] pend_seq_d;
  logic        [1:0]                       hold_d;
  logic        [1:0][SEQ_W-1:0]            hold_seq_d;

  function automatic fetch_loop_t loop_start(input fetch_loop_t l,
                                             input logic [LOOP_SLOT_W-1:0] slot);
    fetch_loop_t r;
    r         = l;
    r.slot    = slot;
    r.fresh   = 1'b0;
    r.started = 1'b1;
    return r;
  endfunction

  function automatic fetch_loop_t loop_new(input logic [XLEN-1:0] start,
                                           input logic [XLEN-1:0] last,
                                           input logic [XLEN-1:0] count, input logic known);
    fetch_loop_t r;
    r       = '0;
    r.start = start;
    r.last  = last;
    r.count = count;
    r.known = known;
    r.fresh = 1'b1;
    return r;
  endfunction

  // A setup with count 0 runs its single pass as a loop with count 1. The
  // end packet then writes LC to 0, which it already holds.
  function automatic logic [XLEN-1:0] setup_count(input logic [XLEN-1:0] count);
    return (count == '0) ? XLEN'(1) : count;
  endfunction

  always_comb begin
    logic       loop_n;
    logic       tracked;
    logic       move_commit;
    logic       move_loop;
    logic [1:0] move_field;
    logic       into_saved;

    loop_d         = loop_q;
    saved_d        = saved_q;
    middle_d       = middle_q;
    pend_count_d   = pend_count_q;
    pend_seq_d     = pend_seq_q;
    hold_d         = hold_q;
    hold_seq_d     = hold_seq_q;
    move_flight_d  = move_flight_q;
    start_flight_d = start_flight_q;
    guard_flight_d = guard_flight_q;

    // decisions of the packet leaving PA, on every copy they concern
    if (emit_i) begin
      for (int n = 0; n < 2; n++) begin
        if (start_hit_i[n]) begin
          loop_d[n] = loop_start(loop_d[n], base_slot_i[n][LOOP_SLOT_W-1:0]);
        end
        if (saved_start_hit_i[n]) begin
          saved_d[n] = loop_start(saved_d[n], base_slot_i[n][LOOP_SLOT_W-1:0]);
        end
        if (middle_start_hit_i[n]) begin
          middle_d[n] = loop_start(middle_d[n], base_slot_i[n][LOOP_SLOT_W-1:0]);
        end
        if (count_write_i[n]) begin
          loop_d[n].count = count_i[n];
        end
        if (body_held_i[n]) begin
          loop_d[n].body = 1'b1;
        end
      end
    end

    // outcome of the oldest provisional setup
    loop_n  = commit_i.loop_n;
    tracked = setup_pend[loop_n] && commit_i.seq == pend_seq_q[loop_n][0];
    if (commit_i.valid && (commit_i.loop_set || commit_i.loop_drop)) begin
      if (tracked && pend_count_q[loop_n] == 2'd2) begin
        if (commit_i.loop_set) begin
          saved_d[loop_n]       = middle_d[loop_n];
          saved_d[loop_n].count = setup_count(commit_i.loop_count);
          saved_d[loop_n].known = 1'b1;
        end
        pend_seq_d[loop_n][0] = pend_seq_q[loop_n][1];
        pend_count_d[loop_n]  = 2'd1;
      end else if (tracked) begin
        if (commit_i.loop_set) begin
          loop_d[loop_n].count = setup_count(commit_i.loop_count);
          loop_d[loop_n].known = 1'b1;
        end else begin
          loop_d[loop_n] = saved_d[loop_n];
        end
        pend_count_d[loop_n] = 2'd0;
      end else if (commit_i.loop_set) begin
        // a setup that PA never saw, such as one in the side-buffer packet
        if (setup_pend[loop_n]) begin
          saved_d[loop_n] = loop_new(commit_i.loop_start, commit_i.loop_end,
                                     setup_count(commit_i.loop_count), 1'b1);
        end else begin
          loop_d[loop_n] = loop_new(commit_i.loop_start, commit_i.loop_end,
                                    setup_count(commit_i.loop_count), 1'b1);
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
      loop_d[setup_n_i] = loop_new(
        setup_start_i,
        setup_last_i,
        setup_imm_i ? setup_count(
          setup_count_i
        ) : setup_count_i,
        setup_imm_i
      );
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

    if (commit_i.valid) begin
      move_flight_d[commit_i.seq[MOVE_AW-1:0]]  = 1'b0;
      start_flight_d[commit_i.seq[MOVE_AW-1:0]] = 1'b0;
      guard_flight_d[commit_i.seq[MOVE_AW-1:0]] = 1'b0;
    end
    if (emit_i && move_i) begin
      move_flight_d[seq_i[MOVE_AW-1:0]]  = 1'b1;
      start_flight_d[seq_i[MOVE_AW-1:0]] = move_start_i;
      guard_flight_d[seq_i[MOVE_AW-1:0]] = move_guarded_start_i;
    end

    // A return into a body records nothing until the next back-edge of the
    // outermost live loop, and that back-edge is left to F0.
    if (ret_i) begin
      for (int n = 0; n < 2; n++) begin
        loop_d[n].fresh = ret_fresh_i[n] && !suspend_i[n];
        if (suspend_i != 2'b00) begin
          loop_d[n].started = 1'b0;
          loop_d[n].body    = 1'b0;
        end
      end
    end

    if (restore_i) begin
      for (int n = 0; n < 2; n++) begin
        loop_d[n].slot = restore_slot_i[n];
      end
    end

    if (end_moved_i || restart_i) begin
      for (int n = 0; n < 2; n++) begin
        loop_d[n].body   = 1'b0;
        saved_d[n].body  = 1'b0;
        middle_d[n].body = 1'b0;
      end
    end

    if (restart_i) begin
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
        loop_d[n].fresh = start_ahead(resume_pc_i, loop_state_i.start[n], loop_state_i.last[n]);
        if (flush_keep_i) begin
          loop_d[n].started = keep_started_i[n];
          loop_d[n].slot    = keep_slot_i[n];
        end
        hold_seq_d[n] = restart_seq_i;
      end
      pend_count_d   = '0;
      hold_d         = flush_vec_i ? 2'b11 : 2'b00;
      move_flight_d  = '0;
      start_flight_d = '0;
      guard_flight_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_q           <= '0;
      saved_q          <= '0;
      middle_q         <= '0;
      pend_count_q     <= '0;
      pend_seq_q       <= '0;
      hold_q           <= '0;
      hold_seq_q       <= '0;
      move_flight_q    <= '0;
      start_flight_q   <= '0;
      guard_flight_q   <= '0;
      start_flight_n_q <= 1'b0;
    end else begin
      loop_q         <= loop_d;
      saved_q        <= saved_d;
      middle_q       <= middle_d;
      pend_count_q   <= pend_count_d;
      pend_seq_q     <= pend_seq_d;
      hold_q         <= hold_d;
      hold_seq_q     <= hold_seq_d;
      move_flight_q  <= move_flight_d;
      start_flight_q <= start_flight_d;
      guard_flight_q <= guard_flight_d;
      if (emit_i && move_i && move_start_i) begin
        start_flight_n_q <= move_n_i;
      end
    end
  end

  assign loop_o           = loop_q;
  assign saved_o          = saved_q;
  assign middle_o         = middle_q;
  assign pend_count_o     = pend_count_q;
  assign hold_o           = hold_q;
  assign move_flight_o    = |move_flight_q;
  assign start_flight_o   = |start_flight_q;
  assign start_flight_n_o = start_flight_n_q;
  assign start_flight_next_o = |start_flight_d;
  assign guard_flight_o   = |guard_flight_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  `SY_ASSERT_KNOWN(state_known, {pend_count_q, hold_q, move_flight_q})
  `SY_ASSERT(at_most_two_pending, pend_count_q[0] != 2'd3 && pend_count_q[1] != 2'd3)
  `SY_ASSERT(move_window, emit_i && move_i |-> !move_flight_q[seq_i[MOVE_AW-1:0]])
  `SY_ASSERT(count_zero_runs_once, emit_i && setup_i && setup_imm_i && !flush_i |=> loop_q[$past
                                   (setup_n_i)].count != '0)
  `SY_COVER(two_provisional_setups, pend_count_q[0] == 2'd2 || pend_count_q[1] == 2'd2)
  `SY_COVER(setup_dropped, commit_i.valid && commit_i.loop_drop)
  `SY_COVER(packet_waits_for_move, move_wait_o)
  `SY_ASSERT(start_moves_are_moves, (start_flight_q & ~move_flight_q) == '0)
  `SY_COVER(start_move_in_flight, |start_flight_q)
  `SY_COVER(count_zero_setup, emit_i && setup_i && setup_imm_i && setup_count_i == '0)
`endif

endmodule
