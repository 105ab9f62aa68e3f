// Test plan cover points, sampled from the ports and the trace signals.
module tb_cover
  import sy_pkg::*;
  import sy_axi_pkg::*;
#(
  parameter int unsigned ISSUE_W     = 4,
  parameter int unsigned VLEN        = 128,
  parameter int unsigned ITCM_BYTES  = 32768,
  parameter int unsigned DTCM_BYTES  = 65536,
  parameter int unsigned DTCM_BANKS  = 8,
  parameter int unsigned DTCM_BANK_W = 32
) (
  input logic         clk_i,
  input logic         rst_ni,
  input logic         exc_valid_i,
  input logic [3:0]   exc_cause_i,
  input s_req_t       s_req_i,
  input s_rsp_t       s_rsp_i
);

  localparam int unsigned VBYTES = VLEN / 8;
  localparam int unsigned BANK_BYTES = DTCM_BANK_W / 8;
  localparam int unsigned OFF_W = $clog2(BANK_BYTES);
  localparam int unsigned SEL_W = $clog2(DTCM_BANKS);
  localparam int unsigned BEAT_WORDS = DMA_DATA_W / DTCM_BANK_W;
  localparam int unsigned BEAT_SEL_W = $clog2(BEAT_WORDS);
  localparam int unsigned GROUP_W = SEL_W - BEAT_SEL_W;
  localparam int unsigned NMI_ID = 16;

  // ENCODING FIELDS
  typedef enum int {
    CL_SALU, CL_CTL, CL_SLS, CL_VALU, CL_VMAC, CL_VLS
  } op_class_e;

  typedef enum int {
    GUARD_NONE, GUARD_TRUE, GUARD_COMPLEMENT, GUARD_NEW
  } guard_e;

  typedef enum int {
    NEW_GUARD, NEW_SCALAR, NEW_VECTOR
  } new_use_e;

  typedef enum int {
    AT_ORDINARY, AT_LOOP_END, AT_INNER_LAST, AT_OUTER_LAST, AT_AFTER_SYNC
  } boundary_e;

  function automatic op_class_e class_of(input logic [31:0] op);
    case (op[24:22])
      3'd0, 3'd1: return CL_SALU;
      3'd2:       return CL_CTL;
      3'd3:       return CL_SLS;
      3'd4, 3'd5: return CL_VALU;
      3'd6:       return CL_VMAC;
      default:    return CL_VLS;
    endcase
  endfunction

  function automatic guard_e guard_of(input logic [31:0] op);
    if (!op[29]) return GUARD_NONE;
    if (op[30]) return GUARD_NEW;
    return op[28] ? GUARD_COMPLEMENT : GUARD_TRUE;
  endfunction

  // Element type of a typed VALU op, or -1
  function automatic int valu_type(input logic [31:0] op);
    case ({op[24:22], op[21:19]})
      {3'd4, 3'd0}, {3'd4, 3'd4}, {3'd5, 3'd2}: return int'(op[6:5]);
      {3'd4, 3'd1}, {3'd4, 3'd5}, {3'd5, 3'd1}: return int'(op[4:3]);
      {3'd4, 3'd2}, {3'd4, 3'd3}:               return int'(op[5:4]);
      default:                                  return -1;
    endcase
  endfunction

  // Row of the VALU table: VARITH to VCMPS as 0 to 5, VBCST 6, VSHUF 7
  function automatic int valu_row(input logic [31:0] op);
    if (op[24:22] == 3'd4) return int'(op[21:19]);
    return (op[21:19] == 3'd1) ? 6 : 7;
  endfunction

  // SALU destination: 1 scalar register, 2 predicate, with its index
  function automatic int salu_dest(input logic [31:0] op, output int index);
    index = 0;
    if (op[24:22] == 3'd0) begin
      if (op[21]) begin
        index = int'(op[20:16]);
        return 1;
      end
      case (op[21:19])
        3'd0: begin
          index = int'(op[18:14]);
          return 1;
        end
        3'd1, 3'd2: begin
          index = int'(op[18:16]);
          return 2;
        end
        default: return 0;
      endcase
    end
    if (op[24:22] == 3'd1) begin
      if (op[21]) begin
        index = int'(op[20:16]);
        return 1;
      end
      if (op[21:19] == 3'd3) begin
        index = int'(op[18:16]);
        return 2;
      end
      index = int'(op[18:14]);
      return 1;
    end
    return 0;
  endfunction

  // Scalar .new source: 1 and the register when the op reads one
  function automatic logic new_source(input logic [31:0] op, output int register);
    register = 0;
    case ({op[24:22], op[21:19]})
      {3'd3, 3'd1}: begin
        register = int'(op[18:14]);
        return op[6];
      end
      {3'd2, 3'd1}: begin
        register = int'(op[13:9]);
        return op[15];
      end
      {3'd4, 3'd1}, {3'd4, 3'd5}, {3'd5, 3'd1}, {3'd6, 3'd1}: begin
        register = int'(op[10:6]);
        return op[5];
      end
      {3'd5, 3'd3}, {3'd6, 3'd2}: begin
        register = int'(op[5:1]);
        return op[0];
      end
      default: return 1'b0;
    endcase
  endfunction

  // SHADOW STATE
  // Registers and predicates follow the trace writes. A packet is sampled
  // before the writes of its own commit cycle are applied.
  logic [31:0] sreg[NUM_SREGS];
  logic [NUM_PREDS-1:0] pred;
  logic [31:0] loop_start[2];
  logic [31:0] loop_end[2];
  logic        loop_active[2];
  logic [31:0] last_pc;
  logic        last_valid;
  logic        last_sync;
  logic        vq_full_seen;

  // Packets are classified from the op words that ran, which the trace
  // carries, so a copy that fetch kept across an ITCM rewrite counts as what
  // it was. Words past the last op are undefined, so the scan stops there.
  function automatic logic [31:0] committed_op(input int slot);
    return tb_top.dut.trc_commit_ops[slot];
  endfunction

  function automatic logic passes(input logic [31:0] op);
    return !op[29] || (pred[op[27:25]] ^ op[28]);
  endfunction

  // SAMPLED VALUES
  op_class_e cover_class;
  guard_e    cover_guard;
  int        cover_valu_row;
  int        cover_type;
  int        cover_mac_op;
  new_use_e  cover_new_use;
  logic      cover_producer_passes;
  int        cover_irq_id;
  boundary_e cover_boundary;
  int        cover_cause;
  logic      cover_write;
  burst_e    cover_burst;
  logic      cover_strided;
  logic      cover_unaligned;
  logic      cover_wraps;

  // COVERGROUPS
  covergroup guard_cg;
    op_class: coverpoint cover_class {
      bins salu = {CL_SALU};
      bins ctl  = {CL_CTL};
      bins sls  = {CL_SLS};
      bins valu = {CL_VALU};
      bins vmac = {CL_VMAC};
      bins vls  = {CL_VLS};
    }
    guard: coverpoint cover_guard {
      bins none       = {GUARD_NONE};
      bins true_form  = {GUARD_TRUE};
      bins complement = {GUARD_COMPLEMENT};
      bins new_form   = {GUARD_NEW};
    }
    class_x_guard: cross op_class, guard;
  endgroup

  covergroup valu_type_cg;
    valu_op: coverpoint cover_valu_row {
      bins varith  = {0};
      bins variths = {1};
      bins vshi    = {2};
      bins vshr    = {3};
      bins vcmp    = {4};
      bins vcmps   = {5};
      bins vbcst   = {6};
      bins vshuf   = {7};
    }
    element: coverpoint cover_type {
      bins int8   = {0};
      bins int16  = {1};
      bins int32  = {2};
      bins cint16 = {3};
    }
    op_x_type: cross valu_op, element;
  endgroup

  // The MAC op fixes the element type: int16, int8 for VDOT8, complex int16 for VCMUL.
  covergroup mac_type_cg;
    mac_op: coverpoint cover_mac_op {
      bins vmac_int16   = {0};
      bins vmacs_int16  = {1};
      bins vmacb_int16  = {2};
      bins vdot8_int8   = {3};
      bins vcmul_cint16 = {4};
      bins vmova        = {5};
      bins vaccr        = {6};
    }
  endgroup

  covergroup dotnew_cg;
    consumer: coverpoint cover_new_use {
      bins guard  = {NEW_GUARD};
      bins scalar = {NEW_SCALAR};
      bins vector = {NEW_VECTOR};
    }
    producer: coverpoint cover_producer_passes {
      bins predicated_off = {1'b0};
      bins passing        = {1'b1};
    }
    consumer_x_producer: cross consumer, producer;
  endgroup

  covergroup irq_cg;
    source: coverpoint cover_irq_id {
      bins irq0  = {0};
      bins irq1  = {1};
      bins irq2  = {2};
      bins irq3  = {3};
      bins irq4  = {4};
      bins irq5  = {5};
      bins irq6  = {6};
      bins irq7  = {7};
      bins irq8  = {8};
      bins irq9  = {9};
      bins irq10 = {10};
      bins irq11 = {11};
      bins irq12 = {12};
      bins irq13 = {13};
      bins irq14 = {14};
      bins irq15 = {15};
      bins nmi   = {NMI_ID};
    }
    boundary: coverpoint cover_boundary {
      bins ordinary   = {AT_ORDINARY};
      bins loop_end   = {AT_LOOP_END};
      bins inner_last = {AT_INNER_LAST};
      bins outer_last = {AT_OUTER_LAST};
      bins after_sync = {AT_AFTER_SYNC};
    }
    source_x_boundary: cross source, boundary;
  endgroup

  covergroup exception_cg;
    cause: coverpoint cover_cause {
      bins illegal_packet  = {1};
      bins write_collision = {2};
      bins misaligned      = {3};
      bins bus_error       = {4};
      bins loop_overflow   = {5};
      bins double_fault    = {15};
    }
  endgroup

  covergroup dma_burst_cg;
    direction: coverpoint cover_write {
      bins read  = {1'b0};
      bins write = {1'b1};
    }
    burst: coverpoint cover_burst {
      bins fixed = {BURST_FIXED};
      bins incr  = {BURST_INCR};
      bins wrap  = {BURST_WRAP};
    }
    direction_x_burst: cross direction, burst;
  endgroup

  // Unaligned means not starting on a DTCM bank word.
  covergroup vls_cg;
    form: coverpoint cover_strided {
      bins contiguous = {1'b0};
      bins strided    = {1'b1};
    }
    alignment: coverpoint cover_unaligned {
      bins aligned   = {1'b0};
      bins unaligned = {1'b1};
    }
    top: coverpoint cover_wraps {
      bins in_range = {1'b0};
      bins wraps  = {1'b1};
    }
    form_x_alignment: cross form, alignment;
    form_x_top: cross form, top;
  endgroup

  guard_cg     guard_cov = new;
  valu_type_cg valu_type_cov = new;
  mac_type_cg  mac_type_cov = new;
  dotnew_cg    dotnew_cov = new;
  irq_cg       irq_cov = new;
  exception_cg exception_cov = new;
  dma_burst_cg dma_burst_cov = new;
  vls_cg       vls_cov = new;

  // PACKET SAMPLING
  function automatic void sample_vls(input logic [31:0] op);
    longint base;
    longint stride;
    longint first;
    longint last;
    int     size;
    int     elements;
    base = longint'(sreg[op[14:10]]);
    size = 1 << op[9:8];
    cover_strided = (op[21:19] == 3'd2) || (op[21:19] == 3'd3);
    if (cover_strided) begin
      stride   = longint'(signed'(sreg[op[4:0]]));
      elements = VBYTES / size;
      first    = base;
      last     = base + stride * (elements - 1);
      if (last < first) begin
        first = last;
        last  = base;
      end
      last = last + size - 1;
    end else begin
      if (!op[7]) begin
        base = base + (op[21:19] == 3'd4 ? longint'(signed'(op[3:0])) : longint'(signed'(op[6:0])))
               * size;
      end
      first = base;
      last  = base + VBYTES - 1;
    end
    cover_unaligned = (base % BANK_BYTES) != 0;
    cover_wraps = (first < 0) || (first / DTCM_BYTES != last / DTCM_BYTES);
    vls_cov.sample();
  endfunction

  function automatic void sample_packet(input logic [31:0] pc);
    logic [31:0] ops[$];
    logic [31:0] op;
    int          register;
    int          kind;
    int          index;
    logic        found;
    logic        passing;
    ops.delete();
    for (int slot = 0; slot < ISSUE_W; slot++) begin
      op = committed_op(slot);
      ops.push_back(op);
      if (!op[31]) break;
    end
    last_sync = 1'b0;
    foreach (ops[slot]) begin
      op = ops[slot];
      cover_class = class_of(op);
      cover_guard = guard_of(op);
      guard_cov.sample();

      if (valu_type(op) >= 0) begin
        cover_valu_row = valu_row(op);
        cover_type = valu_type(op);
        valu_type_cov.sample();
      end
      if (op[24:22] == 3'd6) begin
        cover_mac_op = int'(op[21:19]);
        mac_type_cov.sample();
      end
      if (op[24:22] == 3'd7 && passes(op)) sample_vls(op);
      if (op[24:22] == 3'd2 && op[21:19] == 3'd5) last_sync = 1'b1;

      // loop setups
      if (op[24:22] == 3'd2 && (op[21:19] == 3'd2 || op[21:19] == 3'd3) && passes(op)) begin
        index = int'(op[18]);
        if (op[21:19] == 3'd2) begin
          loop_start[index] = pc + 4 * op[12:8];
          loop_end[index]   = loop_start[index] + 4 * op[7:0];
        end else begin
          loop_start[index] = pc + 4 * op[10:7];
          loop_end[index]   = loop_start[index] + 4 * op[6:0];
        end
        loop_active[index] = 1'b1;
      end

      // .new uses and their producers
      for (int use_kind = 0; use_kind < 2; use_kind++) begin
        if (use_kind == 0) begin
          found = op[29] && op[30];
          register = int'(op[27:25]);
          cover_new_use = NEW_GUARD;
        end else begin
          found = new_source(op, register);
          cover_new_use = (op[24:22] >= 3'd4) ? NEW_VECTOR : NEW_SCALAR;
        end
        if (!found) continue;
        passing = 1'b0;
        foreach (ops[other]) begin
          kind = salu_dest(ops[other], index);
          if (kind == (use_kind == 0 ? 2 : 1) && index == register && passes(ops[other])) begin
            passing = 1'b1;
          end
        end
        cover_producer_passes = passing;
        dotnew_cov.sample();
      end
    end
  endfunction

  function automatic boundary_e boundary_before(input logic [31:0] return_pc);
    if (!last_valid) return AT_ORDINARY;
    for (int index = 0; index < 2; index++) begin
      if (loop_active[index] && last_pc == loop_end[index]) begin
        if (return_pc == loop_start[index]) return AT_LOOP_END;
        return index == 0 ? AT_INNER_LAST : AT_OUTER_LAST;
      end
    end
    if (last_sync) return AT_AFTER_SYNC;
    return AT_ORDINARY;
  endfunction

  // A loop whose end packet is not followed by its start has fallen through.
  function automatic void follow_loops(input logic [31:0] next_pc);
    if (!last_valid) return;
    for (int index = 0; index < 2; index++) begin
      if (loop_active[index] && last_pc == loop_end[index] && next_pc != loop_start[index]) begin
        loop_active[index] = 1'b0;
      end
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (sreg[index]) sreg[index] = '0;
      pred        = '0;
      loop_active = '{default: 1'b0};
      loop_start  = '{default: '0};
      loop_end    = '{default: '0};
      last_valid  = 1'b0;
      last_sync   = 1'b0;
      last_pc     = '0;
    end else begin
      if (tb_top.dut.trc_irq_valid) begin
        cover_irq_id = int'(tb_top.dut.trc_irq_id);
        cover_boundary = boundary_before(tb_top.dut.trc_irq_pc);
        irq_cov.sample();
        follow_loops(tb_top.dut.trc_irq_pc);
        last_valid = 1'b0;
      end
      if (tb_top.dut.trc_exc_valid) begin
        cover_cause = int'(tb_top.dut.trc_exc_cause);
        exception_cov.sample();
        last_valid = 1'b0;
      end
      if (tb_top.dut.trc_commit_valid) begin
        follow_loops(tb_top.dut.trc_commit_pc);
        sample_packet(tb_top.dut.trc_commit_pc);
        last_pc = tb_top.dut.trc_commit_pc;
        last_valid = 1'b1;
      end

      // writes of this cycle
      for (int port = 0; port < $size(tb_top.dut.trc_sreg_wr); port++) begin
        if (tb_top.dut.trc_sreg_wr[port].we) begin
          sreg[tb_top.dut.trc_sreg_wr[port].addr] = tb_top.dut.trc_sreg_wr[port].data;
        end
      end
      for (int port = 0; port < $size(tb_top.dut.trc_pred_wr); port++) begin
        for (int index = 0; index < NUM_PREDS; index++) begin
          if (tb_top.dut.trc_pred_wr[port].we[index]) pred[index] = tb_top.dut.trc_pred_wr[port].data[index];
        end
      end
      if (tb_top.dut.trc_creg_we) begin
        case (tb_top.dut.trc_creg_idx)
          6'd10: loop_start[0] = tb_top.dut.trc_creg_data;
          6'd11: loop_end[0] = tb_top.dut.trc_creg_data;
          6'd13: loop_start[1] = tb_top.dut.trc_creg_data;
          6'd14: loop_end[1] = tb_top.dut.trc_creg_data;
          default: ;
        endcase
      end
    end
  end

  // DOUBLE FAULT AND DMA BURSTS
  always @(posedge clk_i) begin
    if (rst_ni && exc_valid_i && exc_cause_i == 4'd15) begin
      cover_cause = 15;
      exception_cov.sample();
    end
    if (rst_ni && s_req_i.aw_valid && s_rsp_i.aw_ready) begin
      cover_write = 1'b1;
      cover_burst = s_req_i.aw.burst;
      dma_burst_cov.sample();
    end
    if (rst_ni && s_req_i.ar_valid && s_rsp_i.ar_ready) begin
      cover_write = 1'b0;
      cover_burst = s_req_i.ar.burst;
      dma_burst_cov.sample();
    end
  end

  // FULL VECTOR QUEUE WITH SYNC
  // The queue is full at some cycle between two commits, and the second packet holds a SYNC.
  logic vq_full;
  logic sync_after_full;
  assign vq_full = tb_top.dut.u_vq.full_o;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_after_full <= 1'b0;
      vq_full_seen    <= 1'b0;
    end else begin
      sync_after_full <= 1'b0;
      if (tb_top.dut.trc_commit_valid) begin
        for (int slot = 0; slot < ISSUE_W; slot++) begin
          logic [31:0] op;
          op = committed_op(slot);
          if (op[24:22] == 3'd2 && op[21:19] == 3'd5 && vq_full_seen) sync_after_full <= 1'b1;
          if (!op[31]) break;
        end
        vq_full_seen <= vq_full;
      end else if (vq_full) begin
        vq_full_seen <= 1'b1;
      end
    end
  end

  vq_full_sync: cover property (@(posedge clk_i) disable iff (!rst_ni) sync_after_full);

  // BANK CONFLICTS
  // Requesters that want one DTCM bank in the same cycle. A DMA beat wants
  // the bank of every bank word that has a strobe.
  logic [DTCM_BANKS-1:0] scalar_banks;
  logic [DTCM_BANKS-1:0] vector_banks;
  logic [DTCM_BANKS-1:0] dma_write_banks;
  logic [DTCM_BANKS-1:0] dma_read_banks;

  function automatic logic [DTCM_BANKS-1:0] beat_banks(input dma_req_t request);
    logic [DTCM_BANKS-1:0] banks;
    int group;
    banks = '0;
    group = int'(request.addr[OFF_W+BEAT_SEL_W+:GROUP_W]);
    if (request.req) begin
      for (int word = 0; word < BEAT_WORDS; word++) begin
        if (request.be[word*BANK_BYTES+:BANK_BYTES] != '0) banks[group*BEAT_WORDS+word] = 1'b1;
      end
    end
    return banks;
  endfunction

  always_comb begin
    scalar_banks = '0;
    if (tb_top.dut.u_dtcm.s_req_i.req) scalar_banks[tb_top.dut.u_dtcm.s_req_i.addr[OFF_W+:SEL_W]] = 1'b1;
    vector_banks    = tb_top.dut.u_dtcm.v_req_i;
    dma_write_banks = beat_banks(tb_top.dut.u_dtcm.dma_wr_req_i);
    dma_read_banks  = beat_banks(tb_top.dut.u_dtcm.dma_rd_req_i);
  end

  bank_scalar_vector: cover property (@(posedge clk_i) disable iff (!rst_ni)
    (scalar_banks & vector_banks) != '0);
  bank_scalar_dma_write: cover property (@(posedge clk_i) disable iff (!rst_ni)
    (scalar_banks & dma_write_banks) != '0);
  bank_scalar_dma_read: cover property (@(posedge clk_i) disable iff (!rst_ni)
    (scalar_banks & dma_read_banks) != '0);
  bank_vector_dma_write: cover property (@(posedge clk_i) disable iff (!rst_ni)
    (vector_banks & dma_write_banks) != '0);
  bank_vector_dma_read: cover property (@(posedge clk_i) disable iff (!rst_ni)
    (vector_banks & dma_read_banks) != '0);
  bank_dma_write_dma_read: cover property (@(posedge clk_i) disable iff (!rst_ni)
    (dma_write_banks & dma_read_banks) != '0);

endmodule

bind tb_top tb_cover #(
  .ISSUE_W    (ISSUE_W),
  .VLEN       (VLEN),
  .ITCM_BYTES (ITCM_BYTES),
  .DTCM_BYTES (DTCM_BYTES),
  .DTCM_BANKS (DTCM_BANKS),
  .DTCM_BANK_W(DTCM_BANK_W)
) cover_points (
  .clk_i      (clk),
  .rst_ni     (rst_n),
  .exc_valid_i(exc_valid),
  .exc_cause_i(exc_cause),
  .s_req_i    (s_axi_req),
  .s_rsp_i    (s_axi_rsp)
);
