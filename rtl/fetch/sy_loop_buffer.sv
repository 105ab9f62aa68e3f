// Loop buffer of 32 captured packets in flops, read in the same cycle.
`include "sy_assert.svh"

module sy_loop_buffer
  import sy_pkg::*;
#(
    parameter  int unsigned ISSUE_W = 4,
    parameter  int unsigned TAG_W   = 13,
    localparam int unsigned CNT_W   = $clog2(ISSUE_W + 1),
    localparam int unsigned OFF_W   = $clog2(ISSUE_W),
    localparam int unsigned LINE_AW = TAG_W - OFF_W
) (
    input logic clk_i,
    input logic rst_ni,
    input logic inval_i,  // drop every entry, wins over a write to the array
    input logic [LINE_AW-1:0] dma_line_i,  // ITCM line of the DMA request
    output logic dma_hit_o,  // that line holds a captured packet
    // capture
    input logic write_i,
    input logic [LOOP_SLOT_W-1:0] write_slot_i,
    input op_t [ISSUE_W-1:0] write_ops_i,
    input logic [CNT_W-1:0] write_count_i,
    input logic write_long_i,
    input logic [TAG_W-1:0] write_tag_i,  // word address of the packet
    // packet read
    input logic [LOOP_SLOT_W-1:0] read_slot_i,
    output logic read_valid_o,
    output op_t [ISSUE_W-1:0] read_ops_o,
    output logic [CNT_W-1:0] read_count_o,
    output logic read_long_o,
    output logic [TAG_W-1:0] read_tag_o,
    // tag read of a second slot
    input logic [LOOP_SLOT_W-1:0] peek_slot_i,
    output logic peek_valid_o,
    output logic [TAG_W-1:0] peek_tag_o,
    // fixed reads of slots 0 and 1, where a fresh region starts
    output logic first_valid_o,
    output op_t [ISSUE_W-1:0] first_ops_o,
    output logic [CNT_W-1:0] first_count_o,
    output logic first_long_o,
    output logic [TAG_W-1:0] first_tag_o,
    output logic first_peek_valid_o,
    output logic [TAG_W-1:0] first_peek_tag_o
);

  typedef struct packed {
    op_t [ISSUE_W-1:0] ops;
    logic [CNT_W-1:0]  count;
    logic              long_chain;
    logic [TAG_W-1:0]  tag;
  } entry_t;

  entry_t [LOOP_SLOTS-1:0] entry_q;
  logic   [LOOP_SLOTS-1:0] valid_q;
  logic   [LOOP_SLOTS-1:0] cross_q;  // the packet runs into the next line
  entry_t                  write_entry;
  logic                    write_en;
  entry_t                  read_entry;

  assign write_entry = '{
          ops: write_ops_i,
          count: write_count_i,
          long_chain: write_long_i,
          tag: write_tag_i
      };
  assign write_en = write_i && !inval_i;

  logic write_cross;

  assign write_cross = (CNT_W + 1)'(write_tag_i[OFF_W-1:0]) + (CNT_W + 1)'(write_count_i) >
                       (CNT_W + 1)'(ISSUE_W);

  // STORAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (inval_i) begin
      valid_q <= '0;
    end else if (write_en) begin
      valid_q[write_slot_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_en) begin
      entry_q[write_slot_i] <= write_entry;
      cross_q[write_slot_i] <= write_cross;
    end
  end

  // READ WITH PASS-THROUGH
  // The entry written in this cycle is forwarded, so a one-packet body can
  // repeat from the buffer in the cycle right after its capture.
  always_comb begin
    if (write_i && write_slot_i == read_slot_i) begin
      read_entry   = write_entry;
      read_valid_o = 1'b1;
    end else begin
      read_entry   = entry_q[read_slot_i];
      read_valid_o = valid_q[read_slot_i];
    end
  end

  assign read_ops_o   = read_entry.ops;
  assign read_count_o = read_entry.count;
  assign read_long_o  = read_entry.long_chain;
  assign read_tag_o   = read_entry.tag;

  always_comb begin
    if (write_i && write_slot_i == peek_slot_i) begin
      peek_valid_o = 1'b1;
      peek_tag_o   = write_tag_i;
    end else begin
      peek_valid_o = valid_q[peek_slot_i];
      peek_tag_o   = entry_q[peek_slot_i].tag;
    end
  end

  // FIRST SLOTS
  entry_t first_entry;

  always_comb begin
    if (write_i && write_slot_i == '0) begin
      first_entry   = write_entry;
      first_valid_o = 1'b1;
    end else begin
      first_entry   = entry_q[0];
      first_valid_o = valid_q[0];
    end
  end

  assign first_ops_o   = first_entry.ops;
  assign first_count_o = first_entry.count;
  assign first_long_o  = first_entry.long_chain;
  assign first_tag_o   = first_entry.tag;

  always_comb begin
    if (write_i && write_slot_i == LOOP_SLOT_W'(1)) begin
      first_peek_valid_o = 1'b1;
      first_peek_tag_o   = write_tag_i;
    end else begin
      first_peek_valid_o = valid_q[1];
      first_peek_tag_o   = entry_q[1].tag;
    end
  end

  // DMA HIT
  // A packet hits when it starts in the written line or runs into it from the
  // line before. The entry on its way in counts as well.
  logic [LOOP_SLOTS-1:0] entry_hit;
  logic [   LINE_AW-1:0] line_before;
  logic                  write_hit;

  assign line_before = dma_line_i - LINE_AW'(1);

  always_comb begin
    for (int unsigned e = 0; e < LOOP_SLOTS; e++) begin
      entry_hit[e] = valid_q[e] && (entry_q[e].tag[TAG_W-1:OFF_W] == dma_line_i ||
                                    (cross_q[e] && entry_q[e].tag[TAG_W-1:OFF_W] == line_before));
    end
  end

  assign write_hit = write_i && (write_tag_i[TAG_W-1:OFF_W] == dma_line_i ||
                                 (write_cross && write_tag_i[TAG_W-1:OFF_W] == line_before));
  assign dma_hit_o = |entry_hit || write_hit;

  // ASSERTIONS
`ifndef SYNTHESIS
  `SY_ASSERT_KNOWN(write_known, {inval_i, write_i})
  `SY_ASSERT(write_slot_known, write_i |-> !$isunknown(write_slot_i))
  `SY_ASSERT(write_count_legal,
             write_i |-> (write_count_i != '0 && write_count_i <= CNT_W'(ISSUE_W)))
  `SY_ASSERT(valid_entry_known, read_valid_o |-> !$isunknown(read_entry))
`endif

endmodule
