// Two-bank ITCM shared by instruction fetch and the DMA.
`include "sy_assert.svh"

module sy_fetch_itcm
  import sy_pkg::*;
#(
    parameter  int unsigned ISSUE_W    = 4,
    parameter  int unsigned ITCM_BYTES = 32768,
    localparam int unsigned LINE_W     = ISSUE_W * OP_W,
    localparam int unsigned LINE_BYTES = ISSUE_W * OP_BYTES,
    localparam int unsigned LINE_SHIFT = $clog2(LINE_BYTES),
    localparam int unsigned LINE_AW    = $clog2(ITCM_BYTES / LINE_BYTES)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // fetch of lines L and L+1
    input  logic                      fetch_req_i,
    input  logic     [   LINE_AW-1:0] fetch_line_i,
    input  logic     [   LINE_AW-2:0] fetch_row_i,    // row (L+1)/2 of the even bank
    output logic                      fetch_gnt_o,
    output logic     [    LINE_W-1:0] first_line_o,   // line L, the cycle after the grant
    output logic     [    LINE_W-1:0] second_line_o,  // line L+1
    // DMA
    input  dma_req_t                  dma_req_i,
    output logic                      dma_gnt_o,
    output logic                      dma_rvalid_o,
    output logic     [DMA_DATA_W-1:0] dma_rdata_o,
    output logic                      dma_write_o     // a DMA write was granted
);

  localparam int unsigned COL_W = DMA_DATA_W;
  localparam int unsigned COLS = LINE_W / COL_W;
  localparam int unsigned COL_AW = (COLS > 1) ? $clog2(COLS) : 1;
  localparam int unsigned ROW_AW = LINE_AW - 1;
  localparam int unsigned BANK_DEPTH = 2 ** ROW_AW;
  localparam int unsigned COL_SHIFT = $clog2(COL_W / 8);

  if (LINE_W % COL_W != 0 || 2 ** LINE_SHIFT != LINE_BYTES ||
      ITCM_BYTES != 2 * BANK_DEPTH * LINE_BYTES)
  begin : g_bad_geometry
    $fatal(
        1,
        "sy_fetch_itcm: ISSUE_W %0d and ITCM_BYTES %0d give no bank geometry",
        ISSUE_W,
        ITCM_BYTES
    );
  end

  // DMA DECODE
  logic [LINE_AW-1:0] dma_line;
  logic               dma_bank;
  logic [ ROW_AW-1:0] dma_row;
  logic [ COL_AW-1:0] dma_col;
  logic               dma_full;
  logic               dma_partial;

  assign dma_line = dma_req_i.addr[LINE_SHIFT+:LINE_AW];
  assign dma_bank = dma_line[0];
  assign dma_row  = dma_line[LINE_AW-1:1];

  if (COLS > 1) begin : g_col_select
    assign dma_col = dma_req_i.addr[COL_SHIFT+:COL_AW];
  end else begin : g_one_col
    assign dma_col = '0;
  end

  assign dma_full    = &dma_req_i.be;
  assign dma_partial = dma_req_i.we && !dma_full && (dma_req_i.be != '0);

  // ARBITRATION
  // A partial DMA write holds its bank for the merged write in the second
  // cycle. We grant nothing new in that cycle, and fetch needs both banks.
  logic                  merge_q;
  logic                  merge_bank_q;
  logic [    ROW_AW-1:0] merge_row_q;
  logic [    COL_AW-1:0] merge_col_q;
  logic [DMA_DATA_W-1:0] merge_data_q;
  logic [DMA_STRB_W-1:0] merge_be_q;
  logic                  dma_first_q;  // the DMA wins the next contention
  logic                  dma_want;
  logic                  contention;
  logic                  dma_wins;

  assign dma_want    = dma_req_i.req && !merge_q;
  assign contention  = dma_want && fetch_req_i;
  assign dma_wins    = dma_want && (!fetch_req_i || dma_first_q);
  assign dma_gnt_o   = dma_wins;
  assign fetch_gnt_o = fetch_req_i && !merge_q && !dma_wins;
  assign dma_write_o = dma_gnt_o && dma_req_i.we;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dma_first_q <= 1'b0;
    end else if (contention) begin
      dma_first_q <= !dma_wins;
    end
  end

  // BANK REQUESTS
  logic [      1:0]             bank_fetch;
  logic [      1:0][ROW_AW-1:0] fetch_row;
  logic [      1:0][  COLS-1:0] col_ce;
  logic [      1:0]             bank_we;
  logic [      1:0][ROW_AW-1:0] bank_row;
  logic [      1:0][ COL_W-1:0] bank_wdata;
  logic [      1:0][LINE_W-1:0] bank_rdata;
  logic [COL_W-1:0]             merge_old;
  logic [COL_W-1:0]             merge_mask;

  // line L sits in bank L[0], so the even bank reads row (L+1)/2 and the odd bank row L/2
  assign fetch_row[0] = fetch_row_i;
  assign fetch_row[1] = fetch_line_i[LINE_AW-1:1];

  always_comb begin
    for (int unsigned i = 0; i < DMA_STRB_W; i++) begin
      merge_mask[i*8+:8] = {8{merge_be_q[i]}};
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      bank_fetch[b] = fetch_gnt_o;
      col_ce[b]     = '0;
      bank_we[b]    = 1'b0;
      bank_wdata[b] = dma_req_i.wdata;

      if (merge_q && merge_bank_q == b[0]) begin
        col_ce[b][merge_col_q] = 1'b1;
        bank_we[b]             = 1'b1;
        bank_wdata[b]          = (merge_old & ~merge_mask) | (merge_data_q & merge_mask);
      end else if (dma_gnt_o && dma_bank == b[0]) begin
        col_ce[b][dma_col] = dma_req_i.be != '0 || !dma_req_i.we;
        bank_we[b]         = dma_req_i.we && dma_full;
      end else if (bank_fetch[b]) begin
        col_ce[b] = '1;
      end
    end
  end

  // The fetch request comes late, so it selects the row last. The DMA takes
  // a bank from a fetch only with its turn, and a bank that neither reads nor
  // writes in the cycle may take either row.
  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      if (merge_q && merge_bank_q == b[0]) begin
        bank_row[b] = merge_row_q;
      end else if (fetch_req_i && !(dma_want && dma_first_q && dma_bank == b[0])) begin
        bank_row[b] = fetch_row[b];
      end else begin
        bank_row[b] = dma_row;
      end
    end
  end

  // MACROS
  // The reset also gates the enables as data, on a timed path, so that they
  // are low at the edge after the reset edge however late the clear reaches
  // the request registers.
  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar c = 0; c < COLS; c++) begin : g_col
      sy_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(COL_W)
      ) u_ram (
          .clk_i  (clk_i),
          .ce_i   (col_ce[b][c] && rst_ni),
          .we_i   (bank_we[b]),
          .addr_i (bank_row[b]),
          .wdata_i(bank_wdata[b]),
          .rdata_o(bank_rdata[b][c*COL_W+:COL_W])
      );
    end
  end

  // READ RETURN
  logic              fetch_odd_q;
  logic              dma_read_q;
  logic              dma_read_bank_q;
  logic [COL_AW-1:0] dma_read_col_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_odd_q     <= 1'b0;
      dma_read_q      <= 1'b0;
      dma_read_bank_q <= 1'b0;
      dma_read_col_q  <= '0;
      merge_q         <= 1'b0;
      merge_bank_q    <= 1'b0;
      merge_row_q     <= '0;
      merge_col_q     <= '0;
      merge_be_q      <= '0;
    end else begin
      if (fetch_gnt_o) begin
        fetch_odd_q <= fetch_line_i[0];
      end
      dma_read_q <= dma_gnt_o && !dma_req_i.we;
      merge_q    <= dma_gnt_o && dma_partial;
      if (dma_gnt_o) begin
        dma_read_bank_q <= dma_bank;
        dma_read_col_q  <= dma_col;
        merge_bank_q    <= dma_bank;
        merge_row_q     <= dma_row;
        merge_col_q     <= dma_col;
        merge_be_q      <= dma_req_i.be;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dma_gnt_o) begin
      merge_data_q <= dma_req_i.wdata;
    end
  end

  // A line of one column still has a one-bit column index, so columns are
  // selected by comparison rather than by a part-select that could run past the line.
  always_comb begin
    merge_old   = '0;
    dma_rdata_o = '0;
    for (int unsigned c = 0; c < COLS; c++) begin
      if (merge_col_q == COL_AW'(c)) begin
        merge_old = bank_rdata[merge_bank_q][c*COL_W+:COL_W];
      end
      if (dma_read_col_q == COL_AW'(c)) begin
        dma_rdata_o = bank_rdata[dma_read_bank_q][c*COL_W+:COL_W];
      end
    end
  end

  assign first_line_o  = bank_rdata[fetch_odd_q];
  assign second_line_o = bank_rdata[!fetch_odd_q];
  assign dma_rvalid_o  = dma_read_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  `SY_ASSERT_KNOWN(requests_known, {fetch_req_i, dma_req_i.req})
  `SY_ASSERT(grant_needs_request, dma_gnt_o |-> dma_req_i.req)
  `SY_ASSERT_NEVER(both_granted, fetch_gnt_o && dma_gnt_o)
  `SY_ASSERT_NEVER(grant_in_merge, merge_q && (fetch_gnt_o || dma_gnt_o))
  `SY_ASSERT(dma_aligned, dma_req_i.req |-> dma_req_i.addr[COL_SHIFT-1:0] == '0)
  `SY_ASSERT_NEVER(even_row_of_line,
                   fetch_req_i && fetch_row_i != fetch_line_i[LINE_AW-1:1] + ROW_AW'(fetch_line_i[0]))
  // A bank that reads or writes takes the row of the request it granted.
  for (genvar b = 0; b < 2; b++) begin : g_row_check
    `SY_ASSERT_NEVER(row_of_access,
                     |col_ce[b] && bank_row[b] != ((merge_q && merge_bank_q == b[0]) ? merge_row_q :
                                                   (dma_gnt_o && dma_bank == b[0]) ? dma_row :
                                                                                     fetch_row[b]))
  end
  // the DMA waits at most two cycles: one merge cycle and one lost contention
  logic dma_waiting;

  assign dma_waiting = dma_req_i.req && !dma_gnt_o;

  `SY_ASSERT(dma_grant_bound, dma_waiting ##1 dma_waiting |-> ##1 !dma_waiting)
`endif

endmodule
