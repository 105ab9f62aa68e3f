// Predicate file, eight single-bit predicates.
`include "sy_assert.svh"

module sy_pred_rf
  import sy_pkg::*;
#(
    parameter int unsigned N_WR = 2
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  pred_wr_t                 wr_i   [N_WR],
    output logic     [NUM_PREDS-1:0] preds_o
);

  logic [NUM_PREDS-1:0] preds_q;
  logic [NUM_PREDS-1:0] preds_d;

  // WRITE PORTS
  always_comb begin
    preds_d = preds_q;
    for (int unsigned port = 0; port < N_WR; port++) begin
      for (int unsigned p = 0; p < NUM_PREDS; p++) begin
        if (wr_i[port].we[p]) begin
          preds_d[p] = wr_i[port].data[p];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      preds_q <= '0;
    end else begin
      preds_q <= preds_d;
    end
  end

  assign preds_o = preds_q;

  // ASSERTIONS
  // Two passing writes to one predicate are a collision, and the packet never commits.
`ifndef SYNTHESIS
  for (genvar i = 0; i < N_WR; i++) begin : g_port_check
    for (genvar j = i + 1; j < N_WR; j++) begin : g_pair
      `SY_ASSERT_NEVER(write_ports_collide, (wr_i[i].we & wr_i[j].we) != '0)
    end
  end
`endif

endmodule
