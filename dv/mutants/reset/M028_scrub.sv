// The decode of an op and whether its class is the one of its slot.
module m028_op_class
  import sy_pkg::*;
#(
    parameter int unsigned SLOT = 0  // 0 VALU, 1 VMAC, 2 load-store
) (
    input  op_t  op_i,
    output vop_t decoded_o,
    output logic own_class_o
);

  sy_decode u_decode (
      .valid_i  (1'b1),
      .op_i     (op_i),
      .is_salu_o(),
      .is_ctl_o (),
      .is_sls_o (),
      .is_valu_o(),
      .is_vmac_o(),
      .is_vls_o (),
      .undef_o  (),
      .branch_o (),
      .sync_o   (),
      .mem_o    (),
      .salu_o   (),
      .ctl_o    (),
      .sls_o    (),
      .vop_o    (decoded_o)
  );

  always_comb begin
    unique case (SLOT)
      0:       own_class_o = op_i.cls inside {CLS_VALU, CLS_VPERM};
      1:       own_class_o = op_i.cls == CLS_VMAC;
      default: own_class_o = op_i.cls == CLS_VLS;
    endcase
  end

endmodule

// Clears the scalar fields of a queue op that its consumer never reads.
module m028_scrub_op
  import sy_pkg::*;
#(
    parameter int unsigned SLOT = 0  // 0 VALU, 1 VMAC, 2 load-store
) (
    input  vq_op_t op_i,
    output vq_op_t op_o
);

  vop_t decoded;
  logic own_class;
  logic keep_s0;
  logic keep_s1;

  m028_op_class #(
      .SLOT(SLOT)
  ) u_class (
      .op_i       (op_i.op),
      .decoded_o  (decoded),
      .own_class_o(own_class)
  );

  // An op of another class keeps both fields, so the consumers need no
  // assumption about which class reaches their slot.
  assign keep_s0 = op_i.live && (!own_class || decoded.s0_used || decoded.is_mem);
  assign keep_s1 = op_i.live && (!own_class || decoded.s1_used);

  always_comb begin
    op_o = op_i;
    if (!keep_s0) op_o.s0 = '0;
    if (!keep_s1) op_o.s1 = '0;
  end

endmodule

// The same for every op of a queue entry.
module m028_scrub
  import sy_pkg::*;
(
    input  vq_entry_t entry_i,
    output vq_entry_t entry_o
);

  vq_op_t vls[N_VLS];

  m028_scrub_op #(
      .SLOT(0)
  ) u_valu (
      .op_i(entry_i.valu),
      .op_o(entry_o.valu)
  );

  m028_scrub_op #(
      .SLOT(1)
  ) u_vmac (
      .op_i(entry_i.vmac),
      .op_o(entry_o.vmac)
  );

  for (genvar k = 0; k < N_VLS; k++) begin : g_vls
    m028_scrub_op #(
        .SLOT(2)
    ) u_vls (
        .op_i(entry_i.vls[k]),
        .op_o(vls[k])
    );
    assign entry_o.vls[k] = vls[k];
  end

  assign entry_o.dst = entry_i.dst;
  assign entry_o.mem = entry_i.mem;
  assign entry_o.seq = entry_i.seq;

endmodule

// Whether a valid vector op of a slot is of the slot's class and carries the
// scalar operand flags that decode gives its op.
module m028_decoded
  import sy_pkg::*;
#(
    parameter int unsigned SLOT = 0
) (
    input  vop_t vop_i,
    output logic ok_o
);

  vop_t decoded;
  logic own_class;

  m028_op_class #(
      .SLOT(SLOT)
  ) u_class (
      .op_i       (vop_i.op),
      .decoded_o  (decoded),
      .own_class_o(own_class)
  );

  assign ok_o = !vop_i.valid || (own_class && vop_i.is_mem == decoded.is_mem &&
                                 vop_i.s0_used == decoded.s0_used && vop_i.s1_used == decoded.s1_used);

endmodule
