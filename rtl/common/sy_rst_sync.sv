// Reset synchronizer: core reset on clock edges, port reset asserted at once.
module sy_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,      // asynchronous, active low
    output logic rst_no,      // core reset, asserted and released on clk_i edges
    output logic port_rst_no  // port reset, asserted with rst_ni, released with rst_no
);

  logic port_q;
  logic stage1_q;
  logic stage2_q;

  // PORT RESET
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_q <= 1'b0;
    end else begin
      port_q <= 1'b1;
    end
  end

  // CORE RESET
  // These stages have no clear, so the core's registers, and with them every
  // TCM request, change only at clock edges and no macro sees a pin move
  // between edges while it writes.
  always_ff @(posedge clk_i) begin
    stage1_q <= rst_ni;
    stage2_q <= stage1_q;
  end

  assign rst_no = stage2_q;
  assign port_rst_no = port_q && stage2_q;

endmodule
