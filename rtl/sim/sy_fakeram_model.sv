// Behavioural core shared by the fakeram simulation models.
module sy_fakeram_model #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned BITS = 128,
    localparam int unsigned AW = $clog2(WORDS)
) (
    input  logic            clk,
    input  logic            ce_in,
    input  logic            we_in,
    input  logic [  AW-1:0] addr_in,
    input  logic [BITS-1:0] wd_in,
    output logic [BITS-1:0] rd_out
);

  logic [BITS-1:0] mem[WORDS];

  // A request with unknown controls corrupts what it could have touched, so a
  // stray X on a macro pin shows up in the read data instead of vanishing.
  always @(posedge clk) begin
    if (ce_in === 1'b0) begin
      rd_out <= 'x;
    end else if (ce_in === 1'b1 && we_in === 1'b0 && !$isunknown(addr_in)) begin
      rd_out <= mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
      mem[addr_in] <= wd_in;
      rd_out <= 'x;
    end else begin
      if (we_in !== 1'b0 && !$isunknown(addr_in)) begin
        mem[addr_in] <= 'x;
      end else if (we_in !== 1'b0) begin
        for (int unsigned w = 0; w < WORDS; w++) begin
          mem[w] <= 'x;
        end
      end
      rd_out <= 'x;
    end
  end

endmodule
