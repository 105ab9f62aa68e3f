// DTCM arbitration under the prover, with the requesters held to the interface rules.
module sy_dtcm_env
  import sy_pkg::*;
#(
    parameter int unsigned DTCM_BYTES = 128,
    parameter int unsigned DTCM_BANKS = 4,
    parameter int unsigned DTCM_BANK_W = 64,
    parameter bit          FULL_LOAD = 1'b1,  // scalar and vector request every cycle
    parameter bit          NO_SCALAR = 1'b0,  // the scalar side never asks
    parameter bit          VECTOR_BOUND = 1'b0,  // hold vector beats and bound their wait
    parameter int unsigned WAIT_MAX = 3,
    localparam int unsigned BANK_BYTES = DTCM_BANK_W / 8,
    localparam int unsigned ROW_W = $clog2(DTCM_BYTES) - $clog2(DTCM_BANKS * BANK_BYTES)
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input sdtcm_req_t                              s_req,
    input logic [DTCM_BANKS-1:0]                   v_req,
    input logic [DTCM_BANKS-1:0]                   v_we,
    input logic [DTCM_BANKS-1:0][      ROW_W-1:0] v_row,
    input logic [DTCM_BANKS-1:0][DTCM_BANK_W-1:0] v_wdata,
    input logic [DTCM_BANKS-1:0][ BANK_BYTES-1:0] v_be,
    input dma_req_t                                dma_wr_req,
    input dma_req_t                                dma_rd_req
);

  logic                   s_gnt;
  logic                   v_gnt;
  logic                   dma_wr_gnt;
  logic                   dma_rd_gnt;
  logic [      ROW_W-1:0] v_row_array  [DTCM_BANKS];
  logic [DTCM_BANK_W-1:0] v_wdata_array[DTCM_BANKS];
  logic [ BANK_BYTES-1:0] v_be_array   [DTCM_BANKS];

  for (genvar b = 0; b < DTCM_BANKS; b++) begin : g_vector
    assign v_row_array[b]   = v_row[b];
    assign v_wdata_array[b] = v_wdata[b];
    assign v_be_array[b]    = v_be[b];
  end

  // RESET
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  ResetFirst : assume property (@(posedge clk_i) !first_q || !rst_ni);

  // SCALAR RULES
  // A scalar access is a naturally aligned word or part of one inside the
  // DTCM, and it is held unchanged until granted.
  logic s_waiting_q;
  sdtcm_req_t s_req_q;

  always_ff @(posedge clk_i) begin
    s_waiting_q <= rst_ni && s_req.req && !s_gnt;
    s_req_q     <= s_req;
  end

  ScalarInRange : assume property (@(posedge clk_i)
      !s_req.req || (s_req.addr < XLEN'(DTCM_BYTES) &&
                     (s_req.be & ((4'b0001 << s_req.addr[1:0]) - 4'b0001)) == '0));

  ScalarHeld : assume property (@(posedge clk_i) !rst_ni || !s_waiting_q || s_req == s_req_q);

  if (NO_SCALAR) begin : g_no_scalar
    ScalarSilent : assume property (@(posedge clk_i) !s_req.req);
  end

  // VECTOR RULE
  // For the vector bound a bank beat keeps its set of banks until it is
  // granted. Rows, data and byte enables stay free.
  if (VECTOR_BOUND) begin : g_vector_held
    logic                  v_waiting_q;
    logic [DTCM_BANKS-1:0] v_req_q;

    always_ff @(posedge clk_i) begin
      v_waiting_q <= rst_ni && v_req != '0 && !v_gnt;
      v_req_q     <= v_req;
    end

    VectorHeld : assume property (@(posedge clk_i) !rst_ni || !v_waiting_q || v_req == v_req_q);
  end

  // DMA RULES
  // Each path offers aligned beats inside the DTCM and holds a beat until
  // it is granted.
  logic     dma_wr_waiting_q;
  logic     dma_rd_waiting_q;
  dma_req_t dma_wr_req_q;
  dma_req_t dma_rd_req_q;

  always_ff @(posedge clk_i) begin
    dma_wr_waiting_q <= rst_ni && dma_wr_req.req && !dma_wr_gnt;
    dma_rd_waiting_q <= rst_ni && dma_rd_req.req && !dma_rd_gnt;
    dma_wr_req_q     <= dma_wr_req;
    dma_rd_req_q     <= dma_rd_req;
  end

  DmaWriteForm : assume property (@(posedge clk_i)
      !dma_wr_req.req || (dma_wr_req.we && dma_wr_req.addr < XLEN'(DTCM_BYTES) &&
                          dma_wr_req.addr[$clog2(DMA_STRB_W)-1:0] == '0));

  DmaReadForm : assume property (@(posedge clk_i)
      !dma_rd_req.req || (!dma_rd_req.we && dma_rd_req.addr < XLEN'(DTCM_BYTES) &&
                          dma_rd_req.addr[$clog2(DMA_STRB_W)-1:0] == '0));

  DmaWriteHeld : assume property (@(posedge clk_i)
      !rst_ni || !dma_wr_waiting_q || dma_wr_req == dma_wr_req_q);

  DmaReadHeld : assume property (@(posedge clk_i)
      !rst_ni || !dma_rd_waiting_q || dma_rd_req == dma_rd_req_q);

  // CORE LOAD
  // Under full load the scalar side asks in every cycle and the vector
  // packet asks for every bank in every cycle. Partial writes, and with
  // them merge cycles, stay free on both.
  if (FULL_LOAD) begin : g_full_load
    ScalarEveryCycle : assume property (@(posedge clk_i) !rst_ni || s_req.req);
    VectorEveryBank : assume property (@(posedge clk_i) !rst_ni || v_req == '1);
  end

  // DEVICE
  sy_dtcm #(
      .DTCM_BYTES (DTCM_BYTES),
      .DTCM_BANKS (DTCM_BANKS),
      .DTCM_BANK_W(DTCM_BANK_W),
      .VLEN       (128)
  ) u_dtcm (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .s_req_i       (s_req),
      .s_gnt_o       (s_gnt),
      .s_rdata_o     (),
      .v_req_i       (v_req),
      .v_we_i        (v_we),
      .v_row_i       (v_row_array),
      .v_wdata_i     (v_wdata_array),
      .v_be_i        (v_be_array),
      .v_seq_i       ('0),
      .v_gnt_o       (v_gnt),
      .v_rdata_o     (),
      .dma_wr_req_i  (dma_wr_req),
      .dma_wr_gnt_o  (dma_wr_gnt),
      .dma_rd_req_i  (dma_rd_req),
      .dma_rd_gnt_o  (dma_rd_gnt),
      .dma_rvalid_o  (),
      .dma_rdata_o   (),
      .trc_mem_we_o  (),
      .trc_mem_addr_o(),
      .trc_mem_data_o(),
      .trc_mem_be_o  (),
      .trc_mem_seq_o (),
      .idle_o        ()
  );

  // VECTOR BOUND
  if (VECTOR_BOUND) begin : g_vector_bound
    tb_vbank_checks #(
        .DTCM_BANKS (DTCM_BANKS),
        .DTCM_BANK_W(DTCM_BANK_W),
        .WAIT_MAX   (WAIT_MAX),
        .WAIT_COVER (1'b1)
    ) u_checks (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .s_req_i(s_req),
        .v_req_i(v_req),
        .v_gnt_i(v_gnt)
    );
  end

endmodule
