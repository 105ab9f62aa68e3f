// Core control: commit decision, exceptions, interrupts, run and halt, control registers.
`include "sy_assert.svh"

module sy_ctrl
  import sy_pkg::*;
#(
    parameter int unsigned ISSUE_W    = 4,
    parameter int unsigned ITCM_BYTES = 32768
) (
    input logic clk_i,
    input logic rst_ni,
    // pins
    input logic [XLEN-1:0] boot_addr_i,
    input logic run_i,
    input logic step_i,
    input logic [IRQ_N-1:0] irq_i,  // synchronized levels
    input logic nmi_i,  // synchronized level
    output logic irq_ack_o,
    output logic [IRQ_ID_W-1:0] irq_ack_id_o,
    output logic exc_valid_o,
    output logic [CAUSE_W-1:0] exc_cause_o,
    output logic halted_o,
    // EX1 packet and unit status
    input dec_pkt_t ex_pkt_i,
    input logic [N_WSRC-1:0] wsrc_pass_i,  // guard pass of every write source
    input logic has_vec_i,
    input logic vq_full_i,
    input logic ctl_pass_i,
    input logic ctl_hold_i,
    input logic sls_hold_i,
    input logic sls_exc_i,
    input exc_cause_e sls_cause_i,
    input logic [XLEN-1:0] sls_eaddr_i,
    input logic sls_axi_busy_i,
    input logic sls_idle_i,
    input logic [1:0] br_count_i,
    input logic [XLEN-1:0] br_target_i,
    input commit_t ctl_commit_i,
    // quiescence for halt
    input logic fetch_idle_i,
    input logic vq_empty_i,
    input logic vissue_idle_i,
    input logic vlsu_busy_i,
    // handler line in the fetch side buffer
    output logic vec_req_o,
    output logic [XLEN-1:0] vec_addr_o,
    input logic vec_ready_i,
    // control registers
    input logic [NUM_PREDS-1:0] preds_i,
    input logic [CREG_AW-1:0] creg_raddr_i,
    output logic [XLEN-1:0] creg_rdata_o,
    output logic [XLEN-1:0] irp_o,
    output logic [XLEN-1:0] nrp_o,
    output logic [XLEN-1:0] epc_o,
    output logic [1:0] ebd_o,
    output logic [XLEN-1:0] ebt_o,
    output loop_state_t loop_state_o,
    // decisions
    output logic commit_o,
    output logic others_ok_o,  // the packet could commit but for the scalar memory unit
    output redirect_t redirect_o,
    // takes in their own cycle, for the trace
    output logic exc_take_o,
    output logic [CAUSE_W-1:0] exc_take_cause_o,
    output logic irq_take_o,
    output logic [IRQ_ID_W-1:0] irq_take_id_o
);

  localparam int unsigned LINE_BYTES = ISSUE_W * OP_BYTES;
  localparam int unsigned CSR_BITS = CSR_EXCACT + 1;
  localparam logic [XLEN-1:0] LINE_MASK = ~XLEN'(LINE_BYTES - 1);
  localparam logic [XLEN-1:0] PC_MASK = XLEN'(ITCM_BYTES - 1);

  typedef enum logic [1:0] {
    ST_BOOT,
    ST_HALTED,
    ST_RUN,
    ST_STEP
  } run_state_e;

  // STATE
  run_state_e                 state_q;
  logic        [    XLEN-1:0] pc_q;  // resume address while halted
  logic                       stop_q;  // double fault, wait for run_i low
  logic                       stepped_q;
  logic                       entry_wait_q;
  logic                       halted_q;

  logic        [CSR_BITS-1:0] csr_q;
  logic        [   IRQ_N-1:0] ier_q;
  logic        [    XLEN-1:0] istp_q;
  logic        [    XLEN-1:0] irp_q;
  logic        [    XLEN-1:0] nrp_q;
  logic        [    XLEN-1:0] epc_q;
  exc_cause_e                 ecause_q;
  logic        [    XLEN-1:0] eaddr_q;
  logic        [    XLEN-1:0] ebt_q;
  logic        [         1:0] ebd_q;
  loop_state_t                loop_q;
  logic        [  2*XLEN-1:0] cycle_q;
  logic        [    XLEN-1:0] cychi_q;
  exc_cause_e                 exc_cause_q;

  // MOVES INTO CONTROL REGISTERS
  logic                       creg_we;
  logic        [    XLEN-1:0] creg_wdata;

  assign creg_we = ctl_commit_i.creg_we;
  assign creg_wdata = ctl_commit_i.creg_data;

  // EXCEPTION CHECKS
  logic ex_valid;
  logic collision;
  logic misaligned;
  logic packet_fault;
  logic exc_any;
  exc_cause_e exc_cause;
  logic [XLEN-1:0] exc_addr;

  assign ex_valid = ex_pkt_i.valid;

  always_comb begin
    collision = 1'b0;
    for (int unsigned i = 0; i < N_WSRC; i++) begin
      for (int unsigned j = i + 1; j < N_WSRC; j++) begin
        collision |= ex_pkt_i.coll[i][j] && wsrc_pass_i[i] && wsrc_pass_i[j];
      end
    end
  end

  // A packet that overflows the loop buffer keeps its ops, so its other
  // faults are found and take priority. It commits nothing, and others_ok
  // keeps its AXI access from going out, as for a collision.
  assign misaligned   = sls_exc_i && sls_cause_i == EXC_MISALIGN;
  assign packet_fault = ex_pkt_i.exc || collision || ex_pkt_i.ovf;
  assign exc_any      = ex_valid && (packet_fault || sls_exc_i);

  always_comb begin
    if (ex_pkt_i.exc) begin
      exc_cause = EXC_ILLEGAL;
      exc_addr  = '0;
    end else if (collision) begin
      exc_cause = EXC_COLLISION;
      exc_addr  = '0;
    end else if (misaligned) begin
      exc_cause = EXC_MISALIGN;
      exc_addr  = sls_eaddr_i;
    end else if (ex_pkt_i.ovf) begin
      exc_cause = EXC_LOOP_OVF;
      exc_addr  = '0;
    end else begin
      exc_cause = sls_cause_i;
      exc_addr  = sls_eaddr_i;
    end
  end

  // INTERRUPT SELECTION
  logic best_valid;
  logic best_nmi;
  logic [IRQ_ID_W-1:0] best_id;
  logic [IRQ_ID_W-1:0] best_entry;
  logic [XLEN-1:0] best_addr;
  logic [IRQ_N-1:0] irq_pending;

  assign irq_pending = irq_i & ier_q & {IRQ_N{csr_q[CSR_GIE]}};

  always_comb begin
    best_nmi = nmi_i && !csr_q[CSR_NMIACT];
    best_valid = best_nmi;
    best_id = ACK_ID_NMI;
    if (!best_nmi) begin
      for (int i = IRQ_N - 1; i >= 0; i--) begin
        if (irq_pending[i]) begin
          best_valid = 1'b1;
          best_id = IRQ_ID_W'(i);
        end
      end
    end
  end

  assign best_entry = best_nmi ? VEC_NMI : best_id + IRQ_ID_W'(1);
  assign best_addr  = istp_q + XLEN'(best_entry) * XLEN'(LINE_BYTES);

  // BOUNDARY AND TAKE DECISIONS
  // An interrupt or a halt pre-empts the EX1 packet only outside a branch
  // shadow and never after its AXI request has gone out.
  logic running;
  logic boundary;
  logic entry_hold;
  logic vec_hold;
  logic halt_req;
  logic halt_take;
  logic exc_take;
  logic double_fault;
  exc_cause_e take_cause;
  logic irq_due;
  logic irq_take;
  logic commit;

  assign running = (state_q == ST_RUN) || (state_q == ST_STEP);
  assign boundary = running && ex_valid && (ex_pkt_i.dly == '0) && (br_count_i == '0) &&
      !sls_axi_busy_i;
  assign entry_hold = entry_wait_q && !sls_idle_i;
  assign vec_hold = has_vec_i && vq_full_i;

  assign halt_req = ((state_q == ST_RUN) && !run_i) || ((state_q == ST_STEP) && stepped_q);
  assign halt_take = halt_req && boundary;
  assign exc_take = running && exc_any && !entry_hold && !halt_take;
  assign double_fault = exc_take && csr_q[CSR_EXCACT];
  assign take_cause = double_fault ? EXC_DOUBLE : exc_cause;

  // A packet at a boundary waits for the handler line once an interrupt is
  // chosen. Letting a branch packet commit instead would add a whole shadow
  // to the entry latency. The take also waits for a second cycle of ready,
  // because dispatch registers the address sums of the handler packet.
  logic vec_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vec_ready_q <= 1'b0;
    end else begin
      vec_ready_q <= vec_ready_i;
    end
  end

  assign irq_due = (state_q == ST_RUN) && run_i && best_valid && boundary && !exc_any;
  assign irq_take = irq_due && vec_ready_i && vec_ready_q;

  assign commit = running && ex_valid && !exc_any && !vec_hold && !ctl_hold_i && !sls_hold_i &&
      !entry_hold && !halt_take && !irq_due;

  assign others_ok_o = running && ex_valid && !packet_fault && !vec_hold &&
      !ctl_hold_i && !entry_hold && !halt_take && !irq_due;
  assign commit_o = commit;

  // HANDLER LINE REQUEST
  // The request is a level held while an interrupt is chosen, and fetch
  // qualifies its ready flag with the requested address.
  assign vec_req_o = (state_q == ST_RUN) && best_valid;
  assign vec_addr_o = best_addr;

  // RUN CONTROL
  logic drained;
  logic resume;
  logic step_start;
  logic boot_run;

  assign drained = fetch_idle_i && sls_idle_i && vq_empty_i && vissue_idle_i && !vlsu_busy_i;
  assign boot_run = (state_q == ST_BOOT) && run_i;
  assign resume = (state_q == ST_HALTED) && run_i && !stop_q;
  assign step_start = (state_q == ST_HALTED) && step_i && !resume && drained;

  // REDIRECT
  always_comb begin
    redirect_o = '0;
    if (boot_run) begin
      redirect_o.valid = 1'b1;
      redirect_o.pc = boot_addr_i;
    end else if (resume || step_start) begin
      redirect_o.valid = 1'b1;
      redirect_o.pc = pc_q;
    end else if (halt_take || double_fault) begin
      redirect_o.valid = 1'b1;
      redirect_o.pc = ex_pkt_i.pc;
      redirect_o.halt = 1'b1;
    end else if (exc_take) begin
      redirect_o.valid = 1'b1;
      redirect_o.pc = istp_q + XLEN'(VEC_EXC) * XLEN'(LINE_BYTES);
    end else if (irq_take) begin
      redirect_o.valid = 1'b1;
      redirect_o.pc = best_addr;
      redirect_o.vec = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_BOOT;
      pc_q <= '0;
      stop_q <= 1'b0;
      stepped_q <= 1'b0;
    end else begin
      if (!run_i) begin
        stop_q <= 1'b0;
      end
      unique case (state_q)
        ST_BOOT: begin
          pc_q <= boot_addr_i;
          state_q <= run_i ? ST_RUN : ST_HALTED;
        end
        ST_HALTED: begin
          stepped_q <= 1'b0;
          if (resume) begin
            state_q <= ST_RUN;
          end else if (step_start) begin
            state_q <= ST_STEP;
          end
        end
        default: begin
          if (commit || (exc_take && !double_fault)) begin
            stepped_q <= 1'b1;
          end
          if (halt_take || double_fault) begin
            state_q <= ST_HALTED;
            pc_q <= ex_pkt_i.pc;
          end
          if (double_fault) begin
            stop_q <= 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_wait_q <= 1'b0;
      halted_q <= 1'b0;
    end else begin
      // The wait ends once the older scalar accesses have drained, so that
      // the packet's own AXI access cannot hold it.
      if (redirect_o.valid) begin
        entry_wait_q <= 1'b1;
      end else if (sls_idle_i) begin
        entry_wait_q <= 1'b0;
      end
      halted_q <= (state_q == ST_HALTED) && drained;
    end
  end

  assign halted_o = halted_q;

  // CONTROL REGISTERS
  logic ret_irq;
  logic ret_nmi;
  logic ret_exc;
  logic cyclo_read;

  assign ret_irq = ctl_commit_i.br_taken && (ex_pkt_i.ctl.fn == CF_RETI);
  assign ret_nmi = ctl_commit_i.br_taken && (ex_pkt_i.ctl.fn == CF_RETN);
  assign ret_exc = ctl_commit_i.br_taken && (ex_pkt_i.ctl.fn == CF_RETE);
  assign cyclo_read = commit && ctl_pass_i && (ex_pkt_i.ctl.fn == CF_MVC_FROM) &&
      (ex_pkt_i.ctl.creg == CR_CYCLO);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_q <= '0;
      ier_q <= '0;
      istp_q <= '0;
      irp_q <= '0;
      nrp_q <= '0;
      epc_q <= '0;
      ecause_q <= EXC_NONE;
      eaddr_q <= '0;
      ebt_q <= '0;
      ebd_q <= '0;
      exc_cause_q <= EXC_NONE;
    end else begin
      // moves into control registers
      if (creg_we) begin
        unique case (ctl_commit_i.creg)
          CR_CSR: csr_q <= creg_wdata[CSR_BITS-1:0];
          CR_IER: ier_q <= creg_wdata[IRQ_N-1:0];
          CR_ISTP: istp_q <= creg_wdata & LINE_MASK;
          CR_IRP: irp_q <= creg_wdata;
          CR_NRP: nrp_q <= creg_wdata;
          CR_EPC: epc_q <= creg_wdata;
          CR_ECAUSE: ecause_q <= exc_cause_e'(creg_wdata[CAUSE_W-1:0]);
          CR_EADDR: eaddr_q <= creg_wdata;
          CR_EBT: ebt_q <= creg_wdata;
          CR_EBD: ebd_q <= creg_wdata[1:0];
          default: ;
        endcase
      end

      // returns restore only their own level
      if (ret_irq) begin
        csr_q[CSR_GIE] <= csr_q[CSR_PGIE];
      end
      if (ret_nmi) begin
        csr_q[CSR_GIE] <= csr_q[CSR_NPGIE];
        csr_q[CSR_NMIACT] <= 1'b0;
      end
      if (ret_exc) begin
        csr_q[CSR_GIE] <= csr_q[CSR_EPGIE];
        csr_q[CSR_EXCACT] <= 1'b0;
      end

      // exception entry
      if (exc_take) begin
        exc_cause_q <= take_cause;
      end
      if (double_fault) begin
        ecause_q <= EXC_DOUBLE;
      end else if (exc_take) begin
        epc_q <= ex_pkt_i.pc;
        ecause_q <= exc_cause;
        eaddr_q <= exc_addr;
        ebt_q <= (br_count_i != '0) ? (br_target_i & PC_MASK) : '0;
        ebd_q <= br_count_i;
        csr_q[CSR_EPGIE] <= csr_q[CSR_GIE];
        csr_q[CSR_GIE] <= 1'b0;
        csr_q[CSR_EXCACT] <= 1'b1;
      end

      // interrupt entry
      if (irq_take && best_nmi) begin
        nrp_q <= ex_pkt_i.pc;
        csr_q[CSR_NPGIE] <= csr_q[CSR_GIE];
        csr_q[CSR_GIE] <= 1'b0;
        csr_q[CSR_NMIACT] <= 1'b1;
      end else if (irq_take) begin
        irp_q <= ex_pkt_i.pc;
        csr_q[CSR_PGIE] <= csr_q[CSR_GIE];
        csr_q[CSR_GIE] <= 1'b0;
      end
    end
  end

  // LOOP REGISTERS
  // A committed packet writes only the counts its own loop decision changed,
  // then any loop setup, then any move to a loop register. A setup writes its
  // addresses modulo the ITCM size, and a move writes its data unchanged.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_q <= '0;
    end else if (commit) begin
      for (int unsigned n = 0; n < 2; n++) begin
        if (ex_pkt_i.loop.wr[n]) begin
          loop_q.count[n] <= ex_pkt_i.loop.cnt[n];
        end
      end
      if (ctl_commit_i.loop_set) begin
        loop_q.start[ctl_commit_i.loop_n] <= ctl_commit_i.loop_start & PC_MASK;
        loop_q.last[ctl_commit_i.loop_n]  <= ctl_commit_i.loop_end & PC_MASK;
        loop_q.count[ctl_commit_i.loop_n] <= ctl_commit_i.loop_count;
      end
      if (creg_we) begin
        unique case (ctl_commit_i.creg)
          CR_LC0:  loop_q.count[0] <= creg_wdata;
          CR_LS0:  loop_q.start[0] <= creg_wdata;
          CR_LE0:  loop_q.last[0] <= creg_wdata;
          CR_LC1:  loop_q.count[1] <= creg_wdata;
          CR_LS1:  loop_q.start[1] <= creg_wdata;
          CR_LE1:  loop_q.last[1] <= creg_wdata;
          default: ;
        endcase
      end
    end
  end

  assign loop_state_o = loop_q;

  // CYCLE COUNTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
      cychi_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (cyclo_read) begin
        cychi_q <= cycle_q[2*XLEN-1:XLEN];
      end
    end
  end

  // CONTROL REGISTER READ
  always_comb begin
    unique case (creg_raddr_i)
      CR_CSR: creg_rdata_o = XLEN'(csr_q);
      CR_IER: creg_rdata_o = XLEN'(ier_q);
      CR_IFR: creg_rdata_o = XLEN'(irq_i);
      CR_ISTP: creg_rdata_o = istp_q;
      CR_IRP: creg_rdata_o = irp_q;
      CR_NRP: creg_rdata_o = nrp_q;
      CR_EPC: creg_rdata_o = epc_q;
      CR_ECAUSE: creg_rdata_o = XLEN'(ecause_q);
      CR_EADDR: creg_rdata_o = eaddr_q;
      CR_LC0: creg_rdata_o = loop_q.count[0];
      CR_LS0: creg_rdata_o = loop_q.start[0];
      CR_LE0: creg_rdata_o = loop_q.last[0];
      CR_LC1: creg_rdata_o = loop_q.count[1];
      CR_LS1: creg_rdata_o = loop_q.start[1];
      CR_LE1: creg_rdata_o = loop_q.last[1];
      CR_PRED: creg_rdata_o = XLEN'(preds_i);
      CR_CYCLO: creg_rdata_o = cycle_q[XLEN-1:0];
      CR_CYCHI: creg_rdata_o = cychi_q;
      CR_EBT: creg_rdata_o = ebt_q;
      CR_EBD: creg_rdata_o = XLEN'(ebd_q);
      default: creg_rdata_o = '0;
    endcase
  end

  // Only the control fields of the packet and of the committed CTL op are read here.
  logic unused_fields;
  assign unused_fields = ^{ex_pkt_i, ctl_commit_i};

  assign irp_o = irp_q;
  assign nrp_o = nrp_q;
  assign epc_o = epc_q;
  assign ebd_o = ebd_q;
  assign ebt_o = ebt_q;

  // STATUS PINS
  // The pins are registered and follow the take by one cycle, because the take
  // decision ends too late in the cycle for the output budget.
  logic                exc_valid_q;
  logic                irq_ack_q;
  logic [IRQ_ID_W-1:0] irq_ack_id_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exc_valid_q <= 1'b0;
      irq_ack_q <= 1'b0;
      irq_ack_id_q <= '0;
    end else begin
      exc_valid_q <= exc_take;
      irq_ack_q   <= irq_take;
      if (irq_take) begin
        irq_ack_id_q <= best_id;
      end
    end
  end

  assign irq_ack_o = irq_ack_q;
  assign irq_ack_id_o = irq_ack_id_q;
  assign exc_valid_o = exc_valid_q;
  assign exc_cause_o = exc_cause_q;

  assign exc_take_o = exc_take;
  assign exc_take_cause_o = take_cause;
  assign irq_take_o = irq_take;
  assign irq_take_id_o = best_id;

  // ASSERTIONS
`ifndef SYNTHESIS
  `SY_ASSERT_NEVER(commit_without_packet, commit && !ex_valid)
  `SY_ASSERT_NEVER(commit_and_redirect, commit && redirect_o.valid)
  `SY_ASSERT_NEVER(irq_and_exception, irq_take && exc_take)
  `SY_ASSERT_NEVER(irq_in_shadow, irq_take && (ex_pkt_i.dly != '0))
  `SY_ASSERT_NEVER(irq_over_axi, irq_take && sls_axi_busy_i)
  `SY_ASSERT_NEVER(entry_wait_on_own_access, entry_hold && sls_axi_busy_i)
  `SY_ASSERT_NEVER(commit_while_halted, commit && (state_q == ST_HALTED))
  `SY_ASSERT(ack_is_pulse, irq_ack_o |=> !irq_ack_o)
  `SY_ASSERT(exc_is_pulse, exc_valid_o |=> !exc_valid_o)
  `SY_ASSERT_KNOWN(commit_known, commit)
  `SY_ASSERT_NEVER(overflow_with_bus_error, ex_valid && ex_pkt_i.ovf && sls_exc_i && !misaligned)
  `SY_COVER(overflow_beside_fault, exc_take && ex_pkt_i.ovf && exc_cause != EXC_LOOP_OVF)
  `SY_ASSERT_KNOWN(redirect_known, redirect_o.valid)
  `SY_COVER(nmi_taken, irq_take && best_nmi)
  `SY_COVER(double_fault_taken, double_fault)
`endif

endmodule
