// Control unit: branches and returns, loop setup, control register moves and SYNC.
`include "sy_assert.svh"

module sy_branch
  import sy_pkg::*;
#(
    parameter  int unsigned VQ_DEPTH = 8,
    localparam int unsigned FREE_W   = $clog2(VQ_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    // EX1 packet
    input logic ex_valid_i,
    input logic [SEQ_W-1:0] ex_seq_i,
    input ctl_op_t op_i,
    input logic [XLEN-1:0] regs_i[NUM_SREGS],
    input logic [XLEN-1:0] ra_value_i,  // ra with .new applied
    input logic [NUM_PREDS-1:0] preds_i,
    input logic [NUM_PREDS-1:0] preds_new_i,
    input logic commit_i,
    input redirect_t redirect_i,
    // return targets and control register read port
    input logic [XLEN-1:0] irp_i,
    input logic [XLEN-1:0] nrp_i,
    input logic [XLEN-1:0] epc_i,
    input logic [1:0] ebd_i,
    input logic [XLEN-1:0] ebt_i,
    output logic [CREG_AW-1:0] creg_raddr_o,
    input logic [XLEN-1:0] creg_rdata_i,
    // vector side status for SYNC and the branch commit rule
    input logic [FREE_W-1:0] vq_free_i,
    input logic vq_empty_i,
    input logic [NUM_VREGS-1:0] vreg_pend_i,  // queued, issued and loading destinations
    input logic vmem_pend_i,  // queued or active vector memory access
    input logic dly_ok_i,
    // results
    output logic pass_o,
    output logic hold_o,
    output commit_t commit_o,
    output sreg_wr_t wr_o,  // MVC from a control register
    output pred_wr_t pred_wr_o,  // MVC to PRED
    output logic [1:0] br_count_o,  // delay packets still owed to a taken branch
    output logic [XLEN-1:0] br_target_o
);

  localparam logic [XLEN-1:0] ALIGN_MASK = ~XLEN'(OP_BYTES - 1);

  if (VQ_DEPTH < 2 * BR_DELAY + 1) begin : g_bad_depth
    $fatal(1, "sy_branch: the vector queue must hold a RETE and all delay packets it owes");
  end

  // DECODE
  logic pass;
  logic is_branch;
  logic is_loop;
  logic is_sync;
  logic taken;
  logic [XLEN-1:0] early_target;
  logic [XLEN-1:0] target;

  assign pass = ex_valid_i && op_i.valid && guard_pass(op_i.guard, preds_i, preds_new_i);
  assign is_branch = ex_valid_i && op_i.valid &&
      (op_i.fn inside {CF_B, CF_BR, CF_RETI, CF_RETN, CF_RETE});
  assign is_loop = op_i.valid && (op_i.fn == CF_LOOP);
  assign is_sync = op_i.valid && (op_i.fn == CF_SYNC);
  assign taken = pass && is_branch;

  // A BR target comes from the register file bypass, too late for F0 in the
  // commit cycle. It goes to fetch from the pending-branch register instead.
  always_comb begin
    unique case (op_i.fn)
      CF_RETI: early_target = irp_i & ALIGN_MASK;
      CF_RETN: early_target = nrp_i & ALIGN_MASK;
      CF_RETE: early_target = epc_i & ALIGN_MASK;
      default: early_target = op_i.target;
    endcase
  end

  assign target = (op_i.fn == CF_BR) ? (ra_value_i & ALIGN_MASK) : early_target;

  // HOLDS
  // A branch packet waits, still pre-emptible, until its three delay packets
  // are in the front end and the queue can take them, so the shadow never
  // stalls on fetch or on the queue. A RETE also leaves room for the packets
  // it owes the branch it re-arms, which are fetched after it commits.
  logic              branch_wait;
  logic [FREE_W-1:0] branch_room;
  logic              sync_wait;
  logic              sync_reg_wait;
  logic              sync_mem_wait;

  assign branch_room = FREE_W'(BR_DELAY + 1) + ((op_i.fn == CF_RETE) ? FREE_W'(ebd_i) : '0);
  assign branch_wait = is_branch && !(dly_ok_i && (vq_free_i >= branch_room));
  assign sync_reg_wait = |(op_i.sync_mask & vreg_pend_i);
  assign sync_mem_wait = op_i.sync_mem && vmem_pend_i;
  assign sync_wait = pass && is_sync && (!vq_empty_i || sync_reg_wait || sync_mem_wait);

  assign hold_o = branch_wait || sync_wait;
  assign pass_o = pass;

  // COMMITTED EFFECTS
  assign creg_raddr_o = op_i.creg;

  always_comb begin
    commit_o = '0;
    commit_o.valid = commit_i;
    commit_o.seq = ex_seq_i;
    commit_o.br_taken = commit_i && taken;
    commit_o.br_target = early_target;
    commit_o.br_ret = commit_i && taken && (op_i.fn inside {CF_RETI, CF_RETN, CF_RETE});
    commit_o.br_late = commit_i && taken && (op_i.fn == CF_BR);
    commit_o.br_owed = (op_i.fn == CF_RETE) ? ebd_i : '0;
    commit_o.br_owed_to = ebt_i & ALIGN_MASK;
    commit_o.loop_set = commit_i && pass && is_loop;
    commit_o.loop_drop = commit_i && ex_valid_i && is_loop && !pass;
    commit_o.loop_n = op_i.loop_n;
    commit_o.loop_start = op_i.loop_start;
    commit_o.loop_end = op_i.loop_end;
    commit_o.loop_count = op_i.count_imm ? op_i.count : regs_i[op_i.count[SREG_AW-1:0]];
    commit_o.creg_we = commit_i && pass && (op_i.fn == CF_MVC_TO);
    commit_o.creg = op_i.creg;
    commit_o.creg_data = regs_i[op_i.ra];
  end

  always_comb begin
    wr_o = '0;
    wr_o.we = commit_i && pass && (op_i.fn == CF_MVC_FROM);
    wr_o.addr = op_i.rd;
    wr_o.data = creg_rdata_i;
    wr_o.seq = ex_seq_i;
  end

  always_comb begin
    pred_wr_o = '0;
    pred_wr_o.we = {NUM_PREDS{commit_i && pass && (op_i.fn == CF_MVC_TO) && (op_i.creg == CR_PRED)}};
    pred_wr_o.data = regs_i[op_i.ra][NUM_PREDS-1:0];
    pred_wr_o.seq = ex_seq_i;
  end

  // PENDING BRANCH
  // Counts the delay packets still owed in committed packets, so that an
  // exception inside the shadow can save the branch in EBT and EBD. A RETE
  // with EBD set hands over to the branch it re-arms once its own last delay
  // packet commits, and a flush drops both.
  logic [     1:0] count_q;
  logic [XLEN-1:0] target_q;
  logic [     1:0] owed_q;
  logic [XLEN-1:0] owed_to_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      target_q  <= '0;
      owed_q    <= '0;
      owed_to_q <= '0;
    end else if (redirect_i.valid) begin
      count_q <= '0;
      owed_q  <= '0;
    end else if (commit_i && taken) begin
      count_q   <= 2'(BR_DELAY);
      target_q  <= target;
      owed_q    <= commit_o.br_owed;
      owed_to_q <= commit_o.br_owed_to;
    end else if (commit_i && count_q == 2'd1) begin
      count_q  <= owed_q;
      target_q <= owed_to_q;
      owed_q   <= '0;
    end else if (commit_i && (count_q != '0)) begin
      count_q <= count_q - 2'd1;
    end
  end

  assign br_count_o  = count_q;
  assign br_target_o = target_q;

  // The .new selection of ra happens outside, and a redirect only clears the
  // pending branch here.
  logic unused_fields;
  assign unused_fields = ^{op_i.ra_new, op_i.ra_cand, redirect_i.pc, redirect_i.vec, redirect_i.halt};

  // ASSERTIONS
`ifndef SYNTHESIS
  `SY_ASSERT_NEVER(commit_while_held, commit_i && hold_o)
  `SY_ASSERT_NEVER(branch_inside_shadow, commit_i && taken && (count_q != '0))
  `SY_ASSERT_NEVER(branch_without_room, commit_i && is_branch && (vq_free_i < branch_room))
  `SY_ASSERT_KNOWN(hold_known, hold_o)
  `SY_COVER(rearm_handed_over, commit_i && count_q == 2'd1 && owed_q != '0)
`endif

endmodule
