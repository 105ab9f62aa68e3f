// Vector queue holding whole vector packets between commit and vector issue.
`include "sy_assert.svh"

module sy_vq
  import sy_pkg::*;
#(
    parameter int unsigned VQ_DEPTH = 8,
    localparam int unsigned CNT_W = $clog2(VQ_DEPTH + 1),
    localparam int unsigned PTR_W = (VQ_DEPTH > 1) ? $clog2(VQ_DEPTH) : 1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      push_i,
    input  vq_entry_t                 entry_i,
    output logic                      full_o,
    output logic      [    CNT_W-1:0] free_o,
    output vq_entry_t                 head_o,
    output logic                      head_valid_o,
    input  logic                      pop_i,
    output logic      [NUM_VREGS-1:0] pend_mask_o,
    output logic                      mem_pend_o,
    output logic                      empty_o
);

  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(VQ_DEPTH - 1);
  localparam logic [CNT_W-1:0] DEPTH_CNT = CNT_W'(VQ_DEPTH);

  // STORAGE
  // Entries are plain flops with one write enable each, so that synthesis
  // never turns the array into a memory with a single read port.
  vq_entry_t                entry_q  [VQ_DEPTH];
  logic      [VQ_DEPTH-1:0] valid_q;
  logic      [   PTR_W-1:0] wr_ptr_q;
  logic      [   PTR_W-1:0] rd_ptr_q;
  logic      [   CNT_W-1:0] count_q;

  logic                     push;
  logic                     pop;

  assign push = push_i && !full_o;
  assign pop  = pop_i && head_valid_o;

  for (genvar i = 0; i < VQ_DEPTH; i++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (push && wr_ptr_q == PTR_W'(i)) begin
        entry_q[i] <= entry_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[i] <= 1'b0;
      end else if (push && wr_ptr_q == PTR_W'(i)) begin
        valid_q[i] <= 1'b1;
      end else if (pop && rd_ptr_q == PTR_W'(i)) begin
        valid_q[i] <= 1'b0;
      end
    end
  end

  // POINTERS
  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == LAST_PTR) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // STATUS
  assign full_o       = count_q == DEPTH_CNT;
  assign empty_o      = count_q == '0;
  assign free_o       = DEPTH_CNT - count_q;
  assign head_valid_o = !empty_o;

  // An indexed read would reach past the array when VQ_DEPTH is no power of
  // two, so the head is selected by comparing the pointer with every slot.
  always_comb begin
    head_o = entry_q[0];
    for (int i = 1; i < VQ_DEPTH; i++) begin
      if (rd_ptr_q == PTR_W'(i)) begin
        head_o = entry_q[i];
      end
    end
  end

  // PENDING WRITES AND MEMORY ACCESSES
  always_comb begin
    pend_mask_o = '0;
    mem_pend_o  = 1'b0;
    for (int i = 0; i < VQ_DEPTH; i++) begin
      if (valid_q[i]) begin
        pend_mask_o = pend_mask_o | entry_q[i].dst;
        mem_pend_o  = mem_pend_o | entry_q[i].mem;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // REFERENCE QUEUE
  // Every accepted push is copied into the reference slot of its push count,
  // and every pop must return the copy of its pop count, so an entry that is
  // lost, popped twice or overtaken fails PopReturnsOldest. The checks are
  // single expressions, so the prover takes them as they are, and the slot
  // checks below them are what closes its induction.
  logic      [PTR_W-1:0] ref_wr_q;
  logic      [PTR_W-1:0] ref_rd_q;
  logic      [CNT_W-1:0] ref_count_q;  // pushed and not yet popped
  vq_entry_t             ref_entry_q [VQ_DEPTH];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_wr_q    <= '0;
      ref_rd_q    <= '0;
      ref_count_q <= '0;
    end else begin
      if (push) begin
        ref_wr_q <= (ref_wr_q == LAST_PTR) ? '0 : ref_wr_q + 1'b1;
      end
      if (pop) begin
        ref_rd_q <= (ref_rd_q == LAST_PTR) ? '0 : ref_rd_q + 1'b1;
      end
      ref_count_q <= ref_count_q + CNT_W'(push) - CNT_W'(pop);
    end
  end

  for (genvar i = 0; i < VQ_DEPTH; i++) begin : g_ref_entry
    always_ff @(posedge clk_i) begin
      if (push && ref_wr_q == PTR_W'(i)) begin
        ref_entry_q[i] <= entry_i;
      end
    end
  end

  vq_entry_t ref_head;

  always_comb begin
    ref_head = ref_entry_q[0];
    for (int i = 1; i < VQ_DEPTH; i++) begin
      if (ref_rd_q == PTR_W'(i)) begin
        ref_head = ref_entry_q[i];
      end
    end
  end

  // port checks
  PopReturnsOldest : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !pop || head_o == ref_head)
    else $error("%m: PopReturnsOldest");

  NoPopWithoutPush : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !pop || ref_count_q != '0)
    else $error("%m: NoPopWithoutPush");

  HeadOffered : assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid_o == (ref_count_q != '0))
    else $error("%m: HeadOffered");

  FullOnlyWhenFull : assert property (@(posedge clk_i) disable iff (!rst_ni)
      full_o == (ref_count_q == DEPTH_CNT))
    else $error("%m: FullOnlyWhenFull");

  // slot checks
  ReadPointerMatches : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_ptr_q == ref_rd_q && count_q == ref_count_q)
    else $error("%m: ReadPointerMatches");

  WritePointerMatches : assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_ptr_q == ref_wr_q)
    else $error("%m: WritePointerMatches");

  localparam logic [PTR_W:0] DEPTH_END = (PTR_W + 1)'(VQ_DEPTH);

  logic [PTR_W:0] ref_end;  // read pointer plus count, before the wrap

  assign ref_end = (PTR_W + 1)'(ref_rd_q) + (PTR_W + 1)'(ref_count_q);

  ReferenceEndsAtWrite : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (PTR_W + 1)'(ref_wr_q) == ((ref_end >= DEPTH_END) ? ref_end - DEPTH_END : ref_end))
    else $error("%m: ReferenceEndsAtWrite");

  // Pointer ranges and slot distances compare against constants that some
  // depths make trivially true.
  /* verilator lint_off CMPCONST */
  ReferenceInRange : assert property (@(posedge clk_i) disable iff (!rst_ni)
      ref_count_q <= DEPTH_CNT && ref_rd_q <= LAST_PTR && ref_wr_q <= LAST_PTR)
    else $error("%m: ReferenceInRange");

  for (genvar i = 0; i < VQ_DEPTH; i++) begin : g_slot_check
    logic [PTR_W:0] ahead;  // entries between the head and this slot
    logic           held;
    vq_entry_t      stored;
    vq_entry_t      expected;

    assign ahead = (PTR_W'(i) >= rd_ptr_q) ? (PTR_W + 1)'(i) - rd_ptr_q :
        (PTR_W + 1)'(i + VQ_DEPTH) - rd_ptr_q;
    assign held = (PTR_W + 1)'(count_q) > ahead;
    assign stored = entry_q[i];
    assign expected = ref_entry_q[i];

    SlotValidInWindow : assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[i] == held)
      else $error("%m: SlotValidInWindow");

    SlotHoldsReference : assert property (@(posedge clk_i) disable iff (!rst_ni)
        !held || stored == expected)
      else $error("%m: SlotHoldsReference");
  end
  /* verilator lint_on CMPCONST */

  // Sequences and checks the prover does not take run in simulation only.
`ifndef FORMAL
  `SY_ASSERT_NEVER(PushWhenFull, push_i && full_o)
  `SY_ASSERT_NEVER(PopWhenEmpty, pop_i && !head_valid_o)
  `SY_ASSERT(CountInRange, count_q <= DEPTH_CNT)
  `SY_ASSERT(CountMatchesValid, CNT_W'($countones(valid_q)) == count_q)
  `SY_ASSERT(HeadSlotValid, empty_o || valid_q[rd_ptr_q])
  `SY_ASSERT(WriteSlotFree, full_o || !valid_q[wr_ptr_q])
  `SY_ASSERT_KNOWN(ControlKnown, {full_o, empty_o, head_valid_o, free_o, mem_pend_o})

  // verilog_format: off
  OccupancyStep : assert property (@(posedge clk_i) disable iff (!rst_ni)
      $past(rst_ni) |-> count_q == $past(count_q) + CNT_W'($past(push)) - CNT_W'($past(pop)))
    else $error("%m: OccupancyStep");

  PushedEntryStored : assert property (@(posedge clk_i) disable iff (!rst_ni)
      push |=> entry_q[$past(wr_ptr_q)] == $past(entry_i))
    else $error("%m: PushedEntryStored");

  HeadHeldUntilPop : assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid_o && !pop |=> head_valid_o && head_o == $past(head_o))
    else $error("%m: HeadHeldUntilPop");
  // verilog_format: on
`endif

  `SY_COVER(Filled, full_o)
  `SY_COVER(PushPopAtOnce, push && pop)
  `SY_COVER(WrapAround, push && wr_ptr_q == LAST_PTR)
`endif

endmodule
