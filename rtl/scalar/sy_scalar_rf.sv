// Scalar register file, 32 registers of 32 bits built from flops.
`include "sy_assert.svh"

module sy_scalar_rf
  import sy_pkg::*;
#(
    parameter int unsigned N_WR = 6,
    parameter int unsigned N_RD = 13
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  sreg_wr_t                 wr_i     [     N_WR],
    input  logic     [NUM_SREGS-1:0] rd_sel_i [     N_RD],  // one-hot, or none
    output logic     [     XLEN-1:0] rd_data_o[     N_RD],
    output logic     [     XLEN-1:0] regs_o   [NUM_SREGS]
);

  logic [NUM_SREGS-1:0][XLEN-1:0] regs_q;
  logic [NUM_SREGS-1:0][XLEN-1:0] regs_view;

  // WRITE PORT REGISTERS
  // The writes are registered and land in the array a cycle later, and reads
  // see the array with them applied. The file behaves as if written at the
  // edge, but the late EX1 results and commit end at a flop instead of going
  // through the write select. The winning port of every register is resolved
  // before the edge, so a read adds one AND-OR level.
  logic [NUM_SREGS-1:0][N_WR-1:0] win_d;
  logic [NUM_SREGS-1:0][N_WR-1:0] win_q;
  logic [NUM_SREGS-1:0]           keep_q;
  logic [     N_WR-1:0][XLEN-1:0] data_q;

  // A later port wins when two ports hit one register in a cycle.
  always_comb begin
    win_d = '0;
    for (int unsigned r = 0; r < NUM_SREGS; r++) begin
      for (int unsigned port = 0; port < N_WR; port++) begin
        if (wr_i[port].we && wr_i[port].addr == SREG_AW'(r)) begin
          win_d[r] = N_WR'(1) << port;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_q  <= '0;
      keep_q <= '1;
    end else begin
      win_q <= win_d;
      for (int unsigned r = 0; r < NUM_SREGS; r++) begin
        keep_q[r] <= win_d[r] == '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < N_WR; port++) begin
      data_q[port] <= wr_i[port].data;
    end
  end

  // READ VIEW
  always_comb begin
    for (int unsigned r = 0; r < NUM_SREGS; r++) begin
      regs_view[r] = regs_q[r] & {XLEN{keep_q[r]}};
      for (int unsigned port = 0; port < N_WR; port++) begin
        regs_view[r] |= data_q[port] & {XLEN{win_q[r][port]}};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_q <= '0;
    end else begin
      regs_q <= regs_view;
    end
  end

  for (genvar r = 0; r < NUM_SREGS; r++) begin : g_read
    assign regs_o[r] = regs_view[r];
  end

  // READ PORTS
  // A port reads the array and the write registers apart. The write port
  // select is formed from flops alone, so a value in data_q passes one AND-OR
  // level here, and a hit on a write register masks the array value.
  logic [N_WR-1:0][NUM_SREGS-1:0] win_by_port;

  always_comb begin
    for (int unsigned port = 0; port < N_WR; port++) begin
      for (int unsigned r = 0; r < NUM_SREGS; r++) begin
        win_by_port[port][r] = win_q[r][port];
      end
    end
  end

  for (genvar i = 0; i < N_RD; i++) begin : g_rd_port
    logic [N_WR-1:0] port_sel;
    logic [XLEN-1:0] array_value;
    logic [XLEN-1:0] port_value;

    always_comb begin
      for (int unsigned port = 0; port < N_WR; port++) begin
        port_sel[port] = |(rd_sel_i[i] & win_by_port[port]);
      end
    end

    always_comb begin
      array_value = '0;
      for (int unsigned r = 0; r < NUM_SREGS; r++) begin
        array_value |= regs_q[r] & {XLEN{rd_sel_i[i][r]}};
      end
      port_value = '0;
      for (int unsigned port = 0; port < N_WR; port++) begin
        port_value |= data_q[port] & {XLEN{port_sel[port]}};
      end
    end

    assign rd_data_o[i] = port_sel != '0 ? port_value : array_value;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar r = 0; r < NUM_SREGS; r++) begin : g_check
    `SY_ASSERT(one_winner, $onehot0(win_q[r]) && keep_q[r] == (win_q[r] == '0))
  end
  for (genvar i = 0; i < N_RD; i++) begin : g_check_rd
    `SY_ASSERT(rd_sel_onehot, $onehot0(rd_sel_i[i]))
  end
`endif

endmodule
