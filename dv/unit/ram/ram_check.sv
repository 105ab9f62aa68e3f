// Random single-port traffic on one sy_ram_sp shape, checked against a reference array.
module ram_check #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned OPS   = 3000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned HOT_WORDS = (DEPTH < 64) ? DEPTH : 64;

  // Unwritten words read as X only in a four-state simulator
`ifdef VERILATOR
  localparam bit CHECK_X = 1'b0;
`else
  localparam bit CHECK_X = 1'b1;
`endif

  logic ce;
  logic we;
  logic [AW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] ref_mem[DEPTH];
  bit written[DEPTH];

  sy_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk_i  (clk),
      .ce_i   (ce),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [(WIDTH+31)/32*32-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word[i+:32] = $urandom;
    end
    return WIDTH'(word);
  endfunction

  // Most requests go to a hot set spread over every macro row, so that reads
  // often find written data.
  function automatic logic [AW-1:0] pick_address();
    if ($urandom_range(3) == 0) begin
      return AW'($urandom_range(DEPTH - 1));
    end
    return AW'($urandom_range(HOT_WORDS - 1) * (DEPTH / HOT_WORDS));
  endfunction

  task automatic check_read(input logic [AW-1:0] address);
    if (written[address]) begin
      if (rdata !== ref_mem[address]) begin
        errors++;
        $error("%m: word %0d read %h, expected %h", address, rdata, ref_mem[address]);
      end
    end else if (CHECK_X && !$isunknown(rdata)) begin
      errors++;
      $error("%m: unwritten word %0d read %h, expected X", address, rdata);
    end
  endtask

  // The next request is driven before the previous read is checked, so the
  // check also covers the output mux while the address moves on.
  initial begin
    logic read_pending;
    logic [AW-1:0] read_address;

    errors = 0;
    done = 1'b0;
    ce = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    read_pending = 1'b0;
    read_address = '0;
    repeat (2) @(posedge clk);

    for (int n = 0; n < OPS; n++) begin
      @(negedge clk);
      ce = $urandom_range(7) != 0;
      we = $urandom_range(2) == 0;
      addr = pick_address();
      wdata = random_word();
      #1;

      if (read_pending) begin
        check_read(read_address);
      end
      read_pending = ce && !we;
      read_address = addr;
      if (ce && we) begin
        ref_mem[addr] = wdata;
        written[addr] = 1'b1;
      end
    end

    @(negedge clk);
    ce = 1'b0;
    $display("%m: %0d x %0d (%s), %0d errors", DEPTH, WIDTH, dut.MAP.name(), errors);
    done = 1'b1;
  end

endmodule
