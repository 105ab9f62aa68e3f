// Packet queue between packet assembly and decode, with the packet that EX1 holds.
`include "sy_assert.svh"

module sy_fetch_queue
  import sy_pkg::*;
#(
    parameter  int unsigned DEPTH = 3,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // The halt bit is handled by the run state in sy_fetch.
    /* verilator lint_off UNUSEDSIGNAL */
    input  redirect_t              redirect_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [ XLEN-1:0] vec_next_pc_i,
    input  logic                   push_i,
    input  fetch_pkt_t             pkt_i,
    output logic       [CNT_W-1:0] count_o,
    // to decode
    output fetch_pkt_t             pkt_o,
    input  logic                   pkt_ready_i,
    output logic       [ XLEN-1:0] resume_pc_o,    // where a flushed program goes on
    output logic       [ XLEN-1:0] entry_pc_o,     // and where it goes on after handler entry
    // branch commit rule
    input  logic                   ex_valid_i,
    input  logic       [SEQ_W-1:0] ex_seq_i,
    input  logic                   next_ready_i,   // the packet in PA can leave
    input  logic                   two_ready_i,    // and so can the one after it
    input  logic                   held_i,         // a loop decision in PA waits for EX1
    output logic                   dly_ok_o
);

  logic flush;

  assign flush = redirect_i.valid;

  fetch_pkt_t [DEPTH-1:0] queue_q;
  logic       [CNT_W-1:0] count_q;
  logic                   pop;
  logic       [CNT_W-1:0] write_pos;

  assign pop       = queue_q[0].valid && pkt_ready_i;
  assign write_pos = count_q - CNT_W'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q <= '0;
      count_q <= '0;
    end else if (flush) begin
      for (int i = 0; i < DEPTH; i++) begin
        queue_q[i].valid <= 1'b0;
      end
      count_q <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (push_i && CNT_W'(i) == write_pos) begin
          queue_q[i] <= pkt_i;
        end else if (pop) begin
          if (i + 1 < DEPTH) begin
            queue_q[i] <= queue_q[i+1];
          end else begin
            queue_q[i].valid <= 1'b0;
          end
        end
      end
      count_q <= count_q - CNT_W'(pop) + CNT_W'(push_i);
    end
  end

  assign pkt_o   = queue_q[0];
  assign count_o = count_q;

  // ISSUED PACKET
  // EX1 is tracked here rather than compared with ex_seq_i, which arrives
  // late.
  logic [ XLEN-1:0] issued_pc_q;
  logic [SEQ_W-1:0] issued_seq_q;
  logic             issued_in_ex_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_pc_q    <= '0;
      issued_seq_q   <= '0;
      issued_in_ex_q <= 1'b0;
    end else begin
      if (pop) begin
        issued_pc_q  <= queue_q[0].pc;
        issued_seq_q <= queue_q[0].seq;
      end

      if (flush) begin
        issued_in_ex_q <= 1'b0;
      end else if (pkt_ready_i) begin
        issued_in_ex_q <= pop;
      end
    end
  end

  // RESUME ADDRESS
  // Handler entry judges the loops against the packet it discards, because
  // the return to that packet is a branch and reloads nothing.
  assign entry_pc_o = issued_in_ex_q ? issued_pc_q : vec_next_pc_i;

  always_comb begin
    if (redirect_i.vec) begin
      resume_pc_o = entry_pc_o;
    end else begin
      resume_pc_o = redirect_i.pc;
    end
  end

  // BRANCH COMMIT RULE
  // The three packets after EX1 are in the queue, or the rest can leave PA
  // without waiting for fetch. A packet held by a loop decision that waits for
  // EX1 also lets the branch go, because only a commit can release that hold.
  logic first_follows;

  assign first_follows = ex_valid_i && queue_q[0].valid && ex_seq_i == queue_q[0].seq - SEQ_W'(1);
  assign dly_ok_o = first_follows && (count_q == CNT_W'(3) ||
                                      (count_q == CNT_W'(2) && next_ready_i) ||
                                      (count_q == CNT_W'(1) && two_ready_i) || held_i);

  // ASSERTIONS
`ifndef SYNTHESIS
  `SY_ASSERT_KNOWN(count_known, count_q)
  `SY_ASSERT_NEVER(overrun, count_q == CNT_W'(DEPTH) && push_i)
  `SY_ASSERT(valid_matches_count, queue_q[0].valid == (count_q != '0))
  `SY_ASSERT(output_held_under_stall,
             pkt_o.valid && !pkt_ready_i && !flush |=> pkt_o.valid && $stable(pkt_o))
  `SY_ASSERT(sequence_dense,
             pop && queue_q[1].valid |-> queue_q[1].seq == queue_q[0].seq + SEQ_W'(1))
  `SY_ASSERT(issued_tracks_ex1, issued_in_ex_q |-> ex_valid_i && ex_seq_i == issued_seq_q)
  `SY_ASSERT(entry_is_resume, redirect_i.valid && redirect_i.vec |-> entry_pc_o == resume_pc_o)
`endif

endmodule
