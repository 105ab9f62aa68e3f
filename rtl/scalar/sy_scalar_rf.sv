// Scalar register file, 32 registers of 32 bits built from flops.
module sy_scalar_rf
  import sy_pkg::*;
#(
    parameter int unsigned N_WR = 6
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  sreg_wr_t            wr_i  [     N_WR],
    output logic     [XLEN-1:0] regs_o[NUM_SREGS]
);

  logic [NUM_SREGS-1:0][XLEN-1:0] regs_q;
  logic [NUM_SREGS-1:0][XLEN-1:0] regs_d;

  // WRITE PORTS
  // A later port wins when two ports hit one register in a cycle.
  always_comb begin
    regs_d = regs_q;
    for (int unsigned port = 0; port < N_WR; port++) begin
      if (wr_i[port].we) begin
        regs_d[wr_i[port].addr] = wr_i[port].data;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_q <= '0;
    end else begin
      regs_q <= regs_d;
    end
  end

  for (genvar r = 0; r < NUM_SREGS; r++) begin : g_read
    assign regs_o[r] = regs_q[r];
  end

endmodule
