// Single-port synchronous RAM on ASAP7 fakeram macros, or on flops when small.
`include "sy_assert.svh"

module sy_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 128,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             ce_i,
    input  logic             we_i,
    input  logic [   AW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o   // valid the cycle after a read, undefined otherwise
);

  // MAPPING
  typedef enum logic [2:0] {
    MAP_FLOPS,
    MAP_256X128,
    MAP_256X64,
    MAP_2048X39,
    MAP_256X32,
    MAP_NONE
  } map_e;

  localparam int unsigned FLOP_MAX_BITS = 4096;  // largest memory synthesis may infer

  localparam map_e MAP =
      (DEPTH * WIDTH <= FLOP_MAX_BITS)           ? MAP_FLOPS   :
      (WIDTH % 128 == 0 && DEPTH % 256 == 0)     ? MAP_256X128 :
      (WIDTH % 64 == 0 && DEPTH % 256 == 0)      ? MAP_256X64  :
      (WIDTH % 32 == 0 && DEPTH % 2048 == 0)     ? MAP_2048X39 :
      (WIDTH % 32 == 0 && DEPTH % 256 == 0)      ? MAP_256X32  :
                                                   MAP_NONE;

  localparam int unsigned MACRO_DEPTH = (MAP == MAP_2048X39) ? 2048 : 256;
  localparam int unsigned MACRO_WIDTH = (MAP == MAP_256X128) ? 128 : (MAP == MAP_256X64) ? 64 : 32;
  localparam int unsigned MACRO_PINS = (MAP == MAP_2048X39) ? 39 : MACRO_WIDTH;
  localparam int unsigned MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = DEPTH / MACRO_DEPTH;
  localparam int unsigned COLUMNS = WIDTH / MACRO_WIDTH;
  localparam int unsigned ROW_AW = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (MAP == MAP_NONE) begin : g_unmapped
    $fatal(1, "sy_ram_sp: no mapping for DEPTH %0d x WIDTH %0d", DEPTH, WIDTH);

  end else if (MAP == MAP_FLOPS) begin : g_flops
    // Packed so that synthesis builds plain flops and never infers a memory.
    logic [DEPTH-1:0][WIDTH-1:0] mem_q;
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (ce_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (ce_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros
    logic [ROW_AW-1:0] row;
    logic [ROWS-1:0][WIDTH-1:0] row_rdata;

    // ROW SELECT
    if (ROWS > 1) begin : g_rows
      logic [ROW_AW-1:0] row_q;

      assign row = addr_i[AW-1:MACRO_AW];

      always_ff @(posedge clk_i) begin
        if (ce_i && !we_i) begin
          row_q <= row;
        end
      end

      assign rdata_o = row_rdata[row_q];
    end else begin : g_one_row
      assign row = '0;
      assign rdata_o = row_rdata[0];
    end

    // MACRO ARRAY
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic macro_ce;
        logic [MACRO_PINS-1:0] macro_wdata;
        logic [MACRO_PINS-1:0] macro_rdata;

        assign macro_ce = ce_i && (row == ROW_AW'(unsigned'(r)));
        assign macro_wdata = MACRO_PINS'(wdata_i[c*MACRO_WIDTH+:MACRO_WIDTH]);
        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata[MACRO_WIDTH-1:0];

        if (MAP == MAP_256X128) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (clk_i),
              .ce_in  (macro_ce),
              .we_in  (we_i),
              .addr_in(addr_i[MACRO_AW-1:0]),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (MAP == MAP_256X64) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (macro_ce),
              .we_in  (we_i),
              .addr_in(addr_i[MACRO_AW-1:0]),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (MAP == MAP_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (macro_ce),
              .we_in  (we_i),
              .addr_in(addr_i[MACRO_AW-1:0]),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (macro_ce),
              .we_in  (we_i),
              .addr_in(addr_i[MACRO_AW-1:0]),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  `SY_ASSERT(request_known, ce_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)

  if (DEPTH < 2 ** AW) begin : g_range_check
    `SY_ASSERT(address_in_range, ce_i |-> addr_i < AW'(DEPTH), clk_i, 1'b1)
  end
`endif

endmodule
