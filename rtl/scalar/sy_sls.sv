// Scalar load-store and lane extract unit, EX1 to EX3, with the AXI master behind it.
`include "sy_assert.svh"

module sy_sls
  import sy_pkg::*;
#(
    parameter int unsigned VLEN       = 128,
    parameter int unsigned DTCM_BYTES = 65536
) (
    input logic clk_i,
    input logic rst_ni,
    input sls_op_t op_i,
    input logic [SEQ_W-1:0] seq_i,
    input logic ex_valid_i,
    input logic [XLEN-1:0] base_i,  // register ra
    input logic [XLEN-1:0] rs_value_i,  // register rs, before .new
    input logic [NUM_PREDS-1:0] preds_i,
    input logic [MAX_SALU-1:0] cand_pass_i,  // SALU guards judged on the old predicates
    input logic [MAX_SALU-1:0] cand_pval_i,  // SALU predicate results
    input salu_res_t [MAX_SALU-1:0] salu_res_i,
    input logic commit_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the flush flag matters here, fetch uses the rest.
    input redirect_t redirect_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic others_ok_i,  // the EX1 packet could commit apart from this unit
    output logic pass_o,
    output logic hold_o,
    output logic axi_busy_o,
    output logic exc_o,
    output exc_cause_e cause_o,
    output logic [XLEN-1:0] eaddr_o,
    output sreg_wr_t inc_wr_o,
    output sreg_wr_t ld_wr_o,
    output sdtcm_req_t dtcm_req_o,
    input logic dtcm_gnt_i,
    input logic [XLEN-1:0] dtcm_rdata_i,
    output logic vext_req_o,
    output logic [VREG_AW-1:0] vext_vs_o,
    output logic [$clog2(VLEN/XLEN)-1:0] vext_word_o,
    input logic [XLEN-1:0] vext_data_i,
    output sy_axi_pkg::m_req_t m_axi_req_o,
    input sy_axi_pkg::m_rsp_t m_axi_rsp_i,
    output logic idle_o
);

  localparam int unsigned VBYTE_AW = $clog2(VLEN / 8);  // byte offset inside a vector register
  localparam int unsigned DTCM_AW = $clog2(DTCM_BYTES);

  typedef enum logic [1:0] {
    SRC_DTCM,
    SRC_VEXT,
    SRC_AXI
  } src_e;

  typedef enum logic [1:0] {
    AX_IDLE,
    AX_WAIT,  // request out, response pending
    AX_DONE   // response in, packet may commit or fault
  } ax_state_e;

  typedef struct packed {
    logic               valid;
    src_e               src;
    logic               we;
    logic [XLEN-1:0]    addr;
    logic [XLEN-1:0]    data;   // store lanes, or the AXI read word
    logic [3:0]         be;
    size_e              size;
    logic               zext;
    logic [SREG_AW-1:0] rd;
    logic [VREG_AW-1:0] vs;
    logic [SEQ_W-1:0]   seq;
  } ex2_t;

  typedef struct packed {
    logic               valid;
    src_e               src;
    logic [1:0]         lane;
    size_e              size;
    logic               zext;
    logic [SREG_AW-1:0] rd;
    logic [XLEN-1:0]    data;
    logic [SEQ_W-1:0]   seq;
  } ex3_t;

  // EX1 OPERANDS
  logic            pass;
  logic            is_mem;
  logic [XLEN-1:0] base;
  logic [XLEN-1:0] sum;
  logic [XLEN-1:0] addr;
  logic            misaligned;
  logic            to_dtcm;
  logic            sum_to_dtcm;
  logic [XLEN-1:0] store_value;
  logic [XLEN-1:0] store_lanes;
  logic [     3:0] store_be;
  logic [XLEN-1:0] vext_addr;

  assign pass = ex_valid_i && op_i.valid && guard_pass_new(
      op_i.guard, preds_i, cand_pass_i, cand_pval_i
  );
  assign is_mem = op_i.fn != SL_VEXT;
  assign base = base_i;
  assign sum = base + op_i.off;
  assign addr = op_i.postinc ? base : sum;

  always_comb begin
    unique case (op_i.size)
      SZ_B:    misaligned = 1'b0;
      SZ_H:    misaligned = addr[0];
      default: misaligned = addr[1:0] != 2'd0;
    endcase
  end

  // DTCM RANGE
  // The check does not wait for the full sum, because it decides the AXI hold
  // and with it the commit. The offset is a short signed immediate, so the
  // upper part of the sum is zero for one value of the upper base bits, set by
  // the offset sign and the carry out of the lower part.
  logic [XLEN-1:DTCM_AW] base_upper;
  logic                  upper_zero;
  logic                  upper_one;
  logic                  upper_ones;
  logic                  low_carry;
  logic                  off_negative;

  assign base_upper   = base[XLEN-1:DTCM_AW];
  assign upper_zero   = base_upper == '0;
  assign upper_one    = base_upper == (XLEN - DTCM_AW)'(1);
  assign upper_ones   = base_upper == '1;
  assign low_carry    = 1'(({1'b0, base[DTCM_AW-1:0]} + {1'b0, op_i.off[DTCM_AW-1:0]}) >> DTCM_AW);
  assign off_negative = op_i.off[XLEN-1];

  always_comb begin
    if (low_carry) begin
      sum_to_dtcm = off_negative ? upper_zero : upper_ones;
    end else begin
      sum_to_dtcm = off_negative ? upper_one : upper_zero;
    end
  end

  assign to_dtcm = op_i.postinc ? upper_zero : sum_to_dtcm;

  assign store_value = new_value(op_i.rs_new, rs_value_i, op_i.rs_cand, salu_res_i);

  // The store register is read through its one-hot select instead.
  logic unused_rs;
  assign unused_rs = ^op_i.rs;

  always_comb begin
    unique case (op_i.size)
      SZ_B: begin
        store_lanes = {4{store_value[7:0]}};
        store_be    = 4'b0001 << addr[1:0];
      end
      SZ_H: begin
        store_lanes = {2{store_value[15:0]}};
        store_be    = addr[1] ? 4'b1100 : 4'b0011;
      end
      default: begin
        store_lanes = store_value;
        store_be    = 4'b1111;
      end
    endcase
  end

  // VEXT element byte offset, element index scaled by size and wrapped to the register
  assign vext_addr = XLEN'((base << op_i.size) & XLEN'(VLEN / 8 - 1));

  // AXI ACCESS OF THE EX1 PACKET
  ax_state_e             ax_state_q;
  logic                  ax_err_q;
  logic      [ XLEN-1:0] ax_addr_q;
  logic      [ XLEN-1:0] ax_rdata_q;
  logic      [SEQ_W-1:0] ax_seq_q;
  logic                  axi_op;
  logic                  axi_start;
  logic                  axi_busy;
  logic                  axi_done;
  logic                  axi_err;
  logic      [ XLEN-1:0] axi_rdata;
  logic                  ex2_stall;

  assign axi_op = pass && is_mem && !to_dtcm && !misaligned;

  // The request leaves only in a cycle in which the packet could otherwise
  // commit, so a flush can no longer cancel an access the bus has seen.
  assign axi_start = axi_op && ax_state_q == AX_IDLE && others_ok_i && !ex2_stall &&
                     !redirect_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ax_state_q <= AX_IDLE;
      ax_err_q   <= 1'b0;
      ax_addr_q  <= '0;
      ax_rdata_q <= '0;
      ax_seq_q   <= '0;
    end else begin
      unique case (ax_state_q)
        AX_IDLE: begin
          if (axi_start) begin
            ax_state_q <= AX_WAIT;
          end
          // taken in every idle cycle, so the late start enables only the state
          ax_addr_q <= addr;
          ax_seq_q  <= seq_i;
        end
        AX_WAIT: begin
          if (axi_done) begin
            ax_state_q <= AX_DONE;
            ax_err_q   <= axi_err;
            ax_rdata_q <= axi_rdata;
          end
        end
        AX_DONE: begin
          if (commit_i || redirect_i.valid) ax_state_q <= AX_IDLE;
        end
      endcase
    end
  end

  sy_axi_master u_axi_master (
      .clk_i,
      .rst_ni,
      .start_i(axi_start),
      .we_i   (op_i.fn == SL_ST),
      .addr_i (addr),
      .size_i (op_i.size),
      .wdata_i(store_lanes),
      .be_i   (store_be),
      .busy_o (axi_busy),
      .done_o (axi_done),
      .err_o  (axi_err),
      .rdata_o(axi_rdata),
      .m_axi_req_o,
      .m_axi_rsp_i
  );

  // EX1 RESULTS
  logic bus_error;

  assign bus_error  = ax_state_q == AX_DONE && ax_err_q;
  assign pass_o     = pass;
  assign hold_o     = ex2_stall || (axi_op && ax_state_q != AX_DONE);
  assign axi_busy_o = ax_state_q == AX_WAIT || ax_state_q == AX_DONE;
  assign exc_o      = bus_error || (pass && is_mem && misaligned);
  assign cause_o    = bus_error ? EXC_BUS : EXC_MISALIGN;
  assign eaddr_o    = bus_error ? ax_addr_q : addr;

  always_comb begin
    inc_wr_o      = '0;
    inc_wr_o.we   = commit_i && pass && is_mem && op_i.postinc;
    inc_wr_o.addr = op_i.ra;
    inc_wr_o.data = sum;
    inc_wr_o.seq  = seq_i;
  end

  // EX2
  ex2_t ex2_q;
  ex2_t ex2_d;
  logic ex2_push;
  logic ex2_leave;

  assign ex2_stall = ex2_q.valid && ex2_q.src == SRC_DTCM && !dtcm_gnt_i;
  assign ex2_leave = ex2_q.valid && !ex2_stall;
  assign ex2_push  = commit_i && pass && (!is_mem || to_dtcm || op_i.fn == SL_LD);

  always_comb begin
    ex2_d       = '0;
    ex2_d.valid = 1'b1;
    ex2_d.we    = op_i.fn == SL_ST;
    ex2_d.addr  = addr;
    ex2_d.data  = store_lanes;
    ex2_d.be    = store_be;
    ex2_d.size  = op_i.size;
    ex2_d.zext  = op_i.zext;
    ex2_d.rd    = op_i.rd;
    ex2_d.vs    = op_i.vs;
    ex2_d.seq   = seq_i;
    if (!is_mem) begin
      ex2_d.src  = SRC_VEXT;
      ex2_d.addr = vext_addr;
    end else if (to_dtcm) begin
      ex2_d.src = SRC_DTCM;
    end else begin
      ex2_d.src  = SRC_AXI;
      ex2_d.data = ax_rdata_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex2_q <= '0;
    end else if (ex2_push) begin
      ex2_q <= ex2_d;
    end else if (ex2_leave) begin
      ex2_q.valid <= 1'b0;
    end
  end

  always_comb begin
    dtcm_req_o       = '0;
    dtcm_req_o.req   = ex2_q.valid && ex2_q.src == SRC_DTCM;
    dtcm_req_o.we    = ex2_q.we;
    dtcm_req_o.addr  = ex2_q.addr;
    dtcm_req_o.wdata = ex2_q.data;
    dtcm_req_o.be    = ex2_q.be;
    dtcm_req_o.seq   = ex2_q.seq;
  end

  assign vext_req_o  = ex2_q.valid && ex2_q.src == SRC_VEXT;
  assign vext_vs_o   = ex2_q.vs;
  assign vext_word_o = ex2_q.addr[VBYTE_AW-1:$clog2(XLEN/8)];

  // EX3
  ex3_t            ex3_q;
  logic [XLEN-1:0] word;
  logic [XLEN-1:0] shifted;
  logic [XLEN-1:0] result;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex3_q <= '0;
    end else begin
      ex3_q.valid <= ex2_leave && !ex2_q.we;
      if (ex2_leave && !ex2_q.we) begin
        ex3_q.src  <= ex2_q.src;
        ex3_q.lane <= ex2_q.addr[1:0];
        ex3_q.size <= ex2_q.size;
        ex3_q.zext <= ex2_q.zext;
        ex3_q.rd   <= ex2_q.rd;
        ex3_q.data <= ex2_q.data;
        ex3_q.seq  <= ex2_q.seq;
      end
    end
  end

  always_comb begin
    unique case (ex3_q.src)
      SRC_DTCM: word = dtcm_rdata_i;
      SRC_VEXT: word = vext_data_i;
      default:  word = ex3_q.data;
    endcase
    shifted = word >> {ex3_q.lane, 3'b000};
    unique case (ex3_q.size)
      SZ_B:    result = {{24{shifted[7] && !ex3_q.zext}}, shifted[7:0]};
      SZ_H:    result = {{16{shifted[15] && !ex3_q.zext}}, shifted[15:0]};
      default: result = shifted;
    endcase
  end

  always_comb begin
    ld_wr_o      = '0;
    ld_wr_o.we   = ex3_q.valid;
    ld_wr_o.addr = ex3_q.rd;
    ld_wr_o.data = result;
    ld_wr_o.seq  = ex3_q.seq;
  end

  assign idle_o = !ex2_q.valid && !ex3_q.valid && ax_state_q == AX_IDLE;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [2:0] bank_wait_q;  // cycles the EX2 access has waited for its grant

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bank_wait_q <= '0;
    else bank_wait_q <= ex2_stall ? bank_wait_q + 3'd1 : 3'd0;
  end

  `SY_ASSERT_NEVER(commit_while_held, commit_i && hold_o)
  `SY_ASSERT_NEVER(push_into_stall, ex2_push && ex2_stall)
  `SY_ASSERT_NEVER(commit_misaligned, commit_i && pass && is_mem && misaligned)
  `SY_ASSERT_NEVER(start_while_busy, axi_start && axi_busy)
  `SY_ASSERT_NEVER(axi_preempted, ax_state_q == AX_WAIT && redirect_i.valid)
  `SY_ASSERT(axi_packet_kept,
             ax_state_q == AX_WAIT || ax_state_q == AX_DONE |-> ex_valid_i && seq_i == ax_seq_q)
  `SY_ASSERT(axi_done_idle, ax_state_q == AX_DONE |-> !axi_busy)
  `SY_ASSERT(bank_wait_bound, ex2_stall |-> bank_wait_q < 3'd3)
  `SY_ASSERT_KNOWN(dtcm_gnt_known, dtcm_req_o.req && dtcm_gnt_i)
  `SY_ASSERT_KNOWN(ld_wr_known, ld_wr_o.we)
  `SY_ASSERT(to_dtcm_exact, op_i.valid && is_mem |-> to_dtcm == (addr[XLEN-1:DTCM_AW] == '0))
  `SY_ASSERT(off_short,
             op_i.valid |-> op_i.off[XLEN-1:DTCM_AW] == {(XLEN - DTCM_AW) {off_negative}})
`endif

endmodule
