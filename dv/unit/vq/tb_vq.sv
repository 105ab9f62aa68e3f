// Randomized testbench of the vector queue against a reference queue.
module tb_vq;
  import sy_pkg::*;

  parameter int unsigned VQ_DEPTH = 8;
  parameter int unsigned CYCLES = 20000;

  localparam int unsigned CNT_W = $clog2(VQ_DEPTH + 1);
  localparam int unsigned ENTRY_W = $bits(vq_entry_t);

  // DUT
  logic clk;
  logic rst_n;
  logic push;
  vq_entry_t entry;
  logic full;
  logic [CNT_W-1:0] free;
  vq_entry_t head;
  logic head_valid;
  logic pop;
  logic [NUM_VREGS-1:0] pend_mask;
  logic mem_pend;
  logic empty;

  sy_vq #(
      .VQ_DEPTH(VQ_DEPTH)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .push_i      (push),
      .entry_i     (entry),
      .full_o      (full),
      .free_o      (free),
      .head_o      (head),
      .head_valid_o(head_valid),
      .pop_i       (pop),
      .pend_mask_o (pend_mask),
      .mem_pend_o  (mem_pend),
      .empty_o     (empty)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // REFERENCE QUEUE
  vq_entry_t expected[$];
  int unsigned pushed;
  int unsigned popped;
  int unsigned dropped;  // queued when a reset hit
  int unsigned errors;
  int unsigned full_cycles;
  int unsigned both_cycles;
  logic [SEQ_W-1:0] next_seq;

  function automatic vq_entry_t random_entry(input logic [SEQ_W-1:0] seq);
    logic [ENTRY_W-1:0] bits;
    vq_entry_t value;
    for (int i = 0; i < ENTRY_W; i += 32) begin
      bits = (bits << 32) | ENTRY_W'($urandom());
    end
    value = bits;
    value.seq = seq;
    // sparse destination masks make the pending mask more telling
    value.dst = NUM_VREGS'(1) << ($urandom() % NUM_VREGS);
    value.mem = ($urandom() % 4) == 0;
    return value;
  endfunction

  task automatic fail(input string what);
    errors++;
    $error("tb_vq: %s at %0t", what, $time);
  endtask

  // Compares every output with the reference queue. Called between edges.
  task automatic check_outputs();
    logic [NUM_VREGS-1:0] mask;
    logic any_mem;
    mask = '0;
    any_mem = 1'b0;
    foreach (expected[i]) begin
      mask |= expected[i].dst;
      any_mem |= expected[i].mem;
    end
    if (empty !== (expected.size() == 0)) fail("empty flag");
    if (head_valid !== (expected.size() != 0)) fail("head valid");
    if (full !== (expected.size() == VQ_DEPTH)) fail("full flag");
    if (free !== CNT_W'(VQ_DEPTH - expected.size())) fail("free count");
    if (pend_mask !== mask) fail("pending mask");
    if (mem_pend !== any_mem) fail("memory pending flag");
    if (expected.size() != 0 && head !== expected[0]) fail("head entry");
  endtask

  // One cycle with push and pop chosen at the given rates in percent.
  task automatic step(input int unsigned push_rate, input int unsigned pop_rate);
    @(negedge clk);
    check_outputs();
    push  = (expected.size() < VQ_DEPTH) && (($urandom() % 100) < push_rate);
    pop   = head_valid && (($urandom() % 100) < pop_rate);
    entry = random_entry(next_seq);
    if (full) full_cycles++;
    if (push && pop) both_cycles++;
    if (pop) begin
      if (head !== expected[0]) fail("popped entry out of order");
      void'(expected.pop_front());
      popped++;
    end
    if (push) begin
      expected.push_back(entry);
      pushed++;
      next_seq++;
    end
  endtask

  task automatic run_phase(input int unsigned cycles, input int unsigned push_rate,
                           input int unsigned pop_rate);
    repeat (cycles) step(push_rate, pop_rate);
  endtask

  task automatic drain();
    while (expected.size() != 0) step(0, 100);
    step(0, 0);
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    push  = 1'b0;
    pop   = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    dropped += expected.size();
    expected.delete();
  endtask

  // STIMULUS
  initial begin
    pushed = 0;
    popped = 0;
    dropped = 0;
    errors = 0;
    full_cycles = 0;
    both_cycles = 0;
    next_seq = '0;
    entry = '0;
    apply_reset();

    // filling, draining, balanced and bursty traffic
    run_phase(CYCLES / 8, 90, 20);
    run_phase(CYCLES / 8, 20, 90);
    run_phase(CYCLES / 4, 60, 60);
    for (int burst = 0; burst < 20; burst++) begin
      run_phase(CYCLES / 80, 100, 0);
      run_phase(CYCLES / 80, 0, 100);
    end
    run_phase(CYCLES / 4, 100, 100);

    // reset with entries queued, then traffic again
    run_phase(VQ_DEPTH / 2, 100, 0);
    apply_reset();
    step(0, 0);
    run_phase(CYCLES / 8, 70, 50);
    drain();

    if (pushed != popped + dropped) fail("entries lost or duplicated");
    if (full_cycles == 0) fail("queue never filled");
    if (both_cycles == 0) fail("no push and pop in one cycle");
    if (errors == 0) begin
      $display("tb_vq: PASS, depth %0d, %0d pushed, %0d popped, %0d cycles full", VQ_DEPTH, pushed,
               popped, full_cycles);
    end else begin
      $display("tb_vq: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
