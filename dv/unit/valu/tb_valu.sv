// Testbench of the vector ALU against vectors written from the reference model.
module tb_valu;
  import sy_pkg::*;

  parameter int unsigned VLEN = 128;

  localparam int unsigned VBYTES = VLEN / 8;
  localparam int unsigned CHECK_RESULT = 1;
  localparam int unsigned CHECK_FLAGS = 2;

  // DUT
  logic clk;
  logic rst_n;
  logic valid;
  logic [2:0] major;
  logic [6:0] body;
  logic [VALU_COUNT_W-1:0] count;
  logic [VLEN-1:0] a;
  logic [VLEN-1:0] b;
  valu_ctrl_t ctrl;
  valu_shift_t shift;
  logic [VLEN-1:0] x;
  logic [VLEN-1:0] y;
  logic [VLEN-1:0] result;
  logic [VBYTES-1:0] flags;

  sy_valu_decode #(
      .VLEN(VLEN)
  ) decode (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid),
      .major_i(major),
      .body_i (body),
      .count_i(count),
      .a_i    (a),
      .b_i    (b),
      .ctrl_o (ctrl),
      .shift_o(shift),
      .x_o    (x),
      .y_o    (y)
  );

  sy_valu #(
      .VLEN(VLEN)
  ) dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid_i (valid),
      .ctrl_i  (ctrl),
      .shift_i (shift),
      .x_i     (x),
      .y_i     (y),
      .result_o(result),
      .flags_o (flags)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // VECTOR FILE
  string path;
  int file;
  int fields;
  int unsigned cases;
  int unsigned errors;
  int unsigned check;
  logic [VLEN-1:0] expected_result;
  logic [VBYTES-1:0] expected_flags;

  initial begin
    rst_n  = 1'b0;
    valid  = 1'b0;
    major  = '0;
    body   = '0;
    a      = '0;
    b      = '0;
    errors = 0;
    cases  = 0;
    count  = '0;
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "no +vectors= file given");
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    repeat (2) @(posedge clk);
    rst_n = 1'b1;

    forever begin
      fields = $fscanf(
          file,
          "%h %h %h %h %h %h %h %h\n",
          major,
          body,
          count,
          check,
          a,
          b,
          expected_result,
          expected_flags
      );
      if (fields != 8) begin
        break;
      end
      valid = 1'b1;
      @(negedge clk);
      cases++;
      if ((check & CHECK_RESULT) != 0 && result !== expected_result) begin
        errors++;
        if (errors <= 20) begin
          $error("major %0d body %h count %0d a %h b %h: result %h, expected %h", major, body,
                 count, a, b, result, expected_result);
        end
      end
      if ((check & CHECK_FLAGS) != 0 && flags !== expected_flags) begin
        errors++;
        if (errors <= 20) begin
          $error("major %0d body %h a %h b %h: flags %h, expected %h", major, body, a, b, flags,
                 expected_flags);
        end
      end
    end
    $fclose(file);

    if (cases == 0) begin
      $fatal(1, "no vectors read from %s", path);
    end
    if (errors != 0) begin
      $fatal(1, "tb_valu: %0d of %0d cases failed", errors, cases);
    end
    $display("tb_valu: VLEN %0d, %0d cases passed", VLEN, cases);
    $finish;
  end

endmodule
