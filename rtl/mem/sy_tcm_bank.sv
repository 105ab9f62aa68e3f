// One DTCM bank: a single-port RAM with byte writes done as read-modify-write.
`include "sy_assert.svh"

module sy_tcm_bank #(
    parameter  int unsigned ROWS  = 2048,
    parameter  int unsigned WIDTH = 32,
    localparam int unsigned ROW_W = $clog2(ROWS),
    localparam int unsigned BYTES = WIDTH / 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [ROW_W-1:0] row_i,
    input  logic [WIDTH-1:0] wdata_i,
    input  logic [BYTES-1:0] be_i,
    output logic             busy_o,   // merge cycle of a partial write, grant nobody
    output logic [WIDTH-1:0] rdata_o   // the cycle after a read
);

  logic             partial;
  logic             merge_q;
  logic [ROW_W-1:0] merge_row_q;
  logic [WIDTH-1:0] merge_data_q;
  logic [BYTES-1:0] merge_be_q;
  logic [WIDTH-1:0] merged;

  logic             ram_ce;
  logic             ram_we;
  logic [ROW_W-1:0] ram_row;
  logic [WIDTH-1:0] ram_wdata;
  logic [WIDTH-1:0] ram_rdata;

  // PARTIAL WRITE DETECT
  assign partial = req_i && we_i && (be_i != '1) && (be_i != '0);

  // MERGE STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_q <= 1'b0;
    end else begin
      merge_q <= partial;
    end
  end

  // The merge registers load in every cycle and only count in the cycle after
  // a partial write. The write detect settles late, after the bank grant, and
  // must not drive all their enables.
  always_ff @(posedge clk_i) begin
    merge_row_q  <= row_i;
    merge_data_q <= wdata_i;
    merge_be_q   <= be_i;
  end

  for (genvar b = 0; b < BYTES; b++) begin : g_merge
    assign merged[b*8+:8] = merge_be_q[b] ? merge_data_q[b*8+:8] : ram_rdata[b*8+:8];
  end

  // RAM PORT
  // A write with no byte enabled leaves the RAM idle.
  always_comb begin
    ram_ce    = 1'b0;
    ram_we    = 1'b0;
    ram_row   = row_i;
    ram_wdata = wdata_i;
    if (merge_q) begin
      ram_ce    = 1'b1;
      ram_we    = 1'b1;
      ram_row   = merge_row_q;
      ram_wdata = merged;
    end else if (req_i) begin
      ram_ce = !we_i || (be_i != '0);
      ram_we = we_i && !partial;
    end
  end

  // The reset also gates the enable as data, on a timed path, so that the
  // enable is low at the edge after the reset edge however late the clear
  // reaches the request registers.
  sy_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (ram_ce && rst_ni),
      .we_i   (ram_we),
      .addr_i (ram_row),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  assign busy_o  = merge_q;
  assign rdata_o = ram_rdata;

  // ASSERTIONS
`ifndef SYNTHESIS
  `SY_ASSERT_NEVER(request_in_merge, req_i && merge_q)
  `SY_ASSERT_KNOWN(request_known, req_i)
  `SY_ASSERT(request_fields_known, req_i |-> !$isunknown({we_i, row_i}))
`endif

endmodule
