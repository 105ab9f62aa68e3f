// Drain bounds of the vector queue and the vector load-store unit, read at the signals between them.
module tb_vdrain_checks
  import sy_pkg::*;
#(
    parameter int unsigned VLEN        = 128,
    parameter int unsigned DTCM_BANKS  = 8,
    parameter bit          PACKET_COVER = 1'b0,
    parameter bit          FULL_COVER = 1'b0,
    localparam int unsigned VBYTES = VLEN / 8,
    localparam int unsigned PACKET_MAX = 2 * VBYTES + 2  // bank cycles of one packet at most
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  vq_full_i,
    input logic                  head_valid_i,
    input logic                  pop_i,
    input logic                  head_vls_i,    // the head holds a live load-store op
    input logic                  vls_issue_i,
    input logic                  vls_ready_i,
    input logic [DTCM_BANKS-1:0] v_req_i,
    input logic                  v_gnt_i
);

  // BANK CYCLES
  // A cycle in which the load-store unit holds a packet and is not waiting
  // for a bank grant moves the packet on, whether it is granted, makes no
  // access or selects the rows of a strided op.
  localparam int unsigned COUNT_W = $clog2(PACKET_MAX + 2);

  logic               bank_waits;
  logic               packet_held;
  logic               packet_moves;
  logic               full_moves;
  logic [COUNT_W-1:0] packet_count_q;
  logic [COUNT_W-1:0] full_count_q;

  assign bank_waits   = v_req_i != '0 && !v_gnt_i;
  assign packet_held  = !vls_ready_i;
  assign packet_moves = packet_held && !bank_waits;
  assign full_moves   = vq_full_i && !bank_waits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_count_q <= '0;
      full_count_q   <= '0;
    end else begin
      if (vls_issue_i && vls_ready_i) packet_count_q <= '0;
      else if (packet_moves && packet_count_q != '1) packet_count_q <= packet_count_q + 1'b1;
      if (!vq_full_i) full_count_q <= '0;
      else if (full_moves && full_count_q != '1) full_count_q <= full_count_q + 1'b1;
    end
  end

  // BOUNDS
  // The last bank cycle of a packet raises ready, so a packet is held for at
  // most one cycle fewer than it has bank cycles.
  vls_packet_cycles : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       !(packet_moves && packet_count_q >= COUNT_W'(PACKET_MAX - 1)))
    else $error("vector load-store packet held for more than %0d bank cycles", PACKET_MAX - 1);

  // The head waits for nothing but the load-store unit, because no vector
  // unit interlocks on its operands.
  vq_head_issues : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    pop_i == (head_valid_i && vls_ready_i))
    else $error("vector queue head not popped exactly when the load-store unit was ready");

  vls_issue_with_pop : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                        vls_issue_i == (pop_i && head_vls_i))
    else $error("vector load-store issue without its queue entry");

  // The queue fills at the earliest in the second cycle of the packet in V1,
  // because a push into the last free entry and a pop in one cycle leave it
  // one short of full.
  vq_full_cycles : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    !(full_moves && full_count_q >= COUNT_W'(PACKET_MAX - 1)))
    else $error("vector queue full for more than %0d bank cycles", PACKET_MAX - 1);

  // REACHED BOUNDS
  if (PACKET_COVER) begin : g_packet_cover
    vls_packet_cycles_reached : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                                packet_moves &&
                                                packet_count_q == COUNT_W'(PACKET_MAX - 2));
  end

  if (FULL_COVER) begin : g_full_cover
    vq_full_cycles_reached : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                             full_moves && full_count_q == COUNT_W'(PACKET_MAX - 2));
  end

endmodule

// The gate-level twin renames the RTL top, whose signals these checks read.
`ifndef SY_RTL_TOP
`define SY_RTL_TOP sy_dsp
`endif

`ifndef FORMAL
bind `SY_RTL_TOP tb_vdrain_checks #(
    .VLEN      (VLEN),
    .DTCM_BANKS(DTCM_BANKS)
) u_vdrain_checks (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .vq_full_i   (vq_full),
    .head_valid_i(vq_head_valid),
    .pop_i       (vq_pop),
    .head_vls_i  (vq_head.vls[0].live || vq_head.vls[1].live),
    .vls_issue_i (vls_issue),
    .vls_ready_i (vls_ready),
    .v_req_i     (vbank_req),
    .v_gnt_i     (vbank_gnt)
);
`endif
