// Random scalar, vector and DMA traffic on the DTCM against a byte-array model.
`include "sy_assert.svh"

module tb
  import sy_pkg::*;
  import sy_axi_pkg::*;
#(
    parameter int unsigned VLEN = 128,
    parameter int unsigned DTCM_BYTES = 65536,
    parameter int unsigned DTCM_BANKS = 8,
    parameter int unsigned DTCM_BANK_W = 32,
    parameter int unsigned ITCM_BYTES = 32768,
    parameter int unsigned PACKETS = 600,
    parameter int unsigned SCALAR_OPS = 1500,
    parameter int unsigned DMA_BURSTS = 150,
    parameter int unsigned STRIDED_PACKETS = 300
);

  localparam int unsigned VBYTES = VLEN / 8;
  localparam int unsigned BANK_BYTES = DTCM_BANK_W / 8;
  localparam int unsigned OFF_W = $clog2(BANK_BYTES);
  localparam int unsigned SEL_W = $clog2(DTCM_BANKS);
  localparam int unsigned ADDR_W = $clog2(DTCM_BYTES);
  localparam int unsigned ROW_W = ADDR_W - OFF_W - SEL_W;
  localparam int unsigned STRIPE = DTCM_BANKS * BANK_BYTES;
  localparam int unsigned REGION = 4096;
  localparam int unsigned PAGE_BEATS = REGION / DMA_STRB_W;
  localparam int unsigned STREAM_BEATS = PAGE_BEATS - 1;  // fits a page from any beat but the first

  // Private regions, so every requester can be checked in its own order:
  // vector [D-4K, D) and [0, 4K) across the wrap, scalar [4K, 8K), DMA [8K, 12K).
  localparam int unsigned VEC_LOW = DTCM_BYTES - REGION;
  localparam int unsigned SCALAR_LOW = REGION;
  localparam int unsigned DMA_LOW = 2 * REGION;

  // CLOCK AND RESET
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  int unsigned cycle = 0;

  always #5 clk_i = !clk_i;

  initial #1 rst_ni = 1'b0;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
  end

  // DEVICE UNDER TEST
  sdtcm_req_t s_req;
  logic s_gnt;
  logic [XLEN-1:0] s_rdata;

  logic issue;
  vq_op_t op[N_VLS];
  logic [VLEN-1:0] sdata[N_VLS];
  logic [VBYTES-1:0] smask[N_VLS];
  logic [SEQ_W-1:0] seq;
  logic ready;
  logic vld_we[N_VLS];
  logic [VREG_AW-1:0] vld_vd[N_VLS];
  logic [VLEN-1:0] vld_data[N_VLS];
  logic [SEQ_W-1:0] vld_seq[N_VLS];
  logic [NUM_VREGS-1:0] pend_mask;
  logic busy;

  logic [DTCM_BANKS-1:0] v_req;
  logic [DTCM_BANKS-1:0] v_we;
  logic [ROW_W-1:0] v_row[DTCM_BANKS];
  logic [DTCM_BANK_W-1:0] v_wdata[DTCM_BANKS];
  logic [BANK_BYTES-1:0] v_be[DTCM_BANKS];
  logic [SEQ_W-1:0] v_seq;
  logic v_gnt;
  logic [DTCM_BANK_W-1:0] v_rdata[DTCM_BANKS];

  dma_req_t dma_wr_req;
  logic dma_wr_gnt;
  dma_req_t dma_rd_req;
  logic dma_rd_gnt;
  logic dma_rvalid;
  logic [DMA_DATA_W-1:0] dma_rdata;

  dma_req_t itcm_req;
  logic itcm_rvalid;

  s_req_t axi_req;
  s_rsp_t axi_rsp;

  logic trc_we[DTCM_BANKS];
  logic [XLEN-1:0] trc_addr[DTCM_BANKS];
  logic [DTCM_BANK_W-1:0] trc_data[DTCM_BANKS];
  logic [BANK_BYTES-1:0] trc_be[DTCM_BANKS];
  logic [SEQ_W-1:0] trc_seq[DTCM_BANKS];
  logic idle;

  sy_vlsu #(
      .VLEN       (VLEN),
      .DTCM_BYTES (DTCM_BYTES),
      .DTCM_BANKS (DTCM_BANKS),
      .DTCM_BANK_W(DTCM_BANK_W)
  ) u_vlsu (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .issue_i    (issue),
      .op_i       (op),
      .sdata_i    (sdata),
      .smask_i    (smask),
      .seq_i      (seq),
      .ready_o    (ready),
      .vld_we_o   (vld_we),
      .vld_vd_o   (vld_vd),
      .vld_data_o (vld_data),
      .vld_seq_o  (vld_seq),
      .pend_mask_o(pend_mask),
      .busy_o     (busy),
      .v_req_o    (v_req),
      .v_we_o     (v_we),
      .v_row_o    (v_row),
      .v_wdata_o  (v_wdata),
      .v_be_o     (v_be),
      .v_seq_o    (v_seq),
      .v_gnt_i    (v_gnt),
      .v_rdata_i  (v_rdata)
  );

  sy_dtcm #(
      .DTCM_BYTES (DTCM_BYTES),
      .DTCM_BANKS (DTCM_BANKS),
      .DTCM_BANK_W(DTCM_BANK_W),
      .VLEN       (VLEN)
  ) u_dtcm (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .s_req_i       (s_req),
      .s_gnt_o       (s_gnt),
      .s_rdata_o     (s_rdata),
      .v_req_i       (v_req),
      .v_we_i        (v_we),
      .v_row_i       (v_row),
      .v_wdata_i     (v_wdata),
      .v_be_i        (v_be),
      .v_seq_i       (v_seq),
      .v_gnt_o       (v_gnt),
      .v_rdata_o     (v_rdata),
      .dma_wr_req_i  (dma_wr_req),
      .dma_wr_gnt_o  (dma_wr_gnt),
      .dma_rd_req_i  (dma_rd_req),
      .dma_rd_gnt_o  (dma_rd_gnt),
      .dma_rvalid_o  (dma_rvalid),
      .dma_rdata_o   (dma_rdata),
      .trc_mem_we_o  (trc_we),
      .trc_mem_addr_o(trc_addr),
      .trc_mem_data_o(trc_data),
      .trc_mem_be_o  (trc_be),
      .trc_mem_seq_o (trc_seq),
      .idle_o        (idle)
  );

  sy_dma_slave #(
      .ITCM_BYTES(ITCM_BYTES),
      .DTCM_BYTES(DTCM_BYTES)
  ) u_dma_slave (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .s_axi_req_i  (axi_req),
      .s_axi_rsp_o  (axi_rsp),
      .dtcm_wr_req_o(dma_wr_req),
      .dtcm_wr_gnt_i(dma_wr_gnt),
      .dtcm_rd_req_o(dma_rd_req),
      .dtcm_rd_gnt_i(dma_rd_gnt),
      .dtcm_rvalid_i(dma_rvalid),
      .dtcm_rdata_i (dma_rdata),
      .itcm_req_o   (itcm_req),
      .itcm_gnt_i   (1'b1),
      .itcm_rvalid_i(itcm_rvalid),
      .itcm_rdata_i ('0)
  );

  // The ITCM is not exercised here, it only answers on time.
  always @(posedge clk_i) begin
    itcm_rvalid <= rst_ni && itcm_req.req && !itcm_req.we;
  end

  // REFERENCE MEMORY
  logic [7:0] ref_mem[DTCM_BYTES];
  int unsigned errors = 0;

  function automatic int unsigned wrap(input longint addr);
    longint value;
    value = addr % longint'(DTCM_BYTES);
    if (value < 0) begin
      value += DTCM_BYTES;
    end
    return 32'(value);
  endfunction

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // BOUNDS
  // A scalar request waits at most 3 cycles, and the DMA requester of a bank is
  // granted within 4 cycles of asking for it.
  scalar_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) not ((s_req.req && !s_gnt) [* 4]))
  else fail("scalar request waited more than 3 cycles");

  int unsigned scalar_wait_max = 0;
  int unsigned dma_wait_max = 0;
  int unsigned scalar_wait = 0;
  int unsigned contended = 0;
  int unsigned dma_paths_contended = 0;
  int unsigned dma_wait[DTCM_BANKS];

  for (genvar b = 0; b < DTCM_BANKS; b++) begin : g_bank_bound
    dma_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        not ((u_dtcm.d_hit[b] && !u_dtcm.d_win[b]) [* 4]))
    else fail($sformatf("DMA waited more than 3 cycles for bank %0d", b));
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      scalar_wait = (s_req.req && !s_gnt) ? scalar_wait + 1 : 0;
      if (scalar_wait > scalar_wait_max) scalar_wait_max = scalar_wait;
      for (int b = 0; b < DTCM_BANKS; b++) begin
        dma_wait[b] = (u_dtcm.d_hit[b] && !u_dtcm.d_win[b]) ? dma_wait[b] + 1 : 0;
        if (dma_wait[b] > dma_wait_max) dma_wait_max = dma_wait[b];
      end
      if ((u_dtcm.d_hit & (u_dtcm.s_hit | v_req)) != '0) contended++;
      if ((u_dtcm.d_path_hit[0] & u_dtcm.d_path_hit[1]) != '0) dma_paths_contended++;
    end
  end

  // SCALAR PORT
  task automatic scalar_access(input bit write, input int unsigned addr, input int unsigned size,
                               input logic [31:0] data);
    logic [3:0] be;
    int unsigned word;
    logic [31:0] expect_word;
    be   = 4'((1 << size) - 1) << addr[1:0];
    word = addr & ~32'd3;
    s_req.req   <= 1'b1;
    s_req.we    <= write;
    s_req.addr  <= word;
    s_req.wdata <= data << (8 * addr[1:0]);
    s_req.be    <= be;
    s_req.seq   <= SEQ_W'(word);
    do @(posedge clk_i); while (!s_gnt);
    for (int b = 0; b < 4; b++) begin
      expect_word[b*8+:8] = ref_mem[word+b];
      if (write && be[b]) ref_mem[word+b] = s_req.wdata[b*8+:8];
    end
    s_req.req <= 1'b0;
    if (!write) begin
      @(posedge clk_i);
      for (int b = 0; b < 4; b++) begin
        if (be[b] && s_rdata[b*8+:8] !== expect_word[b*8+:8]) begin
          fail($sformatf(
               "scalar read %h byte %0d: got %h, expected %h",
               word,
               b,
               s_rdata[b*8+:8],
               expect_word[b*8+:8]
               ));
        end
      end
    end
  endtask

  task automatic scalar_traffic(input int unsigned count);
    for (int n = 0; n < count; n++) begin
      int unsigned size;
      int unsigned addr;
      size = $urandom_range(2);
      addr = (SCALAR_LOW + $urandom_range(REGION - 4)) & ~((1 << size) - 1);
      repeat ($urandom_range(2)) @(posedge clk_i);
      scalar_access($urandom_range(1), addr, size, $urandom);
    end
  endtask

  // AXI MASTER
  s_ax_t aw;
  logic  aw_valid = 1'b0;
  s_w_t  w;
  logic  w_valid = 1'b0;
  logic  b_ready = 1'b0;
  s_ax_t ar;
  logic  ar_valid = 1'b0;
  logic  r_ready = 1'b0;

  assign axi_req.aw = aw;
  assign axi_req.aw_valid = aw_valid;
  assign axi_req.w = w;
  assign axi_req.w_valid = w_valid;
  assign axi_req.b_ready = b_ready;
  assign axi_req.ar = ar;
  assign axi_req.ar_valid = ar_valid;
  assign axi_req.r_ready = r_ready;

  // handshake cycles of the beats of the last burst on each side
  int unsigned w_cycle[$];
  int unsigned r_cycle[$];

  function automatic int unsigned beat_address(input int unsigned start, input int unsigned size,
                                               input int unsigned len, input burst_e burst,
                                               input int unsigned n);
    int unsigned bytes;
    int unsigned total;
    int unsigned lower;
    int unsigned addr;
    bytes = 1 << size;
    unique case (burst)
      BURST_FIXED: return start;
      BURST_WRAP: begin
        total = bytes * (len + 1);
        lower = start / total * total;
        addr  = start + n * bytes;
        if (addr >= lower + total) addr -= total;
        return addr;
      end
      default: return (n == 0) ? start : start / bytes * bytes + n * bytes;
    endcase
  endfunction

  // bytes of the 16-byte beat that a transfer at this address carries
  function automatic logic [DMA_STRB_W-1:0] beat_lanes(input int unsigned addr,
                                                       input int unsigned size);
    int unsigned first;
    int unsigned last;
    first = addr % DMA_STRB_W;
    last  = (addr >> size << size) % DMA_STRB_W + (1 << size) - 1;
    for (int k = 0; k < DMA_STRB_W; k++) beat_lanes[k] = k >= first && k <= last;
  endfunction

  task automatic axi_write(input int unsigned start, input int unsigned size,
                           input int unsigned len, input burst_e burst, input bit gaps);
    logic [S_ID_W-1:0] id;
    id = S_ID_W'($urandom);
    w_cycle.delete();
    fork
      begin
        aw <= '{id: id, addr: start, len: 8'(len), size: 3'(size), burst: burst, default: '0};
        aw_valid <= 1'b1;
        do @(posedge clk_i); while (!axi_rsp.aw_ready);
        aw_valid <= 1'b0;
      end
      for (int n = 0; n <= len; n++) begin
        int unsigned addr;
        logic [DMA_STRB_W-1:0] strb;
        logic [DMA_DATA_W-1:0] data;
        addr = beat_address(start, size, len, burst, n);
        strb = beat_lanes(addr, size);
        if (gaps && $urandom_range(3) == 0) strb &= DMA_STRB_W'({$urandom, $urandom});
        data = {$urandom, $urandom, $urandom, $urandom};
        if (gaps && $urandom_range(3) == 0) begin
          w_valid <= 1'b0;
          repeat ($urandom_range(2, 1)) @(posedge clk_i);
        end
        w <= '{data: data, strb: strb, last: n == len};
        w_valid <= 1'b1;
        do @(posedge clk_i); while (!axi_rsp.w_ready);
        w_cycle.push_back(cycle);
        for (int k = 0; k < DMA_STRB_W; k++) begin
          if (strb[k]) ref_mem[addr/DMA_STRB_W*DMA_STRB_W+k] = data[k*8+:8];
        end
      end
    join
    w_valid <= 1'b0;
    do begin
      b_ready <= !gaps || $urandom_range(1);
      @(posedge clk_i);
    end while (!(axi_rsp.b_valid && b_ready));
    b_ready <= 1'b0;
    if (axi_rsp.b.id !== id || axi_rsp.b.resp !== RESP_OKAY) begin
      fail($sformatf(
           "write response id %h resp %0d, expected id %h", axi_rsp.b.id, axi_rsp.b.resp, id));
    end
  endtask

  task automatic axi_read(input int unsigned start, input int unsigned size, input int unsigned len,
                          input burst_e burst, input bit gaps);
    logic [S_ID_W-1:0] id;
    id = S_ID_W'($urandom);
    r_cycle.delete();
    fork
      begin
        ar <= '{id: id, addr: start, len: 8'(len), size: 3'(size), burst: burst, default: '0};
        ar_valid <= 1'b1;
        do @(posedge clk_i); while (!axi_rsp.ar_ready);
        ar_valid <= 1'b0;
      end
      for (int n = 0; n <= len; n++) begin
        int unsigned addr;
        logic [DMA_STRB_W-1:0] lanes;
        addr  = beat_address(start, size, len, burst, n);
        lanes = beat_lanes(addr, size);
        do begin
          r_ready <= !gaps || $urandom_range(3) != 0;
          @(posedge clk_i);
        end while (!(axi_rsp.r_valid && r_ready));
        r_cycle.push_back(cycle);
        if (axi_rsp.r.id !== id || axi_rsp.r.resp !== RESP_OKAY || axi_rsp.r.last !== (n == len))
        begin
          fail($sformatf(
               "read beat %0d: id %h resp %0d last %b",
               n,
               axi_rsp.r.id,
               axi_rsp.r.resp,
               axi_rsp.r.last
               ));
        end
        for (int k = 0; k < DMA_STRB_W; k++) begin
          logic [7:0] expect_byte;
          expect_byte = ref_mem[addr/DMA_STRB_W*DMA_STRB_W+k];
          if (lanes[k] && axi_rsp.r.data[k*8+:8] !== expect_byte) begin
            fail($sformatf(
                 "DMA read %h byte %0d: got %h, expected %h",
                 addr,
                 k,
                 axi_rsp.r.data[k*8+:8],
                 expect_byte
                 ));
          end
        end
      end
    join
    r_ready <= 1'b0;
  endtask

  // A random burst inside [low, low + span), which lies in one 4 KiB page.
  task automatic dma_burst(input bit write, input int unsigned low, input int unsigned span);
    int unsigned size;
    int unsigned len;
    int unsigned start;
    burst_e burst;
    size = $urandom_range(4);
    unique case ($urandom_range(
        5
    ))
      0: burst = BURST_FIXED;
      1: burst = BURST_WRAP;
      default: burst = BURST_INCR;
    endcase
    unique case (burst)
      BURST_FIXED: begin
        len   = $urandom_range(7);
        start = low + $urandom_range(span - DMA_STRB_W);
      end
      BURST_WRAP: begin
        len   = (2 << $urandom_range(3)) - 1;
        start = (low + $urandom_range(span - 1)) >> size << size;
      end
      default: begin
        len   = $urandom_range(31);
        start = low + $urandom_range(span - ((len + 1) << size));
      end
    endcase
    if (write) begin
      axi_write(start, size, len, burst, 1'b1);
    end else begin
      axi_read(start, size, len, burst, 1'b1);
    end
  endtask

  // Reads and writes run at once on opposite halves of the DMA region.
  task automatic dma_traffic(input int unsigned count);
    for (int n = 0; n < count; n++) begin
      int unsigned half;
      half = n % 2;
      fork
        dma_burst(1'b1, DMA_LOW + half * REGION / 2, REGION / 2);
        dma_burst(1'b0, DMA_LOW + (1 - half) * REGION / 2, REGION / 2);
      join
    end
  endtask

  // DMA RATE
  // A write stream and a read stream of full beats run together while the core
  // is idle. Past the first few beats, which fill the channel queues, each must
  // move one beat every cycle.
  localparam int unsigned SETTLE = 8;

  task automatic dma_rate(input int unsigned write_start, input int unsigned read_start);
    int unsigned w_span;
    int unsigned r_span;
    fork
      axi_write(write_start, 4, STREAM_BEATS - 1, BURST_INCR, 1'b0);
      axi_read(read_start, 4, STREAM_BEATS - 1, BURST_INCR, 1'b0);
    join
    w_span = w_cycle[STREAM_BEATS-1] - w_cycle[SETTLE];
    r_span = r_cycle[STREAM_BEATS-1] - r_cycle[SETTLE];
    $display("DMA streams at %h and %h: write beats %0d to %0d in %0d cycles, read in %0d",
             write_start, read_start, SETTLE, STREAM_BEATS - 1, w_span, r_span);
    if (w_span != STREAM_BEATS - 1 - SETTLE || r_span != STREAM_BEATS - 1 - SETTLE) begin
      fail("DMA streams below one beat per cycle");
    end
    if (r_cycle[0] > w_cycle[SETTLE] || w_cycle[0] > r_cycle[SETTLE]) begin
      fail("DMA streams did not overlap");
    end
  endtask

  // VECTOR PACKETS
  typedef struct {
    logic [VREG_AW-1:0] vd;
    logic [VLEN-1:0]    data;
    int unsigned        issued;
  } load_t;

  load_t expected[N_VLS][$];
  int unsigned loads_checked = 0;
  int unsigned loads_on_time = 0;
  int unsigned strided_checked = 0;
  int unsigned strided_cycles_max = 0;

  function automatic int unsigned byte_address(input vq_op_t vop, input int unsigned j);
    int unsigned size;
    longint stride;
    size = 1 << vop.op.body[9:8];
    if (vop.op.major inside {MJ_VLDS, MJ_VSTS}) begin
      stride = longint'(signed'(vop.s1));
      return wrap(longint'(vop.s0) + longint'(j / size) * stride + longint'(j % size));
    end
    return wrap(longint'(vop.s0) + longint'(j));
  endfunction

  // BANK STAGE CYCLE MODEL
  // On an otherwise idle DTCM a contiguous slot takes one cycle. A strided slot
  // first spends a cycle on its addresses without a bank access, unless a
  // contiguous slot of the packet runs ahead of it and covers that cycle. It
  // then serves in cycle k the k-th distinct row of every bank, in the order of
  // first use, so it takes the largest number of distinct rows in one bank. A store
  // that leaves bytes of a bank word untouched is a read-modify-write, and the
  // bank is busy in the next cycle, which costs a cycle when the next serve
  // needs that bank.
  typedef struct {
    logic [DTCM_BANKS-1:0] banks;
    logic [DTCM_BANKS-1:0] partial;
  } serve_t;

  function automatic void add_serves(input vq_op_t vop, input logic [VBYTES-1:0] mask,
                                     input bit covered, inout serve_t serves[$]);
    bit store;
    bit strided;
    int unsigned words[DTCM_BANKS][$];
    logic [BANK_BYTES-1:0] touched[int unsigned];
    int unsigned most;
    if (!vop.live) return;
    store   = vop.op.major inside {MJ_VST, MJ_VSTS, MJ_VSTM};
    strided = vop.op.major inside {MJ_VLDS, MJ_VSTS};
    for (int j = 0; j < VBYTES; j++) begin
      int unsigned addr;
      int unsigned word;
      if (vop.op.major == MJ_VSTM && !mask[j]) continue;
      addr = byte_address(vop, j);
      word = addr / BANK_BYTES;
      if (!touched.exists(word)) begin
        touched[word] = '0;
        words[word%DTCM_BANKS].push_back(word);
      end
      touched[word][addr%BANK_BYTES] = 1'b1;
    end
    most = 0;
    for (int b = 0; b < DTCM_BANKS; b++) begin
      if (words[b].size() > most) most = words[b].size();
    end
    if (!strided) most = 1;
    if (strided && !covered) serves.push_back('{default: '0});
    for (int k = 0; k < most; k++) begin
      serve_t serve;
      serve = '{default: '0};
      for (int b = 0; b < DTCM_BANKS; b++) begin
        for (int n = 0; n < words[b].size(); n++) begin
          if (strided && n != k) continue;
          serve.banks[b] = 1'b1;
          if (store && touched[words[b][n]] != '1) serve.partial[b] = 1'b1;
        end
      end
      serves.push_back(serve);
    end
  endfunction

  // Slots run one after the other, a load ahead of a store. Each bank of a
  // serve is granted as soon as it is free, and the serve ends with its last
  // bank, so a bank written early in a serve can finish its merge before the
  // next serve.
  function automatic int unsigned packet_cycles();
    serve_t serves[$];
    int unsigned first;
    int unsigned cycles;
    int unsigned done;
    int unsigned grant;
    int unsigned free_at[DTCM_BANKS];
    bit covered;
    first = (op[1].live && op[1].op.major inside {MJ_VLD, MJ_VLDS} && op[0].live &&
             op[0].op.major inside {MJ_VST, MJ_VSTS, MJ_VSTM}) ? 1 : 0;
    covered = op[first].live && !(op[first].op.major inside {MJ_VLDS, MJ_VSTS});
    add_serves(op[first], smask[first], 1'b0, serves);
    add_serves(op[1-first], smask[1-first], covered, serves);
    cycles  = 0;
    free_at = '{default: 0};
    foreach (serves[n]) begin
      done = cycles;
      for (int b = 0; b < DTCM_BANKS; b++) begin
        if (!serves[n].banks[b]) continue;
        grant = (free_at[b] > cycles) ? free_at[b] : cycles;
        if (grant > done) done = grant;
        free_at[b] = grant + (serves[n].partial[b] ? 2 : 1);
      end
      cycles = done + 1;
    end
    return (cycles == 0) ? 1 : cycles;
  endfunction

  function automatic vq_op_t random_op(input logic [2:0] major);
    vq_op_t vop;
    bit strided;
    vop = '0;
    vop.live = $urandom_range(7) != 0;
    vop.op.cls = CLS_VLS;
    vop.op.major = major;
    vop.op.body[18:15] = VREG_AW'($urandom);
    vop.op.body[9:8] = 2'($urandom_range(2));
    strided = major inside {MJ_VLDS, MJ_VSTS};
    if (strided) begin
      vop.s0 = wrap(longint'(VEC_LOW) + 2048 + $urandom_range(2 * REGION - 4096 - 8));
      vop.s1 = unsigned'(int'($urandom_range(32)) - 16);
      if ($urandom_range(9) == 0) vop.s1 = 0;
      // a whole bank row apart, or as close to it as the region allows
      if ($urandom_range(9) == 0) begin
        vop.s1 = (VBYTES * STRIPE <= 2048) ? 32'(STRIPE) : 32'(2048 / VBYTES);
      end
    end else begin
      vop.s0 = wrap(longint'(VEC_LOW) + $urandom_range(2 * REGION - VBYTES));
      if ($urandom_range(7) == 0) begin
        vop.s0 = wrap(longint'(DTCM_BYTES) - $urandom_range(VBYTES));
      end
    end
    return vop;
  endfunction

  // A strided op anywhere in the DTCM, for the cycle count check.
  function automatic vq_op_t random_strided_op();
    vq_op_t vop;
    int signed stride;
    vop = random_op($urandom_range(1) ? MJ_VLDS : MJ_VSTS);
    vop.live = 1'b1;
    vop.s0 = $urandom_range(DTCM_BYTES - 1);
    unique case ($urandom_range(
        5
    ))
      0: stride = int'($urandom_range(128)) - 64;
      1: stride = int'(BANK_BYTES * $urandom_range(4, 1));
      2: stride = int'(STRIPE * $urandom_range(3, 1));
      3: stride = int'(STRIPE) + int'($urandom_range(8)) - 4;
      4: stride = int'($urandom);
      default: stride = 0;
    endcase
    if ($urandom_range(1)) stride = -stride;
    vop.s1 = unsigned'(stride);
    return vop;
  endfunction

  task automatic random_data();
    for (int k = 0; k < N_VLS; k++) begin
      for (int w = 0; w < VLEN / 32; w++) begin
        sdata[k][w*32+:32] = $urandom;
        smask[k][w*4+:4]   = 4'($urandom);
      end
    end
  endtask

  // Issues the packet in op, sdata and smask and books its effect on the model.
  // With measure set it returns the cycles until vector issue is free again.
  task automatic issue_packet(input logic [SEQ_W-1:0] tag, input bit measure,
                              output int unsigned cycles);
    seq = tag;
    do @(negedge clk_i); while (!ready);
    issue = 1'b1;

    // loads see memory as before the packet's stores
    for (int k = 0; k < N_VLS; k++) begin
      if (op[k].live && op[k].op.major inside {MJ_VLD, MJ_VLDS}) begin
        load_t load;
        load.vd = op[k].op.body[18:15];
        load.issued = cycle;
        for (int j = 0; j < VBYTES; j++) load.data[j*8+:8] = ref_mem[byte_address(op[k], j)];
        expected[k].push_back(load);
      end
    end
    for (int k = 0; k < N_VLS; k++) begin
      if (op[k].live && op[k].op.major inside {MJ_VST, MJ_VSTS, MJ_VSTM}) begin
        for (int j = 0; j < VBYTES; j++) begin
          if (op[k].op.major != MJ_VSTM || smask[k][j]) begin
            ref_mem[byte_address(op[k], j)] = sdata[k][j*8+:8];
          end
        end
      end
    end
    @(negedge clk_i);
    issue  = 1'b0;
    cycles = 1;
    while (measure && !ready) begin
      @(negedge clk_i);
      cycles++;
    end
  endtask

  task automatic vector_packet(input logic [SEQ_W-1:0] tag);
    logic [2:0] majors[5];
    int unsigned cycles;
    majors = '{MJ_VLD, MJ_VST, MJ_VLDS, MJ_VSTS, MJ_VSTM};
    for (int k = 0; k < N_VLS; k++) op[k] = random_op(majors[$urandom_range(4)]);
    random_data();
    issue_packet(tag, 1'b0, cycles);
  endtask

  // One or two strided ops, or a strided op and a contiguous load, on an idle
  // DTCM. The slots run one after the other.
  task automatic strided_packet(input logic [SEQ_W-1:0] tag);
    int unsigned cycles;
    int unsigned expect_cycles;
    int unsigned strided_slot;
    strided_slot = $urandom_range(1);
    op[strided_slot] = random_strided_op();
    unique case ($urandom_range(
        3
    ))
      0: op[!strided_slot] = random_strided_op();
      1: begin
        op[!strided_slot] = random_op(MJ_VLD);
        op[!strided_slot].live = 1'b1;
      end
      default: op[!strided_slot] = '0;
    endcase
    random_data();
    expect_cycles = packet_cycles();
    issue_packet(tag, 1'b1, cycles);
    strided_checked++;
    if (cycles > strided_cycles_max) strided_cycles_max = cycles;
    if (cycles != expect_cycles) begin
      fail($sformatf("strided packet %0d took %0d cycles, expected %0d", tag, cycles, expect_cycles
           ));
    end
  endtask

  for (genvar k = 0; k < N_VLS; k++) begin : g_check
    always @(posedge clk_i) begin
      if (rst_ni && vld_we[k]) begin
        if (expected[k].size() == 0) begin
          fail($sformatf("slot %0d wrote a load nobody issued", k));
        end else begin
          load_t load;
          load = expected[k].pop_front();
          loads_checked++;
          if (cycle == load.issued + 3) loads_on_time++;
          if (cycle < load.issued + 3) fail($sformatf("slot %0d load early", k));
          if (!pend_mask[vld_vd[k]]) fail($sformatf("slot %0d destination not pending", k));
          if (vld_vd[k] !== load.vd || vld_data[k] !== load.data) begin
            fail($sformatf(
                 "slot %0d load v%0d: got %h, expected v%0d %h",
                 k,
                 vld_vd[k],
                 vld_data[k],
                 load.vd,
                 load.data
                 ));
          end
        end
      end
    end
  end

  // SEQUENCE
  initial begin
    s_req = '0;
    issue = 1'b0;
    seq = '0;
    aw = '0;
    w = '0;
    ar = '0;
    for (int k = 0; k < N_VLS; k++) begin
      op[k] = '0;
      sdata[k] = '0;
      smask[k] = '0;
    end
    repeat (3) @(posedge clk_i);
    if (axi_rsp.aw_ready || axi_rsp.w_ready || axi_rsp.ar_ready) fail("AXI ready in reset");
    rst_ni <= 1'b1;
    @(posedge clk_i);

    // fill the whole DTCM through the DMA, then stream both ways at once
    for (int unsigned page = 0; page < DTCM_BYTES; page += REGION) begin
      axi_write(page, 4, PAGE_BEATS - 1, BURST_INCR, 1'b0);
    end
    dma_rate(0, 5 * REGION + DMA_STRB_W);
    dma_rate(REGION, 6 * REGION);

    fork
      scalar_traffic(SCALAR_OPS);
      dma_traffic(DMA_BURSTS);
      for (int n = 0; n < PACKETS; n++) begin
        repeat ($urandom_range(1)) @(negedge clk_i);
        vector_packet(SEQ_W'(n + 1));
      end
    join

    repeat (8) @(posedge clk_i);
    if (busy || pend_mask != '0 || !idle) fail("not idle after the traffic");

    for (int n = 0; n < STRIDED_PACKETS; n++) begin
      strided_packet(SEQ_W'(PACKETS + n + 1));
    end

    repeat (8) @(posedge clk_i);
    for (int k = 0; k < N_VLS; k++) begin
      if (expected[k].size() != 0) fail($sformatf("slot %0d lost loads", k));
    end

    // read back every region through the scalar port
    for (int unsigned a = 0; a < 3 * REGION; a += 4) scalar_access(1'b0, a, 2, '0);
    for (int unsigned a = VEC_LOW; a < DTCM_BYTES; a += 4) scalar_access(1'b0, a, 2, '0);

    $display("loads checked %0d (%0d at issue + 3), contended DMA cycles %0d", loads_checked,
             loads_on_time, contended);
    $display("strided packets checked %0d, longest %0d cycles", strided_checked,
             strided_cycles_max);
    $display("cycles with both DMA paths on one bank %0d", dma_paths_contended);
    $display("longest wait: scalar %0d, DMA per bank %0d", scalar_wait_max, dma_wait_max);
    if (errors != 0 || loads_checked == 0 || contended == 0 || strided_checked == 0) begin
      $error("FAIL: %0d errors", errors);
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
