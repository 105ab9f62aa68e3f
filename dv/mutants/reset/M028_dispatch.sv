// Every vector op in the EX1 register is of its slot's class and carries the flags decode gives it.
module m028_dispatch
  import sy_pkg::*;
#(
    parameter int unsigned ISSUE_W = 4,
    parameter int unsigned N_SALU  = 1
) (
    input logic       clk_i,
    input logic       rst_ni,
    input fetch_pkt_t pkt_i,
    input fetch_pkt_t vec_pkt_i,
    input redirect_t  redirect_i,
    input logic       ex_stall_i
);

  dec_pkt_t ex_pkt;

  sy_dispatch #(
      .ISSUE_W(ISSUE_W),
      .N_SALU (N_SALU)
  ) u_dispatch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .pkt_i      (pkt_i),
      .pkt_ready_o(),
      .vec_pkt_i  (vec_pkt_i),
      .redirect_i (redirect_i),
      .ex_stall_i (ex_stall_i),
      .ex_pkt_o   (ex_pkt)
  );

  logic [2+N_VLS-1:0] decoded;

  m028_decoded #(
      .SLOT(0)
  ) u_valu (
      .vop_i(ex_pkt.valu),
      .ok_o (decoded[0])
  );

  m028_decoded #(
      .SLOT(1)
  ) u_vmac (
      .vop_i(ex_pkt.vmac),
      .ok_o (decoded[1])
  );

  for (genvar k = 0; k < N_VLS; k++) begin : g_vls
    m028_decoded #(
        .SLOT(2)
    ) u_vls (
        .vop_i(ex_pkt.vls[k]),
        .ok_o (decoded[2+k])
    );
  end

  // CHECK FROM RESET
  logic first = 1'b1;

  always_ff @(posedge clk_i) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_ni);
    assert (decoded == '1);
  end

endmodule
