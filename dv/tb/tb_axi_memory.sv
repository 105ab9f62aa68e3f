// AXI4 slave memory answering the core's scalar master port.
module tb_axi_memory
  import sy_axi_pkg::*;
(
  input  logic   clk_i,
  input  logic   rst_ni,
  input  m_req_t req_i,
  output m_rsp_t rsp_o
);

  localparam int unsigned BEAT_BYTES = M_DATA_W / 8;

  typedef struct {
    m_ax_t ax;
    int    ready_at;  // cycle from which the response may start
  } pending_t;

  typedef struct {
    m_b_t b;
    int   ready_at;
  } response_t;

  // SETTINGS
  int unsigned gap_percent = 0;  // chance of an idle cycle on every valid and ready
  int unsigned max_latency = 0;  // extra response delay, uniform in [0, max_latency]
  logic [31:0] error_base = '0;
  logic [31:0] error_bytes = '0;
  resp_e error_resp = RESP_SLVERR;
  int log_file = 0;

  logic [7:0] memory[logic [31:0]];
  int cycle = 0;
  int unsigned accesses = 0;

  pending_t  aw_queue[$];
  pending_t  ar_queue[$];
  response_t b_queue[$];

  initial begin
    string log_name;
    int unsigned resp_code;
    void'($value$plusargs("axi_gap=%d", gap_percent));
    void'($value$plusargs("axi_latency=%d", max_latency));
    void'($value$plusargs("axi_err_base=%h", error_base));
    void'($value$plusargs("axi_err_bytes=%h", error_bytes));
    if ($value$plusargs("axi_err_resp=%d", resp_code)) error_resp = resp_e'(resp_code);
    if ($value$plusargs("axi_log=%s", log_name)) begin
      log_file = $fopen(log_name, "w");
      if (log_file == 0) $error("axi memory: cannot open %s", log_name);
    end
  end

  // Unwritten bytes read as a fixed function of their address, which the
  // reference model's bus hook repeats.
  function automatic logic [7:0] background(input logic [31:0] addr);
    return addr[7:0] ^ addr[15:8] ^ addr[23:16] ^ addr[31:24] ^ 8'h5a;
  endfunction

  function automatic logic [7:0] read_byte(input logic [31:0] addr);
    return memory.exists(addr) ? memory[addr] : background(addr);
  endfunction

  function automatic logic is_error(input logic [31:0] addr);
    return error_bytes != 0 && addr >= error_base && addr - error_base < error_bytes;
  endfunction

  function automatic logic [31:0] beat_address(input m_ax_t ax, input int beat);
    logic [31:0] bytes;
    logic [31:0] aligned;
    logic [31:0] span;
    logic [31:0] lower;
    logic [31:0] next;
    bytes   = 32'd1 << ax.size;
    aligned = ax.addr & ~(bytes - 1);
    if (ax.burst == BURST_FIXED || beat == 0) return ax.addr;
    next = aligned + bytes * beat;
    if (ax.burst == BURST_WRAP) begin
      span  = bytes * (ax.len + 1);
      lower = ax.addr & ~(span - 1);
      if (next >= lower + span) next -= span;
    end
    return next;
  endfunction

  function automatic int delay();
    return (max_latency == 0) ? 0 : int'($urandom % (max_latency + 1));
  endfunction

  function automatic logic stall();
    return gap_percent != 0 && ($urandom % 100) < gap_percent;
  endfunction

  // CHANNEL REGISTERS
  logic  aw_ready_q;
  logic  w_ready_q;
  logic  ar_ready_q;
  logic  b_valid_q;
  m_b_t  b_q;
  logic  r_valid_q;
  m_r_t  r_q;

  initial begin
    aw_ready_q = 1'b0;
    w_ready_q  = 1'b0;
    ar_ready_q = 1'b0;
    b_valid_q  = 1'b0;
    r_valid_q  = 1'b0;
  end

  always_comb begin
    rsp_o          = '0;
    rsp_o.aw_ready = aw_ready_q;
    rsp_o.w_ready  = w_ready_q;
    rsp_o.ar_ready = ar_ready_q;
    rsp_o.b_valid  = b_valid_q;
    rsp_o.b        = b_q;
    rsp_o.r_valid  = r_valid_q;
    rsp_o.r        = r_q;
  end

  // WRITE CHANNELS
  // The reset is synchronous, so that every response input of the core
  // changes only at a rising edge, also when this memory enters reset.
  int w_beat = 0;
  resp_e w_resp = RESP_OKAY;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_ready_q <= 1'b0;
      w_ready_q  <= 1'b0;
      b_valid_q  <= 1'b0;
      b_q        <= '0;
      aw_queue.delete();
      b_queue.delete();
      w_beat = 0;
      w_resp = RESP_OKAY;
    end else begin
      cycle++;

      // address
      if (req_i.aw_valid && aw_ready_q) begin
        aw_queue.push_back('{ax: req_i.aw, ready_at: 0});
        if (log_file != 0) begin
          $fdisplay(log_file, "AW %08h id %0h len %0d size %0d burst %0d", req_i.aw.addr,
                    req_i.aw.id, req_i.aw.len, req_i.aw.size, req_i.aw.burst);
        end
      end
      aw_ready_q <= !stall();

      // data, applied beat by beat once its address is known
      if (req_i.w_valid && w_ready_q) begin
        m_ax_t ax;
        logic [31:0] here;
        ax   = aw_queue[0].ax;
        here = beat_address(ax, w_beat) & ~(BEAT_BYTES - 1);
        if (is_error(beat_address(ax, w_beat))) w_resp = error_resp;
        for (int lane = 0; lane < BEAT_BYTES; lane++) begin
          if (req_i.w.strb[lane] && !is_error(beat_address(ax, w_beat))) begin
            memory[here+lane] = req_i.w.data[8*lane+:8];
          end
        end
        if (log_file != 0) begin
          $fdisplay(log_file, "W %08h strb %02h data %016h last %0b", here, req_i.w.strb,
                    req_i.w.data, req_i.w.last);
        end
        if (req_i.w.last != (w_beat == int'(ax.len))) begin
          $error("axi memory: W last %0b on beat %0d of a %0d-beat burst", req_i.w.last, w_beat,
                 ax.len + 1);
        end
        accesses++;
        w_beat++;
        if (w_beat > int'(ax.len)) begin
          b_queue.push_back('{b: '{id: ax.id, resp: w_resp}, ready_at: cycle + delay()});
          void'(aw_queue.pop_front());
          w_beat = 0;
          w_resp = RESP_OKAY;
        end
      end
      w_ready_q <= aw_queue.size() != 0 && !stall();

      // response
      if (b_valid_q && req_i.b_ready) begin
        if (log_file != 0) $fdisplay(log_file, "B id %0h resp %0d", b_q.id, b_q.resp);
        b_valid_q <= 1'b0;
      end
      if ((!b_valid_q || req_i.b_ready) && b_queue.size() != 0 && b_queue[0].ready_at <= cycle
          && !stall()) begin
        b_q       <= b_queue[0].b;
        b_valid_q <= 1'b1;
        void'(b_queue.pop_front());
      end
    end
  end

  // READ CHANNELS
  int r_beat = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      ar_ready_q <= 1'b0;
      r_valid_q  <= 1'b0;
      r_q        <= '0;
      ar_queue.delete();
      r_beat = 0;
    end else begin
      if (req_i.ar_valid && ar_ready_q) begin
        ar_queue.push_back('{ax: req_i.ar, ready_at: cycle + delay()});
        if (log_file != 0) begin
          $fdisplay(log_file, "AR %08h id %0h len %0d size %0d burst %0d", req_i.ar.addr,
                    req_i.ar.id, req_i.ar.len, req_i.ar.size, req_i.ar.burst);
        end
      end
      ar_ready_q <= !stall();

      if (r_valid_q && req_i.r_ready) begin
        if (log_file != 0) begin
          $fdisplay(log_file, "R id %0h data %016h resp %0d last %0b", r_q.id, r_q.data, r_q.resp,
                    r_q.last);
        end
        r_valid_q <= 1'b0;
      end
      if ((!r_valid_q || req_i.r_ready) && ar_queue.size() != 0 && ar_queue[0].ready_at <= cycle
          && !stall()) begin
        m_ax_t ax;
        logic [31:0] here;
        logic [M_DATA_W-1:0] data;
        ax   = ar_queue[0].ax;
        here = beat_address(ax, r_beat);
        for (int lane = 0; lane < BEAT_BYTES; lane++) begin
          data[8*lane+:8] = read_byte((here & ~(BEAT_BYTES - 1)) + lane);
        end
        r_q <= '{id: ax.id, data: data, resp: is_error(here) ? error_resp : RESP_OKAY,
                 last: r_beat == int'(ax.len)};
        r_valid_q <= 1'b1;
        accesses++;
        r_beat++;
        if (r_beat > int'(ax.len)) begin
          void'(ar_queue.pop_front());
          r_beat = 0;
        end
      end
    end
  end

  // Reset marks the log, so that a test can tell the accesses of each run apart.
  always @(negedge rst_ni) begin
    if (log_file != 0) $fdisplay(log_file, "reset");
  end

  final begin
    if (log_file != 0) $fclose(log_file);
  end

endmodule
