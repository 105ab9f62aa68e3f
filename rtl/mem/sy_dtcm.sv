// Data TCM: interleaved banks with per-bank arbitration between scalar, vector and DMA.
`include "sy_assert.svh"

module sy_dtcm
  import sy_pkg::*;
#(
    parameter int unsigned DTCM_BYTES = 65536,
    parameter int unsigned DTCM_BANKS = 8,
    parameter int unsigned DTCM_BANK_W = 32,
    parameter int unsigned VLEN = 128,
    localparam int unsigned BANK_BYTES = DTCM_BANK_W / 8,
    localparam int unsigned OFF_W = $clog2(BANK_BYTES),
    localparam int unsigned SEL_W = $clog2(DTCM_BANKS),
    localparam int unsigned POS_W = OFF_W + SEL_W,
    localparam int unsigned ADDR_W = $clog2(DTCM_BYTES),
    localparam int unsigned ROW_W = ADDR_W - POS_W
) (
    input logic clk_i,
    input logic rst_ni,

    // scalar load-store
    input  sdtcm_req_t            s_req_i,
    output logic                  s_gnt_o,
    output logic       [XLEN-1:0] s_rdata_o,

    // vector load-store, one packet cycle at a time
    input  logic [ DTCM_BANKS-1:0] v_req_i,
    input  logic [ DTCM_BANKS-1:0] v_we_i,
    input  logic [      ROW_W-1:0] v_row_i  [DTCM_BANKS],
    input  logic [DTCM_BANK_W-1:0] v_wdata_i[DTCM_BANKS],
    input  logic [ BANK_BYTES-1:0] v_be_i   [DTCM_BANKS],
    input  logic [      SEQ_W-1:0] v_seq_i,
    output logic                   v_gnt_o,                // every requested bank at once
    output logic [DTCM_BANK_W-1:0] v_rdata_o[DTCM_BANKS],

    // DMA, one beat per request, held until granted
    input  dma_req_t                  dma_req_i,
    output logic                      dma_gnt_o,
    output logic                      dma_rvalid_o,
    output logic     [DMA_DATA_W-1:0] dma_rdata_o,

    // core writes at grant
    output logic                   trc_mem_we_o  [DTCM_BANKS],
    output logic [       XLEN-1:0] trc_mem_addr_o[DTCM_BANKS],
    output logic [DTCM_BANK_W-1:0] trc_mem_data_o[DTCM_BANKS],
    output logic [ BANK_BYTES-1:0] trc_mem_be_o  [DTCM_BANKS],
    output logic [      SEQ_W-1:0] trc_mem_seq_o [DTCM_BANKS],

    output logic idle_o
);

  localparam int unsigned ROWS = 2 ** ROW_W;
  localparam int unsigned WORDS = DTCM_BANK_W / XLEN;  // scalar words per bank word
  localparam int unsigned WORD_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int unsigned LANES = DMA_DATA_W / DTCM_BANK_W;  // bank words per DMA beat
  localparam int unsigned BEAT_LANE_W = (LANES > 1) ? $clog2(LANES) : 1;

  // PARAMETER CHECKS
  if (2 ** ADDR_W != DTCM_BYTES || 2 ** SEL_W != DTCM_BANKS || 2 ** OFF_W != BANK_BYTES)
  begin : g_bad_geometry
    $fatal(1, "sy_dtcm: size, bank count and bank width must be powers of two");
  end
  if (DTCM_BANK_W < XLEN || DTCM_BANK_W > DMA_DATA_W) begin : g_bad_width
    $fatal(1, "sy_dtcm: bank width must lie between the scalar word and the DMA beat");
  end
  if (VLEN / 8 >= DTCM_BANKS * BANK_BYTES) begin : g_bad_stripe
    $fatal(1, "sy_dtcm: a vector must touch every bank at most once");
  end

  // ARBITRATION STATE
  logic [ DTCM_BANKS-1:0] busy;
  logic [ DTCM_BANKS-1:0] s_hit;
  logic [ DTCM_BANKS-1:0] d_hit;
  logic [ DTCM_BANKS-1:0] dma_first_q;  // DMA wins the next contention
  logic [ DTCM_BANKS-1:0] dma_first_d;
  logic [ DTCM_BANKS-1:0] v_ok;
  logic [ DTCM_BANKS-1:0] s_win;
  logic [ DTCM_BANKS-1:0] v_win;
  logic [ DTCM_BANKS-1:0] d_win;
  logic [ DTCM_BANKS-1:0] core_win;
  logic                   v_gnt;

  // REQUEST DECODE
  logic [      SEL_W-1:0] s_bank;
  logic [      ROW_W-1:0] s_row;
  logic [DTCM_BANK_W-1:0] s_wdata;
  logic [ BANK_BYTES-1:0] s_be;
  logic [     WORD_W-1:0] s_word;

  logic [      SEL_W-1:0] d_bank;
  logic [      ROW_W-1:0] d_row;
  logic [DTCM_BANK_W-1:0] d_wdata;
  logic [ BANK_BYTES-1:0] d_be;
  logic [BEAT_LANE_W-1:0] d_lane;
  logic [ ADDR_W-1:OFF_W] d_word;  // bank word address of the current lane

  assign s_bank = s_req_i.addr[OFF_W+:SEL_W];
  assign s_row  = s_req_i.addr[POS_W+:ROW_W];
  assign d_bank = d_word[OFF_W+:SEL_W];
  assign d_row  = d_word[POS_W+:ROW_W];

  if (WORDS > 1) begin : g_scalar_lanes
    assign s_word = s_req_i.addr[OFF_W-1:2];
  end else begin : g_scalar_full
    assign s_word = '0;
  end

  always_comb begin
    s_wdata = {WORDS{s_req_i.wdata}};
    s_be = '0;
    s_be[s_word*4+:4] = s_req_i.be;
  end

  // DMA BEAT SPLIT
  // A beat wider than a bank goes out as one bank word per grant, lowest lane
  // first. Lanes without a strobe are skipped, and the beat is granted with its
  // last lane. A read names the bytes it wants in be.
  logic [LANES-1:0] d_need;
  logic [LANES-1:0] d_done_q;
  logic [LANES-1:0] d_left;
  logic [LANES-1:0] d_cur;
  logic             d_req;
  logic             d_beat_gnt;
  for (genvar l = 0; l < LANES; l++) begin : g_need
    assign d_need[l] = (dma_req_i.be[l*BANK_BYTES+:BANK_BYTES] != '0) ||
        (!dma_req_i.we && dma_req_i.be == '0);
  end

  assign d_left = d_need & ~d_done_q;
  assign d_cur  = d_left & (~d_left + LANES'(1));
  assign d_req  = dma_req_i.req && d_left != '0;

  always_comb begin
    d_lane = '0;
    for (int l = 0; l < LANES; l++) begin
      if (d_cur[l]) begin
        d_lane = BEAT_LANE_W'(l);
      end
    end
  end

  if (LANES > 1) begin : g_dma_lanes
    assign d_word = {dma_req_i.addr[ADDR_W-1:$clog2(DMA_STRB_W)], d_lane};
  end else begin : g_dma_full
    assign d_word = dma_req_i.addr[ADDR_W-1:OFF_W];
  end

  assign d_beat_gnt = dma_req_i.req && (d_left == '0 || (d_win != '0 && (d_left & ~d_cur) == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_done_q <= '0;
    end else if (d_beat_gnt) begin
      d_done_q <= '0;
    end else if (d_win != '0) begin
      d_done_q <= d_done_q | d_cur;
    end
  end

  assign d_wdata = dma_req_i.wdata[d_lane*DTCM_BANK_W+:DTCM_BANK_W];
  assign d_be = dma_req_i.be[d_lane*BANK_BYTES+:BANK_BYTES];

  // ARBITRATION
  // Scalar beats vector, core and DMA alternate on contention, and a bank in
  // its merge cycle grants nobody. The vector packet takes all its banks or none.

  for (genvar b = 0; b < DTCM_BANKS; b++) begin : g_arb
    assign s_hit[b] = s_req_i.req && (s_bank == SEL_W'(b));
    assign d_hit[b] = d_req && (d_bank == SEL_W'(b));
    assign v_ok[b] = !busy[b] && !s_hit[b] && !(d_hit[b] && dma_first_q[b]);
    assign s_win[b] = s_hit[b] && !busy[b] && !(d_hit[b] && dma_first_q[b]);
    assign v_win[b] = v_req_i[b] && v_gnt;
    assign core_win[b] = s_win[b] || v_win[b];
    assign d_win[b] = d_hit[b] && !busy[b] && !core_win[b];

    always_comb begin
      dma_first_d[b] = dma_first_q[b];
      if (d_win[b]) begin
        dma_first_d[b] = 1'b0;
      end else if (core_win[b] && d_hit[b]) begin
        dma_first_d[b] = 1'b1;
      end
    end
  end

  assign v_gnt = (v_req_i != '0) && ((v_req_i & ~v_ok) == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dma_first_q <= '0;
    end else begin
      dma_first_q <= dma_first_d;
    end
  end

  assign s_gnt_o   = |s_win;
  assign v_gnt_o   = v_gnt;
  assign dma_gnt_o = d_beat_gnt;

  // BANKS
  logic [DTCM_BANK_W-1:0] bank_rdata[DTCM_BANKS];

  for (genvar b = 0; b < DTCM_BANKS; b++) begin : g_bank
    logic                   req;
    logic                   we;
    logic [      ROW_W-1:0] row;
    logic [DTCM_BANK_W-1:0] wdata;
    logic [ BANK_BYTES-1:0] be;

    always_comb begin
      req   = s_win[b] || v_win[b] || d_win[b];
      we    = v_we_i[b];
      row   = v_row_i[b];
      wdata = v_wdata_i[b];
      be    = v_be_i[b];
      if (s_win[b]) begin
        we    = s_req_i.we;
        row   = s_row;
        wdata = s_wdata;
        be    = s_be;
      end else if (d_win[b]) begin
        we    = dma_req_i.we;
        row   = d_row;
        wdata = d_wdata;
        be    = d_be;
      end
    end

    sy_tcm_bank #(
        .ROWS (ROWS),
        .WIDTH(DTCM_BANK_W)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req),
        .we_i   (we),
        .row_i  (row),
        .wdata_i(wdata),
        .be_i   (be),
        .busy_o (busy[b]),
        .rdata_o(bank_rdata[b])
    );

    // TRACE
    assign trc_mem_we_o[b]   = (s_win[b] && s_req_i.we) || (v_win[b] && v_we_i[b]);
    assign trc_mem_addr_o[b] = XLEN'({row, SEL_W'(b), OFF_W'(0)});
    assign trc_mem_data_o[b] = wdata;
    assign trc_mem_be_o[b]   = be;
    assign trc_mem_seq_o[b]  = s_win[b] ? s_req_i.seq : v_seq_i;

    assign v_rdata_o[b]      = bank_rdata[b];
  end

  // READ RETURN
  logic                   s_rd_q;
  logic [      SEL_W-1:0] s_rd_bank_q;
  logic [     WORD_W-1:0] s_rd_word_q;
  logic                   d_rd_q;
  logic                   d_rd_last_q;
  logic [      SEL_W-1:0] d_rd_bank_q;
  logic [BEAT_LANE_W-1:0] d_rd_lane_q;
  logic [ DMA_DATA_W-1:0] d_beat_q;
  logic [ DMA_DATA_W-1:0] d_beat;
  logic [DTCM_BANK_W-1:0] s_rd_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_rd_q <= 1'b0;
      d_rd_q <= 1'b0;
      d_rd_last_q <= 1'b0;
    end else begin
      s_rd_q <= s_gnt_o && !s_req_i.we;
      d_rd_q <= d_win != '0 && !dma_req_i.we;
      d_rd_last_q <= d_beat_gnt && !dma_req_i.we;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_gnt_o && !s_req_i.we) begin
      s_rd_bank_q <= s_bank;
      s_rd_word_q <= s_word;
    end
    if (d_win != '0 && !dma_req_i.we) begin
      d_rd_bank_q <= d_bank;
      d_rd_lane_q <= d_lane;
    end
    if (d_rd_q) begin
      d_beat_q <= d_beat;
    end
  end

  always_comb begin
    d_beat = d_beat_q;
    if (d_rd_q) begin
      d_beat[d_rd_lane_q*DTCM_BANK_W+:DTCM_BANK_W] = bank_rdata[d_rd_bank_q];
    end
  end

  assign s_rd_line    = bank_rdata[s_rd_bank_q];
  assign s_rdata_o    = s_rd_line[s_rd_word_q*XLEN+:XLEN];
  assign dma_rvalid_o = d_rd_last_q;
  assign dma_rdata_o  = d_beat;

  assign idle_o       = (busy == '0) && !s_rd_q && !d_rd_q && d_done_q == '0;

  // ASSERTIONS
  // The assertions disable on rst_ni, which Verilator reads as a synchronous use
  // of the asynchronous reset.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  logic [2:0] dma_wait_q;
  logic [2:0] s_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dma_wait_q <= '0;
      s_wait_q   <= '0;
    end else begin
      dma_wait_q <= (d_req && d_win == '0) ? dma_wait_q + 3'd1 : 3'd0;
      s_wait_q   <= (s_req_i.req && !s_gnt_o) ? s_wait_q + 3'd1 : 3'd0;
    end
  end

  // Bounds: a DMA request is granted within 4 cycles, a scalar one waits at most 3.
  dma_grant_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) not ((d_req && d_win == '0) [* 4]))
  else $error("%m: dma_grant_bound");

  scalar_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) not ((s_req_i.req && !s_gnt_o) [* 4]))
  else $error("%m: scalar_wait_bound");

  dma_wait_formal :
  assert property (@(posedge clk_i) !rst_ni || dma_wait_q <= 3'd3)
  else $error("%m: dma_wait_formal");

  scalar_wait_formal :
  assert property (@(posedge clk_i) !rst_ni || s_wait_q <= 3'd3)
  else $error("%m: scalar_wait_formal");

  `SY_ASSERT_NEVER(two_winners,
                   (s_win & v_win) != '0 || (s_win & d_win) != '0 || (v_win & d_win) != '0)
  `SY_ASSERT_NEVER(grant_in_merge, (busy & (s_win | v_win | d_win)) != '0)
  `SY_ASSERT(scalar_in_range, s_req_i.req |-> s_req_i.addr < XLEN'(DTCM_BYTES))
  `SY_ASSERT(scalar_aligned, s_req_i.req |-> s_req_i.addr[1:0] == 2'b00)
  `SY_ASSERT(dma_in_range, dma_req_i.req |-> dma_req_i.addr < XLEN'(DTCM_BYTES))
  `SY_ASSERT(dma_beat_aligned, dma_req_i.req |-> dma_req_i.addr[$clog2(DMA_STRB_W)-1:0] == '0)
  `SY_ASSERT(dma_request_held, dma_req_i.req && !dma_gnt_o |=> dma_req_i.req && $stable(dma_req_i))
  `SY_ASSERT_KNOWN(requests_known, {s_req_i.req, dma_req_i.req, v_req_i})
`endif

endmodule
