// Vector queue with free inputs after a reset in the first cycle.
module sy_vq_env
  import sy_pkg::*;
#(
    parameter int unsigned VQ_DEPTH = 4
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      push_i,
    input vq_entry_t entry_i,
    input logic      pop_i
);

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  ResetFirst : assume property (@(posedge clk_i) !first_q || !rst_ni);

  sy_vq #(
      .VQ_DEPTH(VQ_DEPTH)
  ) u_vq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push_i),
      .entry_i     (entry_i),
      .full_o      (),
      .free_o      (),
      .head_o      (),
      .head_valid_o(),
      .pop_i       (pop_i),
      .pend_mask_o (),
      .mem_pend_o  (),
      .empty_o     ()
  );

endmodule
