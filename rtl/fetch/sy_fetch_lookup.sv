// Finds the packet's line in the fetch buffer and judges the lines after it.
`include "sy_assert.svh"

module sy_fetch_lookup
  import sy_pkg::*;
#(
    parameter  int unsigned ISSUE_W    = 4,
    parameter  int unsigned ITCM_BYTES = 32768,
    parameter  int unsigned FB_LINES   = 8,
    localparam int unsigned LINE_W     = ISSUE_W * OP_W,
    localparam int unsigned LINE_SHIFT = $clog2(ISSUE_W * OP_BYTES),
    localparam int unsigned LINE_AW    = $clog2(ITCM_BYTES) - LINE_SHIFT,
    localparam int unsigned FB_AW      = $clog2(FB_LINES),
    localparam int unsigned OFF_W      = $clog2(ISSUE_W)
) (
    input logic clk_i,  // assertions only
    input logic rst_ni,
    // fetch buffer entries, the stream starting at the head
    input logic [FB_LINES-1:0][LINE_AW-1:0] fb_tag_i,
    input logic [FB_LINES-1:0] fb_data_valid_i,
    input logic [FB_LINES-1:0] fb_dead_i,  // a copy read before the last redirect, written since
    input logic [FB_LINES-1:0][LINE_W-1:0] fb_data_i,
    input logic [FB_AW-1:0] fb_head_i,
    input logic [FB_AW:0] fb_count_i,
    input logic [FB_LINES-1:0] fb_pass_i,  // the entry is the last line before a followed pass
    // packet start
    input logic [LINE_AW-1:0] pc_line_i,
    input logic [OFF_W-1:0] pc_offset_i,
    output logic found_o,
    output logic [FB_AW-1:0] hit_rel_o,  // head lines that the packet leaves behind
    output logic [2*LINE_W-1:0] lines_o,  // the packet's line and the next entry
    output logic line_valid_o,
    output logic next_valid_o,
    output logic next_in_use_o,
    output logic next_tag_ok_o,
    output logic cross_o,  // the packet runs into the next line
    output logic delay_lines_ok_o,  // the lines of this packet and the next are in
    output logic ctl_o,  // the packet holds a control op
    output logic [2:0] ctl_major_o,
    output logic ctl_n_o
);

  logic               found;
  logic [  FB_AW-1:0] hit_rel;
  logic [LINE_AW-1:0] pc_line;
  logic [  OFF_W-1:0] pc_offset;

  assign pc_line   = pc_line_i;
  assign pc_offset = pc_offset_i;

  // Every entry is judged where it sits, against its own tag and its
  // neighbours' tags, so the pc compare does not wait for the head rotation.
  // Only the hit vectors are rotated into stream order.
  logic [FB_LINES-1:0]      head_onehot;
  logic [FB_LINES-1:0]      at_or_after_head;
  logic [FB_LINES-1:0]      in_use;  // the entry is in the stream
  logic [FB_LINES-1:0]      next_in_stream;  // and so is the entry after it
  logic [FB_LINES-1:0]      third_in_stream;  // and the one after that
  logic [FB_LINES-1:0]      tag_hit;
  logic [FB_LINES-1:0]      next_line;  // the entry after it holds the next line
  logic [FB_LINES-1:0]      third_line;  // the entry two on holds the line two on
  logic [FB_LINES-1:0]      cross_from;  // a packet at pc_offset crosses the line end
  logic [FB_LINES-1:0]      two_end_here;  // it and the packet after it end in the line
  logic [FB_LINES-1:0]      runs_to_end;  // as the next line, the second packet runs past it

  // Control ops of the packet at pc_offset, in its own line and in the part
  // that a line holds when it follows that line
  logic [FB_LINES-1:0]      ctl_here;
  logic [FB_LINES-1:0][2:0] ctl_major_here;
  logic [FB_LINES-1:0]      ctl_n_here;
  logic [FB_LINES-1:0]      ctl_tail;
  logic [FB_LINES-1:0][2:0] ctl_major_tail;
  logic [FB_LINES-1:0]      ctl_n_tail;

  always_comb begin
    logic [  FB_AW-1:0] rel;
    logic [  FB_AW-1:0] e1;
    logic [  FB_AW-1:0] e2;
    op_t  [ISSUE_W-1:0] line_ops;
    logic               end_after;
    logic               end_before;
    for (int unsigned e = 0; e < FB_LINES; e++) begin
      rel = FB_AW'(e) - fb_head_i;
      e1 = FB_AW'(e + 1);
      e2 = FB_AW'(e + 2);
      head_onehot[e] = fb_head_i == FB_AW'(e);
      at_or_after_head[e] = FB_AW'(e) >= fb_head_i;
      in_use[e] = (FB_AW + 1)'(rel) < fb_count_i;
      next_in_stream[e] = (FB_AW + 1)'(rel) + (FB_AW + 1)'(1) < fb_count_i;
      third_in_stream[e] = (FB_AW + 1)'(rel) + (FB_AW + 1)'(2) < fb_count_i;
      tag_hit[e] = fb_tag_i[e] == pc_line && !fb_dead_i[e];
      next_line[e] = fb_tag_i[e1] == fb_tag_i[e] + LINE_AW'(1) && !fb_dead_i[e1];
      third_line[e] = fb_tag_i[e2] == fb_tag_i[e] + LINE_AW'(2) && !fb_dead_i[e2];
      line_ops = fb_data_i[e];
      cross_from[e] = pc_offset != '0;
      two_end_here[e] = 1'b0;
      runs_to_end[e] = 1'b1;
      end_after = 1'b0;
      end_before = 1'b0;
      ctl_here[e] = 1'b0;
      ctl_major_here[e] = '0;
      ctl_n_here[e] = 1'b0;
      ctl_tail[e] = 1'b0;
      ctl_major_tail[e] = '0;
      ctl_n_tail[e] = 1'b0;
      for (int unsigned k = 0; k < ISSUE_W; k++) begin
        if (line_ops[k].cls == CLS_CTL) begin
          if (OFF_W'(k) >= pc_offset && !end_after) begin
            ctl_here[e] = 1'b1;
            ctl_major_here[e] |= line_ops[k].major;
            ctl_n_here[e] |= line_ops[k].body[18];
          end
          if (OFF_W'(k) < pc_offset && !end_before) begin
            ctl_tail[e] = 1'b1;
            ctl_major_tail[e] |= line_ops[k].major;
            ctl_n_tail[e] |= line_ops[k].body[18];
          end
        end
        if (OFF_W'(k) >= pc_offset && !line_ops[k].par) begin
          cross_from[e] = 1'b0;
          runs_to_end[e] = 1'b0;
          two_end_here[e] = two_end_here[e] || end_after;
          end_after = 1'b1;
        end
        if (OFF_W'(k) < pc_offset && !line_ops[k].par) begin
          runs_to_end[e] = runs_to_end[e] && !end_before;
          end_before = 1'b1;
        end
      end
    end
  end

  // A line can sit in the buffer twice, for instance a kept line and the same
  // line fetched as a branch target. The copy followed by its successor line
  // wins, so a packet that crosses the line end finds both halves. A packet
  // that starts its line takes the first copy, because it never crosses and
  // a later copy may be the start line of a back-edge that F0 has followed.
  // While no such copy has its data, a packet that ends in a copy holding
  // valid data takes that copy instead, so a delay packet is not held by a
  // commit that fetches its line again as the target.
  logic [FB_LINES-1:0] hit;
  logic [FB_LINES-1:0] pair;
  logic [FB_LINES-1:0] pair_ready;
  logic [FB_LINES-1:0] fits;  // valid copy that holds the whole packet
  logic [FB_LINES-1:0] line_hit;
  logic [FB_LINES-1:0] candidate;
  logic [FB_LINES-1:0] keep_rel;  // the packet's copy, or an earlier one before a followed pass

  assign hit        = in_use & tag_hit;
  assign pair       = hit & next_in_stream & next_line;
  assign pair_ready = pair & fb_data_valid_i;
  assign fits       = hit & fb_data_valid_i & ~cross_from;

  always_comb begin
    if (|pair && pc_offset != '0) begin
      candidate = (|pair_ready || !(|fits)) ? pair : fits;
    end else begin
      candidate = hit;
    end
  end

  // A packet in the last line before a followed pass pops no further, even
  // where it reads a later copy, so the lines of that pass stay for its
  // back-edge. Only the pop count sees this, not the select.
  logic [FB_LINES-1:0] keep;

  assign keep = candidate | (hit & fb_pass_i);

  always_comb begin
    for (int unsigned r = 0; r < FB_LINES; r++) begin
      line_hit[r] = hit[FB_AW'(fb_head_i+FB_AW'(r))];
      keep_rel[r] = keep[FB_AW'(fb_head_i+FB_AW'(r))];
    end
  end

  always_comb begin
    found   = |line_hit;
    hit_rel = '0;
    for (int r = int'(FB_LINES) - 1; r >= 0; r--) begin
      if (keep_rel[r]) begin
        hit_rel = FB_AW'(r);
      end
    end
  end

  // One-hot selects of the packet's line and the two after it, found by a
  // priority search that starts at the head.
  logic [FB_LINES-1:0] first_pass;
  logic [FB_LINES-1:0] pick;
  logic [FB_LINES-1:0] sel0;
  logic [FB_LINES-1:0] sel1;

  assign first_pass = candidate & at_or_after_head;
  assign pick       = (|first_pass) ? first_pass : candidate;

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int unsigned e = 0; e < FB_LINES; e++) begin
      sel0[e] = pick[e] && !seen;
      seen    = seen || pick[e];
    end
    if (!seen) begin
      sel0 = head_onehot;
    end
    for (int unsigned e = 0; e < FB_LINES; e++) begin
      sel1[e] = sel0[FB_AW'(e+FB_LINES-1)];
    end
  end

  logic [2*LINE_W-1:0] window;
  logic                line_valid;
  logic                next_valid;
  logic                next_in_use;
  logic                next_tag_ok;
  logic                crosses;
  logic                delay_lines_ok;
  logic                fifo_ctl;
  logic [         2:0] fifo_ctl_major;
  logic                fifo_ctl_n;

  // The packet at the pc and the one after it ask only for the lines they
  // span. The second one runs into the third line only when the first one
  // crosses and the second one reaches the end of the next line.
  always_comb begin
    window         = '0;
    line_valid     = 1'b0;
    next_valid     = 1'b0;
    next_in_use    = 1'b0;
    next_tag_ok    = 1'b0;
    crosses        = 1'b0;
    delay_lines_ok = 1'b0;
    fifo_ctl       = 1'b0;
    fifo_ctl_major = '0;
    fifo_ctl_n     = 1'b0;
    for (int unsigned e = 0; e < FB_LINES; e++) begin
      window[LINE_W-1:0] |= {LINE_W{sel0[e]}} & fb_data_i[e];
      window[LINE_W+:LINE_W] |= {LINE_W{sel1[e]}} & fb_data_i[e];
      line_valid |= sel0[e] && fb_data_valid_i[e];
      next_valid |= sel1[e] && fb_data_valid_i[e];
      next_in_use |= sel0[e] && next_in_stream[e];
      next_tag_ok |= sel0[e] && next_line[e];
      crosses |= sel0[e] && cross_from[e];
      delay_lines_ok |= sel0[e] &&
          (two_end_here[e] ||
           (next_in_stream[e] && next_line[e] && fb_data_valid_i[FB_AW'(e+1)])) &&
          (!(cross_from[e] && runs_to_end[FB_AW'(e+1)]) ||
           (third_in_stream[e] && third_line[e] && fb_data_valid_i[FB_AW'(e+2)]));
      if (sel0[e]) begin
        fifo_ctl |= ctl_here[e] || (cross_from[e] && ctl_tail[FB_AW'(e+1)]);
        fifo_ctl_major |= ctl_major_here[e] | (cross_from[e] ? ctl_major_tail[FB_AW'(e+1)] : '0);
        fifo_ctl_n |= ctl_n_here[e] || (cross_from[e] && ctl_n_tail[FB_AW'(e+1)]);
      end
    end
  end


  assign found_o          = found;
  assign hit_rel_o        = hit_rel;
  assign lines_o          = window;
  assign line_valid_o     = line_valid;
  assign next_valid_o     = next_valid;
  assign next_in_use_o    = next_in_use;
  assign next_tag_ok_o    = next_tag_ok;
  assign cross_o          = crosses;
  assign delay_lines_ok_o = delay_lines_ok;
  assign ctl_o            = fifo_ctl;
  assign ctl_major_o      = fifo_ctl_major;
  assign ctl_n_o          = fifo_ctl_n;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [FB_AW-1:0] sel_rel;

  always_comb begin
    sel_rel = '0;
    for (int unsigned e = 0; e < FB_LINES; e++) begin
      if (sel0[e]) begin
        sel_rel = FB_AW'(e) - fb_head_i;
      end
    end
  end

  `SY_ASSERT(pop_at_or_before_select, found |-> hit_rel <= sel_rel)
  `SY_ASSERT(select_one_hot, $onehot(sel0))
  `SY_ASSERT(count_in_range, fb_count_i <= (FB_AW + 1)'(FB_LINES))
`endif

endmodule
