// Loop buffer of 32 captured packets in flops, read and matched in the same cycle.
`include "sy_assert.svh"

module sy_loop_buffer
  import sy_pkg::*;
#(
    parameter int unsigned ISSUE_W = 4,
    parameter int unsigned TAG_W = 13,
    localparam int unsigned CNT_W = $clog2(ISSUE_W + 1),
    localparam int unsigned SP_W = LOOP_SLOT_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic flush_i,  // drop the captures of packets that did not commit
    input logic commit_i,  // the packet with sequence tag commit_seq_i commits
    input logic [FLIGHT_W-1:0] commit_seq_i,
    // release of entries that no live loop covers
    input logic redirect_i,  // a redirect lands in packet assembly
    input logic hold_i,  // a setup or loop-register move is in flight
    input loop_state_t loop_state_i,  // committed loop registers
    // capture of the packet leaving PA
    input logic capture_i,
    input logic [LOOP_SLOT_W-1:0] capture_slot_i,
    input op_t [ISSUE_W-1:0] capture_ops_i,
    input logic [CNT_W-1:0] capture_count_i,
    input logic capture_long_i,
    input logic [FLIGHT_W-1:0] capture_seq_i,
    // lookup of the packet in PA
    input logic [TAG_W-1:0] pc_tag_i,  // word address of the packet
    input logic region_i,  // it lies in a loop region
    input logic trace_i,  // it follows a loop exit through the held trace
    input logic [SP_W-1:0] slot_i,  // capture pointer, past the last slot when the buffer is full
    input logic slot_zero_i,  // the packet opens a fresh region at slot 0
    output logic hit_o,
    output op_t [ISSUE_W-1:0] ops_o,
    output logic [CNT_W-1:0] count_o,
    output logic long_o,
    output logic next_ok_o,  // the next slot holds the packet that follows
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

  entry_t [ LOOP_SLOTS-1:0]               entry_q;
  logic   [ LOOP_SLOTS-1:0]               valid_q;
  logic   [ LOOP_SLOTS-1:0]               released_q;  // no live loop has covered it since
  logic   [ LOOP_SLOTS-1:0]               pending_q;  // the capturing packet has not committed
  logic   [ LOOP_SLOTS-1:0][FLIGHT_W-1:0] pending_seq_q;

  // CAPTURE STAGING
  logic                                   write_q;
  logic   [LOOP_SLOT_W-1:0]               write_slot_q;
  logic   [   FLIGHT_W-1:0]               write_seq_q;
  entry_t                                 write_entry_q;
  logic                                   write_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q      <= 1'b0;
      write_slot_q <= '0;
      write_seq_q  <= '0;
    end else begin
      write_q <= capture_i && !flush_i;
      if (capture_i) begin
        write_slot_q <= capture_slot_i;
        write_seq_q  <= capture_seq_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      write_entry_q <= '{
          ops: capture_ops_i,
          count: capture_count_i,
          long_chain: capture_long_i,
          tag: pc_tag_i
      };
    end
  end

  assign write_en = write_q && !flush_i;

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
  // were already captured. Their entries go with them, because the packets
  // never ran. The few tags in flight are told apart by their low bits.
  logic [LOOP_SLOTS-1:0] committed;

  always_comb begin
    for (int unsigned e = 0; e < LOOP_SLOTS; e++) begin
      committed[e] = commit_i && pending_seq_q[e] == commit_seq_i;
    end
  end

  // STORAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      released_q <= '0;
      pending_q  <= '0;
    end else begin
      valid_q <= valid_q & ~(released & {LOOP_SLOTS{redirect_i}}) &
                 ~(pending_q & {LOOP_SLOTS{flush_i}});
      released_q <= released;
      pending_q <= pending_q & ~committed & {LOOP_SLOTS{!flush_i}};
      if (write_en) begin
        valid_q[write_slot_q]    <= 1'b1;
        released_q[write_slot_q] <= 1'b0;
        pending_q[write_slot_q]  <= 1'b1;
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
  logic                     rest_valid;
  logic                     rest_released;
  logic   [      TAG_W-1:0] rest_peek_tag;
  logic                     rest_peek_valid;
  entry_t                   first_entry;
  logic                     first_valid;
  logic                     first_released;
  logic   [      TAG_W-1:0] first_peek_tag;
  logic                     first_peek_valid;

  assign read_slot = slot_i[LOOP_SLOT_W-1:0];
  assign peek_slot = read_slot + LOOP_SLOT_W'(1);

  always_comb begin
    if (write_q && write_slot_q == read_slot) begin
      rest_entry    = write_entry_q;
      rest_valid    = 1'b1;
      rest_released = 1'b0;
    end else begin
      rest_entry    = entry_q[read_slot];
      rest_valid    = valid_q[read_slot];
      rest_released = released_q[read_slot];
    end
    if (write_q && write_slot_q == peek_slot) begin
      rest_peek_valid = 1'b1;
      rest_peek_tag   = write_entry_q.tag;
    end else begin
      rest_peek_valid = valid_q[peek_slot];
      rest_peek_tag   = entry_q[peek_slot].tag;
    end
    if (write_q && write_slot_q == '0) begin
      first_entry    = write_entry_q;
      first_valid    = 1'b1;
      first_released = 1'b0;
    end else begin
      first_entry    = entry_q[0];
      first_valid    = valid_q[0];
      first_released = released_q[0];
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

  // A released entry serves only the exit through the held trace.
  assign first_hit = first_valid && first_entry.tag == pc_tag_i &&
                     (region_i ? !first_released : trace_i);
  assign rest_hit = !slot_i[SP_W-1] && rest_valid && rest_entry.tag == pc_tag_i &&
                    (region_i ? !rest_released : trace_i);
  assign first_next_ok = first_peek_valid && first_peek_tag == pc_tag_i + TAG_W'(first_entry.count);
  assign rest_next_ok = rest_peek_valid && rest_peek_tag == pc_tag_i + TAG_W'(rest_entry.count);

  assign hit_o = slot_zero_i ? first_hit : rest_hit;
  assign ops_o = slot_zero_i ? first_entry.ops : rest_entry.ops;
  assign count_o = slot_zero_i ? first_entry.count : rest_entry.count;
  assign long_o = slot_zero_i ? first_entry.long_chain : rest_entry.long_chain;
  assign next_ok_o = slot_zero_i ? first_next_ok : rest_next_ok;
  assign first_ops_o = first_entry.ops;
  assign first_count_o = first_entry.count;
  assign rest_ops_o = rest_entry.ops;
  assign rest_count_o = rest_entry.count;

  // ASSERTIONS
`ifndef SYNTHESIS
  `SY_ASSERT_KNOWN(write_known, write_q)
  `SY_ASSERT(write_slot_known, write_q |-> !$isunknown(write_slot_q))
  `SY_ASSERT(write_count_legal,
             write_q |-> (write_entry_q.count != '0 && write_entry_q.count <= CNT_W'(ISSUE_W)))
  `SY_ASSERT(valid_entry_known, rest_valid |-> !$isunknown(rest_entry))
  logic [LOOP_SLOTS-1:0] dropped;

  assign dropped = released & ~(LOOP_SLOTS'(write_en) << write_slot_q);

  `SY_ASSERT(released_gone, redirect_i |=> (valid_q & $past(dropped)) == '0)
  `SY_COVER(exit_reads_released,
            hit_o && !region_i && (slot_zero_i ? first_released : rest_released))
`endif

endmodule
