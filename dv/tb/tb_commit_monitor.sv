// Commit monitor that turns the core's trace signals into the write log.

// The lane-predicate and accumulator trace ports are single ports, declared
// as plain signals unless TB_TRC_ONE_PORT_ARRAYS says they are arrays of one.
`ifdef TB_TRC_ONE_PORT_ARRAYS
`define TB_TRC_ONE(name) dut.trc_``name[0]
`else
`define TB_TRC_ONE(name) dut.trc_``name
`endif

module tb_commit_monitor
  import sy_pkg::*;
  import sy_axi_pkg::*;
#(
  parameter int unsigned ISSUE_W     = 4,
  parameter int unsigned VLEN        = 128,
  parameter int unsigned ITCM_BYTES  = 32768,
  parameter int unsigned DTCM_BANKS  = 8,
  parameter int unsigned DTCM_BANK_W = 32
) (
  input  logic   clk_i,
  input  logic   rst_ni,
  input  s_req_t s_req_i,
  input  s_rsp_t s_rsp_i,
  output logic   stopped_o
);

  localparam int unsigned LP_W = VLEN / 8;
  localparam int unsigned ACC_W = (VLEN / LANE_W) * ACC_LANE_W;
  localparam int unsigned BANK_BYTES = DTCM_BANK_W / 8;
  localparam int unsigned VREG_PORTS = 4;

  // line order inside one packet
  typedef enum logic [3:0] {
    RANK_ITCM   = 4'd0,
    RANK_IRQ    = 4'd1,
    RANK_HEADER = 4'd2,
    RANK_OPS    = 4'd3,
    RANK_SREG   = 4'd4,
    RANK_PRED   = 4'd5,
    RANK_CREG   = 4'd6,
    RANK_VREG   = 4'd7,
    RANK_LPRED  = 4'd8,
    RANK_ACC    = 4'd9,
    RANK_MEM    = 4'd10
  } rank_e;

  localparam int IGNORED = -1;

  // SETTINGS
  logic [XLEN-1:0] stop_pc;
  logic            stop_set;
  logic [XLEN-1:0] kernel_start_pc;
  logic [XLEN-1:0] kernel_end_pc;
  logic            kernel_set;

  // STATE
  // Lines are keyed {packet, rank, index, arrival}, so walking the array in
  // key order gives the log order.
  string lines[bit [95:0]];
  int seq_index[logic [SEQ_W-1:0]];
  int packets;
  int arrivals;
  int errors;
  logic stopped;
  logic running;  // a packet has committed or faulted since reset
  s_ax_t itcm_writes[$];  // ITCM write bursts waiting for their response, oldest first
  logic halt_logged;      // a halt is logged and not yet left
  logic halt_left;        // left, and halted_o not yet low nor a packet taken since
  logic kernel_open;
  logic kernel_closed;
  longint kernel_cycles;
  longint kernel_issues;

  assign stopped_o = stopped;

  initial begin
    stop_set   = $value$plusargs("stop_pc=%h", stop_pc);
    kernel_set = $value$plusargs("kstart_pc=%h", kernel_start_pc)
               & $value$plusargs("kend_pc=%h", kernel_end_pc);
    errors     = 0;
    clear();
  end

  function automatic void clear();
    lines.delete();
    seq_index.delete();
    packets       = 0;
    arrivals      = 0;
    stopped       = 1'b0;
    running       = 1'b0;
    itcm_writes.delete();
    halt_logged   = 1'b0;
    halt_left     = 1'b0;
    kernel_open   = 1'b0;
    kernel_closed = 1'b0;
    kernel_cycles = 0;
    kernel_issues = 0;
  endfunction

  function automatic void report(input string message);
    errors++;
    $error("commit monitor: %s", message);
  endfunction

  function automatic void add_line(input int packet, input rank_e rank, input int index,
                                   input string text);
    lines[{packet[31:0], rank, index[31:0], arrivals[27:0]}] = text;
    arrivals++;
  endfunction

  // Packet index of a write's sequence tag, or IGNORED after the stop packet.
  function automatic int packet_of(input logic [SEQ_W-1:0] seq, input string what);
    if ($isunknown(seq)) begin
      report($sformatf("%s write with unknown sequence tag", what));
      return IGNORED;
    end
    if (!seq_index.exists(seq)) begin
      report($sformatf("%s write tagged %h, which no committed packet carries", what, seq));
      return IGNORED;
    end
    return seq_index[seq];
  endfunction

  function automatic void take_packet(input logic [SEQ_W-1:0] seq);
    seq_index[seq] = stopped ? IGNORED : packets;
  endfunction

  // PACKETS
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (dut.trc_irq_valid && !stopped) begin
        add_line(packets, RANK_IRQ, 0, $sformatf("%0d I %0d %08h", packets, dut.trc_irq_id,
                                                 dut.trc_irq_pc));
      end

      if (dut.trc_exc_valid) begin
        take_packet(dut.trc_exc_seq);
        if (!stopped) begin
          add_line(packets, RANK_HEADER, 0, $sformatf("%0d X %0d %08h", packets,
                                                      dut.trc_exc_cause, dut.trc_exc_pc));
          packets++;
        end
      end

      if (dut.trc_commit_valid) begin
        if ($isunknown(dut.trc_commit_pc)) report("committed packet with an unknown address");
        take_packet(dut.trc_commit_seq);
        if (kernel_set && !kernel_open && !kernel_closed
            && dut.trc_commit_pc == kernel_start_pc) begin
          kernel_open = 1'b1;
        end
        if (!stopped) begin
          add_line(packets, RANK_HEADER, 0, $sformatf("%0d @ %08h", packets, dut.trc_commit_pc));
          add_line(packets, RANK_OPS, 0, ops_text(packets));
          packets++;
          if (stop_set && dut.trc_commit_pc == stop_pc) stopped = 1'b1;
        end
      end

      // MAC busy window, both ends inclusive
      if (kernel_open) begin
        kernel_cycles++;
        if (dut.trc_mac_issue) kernel_issues++;
        if (dut.trc_commit_valid && dut.trc_commit_pc == kernel_end_pc) begin
          kernel_open   = 1'b0;
          kernel_closed = 1'b1;
        end
      end

      if (dut.trc_commit_valid || dut.trc_exc_valid) running = 1'b1;

      // Writes come after the packet events of the same edge, because
      // latency-1 writes show in their packet's commit cycle.
      collect_writes();
      collect_itcm_writes();
      collect_halts(dut.trc_commit_valid || dut.trc_exc_valid || dut.trc_irq_valid);
    end
  end

  // The op words that ran, up to the first op without the parallel bit.
  function automatic string ops_text(input int packet);
    string text;
    text = $sformatf("%0d O", packet);
    for (int slot = 0; slot < ISSUE_W; slot++) begin
      logic [31:0] op;
      op = dut.trc_commit_ops[slot];
      if ($isunknown(op)) begin
        report($sformatf("packet %0d op %0d unknown on the trace", packet, slot));
        break;
      end
      text = {text, $sformatf(" %08h", op)};
      if (!op[31]) break;
    end
    return text;
  endfunction

  // ITCM WRITES
  // A DMA write into the ITCM is logged at its OKAY response as the packet
  // count at that edge, which includes a packet committed on the same edge.
  // Writes before the first packet belong to the image load.
  function automatic void collect_itcm_writes();
    if (s_req_i.aw_valid && s_rsp_i.aw_ready && s_req_i.aw.addr >= ITCM_DMA_BASE
        && s_req_i.aw.addr < ITCM_DMA_BASE + ITCM_BYTES) begin
      itcm_writes.push_back(s_req_i.aw);
    end
    if (s_rsp_i.b_valid && s_req_i.b_ready && itcm_writes.size() != 0
        && s_rsp_i.b.id == itcm_writes[0].id) begin
      s_ax_t burst;
      logic [31:0] size;
      logic [31:0] first;
      logic [31:0] last;
      burst = itcm_writes.pop_front();
      size  = 32'd1 << burst.size;
      first = burst.addr;
      last  = (burst.addr & ~(size - 1)) + size * (burst.burst == BURST_INCR ? burst.len + 1 : 1);
      if (burst.burst == BURST_WRAP) begin
        first = burst.addr & ~(size * (burst.len + 1) - 1);
        last  = first + size * (burst.len + 1);
      end
      if (last > ITCM_DMA_BASE + ITCM_BYTES) last = ITCM_DMA_BASE + ITCM_BYTES;
      if (s_rsp_i.b.resp == RESP_OKAY && running && !stopped) begin
        add_line(packets, RANK_ITCM, 0, $sformatf("%0d W %08h %0d", packets,
                                                  first - ITCM_DMA_BASE, last - first));
      end
    end
  endfunction

  // HALTS
  // A halt is logged when halted_o rises and its end when run_i or step_i is
  // first sampled high after it, both as the packet count at that edge and
  // after the ITCM writes of the same edge, which therefore count as earlier.
  // Until halted_o falls or a packet moves, a high halted_o is still the
  // halt that was left.
  function automatic void collect_halts(input logic moved);
    if (halt_left && (!dut.halted_o || moved)) halt_left = 1'b0;
    if (!running || stopped) return;
    if (halt_logged && (dut.run_i || dut.step_i)) begin
      if (dut.run_i) add_line(packets, RANK_ITCM, 0, $sformatf("%0d H run", packets));
      else add_line(packets, RANK_ITCM, 0, $sformatf("%0d H step", packets));
      halt_logged = 1'b0;
      halt_left   = 1'b1;
    end else if (!halt_logged && !halt_left && dut.halted_o) begin
      add_line(packets, RANK_ITCM, 0, $sformatf("%0d H halt", packets));
      halt_logged = 1'b1;
    end
  endfunction

  // WRITES
  task automatic collect_writes();
    int packet;

    // scalar registers
    for (int port = 0; port < $size(dut.trc_sreg_wr); port++) begin
      sreg_wr_t write;
      write = dut.trc_sreg_wr[port];
      if ($isunknown(write.we)) report($sformatf("scalar write port %0d enable unknown", port));
      if (write.we) begin
        packet = packet_of(write.seq, "scalar");
        if (packet != IGNORED) begin
          add_line(packet, RANK_SREG, int'(write.addr),
                   $sformatf("%0d R %0d %08h", packet, write.addr, write.data));
        end
      end
    end

    // predicates
    for (int port = 0; port < $size(dut.trc_pred_wr); port++) begin
      pred_wr_t write;
      write = dut.trc_pred_wr[port];
      if ($isunknown(write.we)) report($sformatf("predicate write port %0d enable unknown", port));
      if (write.we != '0) begin
        packet = packet_of(write.seq, "predicate");
        for (int pred = 0; pred < NUM_PREDS; pred++) begin
          if (write.we[pred] && packet != IGNORED) begin
            add_line(packet, RANK_PRED, pred,
                     $sformatf("%0d P %0d %0b", packet, pred, write.data[pred]));
          end
        end
      end
    end

    // control registers
    if ($isunknown(dut.trc_creg_we)) report("control register write enable unknown");
    if (dut.trc_creg_we) begin
      packet = packet_of(dut.trc_creg_seq, "control register");
      if (packet != IGNORED) begin
        add_line(packet, RANK_CREG, int'(dut.trc_creg_idx),
                 $sformatf("%0d C %0d %08h", packet, dut.trc_creg_idx, dut.trc_creg_data));
      end
    end

    // vector registers
    for (int port = 0; port < VREG_PORTS; port++) begin
      if ($isunknown(dut.trc_vreg_we[port])) begin
        report($sformatf("vector write port %0d enable unknown", port));
      end
      if (dut.trc_vreg_we[port]) begin
        logic [VLEN-1:0] value;
        value  = dut.trc_vreg_data[port];
        packet = packet_of(dut.trc_vreg_seq[port], "vector");
        if (packet != IGNORED) begin
          add_line(packet, RANK_VREG, int'(dut.trc_vreg_idx[port]),
                   $sformatf("%0d V %0d %h", packet, dut.trc_vreg_idx[port], value));
        end
      end
    end

    // lane predicates and accumulators, one port each
    if ($isunknown(`TB_TRC_ONE(lp_we))) report("lane predicate write enable unknown");
    if (`TB_TRC_ONE(lp_we)) begin
      logic [LP_W-1:0] value;
      value  = `TB_TRC_ONE(lp_data);
      packet = packet_of(`TB_TRC_ONE(lp_seq), "lane predicate");
      if (packet != IGNORED) begin
        add_line(packet, RANK_LPRED, int'(`TB_TRC_ONE(lp_idx)),
                 $sformatf("%0d L %0d %h", packet, `TB_TRC_ONE(lp_idx), value));
      end
    end
    if ($isunknown(`TB_TRC_ONE(acc_we))) report("accumulator write enable unknown");
    if (`TB_TRC_ONE(acc_we)) begin
      logic [ACC_W-1:0] value;
      value  = `TB_TRC_ONE(acc_data);
      packet = packet_of(`TB_TRC_ONE(acc_seq), "accumulator");
      if (packet != IGNORED) begin
        add_line(packet, RANK_ACC, int'(`TB_TRC_ONE(acc_idx)),
                 $sformatf("%0d A %0d %h", packet, `TB_TRC_ONE(acc_idx), value));
      end
    end

    // DTCM bytes
    for (int bank = 0; bank < DTCM_BANKS; bank++) begin
      if ($isunknown(dut.trc_mem_we[bank])) report($sformatf("bank %0d write enable unknown", bank));
      if (dut.trc_mem_we[bank]) begin
        logic [XLEN-1:0] addr;
        logic [DTCM_BANK_W-1:0] data;
        logic [BANK_BYTES-1:0] enables;
        addr    = dut.trc_mem_addr[bank];
        data    = dut.trc_mem_data[bank];
        enables = dut.trc_mem_be[bank];
        packet  = packet_of(dut.trc_mem_seq[bank], "memory");
        for (int lane = 0; lane < BANK_BYTES; lane++) begin
          if (enables[lane] && packet != IGNORED) begin
            add_line(packet, RANK_MEM, int'(addr) + lane,
                     $sformatf("%0d M %08h %02h", packet, addr + lane, data[8*lane+:8]));
          end
        end
      end
    end
  endtask

  always @(negedge rst_ni) clear();

  // OUTPUT
  task automatic write_log(input string path);
    int file;
    file = $fopen(path, "w");
    if (file == 0) begin
      report($sformatf("cannot open %s", path));
      return;
    end
    foreach (lines[key]) $fdisplay(file, "%s", lines[key]);
    $fclose(file);
    $display("commit monitor: %0d packets logged to %s", packets, path);
  endtask

  task automatic print_mac_busy();
    real percent;
    if (!kernel_set) return;
    if (!kernel_closed) begin
      report($sformatf("MAC busy window %08h to %08h never closed", kernel_start_pc,
                       kernel_end_pc));
      return;
    end
    percent = (kernel_cycles == 0) ? 0.0 : 100.0 * kernel_issues / kernel_cycles;
    $display("MAC busy: %0d / %0d = %0.1f%%", kernel_issues, kernel_cycles, percent);
  endtask

endmodule
