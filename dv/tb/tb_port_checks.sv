// Protocol and reset assertions on the top ports of sy_dsp.
module tb_port_checks
  import sy_pkg::*;
  import sy_axi_pkg::*;
(
  input logic                clk_i,
  input logic                rst_ni,
  input logic                irq_ack_i,
  input logic [IRQ_ID_W-1:0] irq_ack_id_i,
  input logic                halted_i,
  input logic                exc_valid_i,
  input logic [ CAUSE_W-1:0] exc_cause_i,
  input s_req_t              s_req_i,
  input s_rsp_t              s_rsp_i,
  input m_req_t              m_req_i,
  input m_rsp_t              m_rsp_i
);

  int unsigned failures = 0;

  // AXI CHANNELS
  // Every channel holds valid and payload until the handshake.
  `define TB_HOLD(name, valid, ready, payload) \
    name : assert property (@(posedge clk_i) disable iff (!rst_ni) \
                            (valid) && !(ready) |=> (valid) && $stable(payload)) \
      else begin failures++; $error("%s: valid dropped or payload changed before ready", `"name`"); end

  // DMA slave port, checked on the core's side
  `TB_HOLD(s_b_hold, s_rsp_i.b_valid, s_req_i.b_ready, s_rsp_i.b)
  `TB_HOLD(s_r_hold, s_rsp_i.r_valid, s_req_i.r_ready, s_rsp_i.r)
  // and on the testbench's own side
  `TB_HOLD(s_aw_hold, s_req_i.aw_valid, s_rsp_i.aw_ready, s_req_i.aw)
  `TB_HOLD(s_w_hold, s_req_i.w_valid, s_rsp_i.w_ready, s_req_i.w)
  `TB_HOLD(s_ar_hold, s_req_i.ar_valid, s_rsp_i.ar_ready, s_req_i.ar)

  // scalar master port
  `TB_HOLD(m_aw_hold, m_req_i.aw_valid, m_rsp_i.aw_ready, m_req_i.aw)
  `TB_HOLD(m_w_hold, m_req_i.w_valid, m_rsp_i.w_ready, m_req_i.w)
  `TB_HOLD(m_ar_hold, m_req_i.ar_valid, m_rsp_i.ar_ready, m_req_i.ar)
  `TB_HOLD(m_b_hold, m_rsp_i.b_valid, m_req_i.b_ready, m_rsp_i.b)
  `TB_HOLD(m_r_hold, m_rsp_i.r_valid, m_req_i.r_ready, m_rsp_i.r)

  `undef TB_HOLD

  // PULSES
  // An irq entry may be followed at once by an NMI entry, never by another irq.
  irq_ack_pulse : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   irq_ack_i |=> !irq_ack_i || (irq_ack_id_i == ACK_ID_NMI
                                                                && $past(irq_ack_id_i) != ACK_ID_NMI))
    else begin
      failures++;
      $error("irq_ack_o held for more than one cycle");
    end

  irq_ack_id_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                      irq_ack_i |-> !$isunknown(irq_ack_id_i)
                                      && (irq_ack_id_i < IRQ_N || irq_ack_id_i == ACK_ID_NMI))
    else begin
      failures++;
      $error("irq_ack_id_o unknown or out of range");
    end

  // A fault in the first packet of the exception handler is a double fault,
  // which may follow the first exception in the next cycle.
  exc_valid_pulse : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                     exc_valid_i |=> !exc_valid_i || exc_cause_i == EXC_DOUBLE)
    else begin
      failures++;
      $error("exc_valid_o held for more than one cycle");
    end

  exc_cause_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                     exc_valid_i |-> !$isunknown(exc_cause_i)
                                     && exc_cause_i != EXC_NONE)
    else begin
      failures++;
      $error("exc_cause_o unknown or zero with exc_valid_o");
    end

  // KNOWN CONTROL OUTPUTS
  logic [12:0] controls;
  assign controls = {
    irq_ack_i,
    halted_i,
    exc_valid_i,
    s_rsp_i.aw_ready,
    s_rsp_i.w_ready,
    s_rsp_i.b_valid,
    s_rsp_i.ar_ready,
    s_rsp_i.r_valid,
    m_req_i.aw_valid,
    m_req_i.w_valid,
    m_req_i.b_ready,
    m_req_i.ar_valid,
    m_req_i.r_ready
  };

  controls_known : assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(controls))
    else begin
      failures++;
      $error("control output unknown: %b", controls);
    end

  responses_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                     (!s_rsp_i.b_valid || !$isunknown(s_rsp_i.b))
                                     && (!s_rsp_i.r_valid || !$isunknown({s_rsp_i.r.id,
                                                                          s_rsp_i.r.resp,
                                                                          s_rsp_i.r.last}))
                                     && (!m_req_i.aw_valid || !$isunknown(m_req_i.aw))
                                     && (!m_req_i.ar_valid || !$isunknown(m_req_i.ar))
                                     && (!m_req_i.w_valid || !$isunknown({m_req_i.w.strb,
                                                                          m_req_i.w.last})))
    else begin
      failures++;
      $error("unknown payload on a valid channel");
    end

  // RESET
  // No port may take or offer a transfer while rst_ni is low. At power-on the
  // port reset acts from the first clock edge, because a reset that is low from
  // the start gives it no falling edge.
  bit powered;
  int unsigned edges = 0;
  always @(posedge clk_i) begin
    powered <= 1'b1;
    if (edges < 2) edges <= edges + 1;
  end

  always @(posedge clk_i) begin
    if (!rst_ni && powered) begin
      if (s_rsp_i.aw_ready !== 1'b0 || s_rsp_i.w_ready !== 1'b0 || s_rsp_i.ar_ready !== 1'b0) begin
        failures++;
        $error("DMA slave ready not low in reset (aw %b w %b ar %b)", s_rsp_i.aw_ready,
               s_rsp_i.w_ready, s_rsp_i.ar_ready);
      end
      if (s_rsp_i.b_valid !== 1'b0 || s_rsp_i.r_valid !== 1'b0) begin
        failures++;
        $error("DMA slave response valid not low in reset");
      end
      if (m_req_i.aw_valid !== 1'b0 || m_req_i.w_valid !== 1'b0 || m_req_i.ar_valid !== 1'b0) begin
        failures++;
        $error("master request valid not low in reset");
      end
      if (irq_ack_i !== 1'b0 || exc_valid_i !== 1'b0) begin
        failures++;
        $error("irq_ack_o or exc_valid_o not low in reset");
      end
    end

    // The id and the cause hold no value of their own in reset, once the core
    // has seen two edges, so that neither changes without its pulse.
    if (!rst_ni && edges == 2 && (exc_cause_i !== '0 || irq_ack_id_i !== '0)) begin
      failures++;
      $error("exc_cause_o %0d or irq_ack_id_o %0d not zero in reset", exc_cause_i, irq_ack_id_i);
    end
  end

endmodule
