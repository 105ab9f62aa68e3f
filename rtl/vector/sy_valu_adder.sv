// Adder of one VALU word whose carries stop at the element edges.
module sy_valu_adder
  import sy_pkg::*;
(
    input  logic [    VALU_WORD_W-1:0] x_i,
    input  logic [    VALU_WORD_W-1:0] y_i,
    input  logic [VALU_WORD_BYTES-2:0] joined_i,    // byte k and byte k + 1 form one element
    input  logic [VALU_WORD_BYTES-1:0] carry_i,     // carry into byte k where an element starts
    output logic [    VALU_WORD_W-1:0] sum_o,
    output logic [VALU_WORD_BYTES-1:0] carry_o,     // carry out of the top bit of byte k
    output logic [VALU_WORD_BYTES-1:0] overflow_o,  // signed overflow at the top bit of byte k
    output logic [VALU_WORD_BYTES-1:0] sign_o       // sign of the exact signed sum at byte k
);

  localparam int unsigned BYTES = VALU_WORD_BYTES;
  localparam int unsigned LEVELS = 3;  // prefix levels inside a byte

  // BYTE PREFIX
  // Level L holds the generate and propagate of bits i down to i - 2^L + 1,
  // never below the bottom of the byte.
  logic [VALU_WORD_W-1:0] generate_l [LEVELS+1];
  logic [VALU_WORD_W-1:0] propagate_l[LEVELS+1];

  assign generate_l[0]  = x_i & y_i;
  assign propagate_l[0] = x_i ^ y_i;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned DISTANCE = 1 << level;

    for (genvar i = 0; i < VALU_WORD_W; i++) begin : g_bit
      if (i % 8 >= DISTANCE) begin : g_merge
        assign generate_l[level+1][i] = generate_l[level][i] ||
            (propagate_l[level][i] && generate_l[level][i-DISTANCE]);
        assign propagate_l[level+1][i] = propagate_l[level][i] && propagate_l[level][i-DISTANCE];
      end else begin : g_pass
        assign generate_l[level+1][i]  = generate_l[level][i];
        assign propagate_l[level+1][i] = propagate_l[level][i];
      end
    end
  end

  logic [VALU_WORD_W-1:0] group_generate;  // bits i down to the bottom of the byte
  logic [VALU_WORD_W-1:0] group_propagate;

  assign group_generate  = generate_l[LEVELS];
  assign group_propagate = propagate_l[LEVELS];

  // BYTE CARRIES
  // A byte that ends an element hands on the next element's own carry, which
  // makes the byte chain a plain 3-link carry lookahead.
  logic [BYTES-1:0] byte_carry;
  logic [BYTES-2:0] link_generate;
  logic [BYTES-2:0] link_propagate;
  logic pair_generate;  // links 2 and 1 together
  logic pair_propagate;

  for (genvar k = 0; k < BYTES - 1; k++) begin : g_link
    assign link_generate[k]  = joined_i[k] ? group_generate[8*k+7] : carry_i[k+1];
    assign link_propagate[k] = joined_i[k] && group_propagate[8*k+7];
  end

  assign pair_generate = link_generate[2] || (link_propagate[2] && link_generate[1]);
  assign pair_propagate = link_propagate[2] && link_propagate[1];

  assign byte_carry[0] = carry_i[0];
  assign byte_carry[1] = link_generate[0] || (link_propagate[0] && carry_i[0]);
  assign byte_carry[2] = link_generate[1] || (link_propagate[1] && link_generate[0]) ||
      (link_propagate[1] && link_propagate[0] && carry_i[0]);
  assign byte_carry[3] = pair_generate || (pair_propagate && byte_carry[1]);

  // SUM
  logic [VALU_WORD_W-1:0] carry;

  for (genvar i = 0; i < VALU_WORD_W; i++) begin : g_sum
    if (i % 8 == 0) begin : g_first
      assign carry[i] = byte_carry[i/8];
    end else begin : g_rest
      assign carry[i] = group_generate[i-1] || (group_propagate[i-1] && byte_carry[i/8]);
    end
  end

  assign sum_o = propagate_l[0] ^ carry;

  // TOP BIT FLAGS
  // Both values of each flag are formed from the byte alone, and the byte's
  // carry only picks one, so the flags are ready with the sum.
  for (genvar k = 0; k < BYTES; k++) begin : g_top
    logic carry_out0;
    logic carry_out1;
    logic carry_top0;  // carry into the top bit
    logic carry_top1;

    assign carry_out0 = group_generate[8*k+7];
    assign carry_out1 = group_generate[8*k+7] || group_propagate[8*k+7];
    assign carry_top0 = group_generate[8*k+6];
    assign carry_top1 = group_generate[8*k+6] || group_propagate[8*k+6];

    assign carry_o[k] = byte_carry[k] ? carry_out1 : carry_out0;
    assign overflow_o[k] = byte_carry[k] ? (carry_top1 ^ carry_out1) : (carry_top0 ^ carry_out0);
    assign sign_o[k] = propagate_l[0][8*k+7] ^ (byte_carry[k] ? carry_out1 : carry_out0);
  end

endmodule
