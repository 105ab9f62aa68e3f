// Single-beat AXI4 master for scalar accesses outside the DTCM, one access in flight.
`include "sy_assert.svh"

module sy_axi_master
  import sy_pkg::*;
  import sy_axi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,  // new access, only while not busy
    input logic we_i,
    input logic [XLEN-1:0] addr_i,  // naturally aligned byte address
    input size_e size_i,
    input logic [XLEN-1:0] wdata_i,  // store data in the byte lanes of its 32-bit word
    input logic [3:0] be_i,
    output logic busy_o,
    output logic done_o,  // R or B handshake in this cycle
    output logic err_o,  // SLVERR or DECERR, with done_o
    output logic [XLEN-1:0] rdata_o,  // the addressed 32-bit word of the read beat, with done_o
    output m_req_t m_axi_req_o,
    input m_rsp_t m_axi_rsp_i
);

  localparam int unsigned STRB_W = M_DATA_W / 8;

  m_ax_t ax_q;
  m_w_t  w_q;
  logic  ar_valid_q;
  logic  aw_valid_q;
  logic  w_valid_q;
  logic  rd_wait_q;  // read issued, R not yet received
  logic  wr_wait_q;  // write issued, B not yet received
  logic  upper_q;  // access sits in the upper word of the beat

  logic  ar_done;
  logic  aw_done;
  logic  w_done;
  logic  r_done;
  logic  b_done;
  logic  r_ready;
  logic  b_ready;

  // HANDSHAKES
  assign r_ready = rd_wait_q && !ar_valid_q;
  assign b_ready = wr_wait_q && !aw_valid_q && !w_valid_q;
  assign ar_done = ar_valid_q && m_axi_rsp_i.ar_ready;
  assign aw_done = aw_valid_q && m_axi_rsp_i.aw_ready;
  assign w_done  = w_valid_q && m_axi_rsp_i.w_ready;
  assign r_done  = r_ready && m_axi_rsp_i.r_valid;
  assign b_done  = b_ready && m_axi_rsp_i.b_valid;

  // REQUEST
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ax_q       <= '0;
      w_q        <= '0;
      ar_valid_q <= 1'b0;
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
      rd_wait_q  <= 1'b0;
      wr_wait_q  <= 1'b0;
      upper_q    <= 1'b0;
    end else begin
      if (start_i) begin
        ax_q.id    <= '0;
        ax_q.addr  <= addr_i;
        ax_q.len   <= '0;
        ax_q.size  <= {1'b0, size_i};
        ax_q.burst <= BURST_INCR;
        ax_q.lock  <= 1'b0;
        ax_q.cache <= 4'b0000;
        ax_q.prot  <= 3'b000;
        w_q.data   <= {wdata_i, wdata_i};
        w_q.strb   <= addr_i[2] ? {be_i, 4'b0000} : {4'b0000, be_i};
        w_q.last   <= 1'b1;
        upper_q    <= addr_i[2];
        ar_valid_q <= !we_i;
        aw_valid_q <= we_i;
        w_valid_q  <= we_i;
        rd_wait_q  <= !we_i;
        wr_wait_q  <= we_i;
      end else begin
        if (ar_done) ar_valid_q <= 1'b0;
        if (aw_done) aw_valid_q <= 1'b0;
        if (w_done) w_valid_q <= 1'b0;
        if (r_done) rd_wait_q <= 1'b0;
        if (b_done) wr_wait_q <= 1'b0;
      end
    end
  end

  always_comb begin
    m_axi_req_o          = '0;
    m_axi_req_o.ar       = ax_q;
    m_axi_req_o.ar_valid = ar_valid_q;
    m_axi_req_o.r_ready  = r_ready;
    m_axi_req_o.aw       = ax_q;
    m_axi_req_o.aw_valid = aw_valid_q;
    m_axi_req_o.w        = w_q;
    m_axi_req_o.w_valid  = w_valid_q;
    m_axi_req_o.b_ready  = b_ready;
  end

  // RESPONSE
  assign busy_o  = rd_wait_q || wr_wait_q;
  assign done_o  = r_done || b_done;
  assign err_o   = r_done ? m_axi_rsp_i.r.resp[1] : m_axi_rsp_i.b.resp[1];
  assign rdata_o = upper_q ? m_axi_rsp_i.r.data[2*XLEN-1:XLEN] : m_axi_rsp_i.r.data[XLEN-1:0];

  // ASSERTIONS
`ifndef SYNTHESIS
  `SY_ASSERT_NEVER(start_while_busy, start_i && busy_o)
  `SY_ASSERT_KNOWN(r_valid_known, m_axi_rsp_i.r_valid)
  `SY_ASSERT_KNOWN(b_valid_known, m_axi_rsp_i.b_valid)
  `SY_ASSERT(r_only_when_waiting, m_axi_rsp_i.r_valid |-> rd_wait_q && !ar_valid_q)
  `SY_ASSERT(b_only_when_waiting, m_axi_rsp_i.b_valid |-> wr_wait_q && !aw_valid_q && !w_valid_q)
  `SY_ASSERT(r_single_beat, m_axi_rsp_i.r_valid |-> m_axi_rsp_i.r.last)
  `SY_ASSERT(ar_held,
             m_axi_req_o.ar_valid && !m_axi_rsp_i.ar_ready |=> m_axi_req_o.ar_valid && $stable
             (m_axi_req_o.ar))
  `SY_ASSERT(aw_held,
             m_axi_req_o.aw_valid && !m_axi_rsp_i.aw_ready |=> m_axi_req_o.aw_valid && $stable
             (m_axi_req_o.aw))
  `SY_ASSERT(w_held, m_axi_req_o.w_valid && !m_axi_rsp_i.w_ready |=> m_axi_req_o.w_valid && $stable
                     (m_axi_req_o.w))
  `SY_ASSERT(strb_in_lane, m_axi_req_o.w_valid |-> m_axi_req_o.w.strb != STRB_W'(0))
`endif

endmodule
