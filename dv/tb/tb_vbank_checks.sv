// DTCM grant bound of the vector side, read at the ports of sy_dtcm.
module tb_vbank_checks
  import sy_pkg::*;
#(
    parameter int unsigned DTCM_BANKS  = 8,
    parameter int unsigned DTCM_BANK_W = 32,
    parameter int unsigned WAIT_MAX    = 3,
    parameter bit          WAIT_COVER  = 1'b0,
    localparam int unsigned OFF_W = $clog2(DTCM_BANK_W / 8),
    localparam int unsigned SEL_W = $clog2(DTCM_BANKS)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input sdtcm_req_t            s_req_i,
    input logic [DTCM_BANKS-1:0] v_req_i,
    input logic                  v_gnt_i
);

  // WAIT COUNTER
  // Consecutive cycles in which the vector beat asks and is not granted while
  // the scalar side asks for none of its banks. A scalar request on one of
  // them restarts the count, because the scalar side beats the vector side.
  localparam int unsigned WAIT_W = 4;

  logic              vector_waits;
  logic              scalar_on_beat;
  logic [WAIT_W-1:0] wait_q;

  assign vector_waits   = v_req_i != '0 && !v_gnt_i;
  assign scalar_on_beat = s_req_i.req && v_req_i[s_req_i.addr[OFF_W+:SEL_W]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!vector_waits || scalar_on_beat) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // BOUND
  vbank_wait : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                !(vector_waits && !scalar_on_beat && wait_q >= WAIT_W'(WAIT_MAX)))
    else $error("DTCM vector beat waited more than %0d cycles clear of scalar requests", WAIT_MAX);

  // REACHED BOUND
  if (WAIT_COVER) begin : g_cover
    vbank_wait_reached : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                         vector_waits && !scalar_on_beat &&
                                         wait_q == WAIT_W'(WAIT_MAX - 1));
  end

`ifndef FORMAL
  // VECTOR RULE
  // The prover assumes this one.
  vbank_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                vector_waits |=> $stable(v_req_i))
    else $error("DTCM vector beat changed its banks before the grant");
`endif

endmodule

`ifndef FORMAL
bind sy_dtcm tb_vbank_checks #(
    .DTCM_BANKS (DTCM_BANKS),
    .DTCM_BANK_W(DTCM_BANK_W)
) u_vbank_checks (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .s_req_i(s_req_i),
    .v_req_i(v_req_i),
    .v_gnt_i(v_gnt_o)
);
`endif
