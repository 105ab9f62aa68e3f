// AXI4 slave of the DMA into the ITCM and the DTCM.
`include "sy_assert.svh"

module sy_dma_slave
  import sy_pkg::*;
  import sy_axi_pkg::*;
#(
    parameter int unsigned ITCM_BYTES = 32768,
    parameter int unsigned DTCM_BYTES = 65536
) (
    input logic clk_i,
    input logic rst_ni,

    input  s_req_t s_axi_req_i,
    output s_rsp_t s_axi_rsp_o,

    output dma_req_t                  dtcm_wr_req_o,
    input  logic                      dtcm_wr_gnt_i,
    output dma_req_t                  dtcm_rd_req_o,
    input  logic                      dtcm_rd_gnt_i,
    input  logic                      dtcm_rvalid_i,
    input  logic     [DMA_DATA_W-1:0] dtcm_rdata_i,

    output dma_req_t                  itcm_req_o,
    input  logic                      itcm_gnt_i,
    input  logic                      itcm_rvalid_i,
    input  logic     [DMA_DATA_W-1:0] itcm_rdata_i
);

  localparam int unsigned BEAT_W = $clog2(DMA_STRB_W);
  localparam int unsigned AX_DEPTH = 2;
  localparam int unsigned W_DEPTH = 2;
  localparam int unsigned B_DEPTH = 4;
  localparam int unsigned R_DEPTH = 4;
  localparam int unsigned R_CNT_W = $clog2(R_DEPTH + 1);

  typedef enum logic [1:0] {
    TGT_NONE,
    TGT_DTCM,
    TGT_ITCM
  } target_e;

  // Lock, cache and prot are dropped at the queue. An exclusive access is
  // served as a normal one and answered OKAY.
  typedef struct packed {
    logic [S_ID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    logic [7:0]        len;
    logic [2:0]        size;
    burst_e            burst;
  } burst_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic burst_t burst_of(input s_ax_t ax);
    burst_t result;
    result.id    = ax.id;
    result.addr  = ax.addr;
    result.len   = ax.len;
    result.size  = ax.size;
    result.burst = ax.burst;
    return result;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ADDRESS HELPERS
  function automatic target_e target_of(input logic [ADDR_W-1:0] addr);
    if (addr - DTCM_BASE < ADDR_W'(DTCM_BYTES)) begin
      return TGT_DTCM;
    end else if (addr - ITCM_DMA_BASE < ADDR_W'(ITCM_BYTES)) begin
      return TGT_ITCM;
    end
    return TGT_NONE;
  endfunction

  // beat offset inside the target memory
  function automatic logic [ADDR_W-1:0] beat_offset(input logic [ADDR_W-1:0] addr,
                                                    input target_e target);
    logic [ADDR_W-1:0] offset;
    offset = (target == TGT_ITCM) ? addr - ITCM_DMA_BASE : addr - DTCM_BASE;
    return offset & ~ADDR_W'(DMA_STRB_W - 1);
  endfunction

  // byte lanes of a beat at this address and size
  function automatic logic [DMA_STRB_W-1:0] lane_mask(input logic [BEAT_W-1:0] addr,
                                                      input logic [2:0] size);
    logic [BEAT_W:0] first;
    logic [BEAT_W:0] limit;
    first = {1'b0, addr};
    limit = ((first >> size) << size) + ((BEAT_W + 1)'(1) << size);
    for (int k = 0; k < DMA_STRB_W; k++) begin
      lane_mask[k] = (BEAT_W + 1)'(k) >= first && (BEAT_W + 1)'(k) < limit;
    end
  endfunction

  // Bursts never cross 4 KiB, so the next address only changes the low 12 bits.
  function automatic logic [ADDR_W-1:0] next_addr(input logic [ADDR_W-1:0] addr,
                                                  input logic [7:0] len, input logic [2:0] size,
                                                  input burst_e burst);
    logic [11:0] low;
    logic [11:0] step;
    logic [11:0] wrap;
    low  = addr[11:0];
    step = ((low >> size) << size) + (12'd1 << size);
    wrap = ((12'(len) + 12'd1) << size) - 12'd1;
    unique case (burst)
      BURST_FIXED: return addr;
      BURST_WRAP:  return {addr[ADDR_W-1:12], (low & ~wrap) | (step & wrap)};
      default:     return {addr[ADDR_W-1:12], step};
    endcase
  endfunction

  // REQUEST CHANNELS
  burst_t aw_head;
  burst_t ar_head;
  s_w_t   w_head;
  logic   aw_empty;
  logic   aw_full;
  logic   ar_empty;
  logic   ar_full;
  logic   w_empty;
  logic   w_full;
  logic   aw_pop;
  logic   ar_pop;
  logic   w_pop;

  // No channel takes a transfer while reset is asserted.
  assign s_axi_rsp_o.aw_ready = rst_ni && !aw_full;
  assign s_axi_rsp_o.w_ready  = rst_ni && !w_full;
  assign s_axi_rsp_o.ar_ready = rst_ni && !ar_full;

  sy_dma_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(AX_DEPTH)
  ) u_aw_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (s_axi_req_i.aw_valid && s_axi_rsp_o.aw_ready),
      .data_i (burst_of(s_axi_req_i.aw)),
      .pop_i  (aw_pop),
      .data_o (aw_head),
      .empty_o(aw_empty),
      .full_o (aw_full)
  );

  sy_dma_fifo #(
      .WIDTH($bits(s_w_t)),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (s_axi_req_i.w_valid && s_axi_rsp_o.w_ready),
      .data_i (s_axi_req_i.w),
      .pop_i  (w_pop),
      .data_o (w_head),
      .empty_o(w_empty),
      .full_o (w_full)
  );

  sy_dma_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(AX_DEPTH)
  ) u_ar_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (s_axi_req_i.ar_valid && s_axi_rsp_o.ar_ready),
      .data_i (burst_of(s_axi_req_i.ar)),
      .pop_i  (ar_pop),
      .data_o (ar_head),
      .empty_o(ar_empty),
      .full_o (ar_full)
  );

  // ITCM PORT SHARING
  // The DTCM takes a read and a write beat at once, but the ITCM port is shared,
  // so reads and writes take turns there. A waiting request keeps the port.
  logic wr_dtcm_req;
  logic wr_itcm_req;
  logic rd_dtcm_req;
  logic rd_itcm_req;
  logic itcm_to_rd;
  logic itcm_lock_q;
  logic itcm_lock_rd_q;
  logic itcm_rd_first_q;
  logic wr_gnt;
  logic rd_gnt;

  always_comb begin
    if (itcm_lock_q) begin
      itcm_to_rd = itcm_lock_rd_q;
    end else begin
      itcm_to_rd = rd_itcm_req && (!wr_itcm_req || itcm_rd_first_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      itcm_lock_q     <= 1'b0;
      itcm_lock_rd_q  <= 1'b0;
      itcm_rd_first_q <= 1'b0;
    end else begin
      itcm_lock_q    <= itcm_req_o.req && !itcm_gnt_i;
      itcm_lock_rd_q <= itcm_to_rd;
      if (itcm_req_o.req && itcm_gnt_i) begin
        itcm_rd_first_q <= !itcm_to_rd;
      end
    end
  end

  // WRITE BURSTS
  logic                     wr_active_q;
  burst_t                   wr_ax_q;
  logic    [           7:0] wr_left_q;
  target_e                  wr_target_q;
  logic                     wr_load;

  // write beat buffer
  logic                     wb_valid_q;
  target_e                  wb_target_q;
  logic    [    ADDR_W-1:0] wb_addr_q;
  logic    [DMA_DATA_W-1:0] wb_data_q;
  logic    [DMA_STRB_W-1:0] wb_be_q;
  logic                     wb_last_q;
  logic    [    S_ID_W-1:0] wb_id_q;
  logic                     wb_fill;
  logic                     wb_done;
  logic                     wb_room;
  logic                     b_full;

  assign wb_room = !wb_last_q || !b_full;
  assign wr_dtcm_req = wb_valid_q && wb_room && wb_target_q == TGT_DTCM && wb_be_q != '0;
  assign wr_itcm_req = wb_valid_q && wb_room && wb_target_q == TGT_ITCM && wb_be_q != '0;
  assign wr_gnt = (wr_dtcm_req && dtcm_wr_gnt_i) || (wr_itcm_req && !itcm_to_rd && itcm_gnt_i);
  assign wb_done = wb_valid_q && wb_room && (wr_gnt || wb_target_q == TGT_NONE || wb_be_q == '0);
  assign wb_fill = wr_active_q && !w_empty && (!wb_valid_q || wb_done);
  assign wr_load = !aw_empty && (!wr_active_q || (wb_fill && wr_left_q == '0));
  assign aw_pop = wr_load;
  assign w_pop = wb_fill;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_active_q <= 1'b0;
      wb_valid_q  <= 1'b0;
    end else begin
      if (wr_load) begin
        wr_active_q <= 1'b1;
      end else if (wb_fill && wr_left_q == '0) begin
        wr_active_q <= 1'b0;
      end
      if (wb_fill) begin
        wb_valid_q <= 1'b1;
      end else if (wb_done) begin
        wb_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_load) begin
      wr_ax_q     <= aw_head;
      wr_left_q   <= aw_head.len;
      wr_target_q <= target_of(aw_head.addr);
    end else if (wb_fill) begin
      wr_ax_q.addr <= next_addr(wr_ax_q.addr, wr_ax_q.len, wr_ax_q.size, wr_ax_q.burst);
      wr_left_q    <= wr_left_q - 8'd1;
    end
    if (wb_fill) begin
      wb_target_q <= wr_target_q;
      wb_addr_q   <= beat_offset(wr_ax_q.addr, wr_target_q);
      wb_data_q   <= w_head.data;
      wb_be_q     <= w_head.strb & lane_mask(wr_ax_q.addr[BEAT_W-1:0], wr_ax_q.size);
      wb_last_q   <= wr_left_q == '0;
      wb_id_q     <= wr_ax_q.id;
    end
  end

  // WRITE RESPONSES
  s_b_t b_entry;
  logic b_empty;

  assign b_entry.id   = wb_id_q;
  assign b_entry.resp = (wb_target_q == TGT_NONE) ? RESP_DECERR : RESP_OKAY;

  sy_dma_fifo #(
      .WIDTH($bits(s_b_t)),
      .DEPTH(B_DEPTH)
  ) u_b_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (wb_done && wb_last_q),
      .data_i (b_entry),
      .pop_i  (s_axi_rsp_o.b_valid && s_axi_req_i.b_ready),
      .data_o (s_axi_rsp_o.b),
      .empty_o(b_empty),
      .full_o (b_full)
  );

  assign s_axi_rsp_o.b_valid = !b_empty;

  // READ BURSTS
  logic                     rd_active_q;
  burst_t                   rd_ax_q;
  logic    [           7:0] rd_left_q;
  target_e                  rd_target_q;
  logic                     rd_load;

  // read beat in progress
  logic                     rb_valid_q;
  target_e                  rb_target_q;
  logic    [    ADDR_W-1:0] rb_addr_q;
  logic    [DMA_STRB_W-1:0] rb_be_q;
  logic                     rb_last_q;
  logic    [    S_ID_W-1:0] rb_id_q;
  logic                     rb_fill;
  logic                     rb_done;

  // Read buffer credits: a beat reserves its slot before it asks for a bank,
  // so a stalled R channel never leaves a bank request hanging.
  logic    [   R_CNT_W-1:0] r_reserved_q;
  logic                     r_pop;

  assign rd_dtcm_req = rb_valid_q && rb_target_q == TGT_DTCM;
  assign rd_itcm_req = rb_valid_q && rb_target_q == TGT_ITCM;
  assign rd_gnt = (rd_dtcm_req && dtcm_rd_gnt_i) || (rd_itcm_req && itcm_to_rd && itcm_gnt_i);
  assign rb_done = rb_valid_q && (rd_gnt || rb_target_q == TGT_NONE);
  assign rb_fill = rd_active_q && r_reserved_q < R_CNT_W'(R_DEPTH) && (!rb_valid_q || rb_done);
  assign rd_load = !ar_empty && (!rd_active_q || (rb_fill && rd_left_q == '0));
  assign ar_pop = rd_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_active_q  <= 1'b0;
      rb_valid_q   <= 1'b0;
      r_reserved_q <= '0;
    end else begin
      if (rd_load) begin
        rd_active_q <= 1'b1;
      end else if (rb_fill && rd_left_q == '0) begin
        rd_active_q <= 1'b0;
      end
      if (rb_fill) begin
        rb_valid_q <= 1'b1;
      end else if (rb_done) begin
        rb_valid_q <= 1'b0;
      end
      r_reserved_q <= r_reserved_q + R_CNT_W'(rb_fill) - R_CNT_W'(r_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_load) begin
      rd_ax_q     <= ar_head;
      rd_left_q   <= ar_head.len;
      rd_target_q <= target_of(ar_head.addr);
    end else if (rb_fill) begin
      rd_ax_q.addr <= next_addr(rd_ax_q.addr, rd_ax_q.len, rd_ax_q.size, rd_ax_q.burst);
      rd_left_q    <= rd_left_q - 8'd1;
    end
    if (rb_fill) begin
      rb_target_q <= rd_target_q;
      rb_addr_q   <= beat_offset(rd_ax_q.addr, rd_target_q);
      rb_be_q     <= lane_mask(rd_ax_q.addr[BEAT_W-1:0], rd_ax_q.size);
      rb_last_q   <= rd_left_q == '0;
      rb_id_q     <= rd_ax_q.id;
    end
  end

  // READ RETURN
  logic    ret_valid_q;
  target_e ret_target_q;
  logic    ret_last_q;
  logic [S_ID_W-1:0] ret_id_q;
  s_r_t    r_entry;
  logic    r_empty;
  logic    r_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_q <= 1'b0;
    end else begin
      ret_valid_q <= rb_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rb_done) begin
      ret_target_q <= rb_target_q;
      ret_last_q   <= rb_last_q;
      ret_id_q     <= rb_id_q;
    end
  end

  always_comb begin
    r_entry.id   = ret_id_q;
    r_entry.last = ret_last_q;
    r_entry.resp = RESP_OKAY;
    unique case (ret_target_q)
      TGT_DTCM: r_entry.data = dtcm_rdata_i;
      TGT_ITCM: r_entry.data = itcm_rdata_i;
      default: begin
        r_entry.data = '0;
        r_entry.resp = RESP_DECERR;
      end
    endcase
  end

  sy_dma_fifo #(
      .WIDTH($bits(s_r_t)),
      .DEPTH(R_DEPTH)
  ) u_r_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (ret_valid_q),
      .data_i (r_entry),
      .pop_i  (r_pop),
      .data_o (s_axi_rsp_o.r),
      .empty_o(r_empty),
      .full_o (r_full)
  );

  assign s_axi_rsp_o.r_valid = !r_empty;
  assign r_pop = s_axi_rsp_o.r_valid && s_axi_req_i.r_ready;

  // MEMORY PORTS
  always_comb begin
    dtcm_wr_req_o       = '0;
    dtcm_wr_req_o.req   = wr_dtcm_req;
    dtcm_wr_req_o.we    = 1'b1;
    dtcm_wr_req_o.addr  = wb_addr_q;
    dtcm_wr_req_o.wdata = wb_data_q;
    dtcm_wr_req_o.be    = wb_be_q;

    dtcm_rd_req_o       = '0;
    dtcm_rd_req_o.req   = rd_dtcm_req;
    dtcm_rd_req_o.addr  = rb_addr_q;
    dtcm_rd_req_o.be    = rb_be_q;

    itcm_req_o          = '0;
    if (itcm_to_rd) begin
      itcm_req_o.req  = rd_itcm_req;
      itcm_req_o.addr = rb_addr_q;
      itcm_req_o.be   = rb_be_q;
    end else begin
      itcm_req_o.req   = wr_itcm_req;
      itcm_req_o.we    = 1'b1;
      itcm_req_o.addr  = wb_addr_q;
      itcm_req_o.wdata = wb_data_q;
      itcm_req_o.be    = wb_be_q;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // handshakes of the master
  // A master reset with the core drops its valids when rst_ni falls, up to
  // two edges before this unit's reset, so only a valid that stays must keep
  // its payload here.
  `SY_ASSERT(aw_held,
             s_axi_req_i.aw_valid && !s_axi_rsp_o.aw_ready |=> !s_axi_req_i.aw_valid || $stable
             (s_axi_req_i.aw))
  `SY_ASSERT(w_held, s_axi_req_i.w_valid && !s_axi_rsp_o.w_ready |=> !s_axi_req_i.w_valid || $stable
                     (s_axi_req_i.w))
  `SY_ASSERT(ar_held,
             s_axi_req_i.ar_valid && !s_axi_rsp_o.ar_ready |=> !s_axi_req_i.ar_valid || $stable
             (s_axi_req_i.ar))
  `SY_ASSERT(aw_size_fits, s_axi_req_i.aw_valid |-> s_axi_req_i.aw.size <= 3'(BEAT_W))
  `SY_ASSERT(ar_size_fits, s_axi_req_i.ar_valid |-> s_axi_req_i.ar.size <= 3'(BEAT_W))
  `SY_ASSERT(aw_burst_known, s_axi_req_i.aw_valid |-> s_axi_req_i.aw.burst != 2'b11)
  `SY_ASSERT(ar_burst_known, s_axi_req_i.ar_valid |-> s_axi_req_i.ar.burst != 2'b11)
  `SY_ASSERT(
      aw_wrap_length,
      s_axi_req_i.aw_valid && s_axi_req_i.aw.burst == BURST_WRAP |-> s_axi_req_i.aw.len inside {8'd1, 8'd3, 8'd7, 8'd15})
  `SY_ASSERT(
      ar_wrap_length,
      s_axi_req_i.ar_valid && s_axi_req_i.ar.burst == BURST_WRAP |-> s_axi_req_i.ar.len inside {8'd1, 8'd3, 8'd7, 8'd15})
  `SY_ASSERT(w_last_matches, wb_fill |-> w_head.last == (wr_left_q == '0))

  // The address step keeps the upper bits, so an INCR burst must end in its own 4 KiB page.
  localparam int unsigned PAGE_BYTES = 4096;

  function automatic logic in_page(input logic [11:0] low, input logic [7:0] len,
                                   input logic [2:0] size, input burst_e burst);
    logic [15:0] first;
    logic [15:0] bytes;
    first = (16'(low) >> size) << size;
    bytes = (16'(len) + 16'd1) << size;
    return burst != BURST_INCR || first + bytes <= 16'(PAGE_BYTES);
  endfunction

  `SY_ASSERT(aw_in_page, s_axi_req_i.aw_valid |-> in_page(
             s_axi_req_i.aw.addr[11:0], s_axi_req_i.aw.len, s_axi_req_i.aw.size, s_axi_req_i.aw.burst))
  `SY_ASSERT(ar_in_page, s_axi_req_i.ar_valid |-> in_page(
             s_axi_req_i.ar.addr[11:0], s_axi_req_i.ar.len, s_axi_req_i.ar.size, s_axi_req_i.ar.burst))

  // handshakes of the slave
  `SY_ASSERT(b_held, s_axi_rsp_o.b_valid && !s_axi_req_i.b_ready |=> s_axi_rsp_o.b_valid && $stable
                     (s_axi_rsp_o.b))
  `SY_ASSERT(r_held, s_axi_rsp_o.r_valid && !s_axi_req_i.r_ready |=> s_axi_rsp_o.r_valid && $stable
                     (s_axi_rsp_o.r))
  `SY_ASSERT_KNOWN(valids_known, {s_axi_req_i.aw_valid, s_axi_req_i.w_valid, s_axi_req_i.ar_valid,
                                  s_axi_req_i.b_ready, s_axi_req_i.r_ready})

  // From the second edge in reset, so that a power-on reset without a falling
  // edge on the internal reset has had its first edge.
  quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !s_axi_rsp_o.aw_ready && !s_axi_rsp_o.w_ready && !s_axi_rsp_o.ar_ready &&
      !s_axi_rsp_o.b_valid && !s_axi_rsp_o.r_valid)
  else $error("%m: quiet_in_reset");

  // memory ports
  `SY_ASSERT(dtcm_write_held, dtcm_wr_req_o.req && !dtcm_wr_gnt_i |=> dtcm_wr_req_o.req && $stable
                              (dtcm_wr_req_o))
  `SY_ASSERT(dtcm_read_held, dtcm_rd_req_o.req && !dtcm_rd_gnt_i |=> dtcm_rd_req_o.req && $stable
                             (dtcm_rd_req_o))
  `SY_ASSERT(itcm_request_held, itcm_req_o.req && !itcm_gnt_i |=> itcm_req_o.req && $stable
                                (itcm_req_o))
  `SY_ASSERT(dtcm_data_on_time, ret_valid_q && ret_target_q == TGT_DTCM |-> dtcm_rvalid_i)
  `SY_ASSERT(itcm_data_on_time, ret_valid_q && ret_target_q == TGT_ITCM |-> itcm_rvalid_i)
  `SY_ASSERT(read_credit_bound, r_reserved_q <= R_CNT_W'(R_DEPTH))
  `SY_ASSERT_NEVER(read_push_when_full, ret_valid_q && r_full)
  `SY_ASSERT_NEVER(write_beat_lost, wb_fill && wb_valid_q && !wb_done)
`endif

endmodule
