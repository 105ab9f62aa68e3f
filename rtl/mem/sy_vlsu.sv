// Both vector load-store slots: address expansion, bank stage, gather and load write-back.
`include "sy_assert.svh"

module sy_vlsu
  import sy_pkg::*;
#(
    parameter int unsigned VLEN = 128,
    parameter int unsigned DTCM_BYTES = 65536,
    parameter int unsigned DTCM_BANKS = 8,
    parameter int unsigned DTCM_BANK_W = 32,
    localparam int unsigned BANK_BYTES = DTCM_BANK_W / 8,
    localparam int unsigned OFF_W = $clog2(BANK_BYTES),
    localparam int unsigned SEL_W = $clog2(DTCM_BANKS),
    localparam int unsigned POS_W = OFF_W + SEL_W,
    localparam int unsigned ADDR_W = $clog2(DTCM_BYTES),
    localparam int unsigned ROW_W = ADDR_W - POS_W
) (
    input logic clk_i,
    input logic rst_ni,

    // issue from VR
    input  logic                issue_i,
    input  vq_op_t              op_i   [N_VLS],
    input  logic   [  VLEN-1:0] sdata_i[N_VLS],
    input  logic   [VLEN/8-1:0] smask_i[N_VLS],
    input  logic   [ SEQ_W-1:0] seq_i,
    output logic                ready_o,

    // load write-back at the end of V3
    output logic               vld_we_o  [N_VLS],
    output logic [VREG_AW-1:0] vld_vd_o  [N_VLS],
    output logic [   VLEN-1:0] vld_data_o[N_VLS],
    output logic [  SEQ_W-1:0] vld_seq_o [N_VLS],

    output logic [NUM_VREGS-1:0] pend_mask_o,
    output logic                 busy_o,

    // bank side of the DTCM
    output logic [ DTCM_BANKS-1:0] v_req_o,
    output logic [ DTCM_BANKS-1:0] v_we_o,
    output logic [      ROW_W-1:0] v_row_o  [DTCM_BANKS],
    output logic [DTCM_BANK_W-1:0] v_wdata_o[DTCM_BANKS],
    output logic [ BANK_BYTES-1:0] v_be_o   [DTCM_BANKS],
    output logic [      SEQ_W-1:0] v_seq_o,
    input  logic                   v_gnt_i,
    input  logic [DTCM_BANK_W-1:0] v_rdata_i[DTCM_BANKS]
);

  localparam int unsigned VBYTES = VLEN / 8;
  localparam int unsigned IDX_W = $clog2(VBYTES);
  localparam int unsigned STRIPE = DTCM_BANKS * BANK_BYTES;  // bytes across all banks in one row

  typedef logic [VBYTES-1:0][7:0] vbytes_t;
  typedef logic [STRIPE-1:0][7:0] stripe_t;

  // PARAMETER CHECKS
  if (2 ** IDX_W != VBYTES || VBYTES >= STRIPE) begin : g_bad_vlen
    $fatal(1, "sy_vlsu: a vector must be a power of two bytes and narrower than a bank row");
  end

  // HELPERS
  function automatic vbytes_t rotate_left(input vbytes_t value, input logic [IDX_W-1:0] amount);
    vbytes_t result;
    result = value;
    for (int s = 0; s < IDX_W; s++) begin
      if (amount[s]) begin
        result = (result << (8 * (2 ** s))) | (result >> (8 * (VBYTES - 2 ** s)));
      end
    end
    return result;
  endfunction

  // The widest step goes first, so that the later steps only build the bytes
  // that reach the low VBYTES of the result.
  function automatic stripe_t rotate_right(input stripe_t value, input logic [POS_W-1:0] amount);
    stripe_t result;
    result = value;
    for (int s = POS_W - 1; s >= 0; s--) begin
      if (amount[s]) begin
        result = (result >> (8 * (2 ** s))) | (result << (8 * (STRIPE - 2 ** s)));
      end
    end
    return result;
  endfunction

  function automatic logic [STRIPE-1:0] rotate_mask(input logic [STRIPE-1:0] value,
                                                    input logic [POS_W-1:0] amount);
    logic [STRIPE-1:0] result;
    result = value;
    for (int s = 0; s < POS_W; s++) begin
      if (amount[s]) begin
        result = (result << (2 ** s)) | (result >> (STRIPE - 2 ** s));
      end
    end
    return result;
  endfunction

  // The highest matching byte wins, so a strided store whose elements overlap
  // leaves the last element in memory, as a sequence of stores would.
  function automatic logic [8:0] last_match(input logic [VBYTES-1:0] match, input vbytes_t data);
    logic    [VBYTES-1:0] valid;
    vbytes_t              pick;
    valid = match;
    pick  = data;
    for (int s = 1; s < VBYTES; s = s * 2) begin
      for (int i = 0; i < VBYTES; i = i + 2 * s) begin
        if (valid[i+s]) begin
          pick[i] = pick[i+s];
        end
        valid[i] = valid[i] | valid[i+s];
      end
    end
    return {valid[0], pick[0]};
  endfunction

  // ISSUE DECODE
  logic [N_VLS-1:0] is_live;
  logic [N_VLS-1:0] is_store;
  logic [N_VLS-1:0] is_strided;
  logic [N_VLS-1:0] is_masked;

  for (genvar k = 0; k < N_VLS; k++) begin : g_decode
    assign is_live[k] = op_i[k].live;
    assign is_store[k] = op_i[k].op.major inside {MJ_VST, MJ_VSTS, MJ_VSTM};
    assign is_strided[k] = op_i[k].op.major inside {MJ_VLDS, MJ_VSTS};
    assign is_masked[k] = op_i[k].op.major == MJ_VSTM;
  end

  // Loads go ahead of stores when the two slots share a bank.
  logic issue_first;
  assign issue_first = is_live[1] && !is_store[1] && is_live[0] && is_store[0];

  // CONTIGUOUS BANK MASKS AND ROWS
  logic [DTCM_BANKS-1:0] c_bank_d[N_VLS];
  logic [     ROW_W-1:0] c_row_d [N_VLS] [DTCM_BANKS];
  logic [    STRIPE-1:0] c_be_d  [N_VLS];

  for (genvar k = 0; k < N_VLS; k++) begin : g_contiguous
    logic [ADDR_W-1:0] base;
    logic [ SEL_W-1:0] first_bank;
    logic [STRIPE-1:0] bytes;

    assign base = op_i[k].s0[ADDR_W-1:0];
    assign first_bank = base[OFF_W+:SEL_W];
    assign bytes = STRIPE'(is_masked[k] ? smask_i[k] : {VBYTES{1'b1}});
    assign c_be_d[k] = rotate_mask(bytes, base[POS_W-1:0]);

    for (genvar b = 0; b < DTCM_BANKS; b++) begin : g_bank
      assign c_bank_d[k][b] = |c_be_d[k][b*BANK_BYTES+:BANK_BYTES];
      // banks below the first one hold the bytes that spill into the next row
      if (b == DTCM_BANKS - 1) begin : g_last
        assign c_row_d[k][b] = base[ADDR_W-1:POS_W];
      end else begin : g_wrap
        assign c_row_d[k][b] = base[ADDR_W-1:POS_W] + ROW_W'(SEL_W'(b) < first_bank);
      end
    end
  end

  // V1 PACKET STATE
  logic                  v1_valid_q;
  logic [     N_VLS-1:0] slot_pend_q;
  logic [     N_VLS-1:0] slot_pend_d;
  logic [     N_VLS-1:0] slot_store_q;
  logic [   VREG_AW-1:0] slot_vd_q      [     N_VLS];
  logic                  first_q;
  logic [     N_VLS-1:0] slot_strided_q;
  logic [    ADDR_W-1:0] slot_base_q    [     N_VLS];
  logic [    ADDR_W-1:0] slot_stride_q  [     N_VLS];
  logic [           1:0] slot_size_q    [     N_VLS];
  logic [     SEQ_W-1:0] v1_seq_q;
  logic [DTCM_BANKS-1:0] c_bank_q       [     N_VLS];
  logic [     ROW_W-1:0] c_row_q        [     N_VLS] [DTCM_BANKS];
  logic [    STRIPE-1:0] c_be_q         [     N_VLS];
  logic [     POS_W-1:0] c_pos_q        [     N_VLS];
  logic [      VLEN-1:0] sdata_q        [     N_VLS];

  // strided engine and its current selection, which still counts as pending
  logic                  eng_slot_q;
  logic                  eng_fill_q;
  logic [    VBYTES-1:0] eng_pend_q;
  logic [     POS_W-1:0] eng_pos_q      [    VBYTES];
  logic [    VBYTES-1:0] eng_sel_q;
  logic [DTCM_BANKS-1:0] eng_req_q;
  logic [     ROW_W-1:0] eng_row_q      [DTCM_BANKS];
  logic                  eng_last;
  logic                  eng_load;
  logic                  eng_free;
  logic                  eng_slot_d;

  logic                  issue;
  logic [     N_VLS-1:0] active;
  logic                  second;
  logic                  cycle_gnt;
  logic                  finish;
  logic                  eng_on;
  logic [     N_VLS-1:0] slot_done;

  // STRIDED ADDRESS EXPANSION
  // The expansion works on the first strided op at issue, or on the second
  // strided op of the packet in V1 while the first one runs. The choice comes
  // from flops, so the bank grant never reaches the expansion.
  logic                  chain_ready;
  logic                  issue_slot;
  logic                  issue_strided;
  logic                  expand_slot;
  logic [     N_VLS-1:0] live_strided;
  logic [    ADDR_W-1:0] expand_base    [     N_VLS];
  logic [    ADDR_W-1:0] expand_stride  [     N_VLS];
  logic [           1:0] expand_size    [     N_VLS];
  logic [     POS_W-1:0] expand_pos     [    VBYTES];
  logic [     ROW_W-1:0] expand_row     [    VBYTES];

  assign live_strided  = is_live & is_strided;
  assign issue_strided = live_strided != '0;
  assign issue_slot    = live_strided[1] && (!live_strided[0] || issue_first);
  assign expand_slot   = chain_ready ? !eng_slot_q : issue_slot;

  for (genvar k = 0; k < N_VLS; k++) begin : g_expand_operands
    assign expand_base[k]   = chain_ready ? slot_base_q[k] : op_i[k].s0[ADDR_W-1:0];
    assign expand_stride[k] = chain_ready ? slot_stride_q[k] : op_i[k].s1[ADDR_W-1:0];
    assign expand_size[k]   = chain_ready ? slot_size_q[k] : op_i[k].op.body[9:8];
  end

  sy_vlsu_expand #(
      .VBYTES(VBYTES),
      .ADDR_W(ADDR_W),
      .POS_W (POS_W)
  ) u_expand (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  (eng_free),
      .slot_i  (expand_slot),
      .base_i  (expand_base),
      .stride_i(expand_stride),
      .size_i  (expand_size),
      .pos_o   (expand_pos),
      .row_o   (expand_row)
  );

  assign issue  = issue_i && ready_o;
  assign second = !first_q;

  // ACTIVE SLOTS THIS CYCLE
  // The second slot joins the first only when both are contiguous and their
  // banks are disjoint. A strided slot always runs alone.
  always_comb begin
    active = '0;
    active[first_q] = slot_pend_q[first_q];
    active[second] = slot_pend_q[second] && (!slot_pend_q[first_q] ||
        (!slot_strided_q[first_q] && !slot_strided_q[second] &&
         (c_bank_q[first_q] & c_bank_q[second]) == '0));
  end

  assign eng_on = active[eng_slot_q] && slot_strided_q[eng_slot_q];

  assign chain_ready = slot_pend_q[eng_slot_q] && slot_strided_q[eng_slot_q] &&
      slot_pend_q[!eng_slot_q] && slot_strided_q[!eng_slot_q];

  // STRIDED ROW SELECTION
  // Each bank serves the row of its oldest pending byte, and every other
  // pending byte of that row goes along. The selection is made a cycle ahead
  // and registered, so the bank stage drives rows and store data from flops.
  // It always works on the expansion registers. A new op therefore spends its
  // first cycle in the engine on the row add and the selection alone and makes
  // no bank access in it. The bank of each byte comes straight from a register,
  // so the row add runs beside the bank decode and the oldest-byte search.
  logic                  pick_update;
  logic [    VBYTES-1:0] pick_pend;
  logic [     SEL_W-1:0] pick_bank    [    VBYTES];
  logic [     ROW_W-1:0] pick_row     [    VBYTES];
  logic [    VBYTES-1:0] pick_hit     [DTCM_BANKS];
  logic [    VBYTES-1:0] pick_oldest  [DTCM_BANKS];
  logic [     ROW_W-1:0] pick_bank_row[DTCM_BANKS];
  logic [DTCM_BANKS-1:0] pick_req;
  logic [    VBYTES-1:0] pick_sel;

  assign pick_update = eng_fill_q || (cycle_gnt && eng_on && !eng_last);
  assign pick_pend = eng_pend_q & ~eng_sel_q;

  // The last-pick flag is read back from the pending and selected bytes
  // instead of being registered with them, which keeps the reduction over the
  // new selection out of the selection cycle.
  assign eng_last = pick_pend == '0;

  for (genvar j = 0; j < VBYTES; j++) begin : g_pick_byte
    assign pick_bank[j] = expand_pos[j][OFF_W+:SEL_W];
    assign pick_row[j]  = expand_row[j];
    assign pick_sel[j]  = pick_pend[j] && (pick_row[j] == pick_bank_row[pick_bank[j]]);
  end

  for (genvar b = 0; b < DTCM_BANKS; b++) begin : g_pick_bank
    for (genvar j = 0; j < VBYTES; j++) begin : g_hit
      assign pick_hit[b][j] = pick_pend[j] && (pick_bank[j] == SEL_W'(b));
    end

    assign pick_oldest[b] = pick_hit[b] & (~pick_hit[b] + VBYTES'(1));
    assign pick_req[b] = pick_hit[b] != '0;

    always_comb begin
      pick_bank_row[b] = '0;
      for (int j = 0; j < VBYTES; j++) begin
        pick_bank_row[b] |= pick_oldest[b][j] ? pick_row[j] : '0;
      end
    end
  end

  // STRIDED STORE SCATTER
  vbytes_t              eng_data;
  stripe_t              eng_wdata;
  logic    [STRIPE-1:0] eng_be;

  assign eng_data = sdata_q[eng_slot_q];

  always_comb begin
    for (int t = 0; t < STRIPE; t++) begin
      logic [VBYTES-1:0] match;
      logic [       8:0] picked;
      for (int j = 0; j < VBYTES; j++) begin
        match[j] = eng_sel_q[j] && (eng_pos_q[j] == POS_W'(t));
      end
      picked       = last_match(match, eng_data);
      eng_be[t]    = picked[8];
      eng_wdata[t] = picked[7:0];
    end
  end

  // BANK REQUESTS
  stripe_t c_wdata[N_VLS];

  // Contiguous store data is rotated within the vector and repeated along the
  // row. The bytes outside the byte enables then hold copies, which the banks
  // and the write trace ignore.
  for (genvar k = 0; k < N_VLS; k++) begin : g_contiguous_data
    assign c_wdata[k] = {(STRIPE / VBYTES) {rotate_left(sdata_q[k], c_pos_q[k][IDX_W-1:0])}};
  end

  for (genvar b = 0; b < DTCM_BANKS; b++) begin : g_request
    logic [N_VLS-1:0] c_req;

    for (genvar k = 0; k < N_VLS; k++) begin : g_slot
      assign c_req[k] = active[k] && !slot_strided_q[k] && c_bank_q[k][b];
    end

    always_comb begin
      v_req_o[b]   = c_req != '0 || (eng_on && eng_req_q[b]);
      v_we_o[b]    = slot_store_q[eng_slot_q];
      v_row_o[b]   = eng_row_q[b];
      v_wdata_o[b] = eng_wdata[b*BANK_BYTES+:BANK_BYTES];
      v_be_o[b]    = eng_be[b*BANK_BYTES+:BANK_BYTES];
      for (int k = 0; k < N_VLS; k++) begin
        if (c_req[k]) begin
          v_we_o[b]    = slot_store_q[k];
          v_row_o[b]   = c_row_q[k][b];
          v_wdata_o[b] = c_wdata[k][b*BANK_BYTES+:BANK_BYTES];
          v_be_o[b]    = c_be_q[k][b*BANK_BYTES+:BANK_BYTES];
        end
      end
    end
  end

  assign v_seq_o   = v1_seq_q;

  // GRANT AND PROGRESS
  // A cycle without any bank access (a masked store with no byte set) passes at once.
  assign cycle_gnt = v1_valid_q && (v_gnt_i || v_req_o == '0);

  for (genvar k = 0; k < N_VLS; k++) begin : g_done
    assign slot_done[k] = cycle_gnt && active[k] &&
        (!slot_strided_q[k] || (eng_slot_q == 1'(k) && eng_last));
  end

  assign slot_pend_d = slot_pend_q & ~slot_done;
  assign finish = cycle_gnt && slot_pend_d == '0;
  assign ready_o = !v1_valid_q || finish;

  // The engine takes the first strided slot at issue, and the other slot's
  // strided op as soon as its own finishes.
  assign eng_load = chain_ready ? slot_done[eng_slot_q] : issue && issue_strided;
  assign eng_slot_d = eng_load ? expand_slot : eng_slot_q;

  // The expansion registers take every expansion while no selection is left to
  // make, so their wide load enable never waits for the bank grant. The byte
  // positions of the running op are kept apart for its last cycles.
  assign eng_free = !eng_fill_q &&
      (eng_last || !slot_pend_q[eng_slot_q] || !slot_strided_q[eng_slot_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v1_valid_q     <= 1'b0;
      slot_pend_q    <= '0;
      slot_strided_q <= '0;
      slot_store_q   <= '0;
      first_q        <= 1'b0;
      eng_slot_q     <= 1'b0;
      eng_fill_q     <= 1'b0;
      eng_pend_q     <= '0;
      eng_sel_q      <= '0;
      eng_req_q      <= '0;
    end else begin
      if (issue) begin
        v1_valid_q     <= is_live != '0;
        slot_pend_q    <= is_live;
        slot_strided_q <= is_strided;
        slot_store_q   <= is_store;
        first_q        <= issue_first;
      end else begin
        if (finish) begin
          v1_valid_q <= 1'b0;
        end
        slot_pend_q <= slot_pend_d;
      end
      eng_slot_q <= eng_slot_d;
      eng_fill_q <= eng_load;
      if (eng_load) begin
        eng_pend_q <= '1;
        eng_sel_q  <= '0;
        eng_req_q  <= '0;
      end else if (pick_update) begin
        eng_pend_q <= pick_pend;
        eng_sel_q  <= pick_sel;
        eng_req_q  <= pick_req;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      v1_seq_q <= seq_i;
      for (int k = 0; k < N_VLS; k++) begin
        slot_vd_q[k]     <= op_i[k].op.body[18:15];
        slot_base_q[k]   <= op_i[k].s0[ADDR_W-1:0];
        slot_stride_q[k] <= op_i[k].s1[ADDR_W-1:0];
        slot_size_q[k]   <= op_i[k].op.body[9:8];
        c_bank_q[k]      <= c_bank_d[k];
        c_row_q[k]       <= c_row_d[k];
        c_be_q[k]        <= c_be_d[k];
        c_pos_q[k]       <= op_i[k].s0[POS_W-1:0];
        sdata_q[k]       <= sdata_i[k];
      end
    end
    if (eng_fill_q) begin
      eng_pos_q <= expand_pos;
    end
    if (pick_update) begin
      eng_row_q <= pick_bank_row;
    end
  end

  // V2 RECORD
  logic               v2_valid_q;
  logic [  N_VLS-1:0] v2_load_q;
  logic [  N_VLS-1:0] v2_last_q;
  logic [  N_VLS-1:0] v2_strided_q;
  logic [  POS_W-1:0] v2_pos_q     [ N_VLS];
  logic [VREG_AW-1:0] v2_vd_q      [ N_VLS];
  logic [  SEQ_W-1:0] v2_seq_q;
  logic [ VBYTES-1:0] v2_sel_q;
  logic [  POS_W-1:0] v2_epos_q    [VBYTES];
  logic [  N_VLS-1:0] v1_load;

  for (genvar k = 0; k < N_VLS; k++) begin : g_v1_load
    assign v1_load[k] = cycle_gnt && active[k] && !slot_store_q[k];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v2_valid_q <= 1'b0;
      v2_load_q  <= '0;
    end else begin
      v2_valid_q <= cycle_gnt;
      v2_load_q  <= v1_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cycle_gnt) begin
      v2_last_q    <= slot_done;
      v2_strided_q <= slot_strided_q;
      v2_pos_q     <= c_pos_q;
      v2_vd_q      <= slot_vd_q;
      v2_seq_q     <= v1_seq_q;
    end
    if (cycle_gnt && eng_on && !slot_store_q[eng_slot_q]) begin
      v2_sel_q  <= eng_sel_q;
      v2_epos_q <= eng_pos_q;
    end
  end

  // V2 GATHER
  // Bank data arrives raw. A contiguous load rotates the row back into lane
  // order, a strided one picks each selected byte by its row position.
  stripe_t stripe;
  vbytes_t gathered;

  for (genvar b = 0; b < DTCM_BANKS; b++) begin : g_stripe
    assign stripe[b*BANK_BYTES+:BANK_BYTES] = v_rdata_i[b];
  end

  for (genvar j = 0; j < VBYTES; j++) begin : g_gather
    assign gathered[j] = stripe[v2_epos_q[j]];
  end

  // V3 LOAD DATA
  logic                  v3_valid_q;
  logic    [  N_VLS-1:0] v3_load_q;
  logic    [  N_VLS-1:0] v3_last_q;
  logic    [VREG_AW-1:0] v3_vd_q    [N_VLS];
  logic    [  SEQ_W-1:0] v3_seq_q;
  vbytes_t               v3_data_q  [N_VLS];  // also collects the rows of a strided load

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v3_valid_q <= 1'b0;
      v3_load_q  <= '0;
    end else begin
      v3_valid_q <= v2_valid_q;
      v3_load_q  <= v2_load_q;
    end
  end

  for (genvar k = 0; k < N_VLS; k++) begin : g_v3
    stripe_t aligned;

    assign aligned = rotate_right(stripe, v2_pos_q[k]);

    always_ff @(posedge clk_i) begin
      if (v2_load_q[k]) begin
        v3_last_q[k] <= v2_last_q[k];
        v3_vd_q[k]   <= v2_vd_q[k];
        for (int j = 0; j < VBYTES; j++) begin
          if (!v2_strided_q[k]) begin
            v3_data_q[k][j] <= aligned[j];
          end else if (v2_sel_q[j]) begin
            v3_data_q[k][j] <= gathered[j];
          end
        end
      end
    end

    assign vld_we_o[k]   = v3_load_q[k] && v3_last_q[k];
    assign vld_vd_o[k]   = v3_vd_q[k];
    assign vld_data_o[k] = v3_data_q[k];
    assign vld_seq_o[k]  = v3_seq_q;
  end

  always_ff @(posedge clk_i) begin
    if (v2_load_q != '0) begin
      v3_seq_q <= v2_seq_q;
    end
  end

  // STATUS
  always_comb begin
    pend_mask_o = '0;
    for (int k = 0; k < N_VLS; k++) begin
      if (v1_valid_q && slot_pend_q[k] && !slot_store_q[k]) begin
        pend_mask_o[slot_vd_q[k]] = 1'b1;
      end
      if (v2_load_q[k] && v2_last_q[k]) begin
        pend_mask_o[v2_vd_q[k]] = 1'b1;
      end
      if (v3_load_q[k] && v3_last_q[k]) begin
        pend_mask_o[v3_vd_q[k]] = 1'b1;
      end
    end
  end

  assign busy_o = v1_valid_q || v2_valid_q || v3_valid_q;

  // ASSERTIONS
  // The assertions disable on rst_ni, which Verilator reads as a synchronous use
  // of the asynchronous reset.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  `SY_ASSERT_NEVER(issue_while_held, issue_i && !ready_o)
  `SY_ASSERT_NEVER(pending_without_packet, !v1_valid_q && slot_pend_q != '0)
  `SY_ASSERT_NEVER(engine_on_contiguous, eng_on && !slot_strided_q[eng_slot_q])
  `SY_ASSERT_NEVER(strided_shares_cycle, active == '1 && slot_strided_q != '0)
  `SY_ASSERT(strided_has_request, eng_on && !eng_fill_q |-> eng_req_q != '0)
  `SY_ASSERT(selection_pending,
             eng_on && !eng_fill_q |-> (eng_sel_q & ~eng_pend_q) == '0 && eng_sel_q != '0)
  `SY_ASSERT(fill_one_cycle, eng_fill_q |=> !eng_fill_q)
  `SY_ASSERT(load_while_free, eng_load |-> eng_free)
  `SY_ASSERT_NEVER(fill_accesses_bank, eng_fill_q && (eng_req_q != '0 || eng_sel_q != '0))
  `SY_ASSERT(packet_requests_held, v1_valid_q && !cycle_gnt |=> $stable(v_req_o))
  `SY_ASSERT_KNOWN(issue_known, issue_i)
  `SY_ASSERT_KNOWN(grant_known, v_gnt_i)
  `SY_COVER(strided_multi_cycle, eng_on && cycle_gnt && !eng_last)
  `SY_COVER(slots_serialized, v1_valid_q && slot_pend_q == '1 && active != '1)
  `SY_COVER(fill_hidden, eng_fill_q && v1_valid_q && !eng_on && cycle_gnt)
`endif

endmodule
