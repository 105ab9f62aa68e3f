// Runs ram_check on every mapping of sy_ram_sp.
module tb_ram;

  // SHAPES
  localparam int SHAPES = 10;
  localparam int unsigned DEPTHS[SHAPES] = '{32, 24, 1024, 768, 512, 256, 1024, 2048, 4096, 1024};
  localparam int unsigned WIDTHS[SHAPES] = '{64, 16, 128, 128, 256, 256, 64, 32, 32, 32};

  logic clk = 1'b0;
  logic [SHAPES-1:0] done;
  int errors[SHAPES];

  always #5 clk = ~clk;

  for (genvar i = 0; i < SHAPES; i++) begin : g_shape
    ram_check #(
        .DEPTH(DEPTHS[i]),
        .WIDTH(WIDTHS[i])
    ) u_check (
        .clk   (clk),
        .done  (done[i]),
        .errors(errors[i])
    );
  end

  initial begin
    int failed;
    wait (&done);
    failed = 0;
    foreach (errors[i]) begin
      failed += int'(errors[i] != 0);
    end
    $display("%0d passed, %0d failed", SHAPES - failed, failed);
    if (failed != 0) begin
      $fatal(1, "sy_ram_sp check failed");
    end
    $finish;
  end

endmodule
