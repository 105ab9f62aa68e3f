// Vector and lane-predicate register files with their write ports, read selects and lane extract.
`include "sy_assert.svh"

module sy_vissue_rf
  import sy_pkg::*;
#(
    parameter  int unsigned VLEN    = 128,
    localparam int unsigned VBYTES  = VLEN / 8,
    localparam int unsigned WORD_AW = $clog2(VLEN / XLEN)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // vector write ports
    input  logic [NUM_VREGS-1:0] valu_sel_i,              // one-hot, zero when idle
    input  logic [     VLEN-1:0] valu_data_i,
    input  logic                 vmac_we_i,
    input  logic [  VREG_AW-1:0] vmac_idx_i,
    input  logic [     VLEN-1:0] vmac_data_i,
    input  logic                 vld_we_i       [N_VLS],
    input  logic [  VREG_AW-1:0] vld_vd_i       [N_VLS],
    input  logic [     VLEN-1:0] vld_data_i     [N_VLS],
    // vector reads
    input  logic [  VREG_AW-1:0] valu_va_i,
    input  logic [  VREG_AW-1:0] valu_vb_i,
    input  logic [  VREG_AW-1:0] vmac_va_i,
    input  logic [  VREG_AW-1:0] vmac_vb_i,
    input  logic [  VREG_AW-1:0] vls_vs_i       [N_VLS],
    output logic [     VLEN-1:0] valu_va_data_o,
    output logic [     VLEN-1:0] valu_vb_data_o,
    output logic [     VLEN-1:0] vmac_va_data_o,
    output logic [     VLEN-1:0] vmac_vb_data_o,
    output logic [     VLEN-1:0] vls_vs_data_o  [N_VLS],
    // lane predicate write and reads
    input  logic                 lp_we_i,
    input  logic [ LPRED_AW-1:0] lp_idx_i,
    input  logic [   VBYTES-1:0] lp_data_i,
    input  logic [ LPRED_AW-1:0] valu_lpa_i,
    input  logic [ LPRED_AW-1:0] valu_lpb_i,
    input  logic [ LPRED_AW-1:0] vls_lp_i       [N_VLS],
    output logic [   VBYTES-1:0] valu_lpa_data_o,
    output logic [   VBYTES-1:0] valu_lpb_data_o,
    output logic [   VBYTES-1:0] vls_lp_data_o  [N_VLS],
    // lane extract for the scalar side
    input  logic                 vext_req_i,
    input  logic [  VREG_AW-1:0] vext_vs_i,
    input  logic [  WORD_AW-1:0] vext_word_i,
    output logic [     XLEN-1:0] vext_data_o
);

  localparam int unsigned N_VWR = 2 + N_VLS;
  localparam int unsigned WR_VALU = 0;
  localparam int unsigned WR_VMAC = 1;
  localparam int unsigned WR_VLD0 = 2;

  logic [VLEN-1:0] vreg_q[NUM_VREGS];
  logic [VBYTES-1:0] lpred_q[NUM_LPREDS];

  // WRITE SELECTS
  // The VALU port comes with its select decoded at VR, which keeps the decode
  // off the V1 result path. The other ports are decoded here.
  logic [NUM_VREGS-1:0] wr_sel[N_VWR];  // one-hot write enable of each port
  logic [VLEN-1:0] wr_data[N_VWR];

  assign wr_sel[WR_VALU]  = valu_sel_i;
  assign wr_data[WR_VALU] = valu_data_i;

  always_comb begin
    wr_sel[WR_VMAC] = '0;
    wr_sel[WR_VMAC][vmac_idx_i] = vmac_we_i;
  end

  assign wr_data[WR_VMAC] = vmac_data_i;

  for (genvar k = 0; k < N_VLS; k++) begin : g_vld
    always_comb begin
      wr_sel[WR_VLD0+k] = '0;
      wr_sel[WR_VLD0+k][vld_vd_i[k]] = vld_we_i[k];
    end

    assign wr_data[WR_VLD0+k] = vld_data_i[k];
  end

  // VECTOR REGISTERS
  // Two ports never hit one register in a cycle under the shadow rules. The
  // higher port still wins, which keeps a broken program deterministic.
  for (genvar r = 0; r < NUM_VREGS; r++) begin : g_vreg
    always_ff @(posedge clk_i) begin
      for (int p = 0; p < N_VWR; p++) begin
        if (wr_sel[p][r]) begin
          vreg_q[r] <= wr_data[p];
        end
      end
    end
  end

  // LANE PREDICATES
  for (genvar r = 0; r < NUM_LPREDS; r++) begin : g_lpred
    always_ff @(posedge clk_i) begin
      if (lp_we_i && lp_idx_i == LPRED_AW'(r)) begin
        lpred_q[r] <= lp_data_i;
      end
    end
  end

  // READ SELECTS
  assign valu_va_data_o  = vreg_q[valu_va_i];
  assign valu_vb_data_o  = vreg_q[valu_vb_i];
  assign vmac_va_data_o  = vreg_q[vmac_va_i];
  assign vmac_vb_data_o  = vreg_q[vmac_vb_i];
  assign valu_lpa_data_o = lpred_q[valu_lpa_i];
  assign valu_lpb_data_o = lpred_q[valu_lpb_i];

  for (genvar k = 0; k < N_VLS; k++) begin : g_vls
    assign vls_vs_data_o[k] = vreg_q[vls_vs_i[k]];
    assign vls_lp_data_o[k] = lpred_q[vls_lp_i[k]];
  end

  // LANE EXTRACT
  logic [XLEN-1:0] vext_data_q;
  logic [VLEN-1:0] vext_vector;

  assign vext_vector = vreg_q[vext_vs_i];

  always_ff @(posedge clk_i) begin
    if (vext_req_i) begin
      vext_data_q <= vext_vector[XLEN*vext_word_i+:XLEN];
    end
  end

  assign vext_data_o = vext_data_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  `SY_ASSERT(ValuSelectOneHot, $onehot0(valu_sel_i))

  for (genvar p = 0; p < N_VWR; p++) begin : g_port_check
    for (genvar q = p + 1; q < N_VWR; q++) begin : g_pair
      `SY_ASSERT_NEVER(WritePortsCollide, |(wr_sel[p] & wr_sel[q]))
    end
  end
`endif

endmodule
