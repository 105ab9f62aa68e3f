// Pre-decodes the control op of the packet in packet assembly.
`include "sy_assert.svh"

module sy_fetch_predecode
  import sy_pkg::*;
#(
    parameter  int unsigned ISSUE_W    = 4,
    parameter  int unsigned ITCM_BYTES = 32768,
    localparam int unsigned CNT_W      = $clog2(ISSUE_W + 1)
) (
    input  logic               clk_i,             // assertions only
    input  logic               rst_ni,
    input  logic [   XLEN-1:0] pc_i,
    input  logic               valid_i,           // a packet is available in PA
    // packet sources
    input  logic               buffered_i,        // the packet comes from the loop buffer
    input  logic               slot_zero_i,       // from its slot 0
    input  op_t  [ISSUE_W-1:0] first_ops_i,
    input  logic [  CNT_W-1:0] first_count_i,
    input  op_t  [ISSUE_W-1:0] rest_ops_i,
    input  logic [  CNT_W-1:0] rest_count_i,
    input  op_t  [ISSUE_W-1:0] align_ops_i,
    input  logic [ISSUE_W-1:0] align_valid_i,
    // control flags of the fetch-buffer entries
    input  logic               fifo_ctl_i,
    input  logic [        2:0] fifo_ctl_major_i,
    input  logic               fifo_ctl_n_i,
    // decoded control op
    output logic               branch_o,          // B or BR
    output logic               jump_o,            // B
    output logic [       18:0] body_o,
    output logic               setup_o,           // LOOP or LOOPI
    output logic               setup_n_o,
    output logic               setup_imm_o,
    output logic [   XLEN-1:0] setup_start_o,
    output logic [   XLEN-1:0] setup_last_o,
    output logic [   XLEN-1:0] setup_count_o,
    output logic               move_o,            // MVC to LC, LS or LE
    output logic               move_n_o,
    output logic               move_start_o,      // and to LS without a guard
    output logic               move_guarded_start_o  // or to LS with one
);

  // CONTROL OP
  // Each source is reduced to its control op before the source is picked,
  // so the late loop-buffer hit selects one op rather than the packet.
  op_t  first_ctl_op;
  logic first_ctl;
  op_t  rest_ctl_op;
  logic rest_ctl;
  op_t  align_ctl_op;
  logic align_ctl;
  op_t  lb_ctl_op;
  logic lb_ctl;
  // Only the major and body fields of the picked control op are read.
  /* verilator lint_off UNUSEDSIGNAL */
  op_t  ctl_op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic has_ctl;

  always_comb begin
    first_ctl_op = '0;
    first_ctl    = 1'b0;
    rest_ctl_op  = '0;
    rest_ctl     = 1'b0;
    align_ctl_op = '0;
    align_ctl    = 1'b0;
    for (int unsigned k = 0; k < ISSUE_W; k++) begin
      if (CNT_W'(k) < first_count_i && first_ops_i[k].cls == CLS_CTL) begin
        first_ctl_op = first_ctl_op | first_ops_i[k];
        first_ctl    = 1'b1;
      end
      if (CNT_W'(k) < rest_count_i && rest_ops_i[k].cls == CLS_CTL) begin
        rest_ctl_op = rest_ctl_op | rest_ops_i[k];
        rest_ctl    = 1'b1;
      end
      if (align_valid_i[k] && align_ops_i[k].cls == CLS_CTL) begin
        align_ctl_op = align_ctl_op | align_ops_i[k];
        align_ctl    = 1'b1;
      end
    end
  end

  assign lb_ctl_op = slot_zero_i ? first_ctl_op : rest_ctl_op;
  assign lb_ctl    = slot_zero_i ? first_ctl : rest_ctl;
  assign ctl_op    = buffered_i ? lb_ctl_op : align_ctl_op;
  assign has_ctl   = buffered_i ? lb_ctl : align_ctl;
  assign body_o    = ctl_op.body;
  assign branch_o  = has_ctl && (ctl_op.major == MJ_B || ctl_op.major == MJ_BREG);
  assign jump_o    = has_ctl && ctl_op.major == MJ_B;

  // LOOP SETUP
  // A setup can hold the packet, which the delay-packet check waits on, so
  // it is found from the flags of each buffer entry rather than from the
  // assembled packet.
  logic       setup_ctl;
  logic [2:0] setup_major;

  assign setup_ctl   = buffered_i ? lb_ctl : fifo_ctl_i;
  assign setup_major = buffered_i ? lb_ctl_op.major : fifo_ctl_major_i;
  assign setup_o     = setup_ctl && (setup_major == MJ_LOOP || setup_major == MJ_LOOPI);
  assign setup_imm_o = ctl_op.major == MJ_LOOPI;
  assign setup_n_o   = buffered_i ? lb_ctl_op.body[18] : fifo_ctl_n_i;

  // Both addresses are added to the pc side by side, to keep one adder on the
  // path from the fetch buffer to the loop state. They wrap at the ITCM top
  // like the PC, so a body across the top still meets its end packet.
  localparam logic [XLEN-1:0] PC_MASK = XLEN'(ITCM_BYTES - 1);

  logic [4:0] setup_offset;  // ops from the setup to the start packet
  logic [8:0] setup_span;  // ops from the setup to the end packet

  always_comb begin
    if (setup_imm_o) begin
      setup_offset  = {1'b0, ctl_op.body[10:7]};
      setup_span    = 9'(ctl_op.body[10:7]) + 9'(ctl_op.body[6:0]);
      setup_count_o = {{(XLEN - 7) {1'b0}}, ctl_op.body[17:11]};
    end else begin
      setup_offset  = ctl_op.body[12:8];
      setup_span    = 9'(ctl_op.body[12:8]) + 9'(ctl_op.body[7:0]);
      setup_count_o = '0;
    end
  end

  assign setup_start_o = (pc_i + {{(XLEN - 7) {1'b0}}, setup_offset, 2'b00}) & PC_MASK;
  assign setup_last_o  = (pc_i + {{(XLEN - 11) {1'b0}}, setup_span, 2'b00}) & PC_MASK;

  // LOOP-REGISTER MOVE
  logic [CREG_AW-1:0] move_creg;

  assign move_creg = ctl_op.body[CREG_AW-1:0];
  assign move_o    = has_ctl && ctl_op.major == MJ_MVC && ctl_op.body[18] &&
                     move_creg >= CR_LC0 && move_creg <= CR_LE1;
  assign move_n_o = move_creg >= CR_LC1;
  assign move_start_o = move_o && !ctl_op.gen && (move_creg == CR_LS0 || move_creg == CR_LS1);
  assign move_guarded_start_o = move_o && ctl_op.gen &&
                                (move_creg == CR_LS0 || move_creg == CR_LS1);

  // ASSERTIONS
`ifndef SYNTHESIS
  `SY_ASSERT(setup_matches_packet,
             valid_i |-> setup_o == (has_ctl && ctl_op.major inside {MJ_LOOP, MJ_LOOPI}))
  `SY_ASSERT(setup_loop_matches_packet, valid_i |-> setup_n_o == ctl_op.body[18])
  `SY_ASSERT_NEVER(setup_and_move, valid_i && setup_o && move_o)
`endif

endmodule
