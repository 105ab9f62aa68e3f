// Vector queue fed with its scalar fields cleared where they are not read.
module m028_queue
  import sy_pkg::*;
#(
    parameter bit SCRUB = 1'b0,
    parameter int unsigned VQ_DEPTH = 8,
    localparam int unsigned CNT_W = $clog2(VQ_DEPTH + 1)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      push_i,
    input  vq_entry_t                 entry_i,
    output logic                      full_o,
    output logic      [    CNT_W-1:0] free_o,
    output vq_entry_t                 head_o,
    output logic                      head_valid_o,
    input  logic                      pop_i,
    output logic      [NUM_VREGS-1:0] pend_mask_o,
    output logic                      mem_pend_o,
    output logic                      empty_o,
    // stored entries as the consumers see them
    output vq_entry_t                 view_entry_o[VQ_DEPTH]
);

  vq_entry_t scrubbed;
  vq_entry_t head;

  m028_scrub u_scrub_in (
      .entry_i(entry_i),
      .entry_o(scrubbed)
  );

  sy_vq #(
      .VQ_DEPTH(VQ_DEPTH)
  ) u_vq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push_i),
      .entry_i     (SCRUB ? scrubbed : entry_i),
      .full_o      (full_o),
      .free_o      (free_o),
      .head_o      (head),
      .head_valid_o(head_valid_o),
      .pop_i       (pop_i),
      .pend_mask_o (pend_mask_o),
      .mem_pend_o  (mem_pend_o),
      .empty_o     (empty_o)
  );

  m028_scrub u_scrub_out (
      .entry_i(head),
      .entry_o(head_o)
  );

  // PROOF VIEWS
  for (genvar i = 0; i < VQ_DEPTH; i++) begin : g_view
    m028_scrub u_scrub_entry (
        .entry_i(u_vq.entry_q[i]),
        .entry_o(view_entry_o[i])
    );
  end

endmodule
