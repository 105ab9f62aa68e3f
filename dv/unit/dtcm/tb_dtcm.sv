// Random scalar, vector and DMA traffic on the DTCM against a byte-array model.
`include "sy_assert.svh"

module tb
  import sy_pkg::*;
#(
    parameter int unsigned VLEN = 128,
    parameter int unsigned DTCM_BYTES = 65536,
    parameter int unsigned DTCM_BANKS = 8,
    parameter int unsigned DTCM_BANK_W = 32,
    parameter int unsigned PACKETS = 600,
    parameter int unsigned SCALAR_OPS = 1500,
    parameter int unsigned DMA_BEATS = 1500
);

  localparam int unsigned VBYTES = VLEN / 8;
  localparam int unsigned BANK_BYTES = DTCM_BANK_W / 8;
  localparam int unsigned OFF_W = $clog2(BANK_BYTES);
  localparam int unsigned SEL_W = $clog2(DTCM_BANKS);
  localparam int unsigned ADDR_W = $clog2(DTCM_BYTES);
  localparam int unsigned ROW_W = ADDR_W - OFF_W - SEL_W;
  localparam int unsigned REGION = 4096;

  // Private regions, so every requester can be checked in its own order:
  // vector [D-4K, D) and [0, 4K) across the wrap, scalar [4K, 8K), DMA [8K, 12K).
  localparam int unsigned VEC_LOW = DTCM_BYTES - REGION;
  localparam int unsigned SCALAR_LOW = REGION;
  localparam int unsigned DMA_LOW = 2 * REGION;

  // CLOCK AND RESET
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int unsigned cycle = 0;

  always #5 clk_i = !clk_i;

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

  dma_req_t dma_req;
  logic dma_gnt;
  logic dma_rvalid;
  logic [DMA_DATA_W-1:0] dma_rdata;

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
      .dma_req_i     (dma_req),
      .dma_gnt_o     (dma_gnt),
      .dma_rvalid_o  (dma_rvalid),
      .dma_rdata_o   (dma_rdata),
      .trc_mem_we_o  (trc_we),
      .trc_mem_addr_o(trc_addr),
      .trc_mem_data_o(trc_data),
      .trc_mem_be_o  (trc_be),
      .trc_mem_seq_o (trc_seq),
      .idle_o        (idle)
  );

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
  // A scalar request waits at most 3 cycles, and a DMA bank word is granted
  // within 4 cycles of asking for its bank.
  scalar_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) not ((s_req.req && !s_gnt) [* 4]))
  else fail("scalar request waited more than 3 cycles");

  dma_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      not ((u_dtcm.d_req && u_dtcm.d_win == '0) [* 4]))
  else fail("DMA bank word waited more than 3 cycles");

  int unsigned scalar_wait_max = 0;
  int unsigned dma_wait_max = 0;
  int unsigned scalar_wait = 0;
  int unsigned dma_wait = 0;
  int unsigned contended = 0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      scalar_wait = (s_req.req && !s_gnt) ? scalar_wait + 1 : 0;
      dma_wait = (u_dtcm.d_req && u_dtcm.d_win == '0) ? dma_wait + 1 : 0;
      if (scalar_wait > scalar_wait_max) scalar_wait_max = scalar_wait;
      if (dma_wait > dma_wait_max) dma_wait_max = dma_wait;
      if ((u_dtcm.d_hit & (u_dtcm.s_hit | v_req)) != '0) contended++;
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

  // DMA PORT
  task automatic dma_access(input bit write, input int unsigned addr,
                            input logic [DMA_DATA_W-1:0] data, input logic [DMA_STRB_W-1:0] be);
    logic [DMA_DATA_W-1:0] expect_beat;
    logic [DMA_STRB_W-1:0] wanted;
    dma_req.req   <= 1'b1;
    dma_req.we    <= write;
    dma_req.addr  <= addr;
    dma_req.wdata <= data;
    dma_req.be    <= be;
    do @(posedge clk_i); while (!dma_gnt);
    wanted = (!write && be == '0) ? '1 : be;
    for (int b = 0; b < DMA_STRB_W; b++) begin
      expect_beat[b*8+:8] = ref_mem[addr+b];
      if (write && be[b]) ref_mem[addr+b] = data[b*8+:8];
    end
    dma_req.req <= 1'b0;
    if (!write) begin
      @(posedge clk_i);
      if (!dma_rvalid) fail("DMA read data missing");
      for (int b = 0; b < DMA_STRB_W; b++) begin
        if (wanted[b] && dma_rdata[b*8+:8] !== expect_beat[b*8+:8]) begin
          fail($sformatf(
               "DMA read %h byte %0d: got %h, expected %h",
               addr,
               b,
               dma_rdata[b*8+:8],
               expect_beat[b*8+:8]
               ));
        end
      end
    end
  endtask

  task automatic dma_traffic(input int unsigned count);
    for (int n = 0; n < count; n++) begin
      logic [DMA_STRB_W-1:0] be;
      unique case ($urandom_range(
          3
      ))
        0: be = '1;
        1: be = '0;
        default: be = DMA_STRB_W'({$urandom, $urandom});
      endcase
      repeat ($urandom_range(1)) @(posedge clk_i);
      dma_access($urandom_range(1), DMA_LOW + 16 * $urandom_range(REGION / 16 - 1), {
                 $urandom, $urandom, $urandom, $urandom}, be);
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
        vop.s1 = (VBYTES * DTCM_BANKS * BANK_BYTES <= 2048) ? 32'(DTCM_BANKS * BANK_BYTES) :
            32'(2048 / VBYTES);
      end
    end else begin
      vop.s0 = wrap(longint'(VEC_LOW) + $urandom_range(2 * REGION - VBYTES));
      if ($urandom_range(7) == 0) begin
        vop.s0 = wrap(longint'(DTCM_BYTES) - $urandom_range(VBYTES));
      end
    end
    return vop;
  endfunction

  task automatic vector_packet(input logic [SEQ_W-1:0] tag);
    logic [2:0] majors[5];
    majors = '{MJ_VLD, MJ_VST, MJ_VLDS, MJ_VSTS, MJ_VSTM};
    for (int k = 0; k < N_VLS; k++) begin
      op[k] = random_op(majors[$urandom_range(4)]);
      for (int w = 0; w < VLEN / 32; w++) begin
        sdata[k][w*32+:32] = $urandom;
        smask[k][w*4+:4]   = 4'($urandom);
      end
    end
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
    issue = 1'b0;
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
    dma_req = '0;
    issue = 1'b0;
    seq = '0;
    for (int k = 0; k < N_VLS; k++) begin
      op[k] = '0;
      sdata[k] = '0;
      smask[k] = '0;
    end
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);

    // fill every region through the DMA port
    for (int unsigned a = 0; a < 3 * REGION; a += 16) begin
      dma_access(1'b1, a, {$urandom, $urandom, $urandom, $urandom}, '1);
    end
    for (int unsigned a = VEC_LOW; a < DTCM_BYTES; a += 16) begin
      dma_access(1'b1, a, {$urandom, $urandom, $urandom, $urandom}, '1);
    end

    fork
      scalar_traffic(SCALAR_OPS);
      dma_traffic(DMA_BEATS);
      for (int n = 0; n < PACKETS; n++) begin
        repeat ($urandom_range(1)) @(negedge clk_i);
        vector_packet(SEQ_W'(n + 1));
      end
    join

    repeat (8) @(posedge clk_i);
    if (busy || pend_mask != '0 || !idle) fail("not idle after the traffic");
    for (int k = 0; k < N_VLS; k++) begin
      if (expected[k].size() != 0) fail($sformatf("slot %0d lost loads", k));
    end

    // read back every region through the scalar port
    for (int unsigned a = 0; a < 3 * REGION; a += 4) scalar_access(1'b0, a, 2, '0);
    for (int unsigned a = VEC_LOW; a < DTCM_BYTES; a += 4) scalar_access(1'b0, a, 2, '0);

    $display("loads checked %0d (%0d at issue + 3), contended DMA cycles %0d", loads_checked,
             loads_on_time, contended);
    $display("longest wait: scalar %0d, DMA bank word %0d", scalar_wait_max, dma_wait_max);
    if (errors != 0 || loads_checked == 0 || contended == 0) begin
      $error("FAIL: %0d errors", errors);
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
