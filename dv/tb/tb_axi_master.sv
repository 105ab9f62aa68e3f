// AXI4 master bus functional model driving the DMA slave port.
module tb_axi_master
  import sy_axi_pkg::*;
(
  input  logic   clk_i,
  input  logic   rst_ni,
  output s_req_t req_o,
  input  s_rsp_t rsp_i
);

  localparam int unsigned BEAT_BYTES = S_DATA_W / 8;

  typedef logic [S_DATA_W-1:0] beat_t;
  typedef logic [BEAT_BYTES-1:0] strb_t;

  // CHANNEL REGISTERS
  s_ax_t aw_q;
  logic  aw_valid_q;
  s_w_t  w_q;
  logic  w_valid_q;
  logic  b_ready_q;
  s_ax_t ar_q;
  logic  ar_valid_q;
  logic  r_ready_q;

  always_comb begin
    req_o          = '0;
    req_o.aw       = aw_q;
    req_o.aw_valid = aw_valid_q;
    req_o.w        = w_q;
    req_o.w_valid  = w_valid_q;
    req_o.b_ready  = b_ready_q;
    req_o.ar       = ar_q;
    req_o.ar_valid = ar_valid_q;
    req_o.r_ready  = r_ready_q;
  end

  // SETTINGS
  int unsigned gap_percent = 0;  // chance of an idle cycle before each valid and ready
  strb_t       stream_strb = '1;  // write strobes of every streamed beat
  int unsigned errors = 0;
  logic write_lock = 1'b0;
  logic read_lock = 1'b0;
  logic traffic_stop = 1'b0;
  logic traffic_done = 1'b1;
  logic fixed_active = 1'b0;  // fixed_bursts owns the write channels
  logic [31:0] fixed_addr;

  initial begin
    aw_q       = '0;
    aw_valid_q = 1'b0;
    w_q        = '0;
    w_valid_q  = 1'b0;
    b_ready_q  = 1'b0;
    ar_q       = '0;
    ar_valid_q = 1'b0;
    r_ready_q  = 1'b0;
    void'($value$plusargs("dma_gap=%d", gap_percent));
    void'($value$plusargs("bg_strb=%h", stream_strb));
  end

  // A reset drops every valid and ready at the first rising edge that sees it,
  // because the core's slave port is synchronous to clk_i also while a peer
  // enters reset.
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
      b_ready_q  <= 1'b0;
      ar_valid_q <= 1'b0;
      r_ready_q  <= 1'b0;
    end
  end

  always @(negedge rst_ni) begin
    write_lock <= 1'b0;
    read_lock  <= 1'b0;
  end

  task automatic report(input string message);
    errors++;
    $error("dma master: %s", message);
  endtask

  // Handshakes are sampled on the falling edge and take effect on the next
  // rising edge, because one simulator resumes waiting tasks after the
  // rising edge's register updates.
  typedef enum {CH_AW, CH_W, CH_AR, CH_B, CH_R} channel_e;

  function automatic logic other_side(input channel_e channel);
    case (channel)
      CH_AW:   return rsp_i.aw_ready;
      CH_W:    return rsp_i.w_ready;
      default: return rsp_i.ar_ready;
    endcase
  endfunction

  task automatic next_edge(input channel_e channel, output logic taken);
    logic sampled;
    @(negedge clk_i);
    sampled = other_side(channel);
    @(posedge clk_i);
    taken = sampled && rst_ni;
  endtask

  // Random idle cycles with the channel's valid or ready low. A signal is
  // never written low and high again in one time step, which one simulator
  // resolves in the wrong order for tasks that resume after an edge.
  task automatic random_gap(input channel_e channel);
    while (gap_percent != 0 && ($urandom % 100) < gap_percent) begin
      case (channel)
        CH_AW:   aw_valid_q <= 1'b0;
        CH_W:    w_valid_q <= 1'b0;
        CH_AR:   ar_valid_q <= 1'b0;
        CH_B:    b_ready_q <= 1'b0;
        default: r_ready_q <= 1'b0;
      endcase
      @(posedge clk_i);
    end
  endtask

  // ADDRESS ARITHMETIC
  function automatic logic [31:0] beat_address(input logic [31:0] addr, input int beat,
                                               input int size, input burst_e burst,
                                               input int beats);
    logic [31:0] bytes;
    logic [31:0] aligned;
    logic [31:0] span;
    logic [31:0] lower;
    logic [31:0] next;
    bytes   = 32'd1 << size;
    aligned = addr & ~(bytes - 1);
    if (burst == BURST_FIXED || beat == 0) begin
      return addr;
    end
    if (burst == BURST_WRAP) begin
      span  = bytes * beats;
      lower = addr & ~(span - 1);
      next  = aligned + bytes * beat;
      return (next >= lower + span) ? next - span : next;
    end
    return aligned + bytes * beat;
  endfunction

  // strobe lanes that a beat may use, from its address up to the next size boundary
  function automatic strb_t beat_lanes(input logic [31:0] addr, input int size);
    strb_t lanes;
    int    first;
    int    last;
    lanes = '0;
    first = int'(addr % BEAT_BYTES);
    last  = int'((addr & ~((32'd1 << size) - 1)) % BEAT_BYTES) + (1 << size) - 1;
    for (int lane = first; lane <= last; lane++) begin
      lanes[lane] = 1'b1;
    end
    return lanes;
  endfunction

  // BURSTS
  task automatic write_burst(input logic [31:0] addr, input int beats, input int size,
                             input burst_e burst, input beat_t data[$], input strb_t strb[$],
                             output resp_e resp, output logic aborted);
    logic [S_ID_W-1:0] id;
    logic taken;
    s_b_t response;
    id      = S_ID_W'($urandom);
    resp    = RESP_OKAY;
    aborted = 1'b0;
    @(posedge clk_i);
    while (write_lock && rst_ni) @(posedge clk_i);
    if (!rst_ni) begin
      aborted = 1'b1;
      return;
    end
    write_lock = 1'b1;

    fork
      begin
        random_gap(CH_AW);
        aw_q       <= '{id: id, addr: addr, len: 8'(beats - 1), size: 3'(size), burst: burst,
                        lock: 1'b0, cache: 4'b0011, prot: 3'b000};
        aw_valid_q <= 1'b1;
        do next_edge(CH_AW, taken); while (!taken && rst_ni);
        aw_valid_q <= 1'b0;
      end
      begin
        for (int beat = 0; beat < beats && rst_ni; beat++) begin
          random_gap(CH_W);
          w_q       <= '{data: data[beat], strb: strb[beat], last: beat == beats - 1};
          w_valid_q <= 1'b1;
          do next_edge(CH_W, taken); while (!taken && rst_ni);
        end
        w_valid_q <= 1'b0;
      end
    join

    // response
    taken = 1'b0;
    while (!taken && rst_ni) begin
      random_gap(CH_B);
      b_ready_q <= 1'b1;
      @(negedge clk_i);
      taken    = rsp_i.b_valid;
      response = rsp_i.b;
      @(posedge clk_i);
      taken = taken && rst_ni;
    end
    b_ready_q <= 1'b0;
    if (!rst_ni) begin
      aborted = 1'b1;
      return;
    end
    if (response.id != id) report($sformatf("B id %0h, expected %0h", response.id, id));
    resp = response.resp;
    write_lock = 1'b0;
  endtask

  task automatic read_burst(input logic [31:0] addr, input int beats, input int size,
                            input burst_e burst, output beat_t data[$], output resp_e resp,
                            output logic aborted);
    logic [S_ID_W-1:0] id;
    logic taken;
    s_r_t response;
    int beat;
    id      = S_ID_W'($urandom);
    resp    = RESP_OKAY;
    aborted = 1'b0;
    data.delete();
    @(posedge clk_i);
    while (read_lock && rst_ni) @(posedge clk_i);
    if (!rst_ni) begin
      aborted = 1'b1;
      return;
    end
    read_lock = 1'b1;

    random_gap(CH_AR);
    ar_q       <= '{id: id, addr: addr, len: 8'(beats - 1), size: 3'(size), burst: burst,
                    lock: 1'b0, cache: 4'b0011, prot: 3'b000};
    ar_valid_q <= 1'b1;
    do next_edge(CH_AR, taken); while (!taken && rst_ni);
    ar_valid_q <= 1'b0;

    beat = 0;
    while (beat < beats && rst_ni) begin
      random_gap(CH_R);
      r_ready_q <= 1'b1;
      @(negedge clk_i);
      taken    = rsp_i.r_valid;
      response = rsp_i.r;
      @(posedge clk_i);
      taken = taken && rst_ni;
      if (taken) begin
        if (response.id != id) report($sformatf("R id %0h, expected %0h", response.id, id));
        if (response.last != (beat == beats - 1)) begin
          report($sformatf("R last %0b on beat %0d of %0d", response.last, beat, beats));
        end
        if (response.resp > resp) resp = response.resp;
        data.push_back(response.data);
        beat++;
      end
    end
    r_ready_q <= 1'b0;
    if (!rst_ni) begin
      aborted = 1'b1;
      return;
    end
    read_lock = 1'b0;
  endtask

  // BYTE TRANSFERS
  // Full-width INCR bursts that stop at every 4 KiB boundary and at max_beats.
  task automatic write_bytes(input logic [31:0] addr, input logic [7:0] bytes[$],
                             input int max_beats, output resp_e resp, output logic aborted);
    int unsigned done;
    resp    = RESP_OKAY;
    aborted = 1'b0;
    done    = 0;
    while (done < bytes.size() && !aborted) begin
      logic [31:0] start;
      int beats;
      beat_t data[$];
      strb_t strb[$];
      resp_e burst_resp;
      start = addr + done;
      beats = 0;
      while (done < bytes.size() && beats < max_beats) begin
        beat_t word;
        strb_t lanes;
        logic [31:0] here;
        word  = '0;
        lanes = '0;
        here  = addr + done;
        for (int lane = int'(here % BEAT_BYTES); lane < BEAT_BYTES && done < bytes.size();
             lane++) begin
          word[8*lane+:8] = bytes[done];
          lanes[lane]     = 1'b1;
          done++;
        end
        data.push_back(word);
        strb.push_back(lanes);
        beats++;
        if ((addr + done) % 4096 == 0) break;
      end
      write_burst(start, beats, $clog2(BEAT_BYTES), BURST_INCR, data, strb, burst_resp,
                  aborted);
      if (burst_resp > resp) resp = burst_resp;
    end
  endtask

  task automatic read_bytes(input logic [31:0] addr, input int unsigned count,
                            input int max_beats, output logic [7:0] bytes[$],
                            output resp_e resp, output logic aborted);
    int unsigned done;
    resp    = RESP_OKAY;
    aborted = 1'b0;
    done    = 0;
    bytes.delete();
    while (done < count && !aborted) begin
      logic [31:0] start;
      logic [31:0] aligned;
      int beats;
      beat_t data[$];
      resp_e burst_resp;
      start   = addr + done;
      aligned = start & ~(BEAT_BYTES - 1);
      beats   = int'((count - done + (start - aligned) + BEAT_BYTES - 1) / BEAT_BYTES);
      if (beats > max_beats) beats = max_beats;
      if ((aligned % 4096) + beats * BEAT_BYTES > 4096) beats = int'((4096 - aligned % 4096)
                                                                   / BEAT_BYTES);
      read_burst(start, beats, $clog2(BEAT_BYTES), BURST_INCR, data, burst_resp, aborted);
      if (burst_resp > resp) resp = burst_resp;
      foreach (data[beat]) begin
        for (int lane = 0; lane < BEAT_BYTES; lane++) begin
          logic [31:0] here;
          here = aligned + beat * BEAT_BYTES + lane;
          if (here >= start && done < count) begin
            bytes.push_back(data[beat][8*lane+:8]);
            done++;
          end
        end
      end
    end
  endtask

  // PROTOCOL CHECK WITH A SHADOW MEMORY
  // Random bursts of every type and size into [base, base + span), each checked
  // against a shadow copy by reads of random type. Returns at traffic_stop.
  task automatic traffic(input logic [31:0] base, input int unsigned span, input int rounds);
    logic [7:0] shadow[logic [31:0]];
    logic [7:0] fill[$];
    resp_e resp;
    logic aborted;
    traffic_done = 1'b0;

    // known contents first
    for (int unsigned offset = 0; offset < span; offset++) fill.push_back(8'($urandom));
    write_bytes(base, fill, 16, resp, aborted);
    if (!aborted && resp != RESP_OKAY) report($sformatf("fill of %08h got %s", base, resp.name()));
    foreach (fill[offset]) shadow[base+offset] = fill[offset];

    for (int round = 0; (rounds == 0 || round < rounds) && !traffic_stop && !aborted; round++) begin
      logic [31:0] addr;
      int beats;
      int size;
      burst_e burst;
      beat_t data[$];
      strb_t strb[$];

      // random legal burst inside the window
      size  = $urandom % ($clog2(BEAT_BYTES) + 1);
      burst = burst_e'($urandom % 3);
      if (burst == BURST_WRAP) begin
        beats = 2 << ($urandom % 4);
      end else if (burst == BURST_FIXED) begin
        beats = 1 + $urandom % 16;
      end else begin
        beats = 1 + $urandom % 32;
      end
      if ((beats << size) > span) continue;
      addr = base + (($urandom % (span - (beats << size) + 1)) & ~((1 << size) - 1));
      if (burst == BURST_INCR) addr += $urandom % (1 << size);
      if ((addr & 32'hfff) + (beats << size) > 4096) continue;

      data.delete();
      strb.delete();
      for (int beat = 0; beat < beats; beat++) begin
        logic [31:0] here;
        strb_t lanes;
        here  = beat_address(addr, beat, size, burst, beats);
        lanes = beat_lanes(here, size) & strb_t'({$urandom, $urandom, $urandom, $urandom});
        data.push_back({$urandom, $urandom, $urandom, $urandom});
        strb.push_back(lanes);
      end
      write_burst(addr, beats, size, burst, data, strb, resp, aborted);
      if (aborted) break;
      if (resp != RESP_OKAY) report($sformatf("write %08h got %s", addr, resp.name()));
      for (int beat = 0; beat < beats; beat++) begin
        logic [31:0] here;
        here = beat_address(addr, beat, size, burst, beats) & ~(BEAT_BYTES - 1);
        for (int lane = 0; lane < BEAT_BYTES; lane++) begin
          if (strb[beat][lane]) shadow[here+lane] = data[beat][8*lane+:8];
        end
      end

      // read back with another random shape
      size  = $urandom % ($clog2(BEAT_BYTES) + 1);
      burst = burst_e'($urandom % 3);
      beats = (burst == BURST_WRAP) ? 2 << ($urandom % 4) : 1 + $urandom % 16;
      if ((beats << size) > span) continue;
      addr = base + (($urandom % (span - (beats << size) + 1)) & ~((1 << size) - 1));
      if ((addr & 32'hfff) + (beats << size) > 4096) continue;
      read_burst(addr, beats, size, burst, data, resp, aborted);
      if (aborted) break;
      if (resp != RESP_OKAY) report($sformatf("read %08h got %s", addr, resp.name()));
      foreach (data[beat]) begin
        logic [31:0] here;
        strb_t lanes;
        here  = beat_address(addr, beat, size, burst, beats);
        lanes = beat_lanes(here, size);
        here  = here & ~(BEAT_BYTES - 1);
        for (int lane = 0; lane < BEAT_BYTES; lane++) begin
          if (lanes[lane] && data[beat][8*lane+:8] !== shadow[here+lane]) begin
            report($sformatf("read %08h burst %s size %0d beat %0d: byte %08h is %02h, wrote %02h",
                             addr, burst.name(), size, beat, here + lane, data[beat][8*lane+:8],
                             shadow[here+lane]));
          end
        end
      end
    end
    traffic_done = 1'b1;
  endtask

  // PACED STREAM
  // Full 16-beat INCR write bursts of full beats into [base, base + span), one
  // W beat every `every` cycles at most, until traffic_stop. AW, W and B run
  // as independent loops, so the pacing is not broken by the response latency.
  task automatic stream(input logic [31:0] base, input int unsigned span, input int every);
    localparam int StreamBeats = 16;
    int unsigned bursts_out;
    int unsigned bursts_written;
    int unsigned bursts_done;
    logic taken;
    traffic_done   = 1'b0;
    bursts_out     = 0;
    bursts_written = 0;
    bursts_done    = 0;
    while (write_lock && rst_ni) @(posedge clk_i);
    write_lock = 1'b1;
    fork
      begin : stream_aw
        logic [31:0] offset;
        offset = 0;
        while (!traffic_stop && rst_ni) begin
          aw_q <= '{id: '0, addr: base + offset, len: 8'(StreamBeats - 1),
                    size: 3'($clog2(BEAT_BYTES)), burst: BURST_INCR, lock: 1'b0,
                    cache: 4'b0011, prot: 3'b000};
          aw_valid_q <= 1'b1;
          do next_edge(CH_AW, taken); while (!taken && rst_ni);
          bursts_out++;
          offset = (offset + StreamBeats * BEAT_BYTES) % span;

          // Valid drops only before a wait, never low and high in one time step.
          if (bursts_out > bursts_written + 1) begin
            aw_valid_q <= 1'b0;
            while (bursts_out > bursts_written + 1 && rst_ni) @(posedge clk_i);
          end
        end
        aw_valid_q <= 1'b0;
      end
      begin : stream_w
        while (rst_ni && (!traffic_stop || bursts_written < bursts_out)) begin
          if (bursts_written == bursts_out) begin
            w_valid_q <= 1'b0;
            @(posedge clk_i);
            continue;
          end
          for (int beat = 0; beat < StreamBeats && rst_ni; beat++) begin
            w_q <= '{data: {$urandom, $urandom, $urandom, $urandom}, strb: stream_strb,
                     last: beat == StreamBeats - 1};
            w_valid_q <= 1'b1;
            do next_edge(CH_W, taken); while (!taken && rst_ni);
            if (every > 1) begin
              w_valid_q <= 1'b0;
              repeat (every - 1) @(posedge clk_i);
            end
          end
          bursts_written++;
        end
        w_valid_q <= 1'b0;
      end
      begin : stream_b
        // The W branch writes the shared taken at the same rising edge, so B keeps its own.
        logic b_taken;
        b_ready_q <= 1'b1;
        while (rst_ni && (!traffic_stop || bursts_done < bursts_out)) begin
          @(negedge clk_i);
          b_taken = rsp_i.b_valid;
          if (b_taken && rsp_i.b.resp != RESP_OKAY) report($sformatf("stream B got %s", rsp_i.b.resp.name()));
          @(posedge clk_i);
          if (b_taken && rst_ni) bursts_done++;
        end
        b_ready_q <= 1'b0;
      end
    join
    write_lock   = 1'b0;
    traffic_done = 1'b1;
  endtask

  // BACK-TO-BACK FIXED BURSTS
  // FIXED bursts of beats of 2**size bytes, all with one data word, to one
  // address. The next AW is offered while the current burst's beats run, so W
  // stays valid from the first beat to the last and the slave sets the pace.
  task automatic fixed_bursts(input logic [31:0] addr, input int size, input beat_t data,
                              input int beats, input int bursts, output int accepted,
                              output resp_e resp, output logic aborted);
    int unsigned bursts_out;
    int unsigned bursts_written;
    int unsigned bursts_done;
    logic taken;
    accepted       = 0;
    resp           = RESP_OKAY;
    bursts_out     = 0;
    bursts_written = 0;
    bursts_done    = 0;
    @(posedge clk_i);
    while (write_lock && rst_ni) @(posedge clk_i);
    write_lock   = 1'b1;
    fixed_active = 1'b1;
    fixed_addr   = addr;
    fork
      begin : fixed_aw
        while (bursts_out < bursts && rst_ni) begin
          aw_q <= '{id: '0, addr: addr, len: 8'(beats - 1), size: 3'(size), burst: BURST_FIXED,
                    lock: 1'b0, cache: 4'b0011, prot: 3'b000};
          aw_valid_q <= 1'b1;
          do next_edge(CH_AW, taken); while (!taken && rst_ni);
          bursts_out++;
          if (bursts_out > bursts_written + 1 || bursts_out == bursts) begin
            aw_valid_q <= 1'b0;
            while (bursts_out > bursts_written + 1 && rst_ni) @(posedge clk_i);
          end
        end
        aw_valid_q <= 1'b0;
      end
      begin : fixed_w
        while (bursts_written < bursts && rst_ni) begin
          for (int beat = 0; beat < beats && rst_ni; beat++) begin
            w_q       <= '{data: data, strb: beat_lanes(addr, size), last: beat == beats - 1};
            w_valid_q <= 1'b1;
            do next_edge(CH_W, taken); while (!taken && rst_ni);
            accepted += int'(taken);
          end
          bursts_written++;
        end
        w_valid_q <= 1'b0;
      end
      begin : fixed_b
        logic b_taken;
        b_ready_q <= 1'b1;
        while (bursts_done < bursts && rst_ni) begin
          @(negedge clk_i);
          b_taken = rsp_i.b_valid;
          if (b_taken && rsp_i.b.resp > resp) resp = rsp_i.b.resp;
          @(posedge clk_i);
          if (b_taken && rst_ni) bursts_done++;
        end
        b_ready_q <= 1'b0;
      end
    join
    aborted      = !rst_ni;
    fixed_active = 1'b0;
    write_lock   = 1'b0;
  endtask

endmodule
