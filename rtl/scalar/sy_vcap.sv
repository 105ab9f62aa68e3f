// Vector operand capture in EX1: guards, scalar operands, addresses and the queue entry.
`include "sy_assert.svh"

module sy_vcap
  import sy_pkg::*;
#(
    localparam int unsigned NUM_SLOTS = 2 + N_VLS
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ex_valid_i,
    input logic [SEQ_W-1:0] ex_seq_i,
    input vop_t valu_i,
    input vop_t vmac_i,
    input vop_t [N_VLS-1:0] vls_i,
    input logic [XLEN-1:0] s0_value_i[NUM_SLOTS],  // s0 register with .new applied
    input logic [XLEN-1:0] s1_value_i[NUM_SLOTS],
    input logic [NUM_PREDS-1:0] preds_i,
    input logic [MAX_SALU-1:0] cand_pass_i,  // SALU guards judged on the old predicates
    input logic [MAX_SALU-1:0] cand_pval_i,  // SALU predicate results
    input logic commit_i,
    output logic pass_o[NUM_SLOTS],
    output logic has_vec_o,  // the packet forwards a vector packet
    output logic push_o,
    output vq_entry_t entry_o,
    output sreg_wr_t inc_wr_o[N_VLS]  // base post-increments
);

  // SLOTS
  // Slot order: VALU, VMAC, then the load-store slots.
  localparam int unsigned SLOT_VALU = 0;
  localparam int unsigned SLOT_VMAC = 1;
  localparam int unsigned SLOT_VLS = 2;

  vop_t slot[NUM_SLOTS];

  assign slot[SLOT_VALU] = valu_i;
  assign slot[SLOT_VMAC] = vmac_i;
  for (genvar k = 0; k < N_VLS; k++) begin : g_vls_slot
    assign slot[SLOT_VLS+k] = vls_i[k];
  end

  // CAPTURE
  logic   [NUM_SLOTS-1:0]                live;
  logic   [NUM_SLOTS-1:0]                present;
  vq_op_t                                captured[NUM_SLOTS];
  logic   [NUM_SLOTS-1:0][NUM_VREGS-1:0] writes;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    logic [XLEN-1:0] address;

    assign present[s] = ex_valid_i && slot[s].valid;
    assign live[s] = present[s] && guard_pass_new(slot[s].guard, preds_i, cand_pass_i, cand_pval_i);
    assign address = slot[s].postinc ? s0_value_i[s] : s0_value_i[s] + slot[s].off;

    always_comb begin
      captured[s] = '0;
      captured[s].live = live[s];
      captured[s].op = slot[s].op;
      if (slot[s].is_mem) begin
        captured[s].s0 = address;
      end else if (slot[s].s0_used) begin
        captured[s].s0 = s0_value_i[s];
      end
      if (slot[s].s1_used) begin
        captured[s].s1 = s1_value_i[s];
      end
    end

    assign writes[s] = (live[s] && slot[s].wr_v) ? (NUM_VREGS'(1) << slot[s].vd) : '0;
    assign pass_o[s] = live[s];
  end

  // QUEUE ENTRY
  always_comb begin
    entry_o = '0;
    entry_o.valu = captured[SLOT_VALU];
    entry_o.vmac = captured[SLOT_VMAC];
    for (int unsigned k = 0; k < N_VLS; k++) begin
      entry_o.vls[k] = captured[SLOT_VLS+k];
    end
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      entry_o.dst |= writes[s];
    end
    for (int unsigned k = 0; k < N_VLS; k++) begin
      entry_o.mem |= live[SLOT_VLS+k] && slot[SLOT_VLS+k].is_mem;
    end
    entry_o.seq = ex_seq_i;
  end

  // Every packet with a vector op is forwarded, even when all its guards
  // fail, because the vector packet still counts for vector latencies.
  assign has_vec_o = |present;
  assign push_o = commit_i && has_vec_o;

  // POST-INCREMENT
  for (genvar k = 0; k < N_VLS; k++) begin : g_increment
    always_comb begin
      inc_wr_o[k] = '0;
      inc_wr_o[k].we = commit_i && live[SLOT_VLS+k] && vls_i[k].is_mem && vls_i[k].postinc;
      inc_wr_o[k].addr = vls_i[k].s0_reg;
      inc_wr_o[k].data = s0_value_i[SLOT_VLS+k] + vls_i[k].off;
      inc_wr_o[k].seq = ex_seq_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  `SY_ASSERT_NEVER(push_without_commit, push_o && !commit_i)
  `SY_ASSERT_KNOWN(push_known, push_o)
  for (genvar k = 0; k < N_VLS; k++) begin : g_assert_vls
    `SY_ASSERT_NEVER(new_address,
                     ex_valid_i && vls_i[k].valid && vls_i[k].is_mem && vls_i[k].s0_new)
  end
`endif

endmodule
