// Checks that the synthesized core leaves reset with every control output known.
module tb_reset_x
  import sy_pkg::*;
  import sy_axi_pkg::*;
;

  localparam time HALF_PERIOD = 1.176ns;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned AFTER_CYCLES = 64;

  logic                clk;
  logic                rst_n;
  logic                irq_ack;
  logic [IRQ_ID_W-1:0] irq_ack_id;
  logic                halted;
  logic                exc_valid;
  logic [ CAUSE_W-1:0] exc_cause;
  s_req_t              s_axi_req;
  s_rsp_t              s_axi_rsp;
  m_req_t              m_axi_req;
  m_rsp_t              m_axi_rsp;
  int unsigned         failures;

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // Every input but the clock is driven from time 0, so only the core's own
  // state starts unknown.
  assign s_axi_req = '0;
  assign m_axi_rsp = '0;

  sy_dsp dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .boot_addr_i ('0),
      .run_i       (1'b0),
      .step_i      (1'b0),
      .irq_i       ('0),
      .nmi_i       (1'b0),
      .irq_ack_o   (irq_ack),
      .irq_ack_id_o(irq_ack_id),
      .halted_o    (halted),
      .exc_valid_o (exc_valid),
      .exc_cause_o (exc_cause),
      .s_axi_req_i (s_axi_req),
      .s_axi_rsp_o (s_axi_rsp),
      .m_axi_req_o (m_axi_req),
      .m_axi_rsp_i (m_axi_rsp)
  );

  // CONTROL OUTPUTS
  function automatic logic [12:0] controls();
    return {halted, exc_valid, irq_ack,
            s_axi_rsp.aw_ready, s_axi_rsp.w_ready, s_axi_rsp.b_valid, s_axi_rsp.ar_ready,
            s_axi_rsp.r_valid,
            m_axi_req.aw_valid, m_axi_req.w_valid, m_axi_req.b_ready, m_axi_req.ar_valid,
            m_axi_req.r_ready};
  endfunction

  task automatic check(input string phase, input int unsigned cycle);
    if ($isunknown(controls())) begin
      failures++;
      $error("control outputs %b unknown in cycle %0d %s", controls(), cycle, phase);
    end
  endtask

  // SEQUENCE
  initial begin
    failures = 0;
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    for (int unsigned cycle = 2; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      check("of reset", cycle);
      @(posedge clk);
    end
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < AFTER_CYCLES; cycle++) begin
      @(negedge clk);
      check("after reset", cycle);
      @(posedge clk);
    end
    if (failures == 0) $display("tb: PASSED");
    else $error("tb: %0d cycles with unknown control outputs", failures);
    $finish;
  end

endmodule
