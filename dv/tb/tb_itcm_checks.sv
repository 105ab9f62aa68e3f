// ITCM grant bounds between fetch and DMA, read at the ports of sy_fetch_itcm.
module tb_itcm_checks
  import sy_pkg::*;
#(
    parameter int unsigned ITCM_BYTES     = 32768,
    parameter int unsigned DMA_WAIT_MAX   = 2,
    parameter int unsigned FETCH_WAIT_MAX = 3,
    parameter bit          DMA_COVER      = 1'b0,
    parameter bit          FETCH_COVER    = 1'b0
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     fetch_req_i,
    input logic     fetch_gnt_i,
    input dma_req_t dma_req_i,
    input logic     dma_gnt_i
);

  // WAIT COUNTERS
  // Consecutive cycles in which a requester asks and is not granted,
  // saturating above both bounds.
  localparam int unsigned WAIT_W = 4;

  logic              dma_waits;
  logic              fetch_waits;
  logic [WAIT_W-1:0] dma_wait_q;
  logic [WAIT_W-1:0] fetch_wait_q;

  assign dma_waits   = dma_req_i.req && !dma_gnt_i;
  assign fetch_waits = fetch_req_i && !fetch_gnt_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dma_wait_q   <= '0;
      fetch_wait_q <= '0;
    end else begin
      if (!dma_waits) dma_wait_q <= '0;
      else if (dma_wait_q != '1) dma_wait_q <= dma_wait_q + 1'b1;
      if (!fetch_waits) fetch_wait_q <= '0;
      else if (fetch_wait_q != '1) fetch_wait_q <= fetch_wait_q + 1'b1;
    end
  end

  // BOUNDS
  itcm_dma_wait : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   !(dma_waits && dma_wait_q >= WAIT_W'(DMA_WAIT_MAX)))
    else $error("ITCM DMA request waited more than %0d cycles", DMA_WAIT_MAX);

  itcm_fetch_wait : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                     !(fetch_waits && fetch_wait_q >= WAIT_W'(FETCH_WAIT_MAX)))
    else $error("ITCM fetch request waited more than %0d cycles", FETCH_WAIT_MAX);

  // Both banks serve the fetch, so a granted fetch leaves no bank for a DMA beat.
  itcm_one_grant : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    !(fetch_req_i && fetch_gnt_i && dma_req_i.req && dma_gnt_i))
    else $error("ITCM granted fetch and DMA in one cycle");

  // REACHED BOUNDS
  // The prover covers these to show that neither bound can be lowered.
  if (DMA_COVER) begin : g_dma_cover
    itcm_dma_wait_reached : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                            dma_waits && dma_wait_q == WAIT_W'(DMA_WAIT_MAX - 1));
  end

  if (FETCH_COVER) begin : g_fetch_cover
    itcm_fetch_wait_reached : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                              fetch_waits && fetch_wait_q == WAIT_W'(FETCH_WAIT_MAX - 1));
  end

`ifndef FORMAL
  // DMA RULES
  // The prover assumes these.
  itcm_dma_form : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   !dma_req_i.req || (dma_req_i.addr < XLEN'(ITCM_BYTES) &&
                                                      dma_req_i.addr[$clog2(DMA_STRB_W)-1:0] == '0))
    else $error("ITCM DMA beat outside the ITCM or not 16-byte aligned");

  itcm_dma_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   dma_waits |=> $stable(dma_req_i))
    else $error("ITCM DMA request changed before its grant");
`endif

endmodule

`ifndef FORMAL
bind sy_fetch_itcm tb_itcm_checks #(
    .ITCM_BYTES(ITCM_BYTES)
) u_itcm_checks (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .fetch_req_i(fetch_req_i),
    .fetch_gnt_i(fetch_gnt_o),
    .dma_req_i  (dma_req_i),
    .dma_gnt_i  (dma_gnt_o)
);
`endif
