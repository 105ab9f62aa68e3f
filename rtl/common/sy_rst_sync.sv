// Reset synchronizer: asynchronous assertion, deassertion on the second clock edge.
module sy_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,  // asynchronous, active low
    output logic rst_no   // asserted with rst_ni, released synchronously
);

  logic stage1_q;
  logic stage2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_q <= 1'b0;
      stage2_q <= 1'b0;
    end else begin
      stage1_q <= 1'b1;
      stage2_q <= stage1_q;
    end
  end

  assign rst_no = stage2_q;

endmodule
