// Loop buffer of 32 captured packets in flops, read and matched in the same cycle.
`include "sy_assert.svh"

module sy_loop_buffer
  import sy_pkg::*;
#(
    parameter int unsigned ISSUE_W = 4,
    parameter int unsigned TAG_W = 13,
    parameter int unsigned FB_LINES = 8,
    localparam int unsigned CNT_W = $clog2(ISSUE_W + 1),
    localparam int unsigned SP_W = LOOP_SLOT_W + 1,
    localparam int unsigned OFF_W = $clog2(ISSUE_W),
    localparam int unsigned LINE_AW = TAG_W - OFF_W
) (
    input logic clk_i,
    input logic rst_ni,

    input logic flush_i,  // drop the captures of packets that did not commit
    input logic discard_i,  // a move to LS commits, drop the captures behind it
    input logic commit_i,  // the packet with sequence tag commit_seq_i commits
    input logic [FLIGHT_W-1:0] commit_seq_i,
    // release of entries that no live loop covers
    input logic redirect_i,  // a redirect lands in packet assembly
    input logic hold_i,  // a setup or loop-register move is in flight
    input loop_state_t loop_state_i,  // committed loop registers
    // DMA writes into the ITCM, and the fetch-buffer lines they wrote after their fetch
    input logic dma_write_i,
    input logic [LINE_AW-1:0] dma_line_i,
    input logic [FB_LINES-1:0][LINE_AW-1:0] fb_tag_i,
    input logic [FB_LINES-1:0] fb_written_i,
    // capture of the packet leaving PA
    input logic capture_i,
    input logic capture_record_i,  // a recording, not a stand-in for fetch
    input logic [LOOP_SLOT_W-1:0] capture_slot_i,
    input op_t [ISSUE_W-1:0] capture_ops_i,
    input logic [CNT_W-1:0] capture_count_i,
    input logic capture_long_i,
    input logic [FLIGHT_W-1:0] capture_seq_i,
    // lookup of the packet in PA
    input logic [TAG_W-1:0] pc_tag_i,  // word address of the packet
    input logic region_i,  // it lies in a loop region
    input logic trace_i,  // it follows a loop exit through the held trace
    input logic fetch_pass_i,  // the pass in the next cycle reads no recorded packet
    input logic [SP_W-1:0] slot_i,  // capture pointer, past the last slot when the buffer is full
    input logic slot_zero_i,  // the packet opens a fresh region at slot 0
    output logic hit_o,
    output op_t [ISSUE_W-1:0] ops_o,
    output logic [CNT_W-1:0] count_o,
    output logic long_o,
    output logic next_ok_o,  // the next slot holds the packet that follows
    output logic recorded_o,  // the slot holds a recording
    output logic kept_o,  // and a live loop covers it, so no stand-in replaces it
    output logic stale_o,  // slot 0 or the pointer slot holds words that fetch no longer reads
    output logic busy_o,  // discarded captures are being undone in the next cycle
    // both reads, for pre-decode
    output op_t [ISSUE_W-1:0] first_ops_o,
    output logic [CNT_W-1:0] first_count_o,
    output op_t [ISSUE_W-1:0] rest_ops_o,
    output logic [CNT_W-1:0] rest_count_o
);

  typedef struct packed {
    op_t [ISSUE_W-1:0] ops;
    logic [CNT_W-1:0]  count;
    logic              long_chain;
    logic [TAG_W-1:0]  tag;
  } entry_t;

  // flags of an entry that an undo brings back
  typedef struct packed {
    logic released;
    logic recorded;
    logic written;
    logic stale;
  } flags_t;

  // an entry as the read port sees it
  typedef struct packed {
    logic                valid;
    logic                released;
    logic                closed;  // released, or stale in a pass from fetch
    logic                pending;
    logic                recorded;
    logic                written;
    logic                stale;
    logic [FLIGHT_W-1:0] seq;
  } state_t;

  // The closed flag of the picked entry is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  state_t sel_state;  // the entry at the slot of the packet in PA
  /* verilator lint_on UNUSEDSIGNAL */
  entry_t sel_entry;

  entry_t [ LOOP_SLOTS-1:0]               entry_q;
  logic   [ LOOP_SLOTS-1:0]               valid_q;
  logic   [ LOOP_SLOTS-1:0]               released_q;  // no live loop has covered it since
  logic   [ LOOP_SLOTS-1:0]               pending_q;  // the capturing packet has not committed
  logic   [ LOOP_SLOTS-1:0][FLIGHT_W-1:0] pending_seq_q;
  logic   [ LOOP_SLOTS-1:0]               recorded_q;  // a recording, else a stand-in
  logic   [ LOOP_SLOTS-1:0]               written_q;  // the DMA wrote its words since
  logic   [ LOOP_SLOTS-1:0]               stale_q;  // and a redirect has followed
  logic   [ LOOP_SLOTS-1:0]               closed_q;  // released, or stale in a pass from fetch
  logic                                   fetch_pass_q;

  // DMA MARKS
  // A packet covers its own line and, when it crosses, the next one.
  function automatic logic line_hit(input logic [TAG_W-1:0] tag, input logic [CNT_W-1:0] count,
                                    input logic [LINE_AW-1:0] hit_line);
    logic [LINE_AW-1:0] line;
    logic               crosses;
    line    = tag[OFF_W+:LINE_AW];
    crosses = (OFF_W + 1)'(tag[OFF_W-1:0]) + (OFF_W + 1)'(count) > (OFF_W + 1)'(ISSUE_W);
    return line == hit_line || (crosses && line + LINE_AW'(1) == hit_line);
  endfunction

  function automatic logic dma_hit(input logic [TAG_W-1:0] tag, input logic [CNT_W-1:0] count);
    return dma_write_i && line_hit(tag, count, dma_line_i);
  endfunction

  logic [LOOP_SLOTS-1:0] dma_mark;

  always_comb begin
    for (int unsigned e = 0; e < LOOP_SLOTS; e++) begin
      dma_mark[e] = valid_q[e] && dma_hit(entry_q[e].tag, entry_q[e].count);
    end
  end

  // UNDO RECORDS
  // A capture over a valid entry keeps that entry until the capturing packet
  // commits. A flush brings the entry back, because the packet never ran. The
  // commit of a move to LS ahead of the capture brings back a recording that
  // a live loop covers, because the pass records nothing after it, and leaves
  // any other capture as a stand-in.
  localparam int unsigned UNDO = 4;  // packets after PA: three queued and the one in EX1
  localparam int unsigned UNDO_W = $clog2(UNDO);

  entry_t [UNDO-1:0]                  undo_entry_q;
  flags_t [UNDO-1:0]                  undo_flags_q;
  logic   [UNDO-1:0][LOOP_SLOT_W-1:0] undo_slot_q;
  logic   [UNDO-1:0][   FLIGHT_W-1:0] undo_seq_q;
  logic   [UNDO-1:0]                  undo_live_q;  // the capture is in the buffer, uncommitted
  logic   [UNDO-1:0]                  undo_valid_q;  // the entry before it is worth keeping
  logic   [UNDO-1:0]                  undo_over_q;  // and was itself an uncommitted capture
  logic   [UNDO-1:0][   FLIGHT_W-1:0] undo_over_seq_q;
  logic   [UNDO-1:0]                  restore_q;  // records still to write back
  logic                               restore_hold_q;  // and PA waits for them after a flush
  logic                               restore_hold_d;
  logic                               discard;

  assign discard = flush_i || discard_i;

  // CAPTURE STAGING
  logic                   write_q;
  logic                   write_pending_q;  // it is a capture that has not committed
  logic                   write_kept_q;  // it replaces a recording that a live loop covers
  logic [LOOP_SLOT_W-1:0] write_slot_q;
  logic [   FLIGHT_W-1:0] write_seq_q;
  entry_t                 write_entry_q;
  flags_t                 write_flags_q;
  logic                   write_en;
  logic [     UNDO_W-1:0] restore_pick;
  logic                   restore_go;

  always_comb begin
    restore_pick = '0;
    for (int k = int'(UNDO) - 1; k >= 0; k--) begin
      if (restore_q[k]) begin
        restore_pick = UNDO_W'(k);
      end
    end
  end

  // A restore takes the write port from a capture, which can only be a
  // stand-in then, because after a move to LS the pass records nothing and
  // after a flush PA waits.
  assign restore_go = |restore_q && !discard;

  entry_t capture_entry;

  assign capture_entry = '{
      ops: capture_ops_i,
      count: capture_count_i,
      long_chain: capture_long_i,
      tag: pc_tag_i
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q         <= 1'b0;
      write_pending_q <= 1'b0;
      write_kept_q    <= 1'b0;
      write_slot_q    <= '0;
      write_seq_q     <= '0;
      write_flags_q   <= '0;
    end else begin
      write_q         <= (capture_i && !flush_i && !(discard_i && kept_o)) || restore_go;
      write_pending_q <= capture_i && !discard_i && !restore_go;
      write_kept_q    <= kept_o && !restore_go;
      write_seq_q     <= capture_seq_i;
      if (restore_go) begin
        write_slot_q  <= undo_slot_q[restore_pick];
        write_flags_q <= undo_flags_q[restore_pick];
      end else begin
        write_slot_q  <= capture_slot_i;
        write_flags_q <= '{
            released: 1'b0,
            recorded: capture_record_i && !discard_i,
            written: hit_o && sel_state.written,
            stale: 1'b0
        };
      end
    end
  end

  always_ff @(posedge clk_i) begin
    write_entry_q <= restore_go ? undo_entry_q[restore_pick] : capture_entry;
  end

  // A capture staged behind a move to LS that commits now stays as a
  // stand-in, unless it would replace a covered recording.
  logic write_demote;

  assign write_demote = discard_i && write_pending_q;
  assign write_en = write_q && !flush_i && !(write_demote && write_kept_q);

  // The staged words are judged against the fetch buffer and the DMA of the
  // capture cycle here rather than there, to keep those compares off the
  // packet's own paths, and learn of a DMA write or a redirect in their own
  // cycle as well.
  logic [FB_LINES-1:0][LINE_AW-1:0] fb_tag_q;
  logic [FB_LINES-1:0]              fb_written_q;
  logic                             dma_write_q;
  logic [         LINE_AW-1:0]      dma_line_q;
  logic                             redirect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fb_written_q <= '0;
      dma_write_q  <= 1'b0;
      redirect_q   <= 1'b0;
    end else begin
      fb_written_q <= fb_written_i;
      dma_write_q  <= dma_write_i;
      redirect_q   <= redirect_i;
    end
  end

  always_ff @(posedge clk_i) begin
    fb_tag_q   <= fb_tag_i;
    dma_line_q <= dma_line_i;
  end

  logic   write_old;  // the capture read a copy older than the ITCM words
  flags_t write_flags;

  always_comb begin
    write_old = dma_write_q && line_hit(write_entry_q.tag, write_entry_q.count, dma_line_q);
    for (int unsigned e = 0; e < FB_LINES; e++) begin
      if (fb_written_q[e] && line_hit(write_entry_q.tag, write_entry_q.count, fb_tag_q[e])) begin
        write_old = 1'b1;
      end
    end
    write_old = write_old && write_pending_q;
    write_flags = write_flags_q;
    write_flags.recorded = write_flags_q.recorded && !write_demote;
    write_flags.written = write_flags_q.written || write_old ||
                          dma_hit(write_entry_q.tag, write_entry_q.count);
    write_flags.stale = write_flags_q.stale || (write_old && redirect_q) ||
                        ((write_flags_q.written || write_old) && redirect_i);
  end

  // RELEASE
  // An entry that no committed live loop covers is released. Only the exit
  // through the held trace may still read it, as a fetched copy, and it goes
  // at the next redirect. The committed registers are used because packet
  // assembly decrements ahead of commit, and nothing is released while a
  // setup or move can still change them.
  logic [LOOP_SLOTS-1:0] covered;
  logic [LOOP_SLOTS-1:0] released;

  always_comb begin
    for (int unsigned e = 0; e < LOOP_SLOTS; e++) begin
      covered[e] = hold_i;
      for (int unsigned n = 0; n < 2; n++) begin
        if (loop_state_i.count[n] != '0 && within_body(
                XLEN'(entry_q[e].tag),
                XLEN'(loop_state_i.start[n][2+:TAG_W]),
                XLEN'(loop_state_i.last[n][2+:TAG_W])
            )) begin
          covered[e] = 1'b1;
        end
      end
    end
  end

  assign released = released_q | ~covered;

  // CAPTURES IN FLIGHT
  // Packet assembly runs ahead of EX1, so a flush can discard packets that
  // were already captured, and so can the commit of a move to LS, after which
  // the pass records nothing. The few tags in flight are told apart by their
  // low bits.
  logic [LOOP_SLOTS-1:0] committed;
  logic [LOOP_SLOTS-1:0] dropped_capture;
  logic [LOOP_SLOTS-1:0] demoted;

  always_comb begin
    for (int unsigned e = 0; e < LOOP_SLOTS; e++) begin
      committed[e] = commit_i && pending_seq_q[e] == commit_seq_i;
    end
  end

  assign dropped_capture = pending_q & ~committed & {LOOP_SLOTS{flush_i}};
  assign demoted = pending_q & ~committed & {LOOP_SLOTS{discard_i}};

  // Written stand-ins go at a redirect, and written recordings turn stale.
  logic [LOOP_SLOTS-1:0] redirect_drop;

  assign redirect_drop = {LOOP_SLOTS{redirect_i}} & (released | (written_q & ~recorded_q));

  // STORAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      released_q <= '0;
      pending_q  <= '0;
      recorded_q <= '0;
      written_q  <= '0;
      stale_q    <= '0;
      closed_q   <= '0;
      fetch_pass_q <= 1'b0;
    end else begin
      valid_q <= valid_q & ~redirect_drop & ~dropped_capture & ~(demoted & stale_q);
      released_q <= released;
      pending_q <= pending_q & ~committed & {LOOP_SLOTS{!discard}};
      recorded_q <= recorded_q & ~demoted;
      written_q <= written_q | dma_mark;
      stale_q <= stale_q | (written_q & {LOOP_SLOTS{redirect_i}});
      closed_q <= released | ((stale_q | (written_q & {LOOP_SLOTS{redirect_i}})) &
                              {LOOP_SLOTS{fetch_pass_i}});
      fetch_pass_q <= fetch_pass_i;
      if (write_en) begin
        closed_q[write_slot_q]   <= write_flags.released || (write_flags.stale && fetch_pass_i);
        valid_q[write_slot_q]    <= write_flags.recorded || !write_flags.stale;
        released_q[write_slot_q] <= write_flags.released;
        pending_q[write_slot_q]  <= write_pending_q && !discard;
        recorded_q[write_slot_q] <= write_flags.recorded;
        written_q[write_slot_q]  <= write_flags.written;
        stale_q[write_slot_q]    <= write_flags.stale;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_en) begin
      pending_seq_q[write_slot_q] <= write_seq_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_en) begin
      entry_q[write_slot_q] <= write_entry_q;
    end
  end

  // READS WITH PASS-THROUGH
  // The entry written in this cycle is forwarded, so a one-packet body can
  // repeat from the buffer in the cycle right after its capture. Slot 0 and
  // the capture pointer are both read and matched against the pc, and the
  // start compares only pick the result.
  logic   [LOOP_SLOT_W-1:0] read_slot;
  logic   [LOOP_SLOT_W-1:0] peek_slot;
  entry_t                   rest_entry;
  state_t                   rest_state;
  logic   [      TAG_W-1:0] rest_peek_tag;
  logic                     rest_peek_valid;
  entry_t                   first_entry;
  state_t                   first_state;
  logic   [      TAG_W-1:0] first_peek_tag;
  logic                     first_peek_valid;

  function automatic state_t slot_state(input int unsigned e);
    return '{
        valid: valid_q[e],
        released: released_q[e],
        closed: closed_q[e],
        pending: pending_q[e],
        recorded: recorded_q[e],
        written: written_q[e],
        stale: stale_q[e],
        seq: pending_seq_q[e]
    };
  endfunction

  state_t write_state;

  assign write_state = '{
      valid: 1'b1,
      released: write_flags_q.released,
      closed: write_flags_q.released ||
              ((write_flags_q.stale || (write_old && redirect_q)) && fetch_pass_q),
      pending: write_pending_q,
      recorded: write_flags_q.recorded,
      written: write_flags_q.written,
      stale: write_flags_q.stale,
      seq: write_seq_q
  };

  assign read_slot = slot_i[LOOP_SLOT_W-1:0];
  assign peek_slot = read_slot + LOOP_SLOT_W'(1);

  always_comb begin
    if (write_q && write_slot_q == read_slot) begin
      rest_entry = write_entry_q;
      rest_state = write_state;
    end else begin
      rest_entry = entry_q[read_slot];
      rest_state = slot_state(32'(read_slot));
    end
    if (write_q && write_slot_q == peek_slot) begin
      rest_peek_valid = 1'b1;
      rest_peek_tag   = write_entry_q.tag;
    end else begin
      rest_peek_valid = valid_q[peek_slot];
      rest_peek_tag   = entry_q[peek_slot].tag;
    end
    if (write_q && write_slot_q == '0) begin
      first_entry = write_entry_q;
      first_state = write_state;
    end else begin
      first_entry = entry_q[0];
      first_state = slot_state(0);
    end
    if (write_q && write_slot_q == LOOP_SLOT_W'(1)) begin
      first_peek_valid = 1'b1;
      first_peek_tag   = write_entry_q.tag;
    end else begin
      first_peek_valid = valid_q[1];
      first_peek_tag   = entry_q[1].tag;
    end
  end

  // MATCH
  logic first_hit;
  logic rest_hit;
  logic first_next_ok;
  logic rest_next_ok;

  // A released entry serves only the exit through the held trace, and a
  // stale one only a pass that replays its recording. Both are judged a
  // cycle ahead into one flag, to keep the hit as short as a release alone.
  assign first_hit = first_state.valid && first_entry.tag == pc_tag_i &&
                     (region_i ? !first_state.closed :
                                 trace_i);
  assign rest_hit = !slot_i[SP_W-1] && rest_state.valid && rest_entry.tag == pc_tag_i &&
                    (region_i ? !rest_state.closed :
                                trace_i);
  assign first_next_ok = first_peek_valid && first_peek_tag == pc_tag_i + TAG_W'(first_entry.count);
  assign rest_next_ok = rest_peek_valid && rest_peek_tag == pc_tag_i + TAG_W'(rest_entry.count);

  assign sel_state = slot_zero_i ? first_state : rest_state;
  assign sel_entry = slot_zero_i ? first_entry : rest_entry;

  assign hit_o = slot_zero_i ? first_hit : rest_hit;
  assign ops_o = sel_entry.ops;
  assign count_o = sel_entry.count;
  assign long_o = sel_entry.long_chain;
  assign next_ok_o = slot_zero_i ? first_next_ok : rest_next_ok;
  assign recorded_o = sel_state.recorded;
  assign kept_o = sel_state.valid && sel_state.recorded && !sel_state.released;
  assign stale_o = (first_state.valid && first_state.stale) ||
                   (rest_state.valid && rest_state.stale);
  assign busy_o = restore_hold_d;
  assign first_ops_o = first_entry.ops;
  assign first_count_o = first_entry.count;
  assign rest_ops_o = rest_entry.ops;
  assign rest_count_o = rest_entry.count;

  // UNDO RECORD UPDATE
  // The entry that a capture would replace is read through the same port as
  // the packet, and the record goes live with the write. The record of the
  // packet in PA is free, because the packet four ahead of it has left EX1
  // once PA can send it, so it is taken in every cycle, which keeps the
  // capture decision off its enables.
  logic [UNDO_W-1:0] capture_rec;
  logic [UNDO_W-1:0] write_rec;
  logic              record_take;
  logic [  UNDO-1:0] undo_commit;
  logic [  UNDO-1:0] over_commit;
  logic [  UNDO-1:0] undo_drop;  // the kept entry would have gone by now

  assign capture_rec = capture_seq_i[UNDO_W-1:0];
  assign write_rec   = write_seq_q[UNDO_W-1:0];
  assign record_take = !undo_live_q[capture_rec] && !restore_q[capture_rec];

  always_comb begin
    for (int unsigned k = 0; k < UNDO; k++) begin
      undo_commit[k] = commit_i && undo_seq_q[k] == commit_seq_i;
      over_commit[k] = commit_i && undo_over_seq_q[k] == commit_seq_i;
      undo_drop[k] = redirect_i &&
                     (undo_flags_q[k].released || (undo_flags_q[k].written &&
                                                   !undo_flags_q[k].recorded));
    end
  end

  // A record whose entry was itself a discarded capture is left to the
  // record of that capture.
  logic [UNDO-1:0] restore_new;

  // After a move to LS the pass records nothing, so only stand-ins can lose
  // the write port to a restore, and PA runs on. After a flush a recording
  // pass may follow at once, so PA waits.
  always_comb begin
    if (flush_i) begin
      restore_hold_d = |restore_new || |restore_q;
    end else if (restore_q == '0 || (restore_go && restore_q == UNDO'(1) << restore_pick)) begin
      restore_hold_d = 1'b0;
    end else begin
      restore_hold_d = restore_hold_q;
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < UNDO; k++) begin
      restore_new[k] = discard && undo_live_q[k] && undo_valid_q[k] && !undo_drop[k] &&
                       !undo_commit[k] && !(undo_over_q[k] && !over_commit[k]) &&
                       (flush_i || (undo_flags_q[k].recorded && !undo_flags_q[k].released));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      undo_live_q    <= '0;
      undo_valid_q   <= '0;
      undo_over_q    <= '0;
      restore_q      <= '0;
      restore_hold_q <= 1'b0;
    end else begin
      restore_hold_q <= restore_hold_d;
      for (int unsigned k = 0; k < UNDO; k++) begin
        if (restore_go && restore_pick == UNDO_W'(k)) begin
          restore_q[k] <= 1'b0;
        end
        if (discard) begin
          if (restore_new[k]) begin
            restore_q[k] <= 1'b1;
          end
          undo_live_q[k] <= 1'b0;
        end else if (undo_commit[k]) begin
          undo_live_q[k] <= 1'b0;
        end
        if (over_commit[k]) begin
          undo_over_q[k] <= 1'b0;
        end
        if (undo_drop[k]) begin
          undo_valid_q[k] <= 1'b0;
        end
      end
      if (write_en && write_pending_q && !discard) begin
        undo_live_q[write_rec] <= 1'b1;
      end
      if (record_take) begin
        undo_valid_q[capture_rec] <= sel_state.valid &&
            !(redirect_i && (sel_state.released || (sel_state.written && !sel_state.recorded)));
        undo_over_q[capture_rec] <= sel_state.valid && sel_state.pending;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < UNDO; k++) begin
      undo_flags_q[k].written <= undo_flags_q[k].written || (undo_valid_q[k] &&
                                 dma_hit(undo_entry_q[k].tag, undo_entry_q[k].count));
      undo_flags_q[k].stale <= undo_flags_q[k].stale || (undo_flags_q[k].written && redirect_i);
    end
    if (record_take) begin
      undo_entry_q[capture_rec] <= sel_entry;
      undo_slot_q[capture_rec] <= slot_zero_i ? '0 : read_slot;
      undo_seq_q[capture_rec] <= capture_seq_i;
      undo_over_seq_q[capture_rec] <= sel_state.seq;
      undo_flags_q[capture_rec] <= '{
          released: sel_state.released,
          recorded: sel_state.recorded,
          written: sel_state.written ||
                   (sel_state.valid && dma_hit(sel_entry.tag, sel_entry.count)),
          stale: sel_state.stale || (sel_state.written && redirect_i)
      };
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  `SY_ASSERT_KNOWN(write_known, write_q)
  `SY_ASSERT(write_slot_known, write_q |-> !$isunknown(write_slot_q))
  `SY_ASSERT(write_count_legal,
             write_q |-> (write_entry_q.count != '0 && write_entry_q.count <= CNT_W'(ISSUE_W)))
  `SY_ASSERT(valid_entry_known, rest_state.valid |-> !$isunknown(rest_entry))
  `SY_ASSERT_KNOWN(flags_known, {valid_q, recorded_q, written_q, stale_q, restore_q})
  `SY_ASSERT(record_free, capture_i |-> record_take)
  `SY_ASSERT(stale_recorded, (valid_q & stale_q & ~recorded_q) == '0)
  `SY_ASSERT_NEVER(capture_while_restoring, capture_i && restore_hold_q)
  `SY_ASSERT_NEVER(recording_over_restore, capture_i && capture_record_i && restore_go)
  logic [LOOP_SLOTS-1:0] dropped;

  assign dropped = released & ~(LOOP_SLOTS'(write_en) << write_slot_q);

  `SY_ASSERT(released_gone, redirect_i |=> (valid_q & $past(dropped)) == '0)
  `SY_COVER(exit_reads_released,
            hit_o && !region_i && (slot_zero_i ? first_state.released : rest_state.released))
  `SY_COVER(capture_undone, restore_go)
  `SY_COVER(capture_dropped_at_move, discard_i && |dropped_capture)
  `SY_COVER(stale_recording_replayed, hit_o && region_i && sel_state.stale)
  `SY_COVER(stale_slot_fetched, region_i && !hit_o && fetch_pass_i && sel_state.valid &&
                                sel_state.stale && sel_entry.tag == pc_tag_i)
`endif

endmodule
