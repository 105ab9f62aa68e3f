// Core control with irq_ack_id_o shown only while irq_ack_o is high, as the interface defines it.
module m001_ports
  import sy_pkg::*;
#(
    parameter int unsigned ISSUE_W    = 4,
    parameter int unsigned ITCM_BYTES = 32768
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [     XLEN-1:0] boot_addr_i,
    input  logic                 run_i,
    input  logic                 step_i,
    input  logic [    IRQ_N-1:0] irq_i,
    input  logic                 nmi_i,
    output logic                 irq_ack_o,
    output logic [ IRQ_ID_W-1:0] irq_ack_id_o,
    output logic                 exc_valid_o,
    output logic [  CAUSE_W-1:0] exc_cause_o,
    output logic                 halted_o,
    input  dec_pkt_t             ex_pkt_i,
    input  logic [   N_WSRC-1:0] wsrc_pass_i,
    input  logic                 has_vec_i,
    input  logic                 vq_full_i,
    input  logic                 ctl_pass_i,
    input  logic                 ctl_hold_i,
    input  logic                 sls_hold_i,
    input  logic                 sls_exc_i,
    input  exc_cause_e           sls_cause_i,
    input  logic [     XLEN-1:0] sls_eaddr_i,
    input  logic                 sls_axi_busy_i,
    input  logic                 sls_idle_i,
    input  logic [          1:0] br_count_i,
    input  logic [     XLEN-1:0] br_target_i,
    input  commit_t              ctl_commit_i,
    input  logic                 fetch_idle_i,
    input  logic                 vq_empty_i,
    input  logic                 vissue_idle_i,
    input  logic                 vlsu_busy_i,
    output logic                 vec_req_o,
    output logic [     XLEN-1:0] vec_addr_o,
    input  logic                 vec_ready_i,
    input  logic [NUM_PREDS-1:0] preds_i,
    input  logic [  CREG_AW-1:0] creg_raddr_i,
    output logic [     XLEN-1:0] creg_rdata_o,
    output logic [     XLEN-1:0] irp_o,
    output logic [     XLEN-1:0] nrp_o,
    output logic [     XLEN-1:0] epc_o,
    output logic [          1:0] ebd_o,
    output logic [     XLEN-1:0] ebt_o,
    output loop_state_t          loop_state_o,
    output logic                 commit_o,
    output logic                 others_ok_o,
    output redirect_t            redirect_o,
    output logic                 exc_take_o,
    output logic [  CAUSE_W-1:0] exc_take_cause_o,
    output logic                 irq_take_o,
    output logic [ IRQ_ID_W-1:0] irq_take_id_o
);

  logic [IRQ_ID_W-1:0] ack_id;

  sy_ctrl #(
      .ISSUE_W   (ISSUE_W),
      .ITCM_BYTES(ITCM_BYTES)
  ) u_ctrl (
      .irq_ack_id_o(ack_id),
      .*
  );

  assign irq_ack_id_o = irq_ack_o ? ack_id : '0;

endmodule
