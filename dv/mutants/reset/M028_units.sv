// VALU, permute unit and MAC with the scalar-derived input cleared where the op does not read it.
module m028_valu
  import sy_pkg::*;
#(
    parameter bit SCRUB = 1'b0,
    parameter int unsigned VLEN = 128,
    localparam int unsigned VBYTES = VLEN / 8
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     valid_i,
    input  valu_ctrl_t               ctrl_i,
    input  valu_shift_t              shift_i,
    input  logic        [  VLEN-1:0] x_i,
    input  logic        [  VLEN-1:0] y_i,
    output logic        [  VLEN-1:0] result_o,
    output logic        [VBYTES-1:0] flags_o
);

  logic        shift;
  valu_shift_t masks;

  assign shift = ctrl_i.sel_right || ctrl_i.sel_left;
  assign masks = (SCRUB && !shift) ? '0 : shift_i;

  sy_valu #(
      .VLEN(VLEN)
  ) u_valu (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_i),
      .ctrl_i  (ctrl_i),
      .shift_i (masks),
      .x_i     (x_i),
      .y_i     (y_i),
      .result_o(result_o),
      .flags_o (flags_o)
  );

endmodule

module m028_permute
  import sy_pkg::*;
#(
    parameter bit SCRUB = 1'b0,
    parameter int unsigned VLEN = 128,
    localparam int unsigned VBYTES = VLEN / 8
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              valid_i,
    input  logic [       2:0] major_i,
    input  logic [       6:0] body_i,
    input  logic [  VLEN-1:0] a_i,
    input  logic [  VLEN-1:0] b_i,
    input  logic [VBYTES-1:0] lpa_i,
    input  logic [VBYTES-1:0] lpb_i,
    input  logic [  XLEN-1:0] scalar_i,
    output logic [  VLEN-1:0] result_o,
    output logic [VBYTES-1:0] lp_result_o
);

  logic [XLEN-1:0] scalar;

  assign scalar = (SCRUB && major_i != MJ_VWIN) ? '0 : scalar_i;

  sy_vperm #(
      .VLEN(VLEN)
  ) u_vperm (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (valid_i),
      .major_i    (major_i),
      .body_i     (body_i),
      .a_i        (a_i),
      .b_i        (b_i),
      .lpa_i      (lpa_i),
      .lpb_i      (lpb_i),
      .scalar_i   (scalar),
      .result_o   (result_o),
      .lp_result_o(lp_result_o)
  );

endmodule

module m028_mac
  import sy_pkg::*;
#(
    parameter bit SCRUB = 1'b0,
    parameter int unsigned VLEN = 128,
    localparam int unsigned ACC_W = VLEN / 16 * ACC_LANE_W
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 issue_i,
    input  logic [          2:0] major_i,
    input  logic [         18:0] body_i,
    input  logic [     VLEN-1:0] a_i,
    input  logic [     VLEN-1:0] b_i,
    input  logic [   LANE_W-1:0] scalar_i,
    input  logic [    SEQ_W-1:0] seq_i,
    output logic                 vreg_we_o,
    output logic [  VREG_AW-1:0] vreg_idx_o,
    output logic [     VLEN-1:0] vreg_data_o,
    output logic [    SEQ_W-1:0] vreg_seq_o,
    output logic                 acc_we_o,
    output logic [   ACC_AW-1:0] acc_idx_o,
    output logic [    ACC_W-1:0] acc_data_o,
    output logic [    SEQ_W-1:0] acc_seq_o,
    output logic [NUM_VREGS-1:0] pend_mask_o,
    output logic                 busy_o
);

  logic              read;
  logic [LANE_W-1:0] scalar;

  assign read   = issue_i && (major_i inside {MJ_VMACS, MJ_VMACB});
  assign scalar = (SCRUB && !read) ? '0 : scalar_i;

  sy_vmac #(
      .VLEN(VLEN)
  ) u_vmac (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .issue_i    (issue_i),
      .major_i    (major_i),
      .body_i     (body_i),
      .a_i        (a_i),
      .b_i        (b_i),
      .scalar_i   (scalar),
      .seq_i      (seq_i),
      .vreg_we_o  (vreg_we_o),
      .vreg_idx_o (vreg_idx_o),
      .vreg_data_o(vreg_data_o),
      .vreg_seq_o (vreg_seq_o),
      .acc_we_o   (acc_we_o),
      .acc_idx_o  (acc_idx_o),
      .acc_data_o (acc_data_o),
      .acc_seq_o  (acc_seq_o),
      .pend_mask_o(pend_mask_o),
      .busy_o     (busy_o)
  );

endmodule
