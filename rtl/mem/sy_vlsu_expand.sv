// Strided byte addresses of a vector, split at the bank-row boundary across one register.
`include "sy_assert.svh"

module sy_vlsu_expand
  import sy_pkg::*;
#(
    parameter  int unsigned VBYTES = 16,
    parameter  int unsigned ADDR_W = 16,
    parameter  int unsigned POS_W  = 5,
    localparam int unsigned ROW_W  = ADDR_W - POS_W
) (
    input logic clk_i,
    input logic rst_ni,

    input logic              load_i,
    input logic              slot_i,
    input logic [ADDR_W-1:0] base_i  [N_VLS],
    input logic [ADDR_W-1:0] stride_i[N_VLS],
    input logic [       1:0] size_i  [N_VLS],

    output logic [POS_W-1:0] pos_o[VBYTES],
    output logic [ROW_W-1:0] row_o[VBYTES]
);

  localparam int unsigned IDX_W = $clog2(VBYTES);
  localparam int unsigned LO_W = (IDX_W > 4) ? 4 : IDX_W;  // low byte-index bits, one group
  localparam int unsigned LO_N = 2 ** LO_W;
  localparam int unsigned HI_N = VBYTES / LO_N;
  localparam int unsigned CARRY_W = 2;  // three terms meet below the row boundary

  // PARAMETER CHECKS
  if (LO_N < 4 || HI_N > LO_N) begin : g_bad_split
    $fatal(1, "sy_vlsu_expand: a vector must hold 4 to 256 bytes");
  end

  // GROUP TERMS
  // Byte j = LO_N * g + t sits at base + (j >> e) * stride + (j mod 2^e), which
  // is the group base base + g * (LO_N >> e) * stride plus the small multiple
  // (t >> e) * stride plus the offset t mod 2^e. Each slot forms both kinds of
  // term for every element size and picks its own size at the term, so no
  // byte has a multiplexer of its own and the slot choice only selects
  // finished terms.
  logic [ADDR_W-1:0] slot_group [N_VLS][HI_N];
  logic [ADDR_W-1:0] slot_small [N_VLS][LO_N];
  logic [       1:0] slot_offset[N_VLS][LO_N];

  for (genvar k = 0; k < N_VLS; k++) begin : g_slot
    logic [ADDR_W-1:0] product[LO_N];

    for (genvar t = 0; t < LO_N; t++) begin : g_product
      assign product[t] = ADDR_W'(t) * stride_i[k];
    end

    for (genvar g = 0; g < HI_N; g++) begin : g_group
      always_comb begin
        unique case (size_i[k])
          2'd1: slot_group[k][g] = base_i[k] + ADDR_W'(g * LO_N / 2) * stride_i[k];
          2'd2: slot_group[k][g] = base_i[k] + ADDR_W'(g * LO_N / 4) * stride_i[k];
          default: slot_group[k][g] = base_i[k] + ADDR_W'(g * LO_N) * stride_i[k];
        endcase
      end
    end

    for (genvar t = 0; t < LO_N; t++) begin : g_small
      always_comb begin
        unique case (size_i[k])
          2'd1: begin
            slot_small[k][t]  = product[t/2];
            slot_offset[k][t] = 2'(t % 2);
          end
          2'd2: begin
            slot_small[k][t]  = product[t/4];
            slot_offset[k][t] = 2'(t % 4);
          end
          default: begin
            slot_small[k][t]  = product[t];
            slot_offset[k][t] = 2'd0;
          end
        endcase
      end
    end
  end

  // POSITIONS
  // Every byte adds its three terms below the row boundary, in both slots so
  // that the slot choice meets only finished sums. The row parts of the terms
  // are registered as they are and added in the next cycle, so the issue cycle
  // holds one full carry chain.
  logic [  POS_W-1:0] slot_pos  [N_VLS][VBYTES];
  logic [CARRY_W-1:0] slot_carry[N_VLS][VBYTES];

  for (genvar k = 0; k < N_VLS; k++) begin : g_slot_pos
    for (genvar j = 0; j < VBYTES; j++) begin : g_byte
      assign {slot_carry[k][j], slot_pos[k][j]} =
          (POS_W + CARRY_W)'(slot_group[k][j/LO_N][POS_W-1:0]) +
          (POS_W + CARRY_W)'(slot_small[k][j%LO_N][POS_W-1:0]) +
          (POS_W + CARRY_W)'(slot_offset[k][j%LO_N]);
    end
  end

  // SPLIT REGISTER
  logic [ADDR_W-1:0] group_term[HI_N];
  logic [ADDR_W-1:0] small_term[LO_N];

  assign group_term = slot_group[slot_i];
  assign small_term = slot_small[slot_i];

  logic [  POS_W-1:0] pos_q      [VBYTES];
  logic [CARRY_W-1:0] carry_q    [VBYTES];
  logic [  ROW_W-1:0] group_row_q[VBYTES];
  logic [  ROW_W-1:0] small_row_q[VBYTES];

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      pos_q   <= slot_pos[slot_i];
      carry_q <= slot_carry[slot_i];
      for (int j = 0; j < VBYTES; j++) begin
        group_row_q[j] <= group_term[j/LO_N][ADDR_W-1:POS_W];
        small_row_q[j] <= small_term[j%LO_N][ADDR_W-1:POS_W];
      end
    end
  end

  // ROWS
  for (genvar j = 0; j < VBYTES; j++) begin : g_row
    assign pos_o[j] = pos_q[j];
    assign row_o[j] = group_row_q[j] + small_row_q[j] + ROW_W'(carry_q[j]);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic [ADDR_W-1:0] byte_address(input logic [ADDR_W-1:0] base,
                                                     input logic [ADDR_W-1:0] stride,
                                                     input logic [1:0] size, input int unsigned j);
    int unsigned shift;
    shift = (size == 2'd1 || size == 2'd2) ? int'(size) : 0;
    return base + ADDR_W'(j >> shift) * stride + ADDR_W'(j % (2 ** shift));
  endfunction

  // The full address of every byte is kept beside the split registers and
  // compared with their sum.
  logic [ADDR_W-1:0] expected_q[VBYTES];

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      for (int j = 0; j < VBYTES; j++) begin
        expected_q[j] <= byte_address(base_i[slot_i], stride_i[slot_i], size_i[slot_i], j);
      end
    end
  end

  // The reset only disables the checks and is never sampled as data.
  // verilator lint_off SYNCASYNCNET
  for (genvar j = 0; j < VBYTES; j++) begin : g_check
    `SY_ASSERT(byte_address_split,
               !$isunknown(expected_q[j]) |-> {row_o[j], pos_o[j]} == expected_q[j])
  end
  `SY_ASSERT_KNOWN(load_known, load_i)
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
