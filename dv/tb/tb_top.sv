// Top-level testbench of sy_dsp: loads a program by DMA, runs it and logs its writes.
module tb_top
  import sy_pkg::*;
  import sy_axi_pkg::*;
#(
  parameter int unsigned ISSUE_W     = 4,
  parameter int unsigned VLEN        = 128,
  parameter int unsigned N_SALU      = 1,
  parameter int unsigned VQ_DEPTH    = 8,
  parameter int unsigned ITCM_BYTES  = 32768,
  parameter int unsigned DTCM_BYTES  = 65536,
  parameter int unsigned DTCM_BANKS  = 8,
  parameter int unsigned DTCM_BANK_W = 32
);

  localparam realtime HALF_PERIOD = 1.176ns;  // 425 MHz
  localparam int unsigned BEAT_BYTES = S_DATA_W / 8;
  localparam int unsigned TRAFFIC_ALIGN = 256;  // largest WRAP burst

  // SIGNALS
  logic                clk;
  logic                rst_n;
  logic [XLEN-1:0]     boot_addr;
  logic                run;
  logic                step;
  logic [IRQ_N-1:0]    irq;
  logic                nmi;
  logic                irq_ack;
  logic [IRQ_ID_W-1:0] irq_ack_id;
  logic                halted;
  logic                exc_valid;
  logic [CAUSE_W-1:0]  exc_cause;
  s_req_t              s_axi_req;
  s_rsp_t              s_axi_rsp;
  m_req_t              m_axi_req;
  m_rsp_t              m_axi_rsp;
  logic                stopped;
  logic [IRQ_N-1:0]    control_irq;
  logic                control_nmi;
  logic                control_run;
  logic                control_step;
  logic                control_busy;

  // CLOCK
  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // DEVICE UNDER TEST
  sy_dsp #(
    .ISSUE_W    (ISSUE_W),
    .VLEN       (VLEN),
    .N_SALU     (N_SALU),
    .VQ_DEPTH   (VQ_DEPTH),
    .ITCM_BYTES (ITCM_BYTES),
    .DTCM_BYTES (DTCM_BYTES),
    .DTCM_BANKS (DTCM_BANKS),
    .DTCM_BANK_W(DTCM_BANK_W)
  ) dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .boot_addr_i (boot_addr),
    .run_i       (run & control_run),
    .step_i      (step | control_step),
    .irq_i       (irq | control_irq),
    .nmi_i       (nmi | control_nmi),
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

  // TESTBENCH COMPONENTS
  tb_axi_master dma (
    .clk_i (clk),
    .rst_ni(rst_n),
    .req_o (s_axi_req),
    .rsp_i (s_axi_rsp)
  );

  tb_axi_memory memory (
    .clk_i (clk),
    .rst_ni(rst_n),
    .req_i (m_axi_req),
    .rsp_o (m_axi_rsp)
  );

  tb_commit_monitor #(
    .ISSUE_W    (ISSUE_W),
    .VLEN       (VLEN),
    .ITCM_BYTES (ITCM_BYTES),
    .DTCM_BANKS (DTCM_BANKS),
    .DTCM_BANK_W(DTCM_BANK_W)
  ) monitor (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .s_req_i  (s_axi_req),
    .s_rsp_i  (s_axi_rsp),
    .stopped_o(stopped)
  );

  tb_port_checks checks (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .irq_ack_i   (irq_ack),
    .irq_ack_id_i(irq_ack_id),
    .halted_i    (halted),
    .exc_valid_i (exc_valid),
    .exc_cause_i (exc_cause),
    .s_req_i     (s_axi_req),
    .s_rsp_i     (s_axi_rsp),
    .m_req_i     (m_axi_req),
    .m_rsp_i     (m_axi_rsp)
  );

  tb_control #(
    .ISSUE_W   (ISSUE_W),
    .DTCM_BANKS(DTCM_BANKS)
  ) control (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .run_i       (run),
    .boot_addr_i (boot_addr),
    .halted_i    (halted),
    .irq_ack_i   (irq_ack),
    .irq_ack_id_i(irq_ack_id),
    .exc_valid_i (exc_valid),
    .exc_cause_i (exc_cause),
    .irq_o       (control_irq),
    .nmi_o       (control_nmi),
    .run_enable_o(control_run),
    .step_o      (control_step),
    .busy_o      (control_busy)
  );

  // SETTINGS
  string itcm_file;
  string dtcm_file;
  string log_file;
  string dump_file;
  int unsigned seed = 1;
  longint unsigned max_cycles = 200000;
  int unsigned irq_rate = 0;  // chance per thousand cycles of a random irq pulse
  int unsigned nmi_rate = 0;
  logic [IRQ_N-1:0] irq_mask = '1;
  int unsigned irq_hold = 8;  // longest random pulse in cycles
  logic [31:0] traffic_base = '0;
  int unsigned traffic_bytes = 0;
  int unsigned traffic_every = 0;  // with +bg_beat_every, a paced stream instead of random bursts
  int unsigned reset_at = 0;  // cycle of the run at which reset hits the traffic
  int unsigned reset_on_read = 0;  // or the master-port read address after which it hits
  int reset_offset = -1;  // percent of the period after the edge, random in the first half if below 0
  int unsigned reset_again = 0;  // cycles from the release to a second reset, none for 0
  int reset_again_offset = -1;  // its point in the cycle, as reset_offset
  logic reset_run_high = 1'b0;  // keep run_i high through that reset
  logic reset_accept_check = 1'b0;  // DMA write and read accepted in the first cycle out of reset
  logic reset_done = 1'b0;
  int unsigned master_reads = 0;
  int unsigned steps = 0;  // single steps before the free run
  logic dma_check = 1'b0;
  logic boot_running = 1'b0;  // leave the last reset with run_i already high

  longint unsigned cycle = 0;
  int unsigned errors = 0;
  logic finishing = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $error("tb: %s", message);
  endtask

  // RESET
  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // INTERRUPT DRIVER
  task automatic irq_level(input int id, input logic level);
    irq[id] <= level;
  endtask

  task automatic nmi_level(input logic level);
    nmi <= level;
  endtask

  task automatic irq_pulse(input int id, input int cycles);
    irq[id] <= 1'b1;
    repeat (cycles) @(posedge clk);
    irq[id] <= 1'b0;
  endtask

  task automatic nmi_pulse(input int cycles);
    nmi <= 1'b1;
    repeat (cycles) @(posedge clk);
    nmi <= 1'b0;
  endtask

  // Pulses of random length on random enabled lines until the stop packet.
  task automatic random_interrupts();
    while (!stopped && !finishing) begin
      @(posedge clk);
      if (irq_rate != 0 && irq_mask != '0 && ($urandom % 1000) < irq_rate) begin
        int id;
        do id = $urandom % IRQ_N; while (!irq_mask[id]);
        if (!irq[id]) begin
          fork
            irq_pulse(id, 1 + $urandom % irq_hold);
          join_none
        end
      end
      if (nmi_rate != 0 && !nmi && ($urandom % 1000) < nmi_rate) begin
        fork
          nmi_pulse(1 + $urandom % irq_hold);
        join_none
      end
    end
    irq = '0;
    nmi = 1'b0;
  endtask

  // IMAGES
  logic [S_DATA_W-1:0] itcm_words[ITCM_BYTES / BEAT_BYTES];
  logic [S_DATA_W-1:0] itcm_loaded[ITCM_BYTES / BEAT_BYTES];  // as loaded, with +itcm_old
  logic [S_DATA_W-1:0] dtcm_words[DTCM_BYTES / BEAT_BYTES];

  task automatic read_images();
    foreach (itcm_words[index]) itcm_words[index] = '0;
    foreach (dtcm_words[index]) dtcm_words[index] = '0;
    $readmemh(itcm_file, itcm_words);
    if (dtcm_file != "") $readmemh(dtcm_file, dtcm_words);
    foreach (itcm_words[index]) begin
      if ($isunknown(itcm_words[index])) fail($sformatf("ITCM image word %0d unknown", index));
    end
    foreach (dtcm_words[index]) begin
      if ($isunknown(dtcm_words[index])) fail($sformatf("DTCM image word %0d unknown", index));
    end
  endtask

  // +itcm_old=addr:word,... loads other words than the image at those
  // addresses, for tests in which the DMA later writes the image's words.
  task automatic load_images();
    logic [7:0] image[$];
    resp_e resp;
    logic aborted;
    string text;
    foreach (itcm_words[index]) begin
      for (int lane = 0; lane < BEAT_BYTES; lane++) image.push_back(itcm_words[index][8*lane+:8]);
    end
    if ($value$plusargs("itcm_old=%s", text)) begin
      int from;
      from = 0;
      for (int index = 0; index <= text.len(); index++) begin
        if (index == text.len() || text[index] == ",") begin
          logic [31:0] addr;
          logic [31:0] word;
          if ($sscanf(text.substr(from, index - 1), "%h:%h", addr, word) != 2 || addr % 4 != 0
              || addr >= ITCM_BYTES) begin
            fail($sformatf("bad +itcm_old entry %s", text.substr(from, index - 1)));
          end else begin
            for (int lane = 0; lane < 4; lane++) image[addr+lane] = word[8*lane+:8];
          end
          from = index + 1;
        end
      end
    end
    foreach (itcm_loaded[index]) begin
      for (int lane = 0; lane < BEAT_BYTES; lane++) begin
        itcm_loaded[index][8*lane+:8] = image[index*BEAT_BYTES+lane];
      end
    end
    dma.write_bytes(ITCM_DMA_BASE, image, 1 + $urandom % 64, resp, aborted);
    if (aborted || resp != RESP_OKAY) fail($sformatf("ITCM load: %s", aborted ? "reset" : resp.name()));
    image.delete();
    foreach (dtcm_words[index]) begin
      for (int lane = 0; lane < BEAT_BYTES; lane++) image.push_back(dtcm_words[index][8*lane+:8]);
    end
    dma.write_bytes(DTCM_BASE, image, 1 + $urandom % 64, resp, aborted);
    if (aborted || resp != RESP_OKAY) fail($sformatf("DTCM load: %s", aborted ? "reset" : resp.name()));
  endtask

  task automatic dump_dtcm(input string path);
    logic [7:0] image[$];
    resp_e resp;
    logic aborted;
    int file;
    dma.read_bytes(DTCM_BASE, DTCM_BYTES, 64, image, resp, aborted);
    if (aborted || resp != RESP_OKAY) fail($sformatf("DTCM read-back: %s",
                                                      aborted ? "reset" : resp.name()));
    file = $fopen(path, "w");
    if (file == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    for (int unsigned word = 0; word < image.size() / BEAT_BYTES; word++) begin
      logic [S_DATA_W-1:0] value;
      for (int lane = 0; lane < BEAT_BYTES; lane++) value[8*lane+:8] = image[word*BEAT_BYTES+lane];
      $fdisplay(file, "%h", value);
    end
    $fclose(file);
  endtask

  // DMA CHECKS
  // Every burst type and size into a DTCM window, then a read of the ITCM
  // image and an access outside both TCMs, which must end in DECERR.
  task automatic check_dma();
    logic [7:0] bytes[$];
    resp_e resp;
    logic aborted;
    dma.traffic(DTCM_BASE + DTCM_BYTES / 2, 1024, 200);
    dma.write_bytes(ITCM_DMA_BASE + ITCM_BYTES, '{8'h11, 8'h22}, 1, resp, aborted);
    if (resp != RESP_DECERR) fail($sformatf("write above the ITCM got %s", resp.name()));
    dma.read_bytes(ITCM_DMA_BASE + ITCM_BYTES, 16, 1, bytes, resp, aborted);
    if (resp != RESP_DECERR) fail($sformatf("read above the ITCM got %s", resp.name()));
    dma.read_bytes(DTCM_BASE + DTCM_BYTES, 16, 1, bytes, resp, aborted);
    if (DTCM_BASE + DTCM_BYTES < ITCM_DMA_BASE && resp != RESP_DECERR) begin
      fail($sformatf("read above the DTCM got %s", resp.name()));
    end
  endtask

  task automatic check_itcm(input int unsigned bytes);
    logic [7:0] image[$];
    resp_e resp;
    logic aborted;
    dma.read_bytes(ITCM_DMA_BASE, bytes, 16, image, resp, aborted);
    if (aborted || resp != RESP_OKAY) begin
      fail($sformatf("ITCM read-back: %s", aborted ? "reset" : resp.name()));
      return;
    end
    foreach (image[offset]) begin
      if (image[offset] !== itcm_words[offset/BEAT_BYTES][8*(offset%BEAT_BYTES)+:8]) begin
        fail($sformatf("ITCM byte %0h read back as %02h", offset, image[offset]));
        return;
      end
    end
  endtask

  // RESET UNDER TRAFFIC
  // Reset lands between clock edges while the program and the DMA run. In the
  // first cycle after it ends, the DMA starts a write and a read and run_i is
  // raised, so the program must not depend on what it wrote before. With
  // +reset_again, rst_ni falls once more that many cycles after it rose, while
  // the program and the DMA start again, and the checks follow the second reset.
  // The task starts at a rising edge, where run_i falls, as a synchronous
  // source drives it.
  task automatic assert_reset(input int offset);
    if (!reset_run_high) run <= 1'b0;
    if (offset >= 0) #(2 * HALF_PERIOD * offset / 100.0);
    else #(HALF_PERIOD * ($urandom % 100) / 100.0);
    rst_n = 1'b0;
    irq   = '0;
    nmi   = 1'b0;
    repeat (2 + $urandom % 4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic restart_after_reset(input logic last);
    @(posedge clk);
    run <= 1'b1;
    dma.traffic_stop = 1'b0;
    fork
      if (traffic_bytes != 0 && traffic_every != 0) dma.stream(traffic_base, traffic_bytes, traffic_every);
      else if (traffic_bytes != 0) dma.traffic(traffic_base, traffic_bytes, 0);
      if (last) check_itcm(256);
    join_none
  endtask

  task automatic reset_under_traffic();
    assert_reset(reset_offset);
    if (reset_again != 0) begin
      restart_after_reset(1'b0);
      repeat (reset_again - 1) @(posedge clk);
      $display("tb: reset again %0d cycles after its release at cycle %0d", reset_again, cycle);
      assert_reset(reset_again_offset);
    end
    reset_done = 1'b1;
    if (reset_accept_check) begin
      fork
        check_first_accepts();
      join_none
    end
    restart_after_reset(1'b1);
  endtask

  // The core leaves reset at the second rising edge after rst_n rises, so the
  // DMA slave must refuse the cycle before it and accept the write and read
  // addresses, valid since the first edge, in the cycle that follows it.
  task automatic check_first_accepts();
    @(negedge clk);
    if (s_axi_rsp.aw_ready !== 1'b0 || s_axi_rsp.w_ready !== 1'b0
        || s_axi_rsp.ar_ready !== 1'b0) begin
      fail("DMA slave ready while the core was still in reset");
    end
    @(negedge clk);
    if (!(s_axi_req.aw_valid && s_axi_rsp.aw_ready === 1'b1)) begin
      fail($sformatf("DMA AW not taken in the first cycle out of reset (valid %b ready %b)",
                     s_axi_req.aw_valid, s_axi_rsp.aw_ready));
    end
    if (!(s_axi_req.ar_valid && s_axi_rsp.ar_ready === 1'b1)) begin
      fail($sformatf("DMA AR not taken in the first cycle out of reset (valid %b ready %b)",
                     s_axi_req.ar_valid, s_axi_rsp.ar_ready));
    end
  endtask

  // RESET WITH A MASTER READ OUTSTANDING
  // Reset lands within half a cycle of the read address handshake, before the
  // slave can return R, and hits the core and the slave memory together.
  always @(posedge clk) begin
    if (rst_n && m_axi_req.ar_valid && m_axi_rsp.ar_ready) begin
      master_reads++;
      if (master_reads == reset_on_read && !reset_done) begin
        $display("tb: reset with master read %0d outstanding at cycle %0d", master_reads, cycle);
        fork
          reset_under_traffic();
        join_none
      end
    end
  end

  // RUN
  task automatic wait_halted(input string what);
    longint unsigned limit;
    limit = cycle + 10000;
    while (!halted && cycle < limit) @(posedge clk);
    if (!halted) fail($sformatf("halted_o not seen within 10000 cycles %s", what));
  endtask

  task automatic single_steps(input int count);
    for (int index = 0; index < count && !stopped; index++) begin
      @(posedge clk);
      step <= 1'b1;
      @(posedge clk);
      step <= 1'b0;
      repeat (2) @(posedge clk);
      wait_halted("after a step");
    end
  endtask

  task automatic finish_run(input string reason);
    if (finishing) return;
    finishing = 1'b1;
    if (reason != "") fail(reason);
    if (log_file != "") monitor.write_log(log_file);
    monitor.print_mac_busy();
    control.report();
    if ((reset_at != 0 || reset_on_read != 0) && !reset_done) fail("the planned reset never came");
    errors += dma.errors + checks.failures + monitor.errors + control.errors;
    $display("tb: %0d cycles, %0d errors, %0d master port beats", cycle, errors,
             memory.accesses);
    if (errors != 0) $error("tb: FAILED");
    else $display("tb: PASSED");
    $finish;
  endtask

  // watchdog
  always @(posedge clk) begin
    if (cycle >= max_cycles && !finishing) begin
      finish_run($sformatf("watchdog: no end after %0d cycles (+max_cycles)", max_cycles));
    end
  end

  initial begin
    boot_addr = '0;
    run       = 1'b0;
    step      = 1'b0;
    irq       = '0;
    nmi       = 1'b0;
    rst_n     = 1'b1;

    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    void'($value$plusargs("itcm=%s", itcm_file));
    void'($value$plusargs("dtcm=%s", dtcm_file));
    void'($value$plusargs("log=%s", log_file));
    void'($value$plusargs("dump=%s", dump_file));
    void'($value$plusargs("boot_addr=%h", boot_addr));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("irq_rate=%d", irq_rate));
    void'($value$plusargs("nmi_rate=%d", nmi_rate));
    void'($value$plusargs("irq_mask=%h", irq_mask));
    void'($value$plusargs("irq_hold=%d", irq_hold));
    void'($value$plusargs("bg_base=%h", traffic_base));
    void'($value$plusargs("bg_bytes=%h", traffic_bytes));
    void'($value$plusargs("bg_beat_every=%d", traffic_every));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("reset_on_read=%d", reset_on_read));
    void'($value$plusargs("reset_offset=%d", reset_offset));
    void'($value$plusargs("reset_again=%d", reset_again));
    void'($value$plusargs("reset_again_offset=%d", reset_again_offset));
    reset_run_high = $test$plusargs("reset_run_high");
    reset_accept_check = $test$plusargs("reset_accept_check");
    void'($value$plusargs("step=%d", steps));
    dma_check = $test$plusargs("dma_check");
    boot_running = $test$plusargs("boot_running");
    if (irq_hold == 0) irq_hold = 1;
    if (traffic_bytes != 0 && (traffic_base % TRAFFIC_ALIGN != 0
                               || traffic_bytes % TRAFFIC_ALIGN != 0)) begin
      fail($sformatf("+bg_base and +bg_bytes must be multiples of %0d", TRAFFIC_ALIGN));
    end
    if (reset_offset > 99) fail("+reset_offset must lie between 0 and 99");
    if (reset_again_offset > 99) fail("+reset_again_offset must lie between 0 and 99");
    if (reset_again > 3) fail("+reset_again must lie between 1 and 3");

    // out of reset, halted
    // Reset falls after time 0, so that asynchronous resets see an edge even
    // where the core starts from a random two-state value. The core's own
    // reset asserts only at the second clock edge, so its assertions stay off
    // through the first reset.
    $assertoff(0, dut);
    #(HALF_PERIOD / 2);
    apply_reset(8);
    $asserton(0, dut);
    repeat (2) @(posedge clk);
    if (dma_check) check_dma();

    // program
    if (itcm_file == "") finish_run("no +itcm image given");
    read_images();
    load_images();
    if (dma_check) check_itcm(ITCM_BYTES);
    if (!halted) fail("core not halted before run_i");
    // The load returns in the time step of a rising edge, where run_i rises
    // half a cycle before the reset falls.
    if (boot_running) begin
      run <= 1'b1;
      @(negedge clk);
      apply_reset(4);
    end

    fork
      random_interrupts();
      if (traffic_bytes != 0 && traffic_every != 0) dma.stream(traffic_base, traffic_bytes, traffic_every);
      else if (traffic_bytes != 0) dma.traffic(traffic_base, traffic_bytes, 0);
    join_none

    single_steps(steps);
    @(posedge clk);
    run <= 1'b1;

    if (reset_at != 0) begin
      repeat (reset_at) @(posedge clk);
      reset_under_traffic();
    end

    // The core leaves halted_o low while it runs, so a rise before the stop
    // packet is a double fault or an unexpected halt, unless a planned halt
    // or the resume after a double fault keeps the control block busy.
    repeat (4) @(posedge clk);
    while ((!stopped && !halted) || control_busy) @(posedge clk);
    if (!stopped) fail("core halted before the stop packet committed");
    run <= 1'b0;
    wait_halted("after run_i fell");

    dma.traffic_stop = 1'b1;
    while (!dma.traffic_done) @(posedge clk);
    repeat (4) @(posedge clk);
    if (dump_file != "") dump_dtcm(dump_file);
    finish_run("");
  end

endmodule
