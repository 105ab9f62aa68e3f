// Scripted interrupts, halts and DMA actions with checks on entry, halt and loop timing.
module tb_control
  import sy_pkg::*;
  import sy_axi_pkg::*;
#(
  parameter int unsigned ISSUE_W    = 4,
  parameter int unsigned DTCM_BANKS = 8
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                run_i,         // the testbench's own run request
  input  logic [    XLEN-1:0] boot_addr_i,
  input  logic                halted_i,
  input  logic                irq_ack_i,
  input  logic [IRQ_ID_W-1:0] irq_ack_id_i,
  input  logic                exc_valid_i,
  input  logic [ CAUSE_W-1:0] exc_cause_i,
  output logic [   IRQ_N-1:0] irq_o,
  output logic                nmi_o,
  output logic                run_enable_o,  // ANDed into run_i
  output logic                step_o,        // ORed into step_i
  output logic                busy_o         // keeps the run going through planned halts
);

  localparam int unsigned LINES = IRQ_N + 1;  // line IRQ_N is the NMI
  localparam int unsigned LINE_BYTES = ISSUE_W * OP_BYTES;
  localparam int unsigned VREG_PORTS = 4;
  localparam int unsigned MAX_PAIRS = 256;

  typedef enum int {
    HOLD_ACK,
    HOLD_CYCLES,
    HOLD_COMMIT
  } hold_e;

  // One scripted raise: the count-th commit of pc (every commit for count 0)
  // raises the line after a delay that walks from delay_min to delay_max.
  typedef struct {
    logic [31:0] pc;
    int          count;
    int          line;
    int          delay_min;
    int          delay_max;
    int          hold;
    logic [31:0] release_pc;
    int          seen;
    int          delay;
  } raise_t;

  typedef struct {
    logic [31:0] pc;
    int          count;
    int          steps;
    logic [31:0] addr;   // ITCM bytes rewritten while halted, none for 0 bytes
    int          bytes;
    int          seen;
    logic        done;
  } halt_t;

  typedef struct {
    logic [31:0] pc;
    int          count;
    logic [31:0] addr;
    int          bytes;
    int          seen;
  } rewrite_t;

  typedef struct {
    logic        dtcm;
    logic [31:0] pc;
    int          count;
    logic [31:0] addr;
    int          size;
    int          beats;
    int          bursts;
    int          seen;
  } fixed_t;

  // SETTINGS
  raise_t raises[$];
  halt_t halts[$];
  rewrite_t rewrites[$];
  rewrite_t rewrite_jobs[$];
  event rewrite_posted;
  fixed_t fixed_writes[$];
  fixed_t fixed_jobs[$];
  event fixed_posted;
  logic [31:0] pair_end[MAX_PAIRS];
  logic [31:0] pair_start[MAX_PAIRS];
  int pairs = 0;
  int unsigned irq_rate = 0;  // per thousand cycles, held until acknowledged
  int unsigned nmi_rate = 0;
  logic [IRQ_N-1:0] random_mask = '0;
  int unsigned wait_max = 0;
  logic [31:0] random_from = '0;  // commit that starts the random raises, 0 for the first
  logic random_armed = 1'b0;
  logic [LINES-1:0] latency_lines = '0;
  int unsigned latency_max = 0;
  logic [31:0] istp = '0;
  logic ack_check;
  logic boot_check;
  logic boot_running;
  logic double_fault;
  logic end_at_double_fault;
  logic commit_trace;
  logic [31:0] stop_pc;
  logic stream_on;
  logic [31:0] stream_addr;
  int stream_size;
  int stream_beats;

  // STATE
  longint unsigned cycle = 0;
  realtime counted_at = 0;
  int unsigned errors = 0;
  logic [LINES-1:0] level;
  logic [LINES-1:0] level_seen;
  hold_e hold_mode[LINES];
  logic [31:0] hold_pc[LINES];
  longint unsigned raised_at[LINES];
  logic [LINES-1:0] taken;
  int latency_count = 0;
  int latency_worst = 0;
  logic ack_due_q;
  logic [IRQ_ID_W-1:0] ack_id_q;
  logic exc_due_q;
  logic [CAUSE_W-1:0] exc_cause_q;
  logic [31:0] last_pc;
  longint unsigned last_cycle;
  logic last_valid;
  int pair_taken[MAX_PAIRS];
  int pair_gap[MAX_PAIRS];
  logic fixed_seen = 1'b0;
  int fixed_beats;
  longint unsigned fixed_first;
  longint unsigned fixed_last;
  logic stepping = 1'b0;
  int step_commits = 0;
  logic [31:0] step_first_pc;
  logic first_commit_seen = 1'b0;
  logic run_seen = 1'b0;
  longint unsigned reset_left_at = 0;
  logic fault_seen = 1'b0;
  logic [31:0] fault_pc;
  logic resumed = 1'b0;
  logic resume_checked = 1'b0;
  logic stop_seen = 1'b0;
  longint unsigned stop_at = 0;
  logic halt_busy = 1'b0;

  function automatic void fail(input string message);
    errors++;
    $error("tb control: %s", message);
  endfunction

  // PLUSARGS
  function automatic int split(input string text, ref string pieces[$]);
    int from = 0;
    pieces.delete();
    for (int index = 0; index <= text.len(); index++) begin
      if (index == text.len() || text[index] == ",") begin
        if (index > from) pieces.push_back(text.substr(from, index - 1));
        from = index + 1;
      end
    end
    return pieces.size();
  endfunction

  // Each entry is parsed into a fresh automatic struct, because one simulator
  // keeps a reference to a static struct pushed onto a queue.
  function automatic raise_t parse_raise(input string text);
    raise_t entry;
    entry = '{default: 0};
    if ($sscanf(
        text,
        "%h:%d:%d:%d:%d:%d:%h",
        entry.pc,
        entry.count,
        entry.line,
        entry.delay_min,
        entry.delay_max,
        entry.hold,
        entry.release_pc
      ) != 7 || entry.line >= LINES || entry.delay_max < entry.delay_min) begin
      fail($sformatf("bad +irq_script entry %s", text));
    end
    entry.delay = entry.delay_min;
    return entry;
  endfunction

  // The fields are counted first, because one simulator returns another
  // count from $sscanf when the text ends before the format.
  function automatic halt_t parse_halt(input string text);
    halt_t entry;
    int colons;
    int fields;
    entry  = '{default: 0};
    colons = 0;
    for (int index = 0; index < text.len(); index++) colons += text[index] == ":";
    if (colons == 4) begin
      fields = $sscanf(text, "%h:%d:%d:%h:%h", entry.pc, entry.count, entry.steps, entry.addr,
                       entry.bytes);
    end else begin
      fields = $sscanf(text, "%h:%d:%d", entry.pc, entry.count, entry.steps);
    end
    if (fields != colons + 1 || (colons != 2 && colons != 4)) begin
      fail($sformatf("bad +halt_at entry %s", text));
    end
    return entry;
  endfunction

  function automatic rewrite_t parse_rewrite(input string text);
    rewrite_t entry;
    entry = '{default: 0};
    if ($sscanf(text, "%h:%d:%h:%h", entry.pc, entry.count, entry.addr, entry.bytes) != 4) begin
      fail($sformatf("bad +itcm_rewrite entry %s", text));
    end
    return entry;
  endfunction

  function automatic fixed_t parse_fixed(input string text, input logic dtcm);
    fixed_t entry;
    entry = '{default: 0};
    entry.dtcm = dtcm;
    entry.size = 4;
    if ($sscanf(
        text,
        "%h:%d:%h:%d:%d:%d",
        entry.pc,
        entry.count,
        entry.addr,
        entry.beats,
        entry.bursts,
        entry.size
      ) < 5 || entry.size > 4 || entry.addr % (1 << entry.size) != 0 || entry.beats < 1
        || entry.beats > 16) begin
      fail($sformatf("bad FIXED write entry %s", text));
    end
    return entry;
  endfunction

  initial begin
    string text;
    string pieces[$];
    level        = '0;
    level_seen   = '0;
    taken        = '0;
    run_enable_o = 1'b1;
    step_o       = 1'b0;
    stop_pc      = '1;
    ack_check    = $test$plusargs("ack_check");
    boot_check   = $test$plusargs("boot_check");
    boot_running = $test$plusargs("boot_running");
    double_fault = $test$plusargs("double_fault");
    end_at_double_fault = $test$plusargs("end_at_double_fault");
    commit_trace = $test$plusargs("commit_trace");
    void'($value$plusargs("stop_pc=%h", stop_pc));
    void'($value$plusargs("irq_random=%d", irq_rate));
    void'($value$plusargs("irq_random_mask=%h", random_mask));
    void'($value$plusargs("nmi_random=%d", nmi_rate));
    void'($value$plusargs("irq_random_from=%h", random_from));
    void'($value$plusargs("irq_wait_max=%d", wait_max));
    void'($value$plusargs("latency_lines=%h", latency_lines));
    void'($value$plusargs("latency_max=%d", latency_max));
    void'($value$plusargs("istp=%h", istp));
    foreach (hold_mode[line]) hold_mode[line] = HOLD_ACK;

    // pc:count:line:delay_min:delay_max:hold:release_pc, hold 0 waits for the
    // acknowledge, or for release_pc to commit when that is not 0
    if ($value$plusargs("irq_script=%s", text)) begin
      void'(split(text, pieces));
      foreach (pieces[index]) raises.push_back(parse_raise(pieces[index]));
    end

    // pc:count:steps[:addr:bytes]
    if ($value$plusargs("halt_at=%s", text)) begin
      void'(split(text, pieces));
      foreach (pieces[index]) halts.push_back(parse_halt(pieces[index]));
    end

    // pc:count:addr:bytes
    if ($value$plusargs("itcm_rewrite=%s", text)) begin
      void'(split(text, pieces));
      foreach (pieces[index]) rewrites.push_back(parse_rewrite(pieces[index]));
    end

    // pc:count:addr:beats:bursts[:size] of back-to-back FIXED bursts into the
    // ITCM or the DTCM, addresses counted from the start of each
    if ($value$plusargs("itcm_fixed=%s", text)) begin
      void'(split(text, pieces));
      foreach (pieces[index]) fixed_writes.push_back(parse_fixed(pieces[index], 1'b0));
    end
    if ($value$plusargs("dtcm_fixed=%s", text)) begin
      void'(split(text, pieces));
      foreach (pieces[index]) fixed_writes.push_back(parse_fixed(pieces[index], 1'b1));
    end

    // end:start pairs whose back-edge must not bubble
    if ($value$plusargs("zero_backedge=%s", text)) begin
      void'(split(text, pieces));
      foreach (pieces[index]) begin
        if (pairs == MAX_PAIRS || $sscanf(
            pieces[index], "%h:%h", pair_end[pairs], pair_start[pairs]
          ) != 2) begin
          fail($sformatf("bad +zero_backedge entry %s", pieces[index]));
        end else begin
          pair_taken[pairs] = 0;
          pair_gap[pairs]   = 0;
          pairs++;
        end
      end
    end

    // addr:size:beats of narrow FIXED writes that rewrite the image's own bytes
    stream_on = $value$plusargs("dma_stream=%s", text);
    if (stream_on && $sscanf(text, "%h:%d:%d", stream_addr, stream_size, stream_beats) != 3) begin
      fail($sformatf("bad +dma_stream %s", text));
      stream_on = 1'b0;
    end
  end

  assign irq_o  = level[IRQ_N-1:0];
  assign nmi_o  = level[IRQ_N];
  assign busy_o = halt_busy || (double_fault && !stop_seen)
                || (end_at_double_fault && fault_seen && !stop_seen);

  // LINE DRIVER
  // Levels change on the falling edge so that every observer samples them stably.
  task automatic raise(input int line, input int delay, input int hold,
                       input logic [31:0] release_pc);
    repeat (delay) @(posedge clk_i);
    @(negedge clk_i);
    if (level[line] || !rst_ni || stop_seen) return;
    hold_mode[line] = hold != 0 ? HOLD_CYCLES : (release_pc != 0 ? HOLD_COMMIT : HOLD_ACK);
    hold_pc[line]   = release_pc;
    level[line]     = 1'b1;
    $display("tb control: line %0d raised at cycle %0d", line, cycle);
    if (hold != 0) begin
      repeat (hold) @(posedge clk_i);
      @(negedge clk_i);
      level[line] = 1'b0;
    end
  endtask

  task automatic drop(input int line);
    @(negedge clk_i);
    level[line] = 1'b0;
  endtask

  // A forked process reads its arguments when it starts, after the caller's
  // loop has moved on, so every fork goes through a task of its own whose
  // arguments stay fixed.
  task automatic start_raise(input int line, input int delay, input int hold,
                             input logic [31:0] release_pc);
    fork
      raise(line, delay, hold, release_pc);
    join_none
  endtask

  task automatic start_drop(input int line);
    fork
      drop(line);
    join_none
  endtask

  task automatic start_halt(input int which);
    fork
      planned_halt(which);
    join_none
  endtask

  // Rewrites wait in a queue for one process, so that no two run at once.
  // Under Verilator the locals of a task call site live in one place, and
  // two rewrites in flight shared their burst ids there.
  task automatic start_rewrite(input logic [31:0] addr, input int bytes);
    rewrite_t job;
    job       = '{default: 0};
    job.addr  = addr;
    job.bytes = bytes;
    rewrite_jobs.push_back(job);
    ->rewrite_posted;
  endtask

  // FIXED streams queue in the same way, because a stream can be due while
  // the one before it still waits for its last response.
  task automatic start_fixed(input fixed_t job);
    fixed_jobs.push_back(job);
    ->fixed_posted;
  endtask

  // OBSERVER
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      ack_due_q <= 1'b0;
      exc_due_q <= 1'b0;
      last_valid = 1'b0;
    end else begin
      cycle++;
      counted_at = $realtime;
      observe_lines();
      if (ack_check) check_pulses();
      if (dut.trc_irq_valid || dut.trc_exc_valid) last_valid = 1'b0;
      if (commit_trace) trace_events();
      if (dut.trc_irq_valid) taken[dut.trc_irq_id] = 1'b1;
      if (dut.trc_exc_valid) observe_exception();
      if (dut.trc_commit_valid) observe_commit(dut.trc_commit_pc);
      if (halted_i && !stepping && dut.trc_commit_valid) begin
        fail($sformatf("packet %08h committed while halted_o was high", dut.trc_commit_pc));
      end
      if (halted_i && !stepping) check_quiet();
      if (run_i && run_enable_o) run_seen = 1'b1;
      observe_fixed();
    end
  end

  task automatic observe_lines();
    for (int line = 0; line < LINES; line++) begin
      if (level[line] && !level_seen[line]) begin
        raised_at[line] = cycle;
        taken[line]     = 1'b0;
      end
      if (level[line] && hold_mode[line] == HOLD_ACK && wait_max != 0 && !stop_seen
          && cycle - raised_at[line] == wait_max) begin
        fail($sformatf(
             "line %0d raised at cycle %0d not acknowledged within %0d cycles",
             line,
             raised_at[line],
             wait_max
             ));
      end
    end
    level_seen = level;

    // random raises, each held until its acknowledge
    if (random_armed && !stop_seen && !dut_stopped()) begin
      for (int line = 0; line < IRQ_N; line++) begin
        if (random_mask[line] && !level[line] && ($urandom % 1000) < irq_rate) begin
          start_raise(line, 0, 0, '0);
        end
      end
      if (nmi_rate != 0 && !level[IRQ_N] && ($urandom % 1000) < nmi_rate) begin
        start_raise(IRQ_N, 0, 0, '0);
      end
    end

    if (irq_ack_i) begin
      int line;
      line = irq_ack_id_i == ACK_ID_NMI ? IRQ_N : int'(irq_ack_id_i);
      if (line < LINES && level[line] && hold_mode[line] == HOLD_ACK) begin
        start_drop(line);
      end
    end
  endtask

  // W beats of each run of back-to-back FIXED bursts, for the cycles they span
  function automatic void observe_fixed();
    if (dma.fixed_active && !fixed_seen) fixed_beats = 0;
    if (dma.fixed_active && tb_top.s_axi_req.w_valid && tb_top.s_axi_rsp.w_ready) begin
      if (fixed_beats == 0) fixed_first = cycle;
      fixed_last = cycle;
      fixed_beats++;
    end
    if (!dma.fixed_active && fixed_seen) begin
      $display("tb control: %s FIXED writes at %08h in cycles %0d to %0d, %0d beats",
               dma.fixed_addr >= ITCM_DMA_BASE ? "ITCM" : "DTCM",
               dma.fixed_addr >= ITCM_DMA_BASE ? dma.fixed_addr - ITCM_DMA_BASE
                                               : dma.fixed_addr - DTCM_BASE,
               fixed_first, fixed_last, fixed_beats);
    end
    fixed_seen = dma.fixed_active;
  endfunction

  function automatic void trace_events();
    if (dut.trc_irq_valid) begin
      $display("tb control: cycle %0d take %0d before %08h", cycle, dut.trc_irq_id, dut.trc_irq_pc);
    end
    if (dut.trc_exc_valid) begin
      $display("tb control: cycle %0d exception %0d at %08h", cycle, dut.trc_exc_cause,
               dut.trc_exc_pc);
    end
    if (dut.trc_commit_valid)
      $display("tb control: cycle %0d commit %08h", cycle, dut.trc_commit_pc);
  endfunction

  function automatic logic dut_stopped();
    return monitor.stopped_o;
  endfunction

  // irq_ack_o and exc_valid_o follow the take by one cycle, with its id and cause.
  task automatic check_pulses();
    if (irq_ack_i !== ack_due_q) begin
      fail($sformatf("irq_ack_o is %b, expected %b one cycle after the take", irq_ack_i, ack_due_q
           ));
    end else if (ack_due_q && irq_ack_id_i !== ack_id_q) begin
      fail($sformatf("irq_ack_id_o is %0d, the take was for %0d", irq_ack_id_i, ack_id_q));
    end
    if (exc_valid_i !== exc_due_q) begin
      fail($sformatf(
           "exc_valid_o is %b, expected %b one cycle after the exception", exc_valid_i, exc_due_q));
    end else if (exc_due_q && exc_cause_i !== exc_cause_q) begin
      fail($sformatf("exc_cause_o is %0d, the exception was cause %0d", exc_cause_i, exc_cause_q));
    end
    ack_due_q   <= dut.trc_irq_valid;
    ack_id_q    <= dut.trc_irq_id;
    exc_due_q   <= dut.trc_exc_valid;
    exc_cause_q <= dut.trc_exc_cause;
  endtask

  function automatic void check_quiet();
    for (int port = 0; port < VREG_PORTS; port++) begin
      if (dut.trc_vreg_we[port] === 1'b1) fail("vector register written while halted_o was high");
    end
    for (int bank = 0; bank < DTCM_BANKS; bank++) begin
      if (dut.trc_mem_we[bank] === 1'b1) fail("DTCM written by the core while halted_o was high");
    end
  endfunction

  task automatic observe_exception();
    if ((double_fault || end_at_double_fault) && dut.trc_exc_cause == EXC_DOUBLE
        && !fault_seen) begin
      fault_seen = 1'b1;
      fault_pc   = dut.trc_exc_pc;
      fork
        resume_after_double_fault();
      join_none
    end else if (double_fault && fault_seen && resumed && !resume_checked) begin
      fail($sformatf(
           "exception %0d at %08h before the faulting packet %08h re-ran",
           dut.trc_exc_cause,
           dut.trc_exc_pc,
           fault_pc
           ));
      resume_checked = 1'b1;
    end
  endtask

  task automatic observe_commit(input logic [31:0] pc);
    // boot
    if (!first_commit_seen) begin
      first_commit_seen = 1'b1;
      if ((boot_check || boot_running) && pc != boot_addr_i) begin
        fail($sformatf("first packet committed at %08h, boot address %08h", pc, boot_addr_i));
      end
      if (boot_check && !run_seen && !stepping) fail("a packet committed before run_i rose");
      if (boot_running) begin
        $display("tb control: first packet committed %0d cycles after reset ended",
                 cycle - reset_left_at);
        if (cycle - reset_left_at > 16) fail("no packet within 16 cycles of reset with run_i high");
      end
    end

    // entry latency
    for (int line = 0; line < LINES; line++) begin
      if (taken[line] && latency_lines[line]) begin
        int latency;
        logic [31:0] entry_pc;
        latency  = int'(cycle - raised_at[line]);
        entry_pc = istp + (line == IRQ_N ? 0 : line + 1) * LINE_BYTES;
        $display("IRQ latency: %0d cycles (line %0d, handler %08h)", latency, line, pc);
        if (pc != entry_pc) begin
          fail($sformatf(
               "first packet after the take of line %0d is %08h, expected %08h", line, pc, entry_pc
               ));
        end
        latency_count++;
        if (latency > latency_worst) latency_worst = latency;
        if (latency_max != 0 && latency > latency_max) begin
          fail($sformatf("interrupt entry took %0d cycles, limit %0d", latency, latency_max));
        end
      end
    end
    taken = '0;

    // back-edges
    for (int index = 0; index < pairs; index++) begin
      if (last_valid && last_pc == pair_end[index] && pc == pair_start[index]) begin
        int gap;
        gap = int'(cycle - last_cycle);
        pair_taken[index]++;
        if (gap > pair_gap[index]) pair_gap[index] = gap;
        if (gap > 1) begin
          fail($sformatf(
               "back-edge %08h to %08h took %0d cycles at cycle %0d",
               pair_end[index],
               pair_start[index],
               gap,
               cycle
               ));
        end
      end
    end
    last_pc    = pc;
    last_cycle = cycle;
    last_valid = run_enable_o && !stepping;

    // releases and triggers
    for (int line = 0; line < LINES; line++) begin
      if (level[line] && hold_mode[line] == HOLD_COMMIT && hold_pc[line] == pc) begin
        start_drop(line);
      end
    end
    foreach (raises[index]) begin
      if (raises[index].pc == pc) begin
        raises[index].seen++;
        if (raises[index].count == 0 || raises[index].seen == raises[index].count) begin
          start_raise(raises[index].line, raises[index].delay, raises[index].hold,
                      raises[index].release_pc);
          raises[index].delay = raises[index].delay == raises[index].delay_max
                              ? raises[index].delay_min : raises[index].delay + 1;
        end
      end
    end
    foreach (halts[index]) begin
      if (halts[index].pc == pc) begin
        halts[index].seen++;
        if (halts[index].seen == halts[index].count) begin
          start_halt(index);
        end
      end
    end
    foreach (rewrites[index]) begin
      if (rewrites[index].pc == pc) begin
        rewrites[index].seen++;
        if (rewrites[index].seen == rewrites[index].count) begin
          start_rewrite(rewrites[index].addr, rewrites[index].bytes);
        end
      end
    end
    foreach (fixed_writes[index]) begin
      if (fixed_writes[index].pc == pc) begin
        fixed_writes[index].seen++;
        if (fixed_writes[index].seen == fixed_writes[index].count) begin
          start_fixed(fixed_writes[index]);
        end
      end
    end

    if (random_from == '0 || pc == random_from) random_armed = 1'b1;
    if (stepping && step_commits == 0) step_first_pc = pc;
    if (stepping) step_commits++;
    if (pc == stop_pc && !stop_seen) begin
      stop_seen = 1'b1;
      stop_at   = cycle;
    end
    if (double_fault && resumed && !resume_checked) begin
      resume_checked = 1'b1;
      if (pc != fault_pc) begin
        fail($sformatf("resumed at %08h, the double fault was at %08h", pc, fault_pc));
      end else begin
        $display("tb control: resumed at the faulting packet %08h", pc);
      end
    end
  endtask

  // PLANNED HALTS AND STEPS
  initial begin
    halt_busy = 1'b0;
    #1;
    halt_busy = halts.size() != 0;
  end

  // The planned halts keep the run going until the last one is done or the
  // program stops without reaching it.
  always @(posedge clk_i) begin
    if (halt_busy && !stepping && run_enable_o) begin
      logic left;
      left = 1'b0;
      foreach (halts[index]) left |= !halts[index].done;
      if (!left) halt_busy <= 1'b0;
      if (left && stop_seen) begin
        foreach (halts[index]) begin
          if (!halts[index].done) fail($sformatf("halt at %08h never triggered", halts[index].pc));
        end
        halt_busy <= 1'b0;
      end
    end
  end

  task automatic wait_halted(input string what);
    longint unsigned limit;
    limit = cycle + 10000;
    while (!halted_i && cycle < limit) @(posedge clk_i);
    if (!halted_i) fail($sformatf("halted_o not seen within 10000 cycles %s", what));
  endtask

  // run_enable_o and step_o change only in the time step of a rising edge, as
  // a synchronous source drives run_i and step_i, and the core samples them at
  // the next edge.
  task automatic planned_halt(input int which);
    longint unsigned limit;
    int steps;
    steps = halts[which].steps;
    run_enable_o <= 1'b0;
    wait_halted("after run_i fell");
    $display("tb control: halted at cycle %0d", cycle);
    repeat (8) @(posedge clk_i);

    // patch through the rewrite queue, which no other DMA job shares
    if (halts[which].bytes != 0) begin
      start_rewrite(halts[which].addr, halts[which].bytes);
      limit = cycle + 1000;
      while (rewrite_jobs.size() != 0 && cycle < limit) @(posedge clk_i);
      if (rewrite_jobs.size() != 0) fail("ITCM rewrite while halted did not end in 1000 cycles");
      if (!halted_i) fail("halted_o fell during the ITCM rewrite");
      repeat (4) @(posedge clk_i);
    end

    for (int index = 0; index < steps; index++) begin
      step_commits = 0;
      stepping     = 1'b1;
      step_o <= 1'b1;
      @(posedge clk_i);
      step_o <= 1'b0;
      limit  = cycle + 1000;
      while (step_commits == 0 && cycle < limit) @(posedge clk_i);
      wait_halted("after a step");
      repeat (8) @(posedge clk_i);
      stepping = 1'b0;
      $display("tb control: step %0d from %08h committed %0d packets", index, step_first_pc,
               step_commits);
      if (step_commits == 0) fail($sformatf("step %0d committed nothing", index));
    end
    run_enable_o <= 1'b1;
    limit = cycle + 100;
    while (halted_i && cycle < limit) @(posedge clk_i);
    if (halted_i) fail("halted_o stayed high for 100 cycles after run_i rose");
    halts[which].done = 1'b1;
  endtask

  // DOUBLE FAULT
  // The monitor stops logging at the double fault, where the model ends. With
  // +end_at_double_fault the run ends in that halt, for a fault that the resume
  // would raise again. Otherwise the bus error window is closed so that the
  // faulting access completes when the core resumes at the faulting packet.
  task automatic resume_after_double_fault();
    @(posedge clk_i);
    monitor.stopped = 1'b1;
    wait_halted("after the double fault");
    if (exc_cause_i != EXC_DOUBLE)
      fail($sformatf("exc_cause_o is %0d when halted after the double fault", exc_cause_i));
    repeat (20) @(posedge clk_i);
    if (!halted_i) fail("halted_o fell after a double fault while run_i stayed high");
    if (end_at_double_fault) begin
      stop_at   = cycle;
      stop_seen = 1'b1;
      return;
    end
    memory.error_bytes = '0;
    run_enable_o <= 1'b0;
    repeat (4) @(posedge clk_i);
    run_enable_o <= 1'b1;
    resumed      <= 1'b1;
  endtask

  // DMA ACTIONS
  task automatic rewrite_itcm(input logic [31:0] addr, input int bytes);
    logic [7:0] image[$];
    resp_e resp;
    logic aborted;
    longint unsigned started;
    for (int offset = 0; offset < bytes; offset++) begin
      image.push_back(tb_top.itcm_words[(addr+offset)/16][8*((addr+offset)%16)+:8]);
    end
    started = cycle;
    dma.write_bytes(ITCM_DMA_BASE + addr, image, 16, resp, aborted);
    // End after the observer has counted this edge, whatever order the
    // simulator resumes the two in.
    if (rst_ni) wait (counted_at == $realtime);
    $display("tb control: ITCM rewrite of %0d bytes at %08h in cycles %0d to %0d", bytes, addr,
             started, cycle);
    if (aborted || resp != RESP_OKAY) fail($sformatf("ITCM rewrite got %s", resp.name()));
  endtask

  // The beat rewrites the image's own word, so the program does not change.
  task automatic fixed_write(input logic dtcm, input logic [31:0] addr, input int size,
                             input int beats, input int bursts);
    resp_e resp;
    logic aborted;
    int accepted;
    dma.fixed_bursts(dtcm ? DTCM_BASE + addr : ITCM_DMA_BASE + addr, size,
                     dtcm ? tb_top.dtcm_words[addr/16] : tb_top.itcm_words[addr/16], beats,
                     bursts, accepted, resp, aborted);
    if (accepted != beats * bursts) fail($sformatf("FIXED writes at %08h: %0d of %0d beats",
                                                   addr, accepted, beats * bursts));
    if (aborted || resp != RESP_OKAY) fail($sformatf("FIXED writes at %08h got %s", addr,
                                                     resp.name()));
  endtask

  initial begin
    forever begin
      while (rewrite_jobs.size() == 0) @(rewrite_posted);
      rewrite_itcm(rewrite_jobs[0].addr, rewrite_jobs[0].bytes);
      void'(rewrite_jobs.pop_front());
    end
  end

  initial begin
    forever begin
      while (fixed_jobs.size() == 0) @(fixed_posted);
      fixed_write(fixed_jobs[0].dtcm, fixed_jobs[0].addr, fixed_jobs[0].size, fixed_jobs[0].beats,
                  fixed_jobs[0].bursts);
      void'(fixed_jobs.pop_front());
    end
  end

  initial begin
    logic [S_DATA_W-1:0] data[$];
    logic [S_DATA_W/8-1:0] strb[$];
    resp_e resp;
    logic aborted;
    int bursts;
    bursts = 0;
    #1;
    if (stream_on) begin
      wait (first_commit_seen);
      for (int beat = 0; beat < stream_beats; beat++) begin
        data.push_back(tb_top.dtcm_words[stream_addr/16]);
        strb.push_back(dma.beat_lanes(stream_addr, stream_size));
      end
      while (!stop_seen && !dut_stopped()) begin
        dma.write_burst(stream_addr, stream_beats, stream_size, BURST_FIXED, data, strb, resp,
                        aborted);
        if (aborted) break;
        if (resp != RESP_OKAY) fail($sformatf("DMA stream write got %s", resp.name()));
        bursts++;
      end
      $display("tb control: DMA stream wrote %0d bursts of %0d beats", bursts, stream_beats);
    end
  end

  // RESET
  always @(posedge rst_ni) begin
    reset_left_at     = cycle;
    first_commit_seen = 1'b0;
  end

  // REPORT
  task automatic report();
    for (int index = 0; index < pairs; index++) begin
      $display("tb control: back-edge %08h to %08h taken %0d times, longest gap %0d cycles",
               pair_end[index], pair_start[index], pair_taken[index], pair_gap[index]);
    end
    if (latency_lines != 0) begin
      $display("tb control: %0d interrupt entries measured, worst %0d cycles", latency_count,
               latency_worst);
    end
    if ((double_fault || end_at_double_fault) && !fault_seen) fail("no double fault was seen");
    if (double_fault && fault_seen && !resume_checked)
      fail("the core did not resume after the double fault");
    for (int line = 0; line < LINES; line++) begin
      if (level[line] && hold_mode[line] == HOLD_ACK && wait_max != 0
          && (stop_seen ? stop_at : cycle) - raised_at[line] > wait_max) begin
        fail($sformatf("line %0d still waiting for its acknowledge at the end", line));
      end
    end
  endtask

endmodule
