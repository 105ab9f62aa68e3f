// ITCM arbitration between fetch and DMA under the prover.
module sy_itcm_env
  import sy_pkg::*;
#(
    parameter int unsigned ISSUE_W = 4,
    parameter int unsigned ITCM_BYTES = 128,
    parameter bit          FULL_FETCH = 1'b0,  // fetch requests every cycle
    parameter bit          FULL_DMA = 1'b0,    // a DMA beat is offered every cycle
    localparam int unsigned LINE_BYTES = ISSUE_W * OP_BYTES,
    localparam int unsigned LINE_AW = $clog2(ITCM_BYTES / LINE_BYTES)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               fetch_req,
    input logic [LINE_AW-1:0] fetch_line,
    input dma_req_t           dma_req
);

  logic fetch_gnt;
  logic dma_gnt;

  // RESET
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  ResetFirst : assume property (@(posedge clk_i) !first_q || !rst_ni);

  // DMA RULES
  // A beat is 16-byte aligned inside the ITCM and held unchanged until it is
  // granted. Direction, data and strobes are free.
  logic     dma_waiting_q;
  dma_req_t dma_req_q;

  always_ff @(posedge clk_i) begin
    dma_waiting_q <= rst_ni && dma_req.req && !dma_gnt;
    dma_req_q     <= dma_req;
  end

  DmaForm : assume property (@(posedge clk_i)
      !dma_req.req || (dma_req.addr < XLEN'(ITCM_BYTES) &&
                       dma_req.addr[$clog2(DMA_STRB_W)-1:0] == '0));

  DmaHeld : assume property (@(posedge clk_i) !rst_ni || !dma_waiting_q || dma_req == dma_req_q);

  // LOAD
  if (FULL_FETCH) begin : g_full_fetch
    FetchEveryCycle : assume property (@(posedge clk_i) !rst_ni || fetch_req);
  end

  if (FULL_DMA) begin : g_full_dma
    DmaEveryCycle : assume property (@(posedge clk_i) !rst_ni || dma_req.req);
  end

  // DEVICE
  sy_fetch_itcm #(
      .ISSUE_W   (ISSUE_W),
      .ITCM_BYTES(ITCM_BYTES)
  ) u_itcm (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fetch_req_i  (fetch_req),
      .fetch_line_i (fetch_line),
      .fetch_row_i  (fetch_line[LINE_AW-1:1] + (LINE_AW - 1)'(fetch_line[0])),
      .fetch_gnt_o  (fetch_gnt),
      .first_line_o (),
      .second_line_o(),
      .dma_req_i    (dma_req),
      .dma_gnt_o    (dma_gnt),
      .dma_rvalid_o (),
      .dma_rdata_o  (),
      .dma_write_o  ()
  );

  // BOUNDS
  // Under full fetch load the fetch bound is proved but not reached, so it is
  // covered only under the other loads.
  tb_itcm_checks #(
      .DMA_COVER  (1'b1),
      .FETCH_COVER(!FULL_FETCH)
  ) u_checks (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .fetch_req_i(fetch_req),
      .fetch_gnt_i(fetch_gnt),
      .dma_req_i  (dma_req),
      .dma_gnt_i  (dma_gnt)
  );

endmodule
