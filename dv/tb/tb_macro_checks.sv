// Input stability of an SRAM macro model between rising edges of its clock.
module tb_macro_checks #(
    parameter int unsigned AW   = 8,
    parameter int unsigned BITS = 128
) (
    input logic            clk,
    input logic            ce_in,
    input logic            we_in,
    input logic [  AW-1:0] addr_in,
    input logic [BITS-1:0] wd_in
);

  realtime          rise_time = -1.0;
  realtime          reported_time = -1.0;
  logic             ce_before;
  logic             we_before;
  logic    [AW-1:0] addr_before;

  always @(posedge clk) rise_time = $realtime;

  // EDGE TIME STEP
  // A change caused by a rising edge comes in later delta cycles of the same
  // time step, so the time alone tells it from a change between edges. The
  // values settled before the first edge are not checked.
  always @(ce_in or we_in or addr_in or wd_in) begin
    if (rise_time >= 0.0 && $realtime != rise_time && $realtime != reported_time) begin
      reported_time = $realtime;
      $error("%m: input changed between clock edges at %0.3f ns, last rise at %0.3f ns (ce %b to %b, we %b to %b, addr %h to %h)",
             $realtime, rise_time, ce_before, ce_in, we_before, we_in, addr_before, addr_in);
    end
    ce_before   = ce_in;
    we_before   = we_in;
    addr_before = addr_in;
  end

endmodule

bind sy_fakeram_model tb_macro_checks #(
    .AW  (AW),
    .BITS(BITS)
) u_macro_checks (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in)
);
