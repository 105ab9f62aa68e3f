// Cuts one execute packet out of two fetch lines by the parallel bits.

module sy_fetch_align
  import sy_pkg::*;
#(
    parameter  int unsigned ISSUE_W = 4,
    localparam int unsigned LINE_W  = ISSUE_W * OP_W,
    localparam int unsigned OFF_W   = $clog2(ISSUE_W),
    localparam int unsigned CNT_W   = $clog2(ISSUE_W + 1)
) (
    input  logic [2*LINE_W-1:0] lines_i,   // first line in the low half
    input  logic [   OFF_W-1:0] offset_i,  // op index of the packet start in the first line
    output op_t  [ ISSUE_W-1:0] ops_o,     // ops past the packet end are zero
    output logic [ ISSUE_W-1:0] valid_o,
    output logic [   CNT_W-1:0] count_o,
    output logic                cross_o,   // the packet reaches into the second line
    output logic                long_o     // chain longer than ISSUE_W
);

  op_t  [2*ISSUE_W-1:0] window;
  op_t  [  ISSUE_W-1:0] rotated;
  logic [  ISSUE_W-1:0] head_in_second;

  assign window = lines_i;

  // ROTATE
  always_comb begin
    for (int unsigned k = 0; k < ISSUE_W; k++) begin
      rotated[k] = window[(OFF_W+1)'(offset_i)+(OFF_W+1)'(k)];
      head_in_second[k] = ((OFF_W + 1)'(offset_i) + (OFF_W + 1)'(k)) >= (OFF_W + 1)'(ISSUE_W);
    end
  end

  // SCAN
  logic [ISSUE_W-1:0] chained;  // every op before k sets its parallel bit

  for (genvar k = 0; k < ISSUE_W; k++) begin : g_chain
    if (k == 0) begin : g_first
      assign chained[k] = 1'b1;
    end else begin : g_next
      assign chained[k] = chained[k-1] && rotated[k-1].par;
    end
  end

  assign valid_o = chained;

  always_comb begin

    count_o = '0;
    cross_o = 1'b0;
    for (int unsigned k = 0; k < ISSUE_W; k++) begin
      count_o  = count_o + CNT_W'(chained[k]);
      cross_o  = cross_o || (chained[k] && head_in_second[k]);
      ops_o[k] = chained[k] ? rotated[k] : '0;
    end
  end

  assign long_o = chained[ISSUE_W-1] && rotated[ISSUE_W-1].par;

endmodule
