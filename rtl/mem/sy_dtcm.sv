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
    output logic                   v_gnt_o,                // last requested bank of the beat
    output logic [DTCM_BANK_W-1:0] v_rdata_o[DTCM_BANKS],

    // DMA beats, one write and one read path, each held until granted
    input  dma_req_t                  dma_wr_req_i,
    output logic                      dma_wr_gnt_o,
    input  dma_req_t                  dma_rd_req_i,
    output logic                      dma_rd_gnt_o,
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
  localparam int unsigned BEAT_WORDS = DMA_DATA_W / DTCM_BANK_W;  // bank words per DMA beat
  localparam int unsigned BEAT_SEL_W = $clog2(BEAT_WORDS);
  localparam int unsigned GROUPS = DTCM_BANKS / BEAT_WORDS;  // bank groups a beat can fall in
  localparam int unsigned GROUP_W = SEL_W - BEAT_SEL_W;
  localparam int unsigned PATHS = 2;
  localparam int unsigned WR = 0;
  localparam int unsigned RD = 1;

  // PARAMETER CHECKS
  if (2 ** ADDR_W != DTCM_BYTES || 2 ** SEL_W != DTCM_BANKS || 2 ** OFF_W != BANK_BYTES)
  begin : g_bad_geometry
    $fatal(1, "sy_dtcm: size, bank count and bank width must be powers of two");
  end
  if (DTCM_BANK_W < XLEN || DTCM_BANK_W > DMA_DATA_W) begin : g_bad_width
    $fatal(1, "sy_dtcm: bank width must lie between the scalar word and the DMA beat");
  end
  if (VLEN / 8 >= DTCM_BANKS * BANK_BYTES || GROUPS < 2) begin : g_bad_stripe
    $fatal(1, "sy_dtcm: a vector and a DMA beat must each fit in less than one bank row");
  end

  // ARBITRATION STATE
  logic [ DTCM_BANKS-1:0] busy;
  logic [ DTCM_BANKS-1:0] s_hit;
  logic [ DTCM_BANKS-1:0] d_hit;
  logic [ DTCM_BANKS-1:0] dma_first_q;  // DMA wins the next contention with the core
  logic [ DTCM_BANKS-1:0] dma_first_d;
  logic [ DTCM_BANKS-1:0] read_first_q;  // DMA read wins the next contention with the DMA write
  logic [ DTCM_BANKS-1:0] read_first_d;
  logic [ DTCM_BANKS-1:0] d_pick_read;
  logic [ DTCM_BANKS-1:0] v_ok;
  logic [ DTCM_BANKS-1:0] v_done_q;  // banks of the current vector beat already granted
  logic [ DTCM_BANKS-1:0] v_left;
  logic [ DTCM_BANKS-1:0] s_win;
  logic [ DTCM_BANKS-1:0] v_win;
  logic [ DTCM_BANKS-1:0] d_win;
  logic [ DTCM_BANKS-1:0] core_win;
  logic                   v_gnt;

  // SCALAR REQUEST DECODE
  logic [      SEL_W-1:0] s_bank;
  logic [      ROW_W-1:0] s_row;
  logic [DTCM_BANK_W-1:0] s_wdata;
  logic [ BANK_BYTES-1:0] s_be;
  logic [     WORD_W-1:0] s_word;

  assign s_bank = s_req_i.addr[OFF_W+:SEL_W];
  assign s_row  = s_req_i.addr[POS_W+:ROW_W];

  if (WORDS > 1) begin : g_scalar_lanes
    assign s_word = s_req_i.addr[OFF_W-1:$clog2(XLEN/8)];
  end else begin : g_scalar_full
    assign s_word = '0;
  end

  always_comb begin
    s_wdata = {WORDS{s_req_i.wdata}};
    s_be = '0;
    s_be[s_word*(XLEN/8)+:XLEN/8] = s_req_i.be;
  end

  // DMA BEAT SPLIT
  // A beat covers neighbouring banks of one row. Every bank word with a
  // strobe asks for its own bank and is granted on its own, and the beat is
  // granted together with its last word. Words without a strobe are skipped.
  dma_req_t                  d_req      [PATHS];
  logic     [BEAT_WORDS-1:0] d_need     [PATHS];
  logic     [BEAT_WORDS-1:0] d_done_q   [PATHS];
  logic     [BEAT_WORDS-1:0] d_left     [PATHS];
  logic     [BEAT_WORDS-1:0] d_take     [PATHS];  // words granted this cycle
  logic     [   GROUP_W-1:0] d_group    [PATHS];
  logic     [     ROW_W-1:0] d_row      [PATHS];
  logic     [DTCM_BANKS-1:0] d_path_hit [PATHS];
  logic     [DTCM_BANKS-1:0] d_path_win [PATHS];
  logic     [     PATHS-1:0] d_beat_gnt;

  assign d_req[WR] = dma_wr_req_i;
  assign d_req[RD] = dma_rd_req_i;

  for (genvar p = 0; p < PATHS; p++) begin : g_path
    assign d_group[p] = d_req[p].addr[OFF_W+BEAT_SEL_W+:GROUP_W];
    assign d_row[p]   = d_req[p].addr[POS_W+:ROW_W];

    for (genvar l = 0; l < BEAT_WORDS; l++) begin : g_word
      logic [GROUPS-1:0] won;

      for (genvar g = 0; g < GROUPS; g++) begin : g_group
        assign won[g] = d_path_win[p][g*BEAT_WORDS+l];
      end

      assign d_need[p][l] = d_req[p].be[l*BANK_BYTES+:BANK_BYTES] != '0;
      assign d_take[p][l] = won != '0;
    end

    for (genvar b = 0; b < DTCM_BANKS; b++) begin : g_bank
      assign d_path_hit[p][b] = d_req[p].req && d_left[p][b%BEAT_WORDS] &&
          d_group[p] == GROUP_W'(b / BEAT_WORDS);
    end

    assign d_left[p] = d_need[p] & ~d_done_q[p];
    assign d_beat_gnt[p] = d_req[p].req && (d_left[p] & ~d_take[p]) == '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        d_done_q[p] <= '0;
      end else if (d_beat_gnt[p]) begin
        d_done_q[p] <= '0;
      end else begin
        d_done_q[p] <= d_done_q[p] | d_take[p];
      end
    end
  end

  // ARBITRATION
  // Scalar beats vector, core and DMA alternate on contention, and a bank in
  // its merge cycle grants nobody. Each bank of a vector beat is granted on
  // its own, and the beat is granted with its last bank. The two DMA paths
  // first settle among themselves, so each bank sees one DMA requester, and
  // they take turns when both want the bank.
  for (genvar b = 0; b < DTCM_BANKS; b++) begin : g_arb
    assign s_hit[b] = s_req_i.req && (s_bank == SEL_W'(b));
    assign d_hit[b] = d_path_hit[WR][b] || d_path_hit[RD][b];
    assign d_pick_read[b] = d_path_hit[RD][b] && (!d_path_hit[WR][b] || read_first_q[b]);

    assign v_ok[b] = !busy[b] && !s_hit[b] && !(d_hit[b] && dma_first_q[b]);
    assign s_win[b] = s_hit[b] && !busy[b] && !(d_hit[b] && dma_first_q[b]);
    assign v_win[b] = v_left[b] && v_ok[b];
    assign core_win[b] = s_win[b] || v_win[b];
    assign d_win[b] = d_hit[b] && !busy[b] && !core_win[b];
    assign d_path_win[WR][b] = d_win[b] && !d_pick_read[b];
    assign d_path_win[RD][b] = d_win[b] && d_pick_read[b];

    always_comb begin
      dma_first_d[b] = dma_first_q[b];
      if (d_win[b]) begin
        dma_first_d[b] = 1'b0;
      end else if (core_win[b] && d_hit[b]) begin
        dma_first_d[b] = 1'b1;
      end
    end

    assign read_first_d[b] = d_win[b] ? !d_pick_read[b] : read_first_q[b];
  end

  assign v_left = v_req_i & ~v_done_q;
  assign v_gnt  = (v_req_i != '0) && ((v_left & ~v_win) == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dma_first_q  <= '0;
      read_first_q <= '0;
      v_done_q     <= '0;
    end else begin
      dma_first_q  <= dma_first_d;
      read_first_q <= read_first_d;
      v_done_q     <= v_gnt ? '0 : (v_done_q | v_win);
    end
  end

  assign s_gnt_o      = |s_win;
  assign v_gnt_o      = v_gnt;
  assign dma_wr_gnt_o = d_beat_gnt[WR];
  assign dma_rd_gnt_o = d_beat_gnt[RD];

  // BANKS
  logic [DTCM_BANK_W-1:0] bank_rdata[DTCM_BANKS];

  for (genvar b = 0; b < DTCM_BANKS; b++) begin : g_bank
    localparam int unsigned BEAT_WORD = b % BEAT_WORDS;

    logic                   req;
    logic                   we;
    logic [      ROW_W-1:0] row;
    logic [DTCM_BANK_W-1:0] wdata;
    logic [ BANK_BYTES-1:0] be;

    always_comb begin
      req   = s_win[b] || v_win[b] || d_win[b];
      we    = 1'b1;
      row   = d_row[WR];
      wdata = d_req[WR].wdata[BEAT_WORD*DTCM_BANK_W+:DTCM_BANK_W];
      be    = d_req[WR].be[BEAT_WORD*BANK_BYTES+:BANK_BYTES];
      if (s_win[b]) begin
        we    = s_req_i.we;
        row   = s_row;
        wdata = s_wdata;
        be    = s_be;
      end else if (d_pick_read[b]) begin
        we  = 1'b0;
        row = d_row[RD];
      end
      if (v_win[b]) begin
        we    = v_we_i[b];
        row   = v_row_i[b];
        wdata = v_wdata_i[b];
        be    = v_be_i[b];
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

  end

  // VECTOR READ RETURN
  // Banks of one beat may be read over several cycles. Those read early wait
  // in the beat register, and the last ones pass straight through, so the
  // load-store unit sees the whole beat in the cycle after its grant.
  logic [DTCM_BANKS-1:0] v_rd_q;  // banks whose vector read data arrives this cycle

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v_rd_q <= '0;
    end else begin
      v_rd_q <= v_win & ~v_we_i;
    end
  end

  for (genvar b = 0; b < DTCM_BANKS; b++) begin : g_vector_read
    logic [DTCM_BANK_W-1:0] held_q;

    always_ff @(posedge clk_i) begin
      if (v_rd_q[b]) begin
        held_q <= bank_rdata[b];
      end
    end

    assign v_rdata_o[b] = v_rd_q[b] ? bank_rdata[b] : held_q;
  end

  // SCALAR READ RETURN
  logic                   s_rd_q;
  logic [      SEL_W-1:0] s_rd_bank_q;
  // A bank of one scalar word never reads its word select.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [     WORD_W-1:0] s_rd_word_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DTCM_BANK_W-1:0] s_rd_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_rd_q <= 1'b0;
    end else begin
      s_rd_q <= s_gnt_o && !s_req_i.we;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_gnt_o && !s_req_i.we) begin
      s_rd_bank_q <= s_bank;
      s_rd_word_q <= s_word;
    end
  end

  assign s_rd_line = bank_rdata[s_rd_bank_q];

  if (WORDS > 1) begin : g_rd_word
    assign s_rdata_o = s_rd_line[s_rd_word_q*XLEN+:XLEN];
  end else begin : g_rd_whole
    assign s_rdata_o = s_rd_line;
  end

  // DMA READ RETURN
  // Words of one beat may arrive over several cycles. Those that came early
  // wait in the beat register, and the last ones pass straight through.
  logic [BEAT_WORDS-1:0] rd_lane_q;  // words whose bank data arrives this cycle
  logic [   GROUP_W-1:0] rd_group_q;
  logic                  rvalid_q;
  logic [DMA_DATA_W-1:0] rd_beat_q;
  logic [DMA_DATA_W-1:0] rd_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_lane_q <= '0;
      rvalid_q  <= 1'b0;
    end else begin
      rd_lane_q <= d_take[RD];
      rvalid_q  <= d_beat_gnt[RD];
    end
  end

  always_ff @(posedge clk_i) begin
    if (d_take[RD] != '0) begin
      rd_group_q <= d_group[RD];
    end
    if (rd_lane_q != '0) begin
      rd_beat_q <= rd_beat;
    end
  end

  for (genvar l = 0; l < BEAT_WORDS; l++) begin : g_read_word
    logic [DTCM_BANK_W-1:0] arrived;

    always_comb begin
      arrived = bank_rdata[l];
      for (int g = 1; g < GROUPS; g++) begin
        if (rd_group_q == GROUP_W'(g)) begin
          arrived = bank_rdata[g*BEAT_WORDS+l];
        end
      end
    end

    assign rd_beat[l*DTCM_BANK_W+:DTCM_BANK_W] =
        rd_lane_q[l] ? arrived : rd_beat_q[l*DTCM_BANK_W+:DTCM_BANK_W];
  end

  assign dma_rvalid_o = rvalid_q;
  assign dma_rdata_o = rd_beat;

  assign idle_o = (busy == '0) && !s_rd_q && rd_lane_q == '0 && !rvalid_q &&
      d_done_q[WR] == '0 && d_done_q[RD] == '0 && v_done_q == '0 && v_rd_q == '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Bounds, each written twice: as a sequence and as a counter for the prover.
  // The DMA requester of a bank waits at most 3 cycles, and so does a scalar
  // request. Either DMA path on its own waits at most 7, because the other
  // path can take one DMA turn ahead of it.
  logic [2:0] s_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_wait_q <= '0;
    end else begin
      s_wait_q <= (s_req_i.req && !s_gnt_o) ? s_wait_q + 3'd1 : 3'd0;
    end
  end

`ifndef FORMAL
  scalar_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) not ((s_req_i.req && !s_gnt_o) [* 4]))
  else $error("%m: scalar_wait_bound");
`endif

  scalar_wait_formal :
  assert property (@(posedge clk_i) !rst_ni || s_wait_q <= 3'd3)
  else $error("%m: scalar_wait_formal");

  `SY_COVER(scalar_wait_at_bound, s_wait_q == 3'd3)

  for (genvar b = 0; b < DTCM_BANKS; b++) begin : g_bound
    logic [2:0] dma_wait_q;
    logic [3:0] path_wait_q[PATHS];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dma_wait_q  <= '0;
        path_wait_q <= '{default: '0};
      end else begin
        dma_wait_q <= (d_hit[b] && !d_win[b]) ? dma_wait_q + 3'd1 : 3'd0;
        for (int p = 0; p < PATHS; p++) begin
          path_wait_q[p] <= (d_path_hit[p][b] && !d_path_win[p][b]) ? path_wait_q[p] + 4'd1 : 4'd0;
        end
      end
    end

`ifndef FORMAL
    dma_grant_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) not ((d_hit[b] && !d_win[b]) [* 4]))
    else $error("%m: dma_grant_bound");
`endif

    dma_wait_formal :
    assert property (@(posedge clk_i) !rst_ni || dma_wait_q <= 3'd3)
    else $error("%m: dma_wait_formal");

    `SY_COVER(dma_wait_at_bound, dma_wait_q == 3'd3)

    for (genvar p = 0; p < PATHS; p++) begin : g_path
`ifndef FORMAL
      dma_path_bound :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          not ((d_path_hit[p][b] && !d_path_win[p][b]) [* 8]))
      else $error("%m: dma_path_bound");
`endif

      dma_path_formal :
      assert property (@(posedge clk_i) !rst_ni || path_wait_q[p] <= 4'd7)
      else $error("%m: dma_path_formal");
    end
  end

  `SY_ASSERT_NEVER(two_winners,
                   (s_win & v_win) != '0 || (s_win & d_win) != '0 || (v_win & d_win) != '0)
  `SY_ASSERT_NEVER(grant_in_merge, (busy & (s_win | v_win | d_win)) != '0)
  `SY_ASSERT(scalar_in_range, s_req_i.req |-> s_req_i.addr < XLEN'(DTCM_BYTES))
  `SY_ASSERT(scalar_bytes_from_address,
             s_req_i.req |-> (s_req_i.be & ((4'b0001 << s_req_i.addr[1:0]) - 4'b0001)) == '0)
  `SY_ASSERT(dma_write_is_write, dma_wr_req_i.req |-> dma_wr_req_i.we)
  `SY_ASSERT(dma_read_is_read, dma_rd_req_i.req |-> !dma_rd_req_i.we)
  `SY_ASSERT(dma_write_in_range, dma_wr_req_i.req |-> dma_wr_req_i.addr < XLEN'(DTCM_BYTES))
  `SY_ASSERT(dma_read_in_range, dma_rd_req_i.req |-> dma_rd_req_i.addr < XLEN'(DTCM_BYTES))
  `SY_ASSERT(dma_write_aligned, dma_wr_req_i.req |-> dma_wr_req_i.addr[$clog2(DMA_STRB_W)
                                -1:0] == '0)
  `SY_ASSERT(dma_read_aligned, dma_rd_req_i.req |-> dma_rd_req_i.addr[$clog2(DMA_STRB_W)-1:0] == '0)
  `SY_ASSERT(scalar_held, s_req_i.req && !s_gnt_o |=> s_req_i.req && $stable(s_req_i))
  `SY_ASSERT(dma_write_held, dma_wr_req_i.req && !dma_wr_gnt_o |=> dma_wr_req_i.req && $stable
                             (dma_wr_req_i))
  `SY_ASSERT(dma_read_held, dma_rd_req_i.req && !dma_rd_gnt_o |=> dma_rd_req_i.req && $stable
                            (dma_rd_req_i))
  `SY_ASSERT_KNOWN(requests_known, {s_req_i.req, dma_wr_req_i.req, dma_rd_req_i.req, v_req_i})
  `SY_COVER(dma_paths_together, dma_wr_gnt_o && dma_rd_gnt_o)
  `SY_COVER(dma_paths_contend, (d_path_hit[WR] & d_path_hit[RD]) != '0)
`endif

endmodule
