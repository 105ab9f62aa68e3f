// Shared definitions of the Stackyard-DSP core: sizes, encoding and the bundles between units
package sy_pkg;

  // ARCHITECTURAL SIZES
  localparam int unsigned XLEN = 32;
  localparam int unsigned OP_W = 32;
  localparam int unsigned OP_BYTES = 4;
  localparam int unsigned NUM_SREGS = 32;
  localparam int unsigned SREG_AW = 5;
  localparam int unsigned NUM_PREDS = 8;
  localparam int unsigned PRED_AW = 3;
  localparam int unsigned NUM_VREGS = 16;
  localparam int unsigned VREG_AW = 4;
  localparam int unsigned NUM_LPREDS = 8;
  localparam int unsigned LPRED_AW = 3;
  localparam int unsigned NUM_ACCS = 8;
  localparam int unsigned ACC_AW = 3;
  localparam int unsigned ACC_LANE_W = 48;
  localparam int unsigned LANE_W = 16;
  localparam int unsigned CREG_AW = 6;
  localparam int unsigned CAUSE_W = 4;
  localparam int unsigned IRQ_N = 16;
  localparam int unsigned IRQ_ID_W = 5;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned MAX_ISSUE_W = 8;
  localparam int unsigned MAX_SALU = 2;
  localparam int unsigned N_VLS = 2;
  localparam int unsigned LOOP_SLOTS = 32;
  localparam int unsigned LOOP_SLOT_W = 5;
  localparam int unsigned FLIGHT_W = 3;  // low tag bits that tell apart the packets after PA
  localparam int unsigned DMA_DATA_W = 128;
  localparam int unsigned DMA_STRB_W = DMA_DATA_W / 8;

  // LATENCIES IN PACKETS
  localparam int unsigned LAT_SALU = 1;
  localparam int unsigned LAT_SLOAD = 3;
  localparam int unsigned LAT_VALU = 2;
  localparam int unsigned LAT_VMAC = 4;
  localparam int unsigned LAT_VLOAD = 4;
  localparam int unsigned BR_DELAY = 3;

  // ADDRESS MAP
  localparam logic [XLEN-1:0] DTCM_BASE = 32'h0000_0000;  // scalar and DMA view
  localparam logic [XLEN-1:0] ITCM_DMA_BASE = 32'h0010_0000;  // DMA view only
  localparam int unsigned VEC_ENTRY_LINES = 1;  // one fetch line per vector table entry

  // OP WORD
  typedef struct packed {
    logic        par;    // next op belongs to the same execute packet
    logic        gnew;   // guard reads the .new predicate
    logic        gen;    // op is guarded
    logic        gneg;   // guard on the complement
    logic [2:0]  gpred;
    logic [2:0]  cls;
    logic [2:0]  major;
    logic [18:0] body;
  } op_t;

  typedef enum logic [2:0] {
    CLS_SALU_R = 3'd0,
    CLS_SALU_I = 3'd1,
    CLS_CTL    = 3'd2,
    CLS_SLS    = 3'd3,
    CLS_VALU   = 3'd4,
    CLS_VPERM  = 3'd5,
    CLS_VMAC   = 3'd6,
    CLS_VLS    = 3'd7
  } cls_e;

  // majors of CLS_SALU_R (4..7 are MVKH, which owns bits [20:0])
  localparam logic [2:0] MJ_ALU = 3'd0;
  localparam logic [2:0] MJ_CMP = 3'd1;
  localparam logic [2:0] MJ_PLOG = 3'd2;
  // majors of CLS_SALU_I (4..7 are MOVK, which owns bits [20:0])
  localparam logic [2:0] MJ_ADDI = 3'd0;
  localparam logic [2:0] MJ_ANDI = 3'd1;
  localparam logic [2:0] MJ_SHI = 3'd2;
  localparam logic [2:0] MJ_CMPI = 3'd3;
  // majors of CLS_CTL
  localparam logic [2:0] MJ_B = 3'd0;
  localparam logic [2:0] MJ_BREG = 3'd1;
  localparam logic [2:0] MJ_LOOP = 3'd2;
  localparam logic [2:0] MJ_LOOPI = 3'd3;
  localparam logic [2:0] MJ_MVC = 3'd4;
  localparam logic [2:0] MJ_SYNC = 3'd5;
  localparam logic [2:0] MJ_NOP = 3'd6;
  // majors of CLS_SLS
  localparam logic [2:0] MJ_LD = 3'd0;
  localparam logic [2:0] MJ_ST = 3'd1;
  localparam logic [2:0] MJ_VEXT = 3'd2;
  // majors of CLS_VALU
  localparam logic [2:0] MJ_VARITH = 3'd0;
  localparam logic [2:0] MJ_VARITHS = 3'd1;
  localparam logic [2:0] MJ_VSHI = 3'd2;
  localparam logic [2:0] MJ_VSHR = 3'd3;
  localparam logic [2:0] MJ_VCMP = 3'd4;
  localparam logic [2:0] MJ_VCMPS = 3'd5;
  localparam logic [2:0] MJ_VLOGIC = 3'd6;
  // majors of CLS_VPERM
  localparam logic [2:0] MJ_VSEL = 3'd0;
  localparam logic [2:0] MJ_VBCST = 3'd1;
  localparam logic [2:0] MJ_VSHUF = 3'd2;
  localparam logic [2:0] MJ_VWIN = 3'd3;
  localparam logic [2:0] MJ_VLPMOV = 3'd4;
  localparam logic [2:0] MJ_VLPLOG = 3'd5;
  // majors of CLS_VMAC
  localparam logic [2:0] MJ_VMAC = 3'd0;
  localparam logic [2:0] MJ_VMACS = 3'd1;
  localparam logic [2:0] MJ_VMACB = 3'd2;
  localparam logic [2:0] MJ_VDOT8 = 3'd3;
  localparam logic [2:0] MJ_VCMUL = 3'd4;
  localparam logic [2:0] MJ_VMOVA = 3'd5;
  localparam logic [2:0] MJ_VACCR = 3'd6;
  // majors of CLS_VLS
  localparam logic [2:0] MJ_VLD = 3'd0;
  localparam logic [2:0] MJ_VST = 3'd1;
  localparam logic [2:0] MJ_VLDS = 3'd2;
  localparam logic [2:0] MJ_VSTS = 3'd3;
  localparam logic [2:0] MJ_VSTM = 3'd4;

  // function fields
  typedef enum logic [3:0] {
    ALU_ADD  = 4'd0,
    ALU_SUB  = 4'd1,
    ALU_AND  = 4'd2,
    ALU_OR   = 4'd3,
    ALU_XOR  = 4'd4,
    ALU_SLL  = 4'd5,
    ALU_SRL  = 4'd6,
    ALU_SRA  = 4'd7,
    ALU_MIN  = 4'd8,
    ALU_MAX  = 4'd9,
    ALU_MINU = 4'd10,
    ALU_MAXU = 4'd11,
    ALU_MPY  = 4'd12,
    ALU_MPYU = 4'd13,
    ALU_ABS  = 4'd14
  } alu_fn_e;

  typedef enum logic [2:0] {
    CND_EQ  = 3'd0,
    CND_NE  = 3'd1,
    CND_LT  = 3'd2,
    CND_LE  = 3'd3,
    CND_GT  = 3'd4,
    CND_GE  = 3'd5,
    CND_LTU = 3'd6,
    CND_GEU = 3'd7
  } cond_e;

  typedef enum logic [2:0] {
    PLOG_AND  = 3'd0,
    PLOG_OR   = 3'd1,
    PLOG_XOR  = 3'd2,
    PLOG_ANDN = 3'd3,
    PLOG_NOT  = 3'd4,
    PLOG_MOV  = 3'd5
  } plog_fn_e;

  typedef enum logic [1:0] {
    SHK_SLL = 2'd0,
    SHK_SRL = 2'd1,
    SHK_SRA = 2'd2
  } shift_kind_e;

  typedef enum logic [2:0] {
    BRK_BR   = 3'd0,
    BRK_RETI = 3'd1,
    BRK_RETN = 3'd2,
    BRK_RETE = 3'd3
  } breg_kind_e;

  typedef enum logic [1:0] {
    SZ_B = 2'd0,
    SZ_H = 2'd1,
    SZ_W = 2'd2
  } size_e;

  typedef enum logic [1:0] {
    ET_I8  = 2'd0,
    ET_I16 = 2'd1,
    ET_I32 = 2'd2,
    ET_C16 = 2'd3
  } etype_e;

  typedef enum logic [3:0] {
    VA_ADD  = 4'd0,
    VA_SUB  = 4'd1,
    VA_MIN  = 4'd2,
    VA_MAX  = 4'd3,
    VA_ABS  = 4'd4,
    VA_NEG  = 4'd5,
    VA_AVG  = 4'd6,
    VA_CONJ = 4'd7,
    VA_MINU = 4'd8,
    VA_MAXU = 4'd9
  } varith_fn_e;

  typedef enum logic [1:0] {
    VSK_SLL    = 2'd0,
    VSK_SLLSAT = 2'd1,
    VSK_SRL    = 2'd2,
    VSK_SRA    = 2'd3
  } vshift_kind_e;

  typedef enum logic [1:0] {
    RND_TRUNC = 2'd0,  // floor
    RND_HUP   = 2'd1,  // half up
    RND_HEVEN = 2'd2,  // half to even
    RND_HAWAY = 2'd3   // half away from zero
  } rnd_e;

  typedef enum logic [2:0] {
    VL_AND  = 3'd0,
    VL_OR   = 3'd1,
    VL_XOR  = 3'd2,
    VL_ANDN = 3'd3,
    VL_NOT  = 3'd4
  } vlogic_fn_e;

  // VALU WORD SLICE
  localparam int unsigned VALU_WORD_W = 32;
  localparam int unsigned VALU_WORD_BYTES = VALU_WORD_W / 8;
  localparam int unsigned VALU_COUNT_W = 6;

  typedef struct packed {
    logic       elem8;         // one of elem8, elem16 and elem32 is set
    logic       elem16;        // int16 or complex int16 elements
    logic       elem32;
    logic       carry_lo;      // carry into elements that start in bits 15:0
    logic       carry_hi;      // carry into elements that start in bits 31:16
    logic       unsigned_cmp;
    logic       sat;
    logic       sel_sum;
    logic       sel_abs;
    logic       sel_avg;
    logic       sel_min;
    logic       sel_max;
    logic       sel_right;
    logic       sel_left;
    logic       sel_logic;
    logic       left_sat;
    logic       arith_shift;
    rnd_e       rnd;
    vlogic_fn_e logic_fn;
    cond_e      cond;
  } valu_ctrl_t;

  // Shift count and bit masks of one 32-bit word, the same for every word
  typedef struct packed {
    logic [VALU_COUNT_W-1:0] right_count;   // at most the element width + 1
    logic [VALU_COUNT_W-1:0] left_count;    // at most the element width
    logic [VALU_WORD_W-1:0]  half_mask;     // bit n-1 of each element
    logic [VALU_WORD_W-1:0]  sticky_mask;   // bits below n-1
    logic [VALU_WORD_W-1:0]  lsb_mask;      // bit n
    logic [VALU_WORD_W-1:0]  left_mask;     // bits that a saturating left shift must match
    logic                    right_over;    // n = width + 1, half bit is the sign extension
    logic                    right_beyond;  // n >= width, result bit 0 is the sign extension
    logic                    left_full;     // n = width, only zero shifts without overflow
    // Stage selects of the shifters, for the bits whose source lies outside
    // an int8 element only (8) or outside int8 and int16 elements (16)
    logic [VALU_COUNT_W-1:0] right_take8;
    logic [VALU_COUNT_W-1:0] right_fill8;
    logic [VALU_COUNT_W-1:0] right_take16;
    logic [VALU_COUNT_W-1:0] right_fill16;
    logic [VALU_COUNT_W-1:0] left_take8;
    logic [VALU_COUNT_W-1:0] left_take16;
  } valu_shift_t;

  // CONTROL REGISTERS
  typedef enum logic [CREG_AW-1:0] {
    CR_CSR    = 6'd0,
    CR_IER    = 6'd1,
    CR_IFR    = 6'd2,
    CR_ISTP   = 6'd3,
    CR_IRP    = 6'd4,
    CR_NRP    = 6'd5,
    CR_EPC    = 6'd6,
    CR_ECAUSE = 6'd7,
    CR_EADDR  = 6'd8,
    CR_LC0    = 6'd9,
    CR_LS0    = 6'd10,
    CR_LE0    = 6'd11,
    CR_LC1    = 6'd12,
    CR_LS1    = 6'd13,
    CR_LE1    = 6'd14,
    CR_PRED   = 6'd15,
    CR_CYCLO  = 6'd16,
    CR_CYCHI  = 6'd17,
    CR_EBT    = 6'd18,
    CR_EBD    = 6'd19
  } creg_e;

  // CSR bit positions
  localparam int unsigned CSR_GIE = 0;
  localparam int unsigned CSR_PGIE = 1;
  localparam int unsigned CSR_NPGIE = 2;
  localparam int unsigned CSR_EPGIE = 3;
  localparam int unsigned CSR_NMIACT = 4;
  localparam int unsigned CSR_EXCACT = 5;

  // vector table entries, one fetch line each from ISTP
  localparam logic [IRQ_ID_W-1:0] VEC_NMI = 5'd0;  // irq n uses entry n + 1
  localparam logic [IRQ_ID_W-1:0] VEC_EXC = 5'd17;
  localparam logic [IRQ_ID_W-1:0] ACK_ID_NMI = 5'd16;

  // EXCEPTION CAUSES
  typedef enum logic [CAUSE_W-1:0] {
    EXC_NONE      = 4'd0,
    EXC_ILLEGAL   = 4'd1,
    EXC_COLLISION = 4'd2,
    EXC_MISALIGN  = 4'd3,
    EXC_BUS       = 4'd4,
    EXC_LOOP_OVF  = 4'd5,
    EXC_DOUBLE    = 4'd15
  } exc_cause_e;

  // FETCH TO DECODE
  typedef struct packed {
    logic [1:0]           wr;   // loop counts this packet changed by its own decision
    logic [1:0][XLEN-1:0] cnt;  // the new counts of those loops
  } loop_tag_t;

  // one hardware loop as packet assembly sees it
  typedef struct packed {
    logic [XLEN-1:0]        start;
    logic [XLEN-1:0]        last;     // address of the end packet
    logic [XLEN-1:0]        count;
    logic                   known;    // count final, no register-form setup waiting
    logic [LOOP_SLOT_W-1:0] slot;     // loop-buffer slot of the start packet
    logic                   fresh;    // the start packet is still ahead, capture will follow
    logic                   started;  // capture has run since the start packet
    logic                   body;     // body held in the loop buffer, a hint for F0
  } fetch_loop_t;

  // capture position of packet assembly before a packet, kept across a halt
  typedef struct packed {
    logic [LOOP_SLOT_W:0]        slot;        // capture pointer
    logic [1:0]                  started;
    logic [1:0][LOOP_SLOT_W-1:0] start_slot;
    logic                        suspend;     // the pass records nothing
    logic                        suspend_n;
    logic                        restart;     // a move to LS has committed in the pass
    logic                        restart_n;
    logic [1:0]                  rest;        // and a packet of the pass of loop n ran unrecorded
  } fetch_place_t;

  typedef struct packed {
    logic                   valid;
    op_t [MAX_ISSUE_W-1:0]  ops;       // op k of the packet in ops[k]
    logic [MAX_ISSUE_W-1:0] op_valid;  // contiguous from bit 0
    logic [XLEN-1:0]        pc;        // address of the first op
    logic [XLEN-1:0]        next_pc;   // next packet in program order
    logic [1:0]             dly;       // 1..3 inside the delay packets of a branch op
    loop_tag_t              loop;
    logic                   exc;       // chain too long, an illegal packet
    logic                   ovf;       // takes the 33rd loop-buffer slot of its pass
    logic [SEQ_W-1:0]       seq;
  } fetch_pkt_t;

  // DECODED OPS
  typedef struct packed {
    logic                en;
    logic                neg;
    logic                is_new;
    logic [PRED_AW-1:0]  idx;
    logic [MAX_SALU-1:0] cand;    // SALU slots that write predicate idx (for .new)
  } guard_t;

  typedef enum logic [4:0] {
    SF_ADD    = 5'd0,
    SF_SUB    = 5'd1,
    SF_AND    = 5'd2,
    SF_OR     = 5'd3,
    SF_XOR    = 5'd4,
    SF_SLL    = 5'd5,
    SF_SRL    = 5'd6,
    SF_SRA    = 5'd7,
    SF_MIN    = 5'd8,
    SF_MAX    = 5'd9,
    SF_MINU   = 5'd10,
    SF_MAXU   = 5'd11,
    SF_MPY    = 5'd12,
    SF_MPYU   = 5'd13,
    SF_ABS    = 5'd14,
    SF_MOVB   = 5'd15,  // rd = operand b (MOVK)
    SF_MVKH   = 5'd16,  // rd = {imm[15:0], ra[15:0]}
    SF_CMPEQ  = 5'd17,
    SF_CMPNE  = 5'd18,
    SF_CMPLT  = 5'd19,
    SF_CMPLE  = 5'd20,
    SF_CMPGT  = 5'd21,
    SF_CMPGE  = 5'd22,
    SF_CMPLTU = 5'd23,
    SF_CMPGEU = 5'd24,
    SF_PAND   = 5'd25,
    SF_POR    = 5'd26,
    SF_PXOR   = 5'd27,
    SF_PANDN  = 5'd28,
    SF_PNOT   = 5'd29,
    SF_PMOV   = 5'd30
  } salu_fn_e;

  typedef struct packed {
    logic               valid;
    guard_t             guard;
    salu_fn_e           fn;
    logic               wr_reg;
    logic [SREG_AW-1:0] rd;
    logic               wr_pred;
    logic [PRED_AW-1:0] pd;
    logic [SREG_AW-1:0] ra;       // predicate ops use ra[2:0] and rb[2:0]
    logic [SREG_AW-1:0] rb;
    logic               b_imm;
    logic [XLEN-1:0]    imm;
  } salu_op_t;

  typedef enum logic [3:0] {
    CF_NOP      = 4'd0,
    CF_B        = 4'd1,
    CF_BR       = 4'd2,
    CF_RETI     = 4'd3,
    CF_RETN     = 4'd4,
    CF_RETE     = 4'd5,
    CF_LOOP     = 4'd6,
    CF_MVC_TO   = 4'd7,  // control register <- ra
    CF_MVC_FROM = 4'd8,  // rd <- control register
    CF_SYNC     = 4'd9
  } ctl_fn_e;

  typedef struct packed {
    logic                 valid;
    guard_t               guard;
    ctl_fn_e              fn;
    logic [SREG_AW-1:0]   rd;
    logic [SREG_AW-1:0]   ra;
    logic                 ra_new;
    logic [MAX_SALU-1:0]  ra_cand;
    logic [XLEN-1:0]      target;      // B: packet address plus offset
    logic [CREG_AW-1:0]   creg;
    logic                 loop_n;      // 0 inner, 1 outer
    logic [XLEN-1:0]      loop_start;  // absolute op addresses
    logic [XLEN-1:0]      loop_end;    // address of the end packet's first op
    logic                 count_imm;
    logic [XLEN-1:0]      count;       // immediate count, or count register in [4:0]
    logic [NUM_VREGS-1:0] sync_mask;
    logic                 sync_mem;
  } ctl_op_t;

  typedef enum logic [1:0] {
    SL_LD   = 2'd0,
    SL_ST   = 2'd1,
    SL_VEXT = 2'd2
  } sls_fn_e;

  typedef struct packed {
    logic                valid;
    guard_t              guard;
    sls_fn_e             fn;
    size_e               size;
    logic                zext;
    logic                postinc;
    logic [SREG_AW-1:0]  rd;       // load or lane-extract destination
    logic [SREG_AW-1:0]  ra;       // base, or lane index register for VEXT
    logic [SREG_AW-1:0]  rs;       // store data
    logic                rs_new;
    logic [MAX_SALU-1:0] rs_cand;
    logic [XLEN-1:0]     off;      // byte offset, already scaled and sign-extended
    logic [VREG_AW-1:0]  vs;       // VEXT source
  } sls_op_t;

  // a vector op as decoded on the scalar side, before capture
  typedef struct packed {
    logic                valid;
    guard_t              guard;
    op_t                 op;         // raw op, decoded again on the vector side
    logic                s0_used;    // scalar operand s0 from register s0_reg
    logic [SREG_AW-1:0]  s0_reg;
    logic                s0_new;
    logic [MAX_SALU-1:0] s0_cand;
    logic                s1_used;    // scalar operand s1 (stride) from register s1_reg
    logic [SREG_AW-1:0]  s1_reg;
    logic                is_mem;     // VLS op: s0 is the address, formed from s0_reg and off
    logic                postinc;    // VLS op: base register <- base + off
    logic [XLEN-1:0]     off;        // VLS byte offset, scaled and sign-extended
    logic                wr_v;
    logic [VREG_AW-1:0]  vd;
    logic                rd_v_mask;  // reads vector register vd (stores), for the model only
  } vop_t;

  // sources of register writes inside one packet, for the collision matrix
  typedef enum logic [3:0] {
    WS_SALU0 = 4'd0,
    WS_SALU1 = 4'd1,
    WS_CTL   = 4'd2,
    WS_SLD   = 4'd3,  // scalar load or lane extract destination
    WS_SINC  = 4'd4,  // scalar post-increment
    WS_VINC0 = 4'd5,  // vector post-increment of slot 0 base
    WS_VINC1 = 4'd6,
    WS_VALU  = 4'd7,
    WS_VMAC  = 4'd8,
    WS_VLD0  = 4'd9,
    WS_VLD1  = 4'd10
  } wsrc_e;
  localparam int unsigned N_WSRC = 11;
  typedef logic [N_WSRC-1:0][N_WSRC-1:0] coll_t;  // [i][j], i < j: same destination

  // one-hot scalar register read selects, decoded in DC for the EX1 read ports
  typedef struct packed {
    logic [MAX_SALU-1:0][NUM_SREGS-1:0] salu_a;
    logic [MAX_SALU-1:0][NUM_SREGS-1:0] salu_b;
    logic [NUM_SREGS-1:0]               ctl_a;
    logic [NUM_SREGS-1:0]               sls_a;
    logic [NUM_SREGS-1:0]               sls_s;
    logic [2+N_VLS-1:0][NUM_SREGS-1:0]  vop_s0;  // VALU, VMAC, then the VLS slots
    logic [2+N_VLS-1:0][NUM_SREGS-1:0]  vop_s1;
  } rd_sel_t;

  // DECODE TO EX1
  typedef struct packed {
    logic                    valid;
    logic [XLEN-1:0]         pc;
    logic [XLEN-1:0]         next_pc;
    logic [SEQ_W-1:0]        seq;
    logic [1:0]              dly;
    loop_tag_t               loop;
    logic                    exc;      // illegal packet, its ops cleared
    logic                    ovf;      // loop overflow, ops kept for the other fault checks
    salu_op_t [MAX_SALU-1:0] salu;
    ctl_op_t                 ctl;
    sls_op_t                 sls;
    vop_t                    valu;
    vop_t                    vmac;
    vop_t [N_VLS-1:0]        vls;
    coll_t                   coll;
    rd_sel_t                 rd_sel;
  } dec_pkt_t;

  // EX1 RESULTS
  typedef struct packed {
    logic               pass;     // valid and guard passed
    logic               wr_reg;
    logic [SREG_AW-1:0] rd;
    logic [XLEN-1:0]    data;
    logic               wr_pred;
    logic [PRED_AW-1:0] pd;
    logic               pval;
  } salu_res_t;

  typedef struct packed {
    logic               we;
    logic [SREG_AW-1:0] addr;
    logic [XLEN-1:0]    data;
    logic [SEQ_W-1:0]   seq;
  } sreg_wr_t;

  typedef struct packed {
    logic [NUM_PREDS-1:0] we;
    logic [NUM_PREDS-1:0] data;
    logic [SEQ_W-1:0]     seq;
  } pred_wr_t;

  // VECTOR QUEUE ENTRY
  typedef struct packed {
    logic            live;  // valid and guard passed at enqueue
    op_t             op;
    logic [XLEN-1:0] s0;    // captured scalar, or the byte address of a VLS op
    logic [XLEN-1:0] s1;    // stride of a strided VLS op
  } vq_op_t;

  typedef struct packed {
    vq_op_t               valu;
    vq_op_t               vmac;
    vq_op_t [N_VLS-1:0]   vls;
    logic [NUM_VREGS-1:0] dst;   // vector registers written by live ops
    logic                 mem;   // holds a live vector load or store
    logic [SEQ_W-1:0]     seq;
  } vq_entry_t;

  // COMMITTED PACKET TO THE FRONT END
  typedef struct packed {
    logic               valid;       // the packet in EX1 commits this cycle
    logic [SEQ_W-1:0]   seq;
    logic               br_taken;    // taken branch or return, 3 delay packets follow
    logic [XLEN-1:0]    br_target;
    logic               br_ret;      // the taken branch is a return
    logic               br_late;     // BR, its target follows a cycle later from a register
    logic [1:0]         br_owed;     // delay packets a RETE owes the branch it re-arms (EBD)
    logic [XLEN-1:0]    br_owed_to;  // target of that branch (EBT)
    logic               loop_set;    // loop setup committed (guard passed)
    logic               loop_drop;   // loop setup whose guard failed
    logic               loop_n;
    logic [XLEN-1:0]    loop_start;
    logic [XLEN-1:0]    loop_end;
    logic [XLEN-1:0]    loop_count;
    logic               creg_we;     // move to a control register
    logic [CREG_AW-1:0] creg;
    logic [XLEN-1:0]    creg_data;
  } commit_t;

  // architectural loop state, reloaded into the front end on a flush
  typedef struct packed {
    logic [1:0][XLEN-1:0] start;
    logic [1:0][XLEN-1:0] last;   // address of the end packet
    logic [1:0][XLEN-1:0] count;
  } loop_state_t;

  // FLUSH AND REDIRECT FROM CONTROL
  typedef struct packed {
    logic            valid;       // flush everything younger than EX1 and EX1 itself
    logic [XLEN-1:0] pc;          // next packet to execute
    logic            vec;         // handler entry: the side-buffer packet goes to decode this cycle
    logic            halt;        // stop fetching until the next redirect
  } redirect_t;

  // SCALAR MEMORY PORT INTO THE DTCM
  typedef struct packed {
    logic             req;
    logic             we;
    logic [XLEN-1:0]  addr;   // byte address, naturally aligned
    logic [XLEN-1:0]  wdata;  // data in byte lanes of the 32-bit word
    logic [3:0]       be;
    logic [SEQ_W-1:0] seq;
  } sdtcm_req_t;

  // DMA PORT INTO A TCM (one beat, 16 bytes aligned)
  typedef struct packed {
    logic                  req;
    logic                  we;
    logic [XLEN-1:0]       addr;   // byte offset inside that TCM
    logic [DMA_DATA_W-1:0] wdata;
    logic [DMA_STRB_W-1:0] be;
  } dma_req_t;

  // COMMON HELPERS
  // The candidate mask is for the producer of a .new guard, not for the guard value itself.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic guard_pass(input guard_t g, input logic [NUM_PREDS-1:0] preds,
                                      input logic [NUM_PREDS-1:0] preds_new);
    logic value;
    value = g.is_new ? preds_new[g.idx] : preds[g.idx];
    return !g.en || (value ^ g.neg);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A .new guard takes the predicate result of its SALU candidate directly,
  // which keeps the compare off the 8-way select of the updated predicates.
  // The candidate's own guard is judged on the old predicates.
  function automatic logic guard_pass_new(input guard_t g, input logic [NUM_PREDS-1:0] preds,
                                          input logic [MAX_SALU-1:0] cand_pass,
                                          input logic [MAX_SALU-1:0] cand_pval);
    logic value;
    value = preds[g.idx];
    for (int unsigned k = 0; k < MAX_SALU; k++) begin
      if (g.is_new && g.cand[k] && cand_pass[k]) begin
        value = cand_pval[k];
      end
    end
    return !g.en || (value ^ g.neg);
  endfunction

  // A .new source takes the data of a passing SALU candidate that writes a
  // register. The collision check makes two such candidates an exception.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [XLEN-1:0] new_value(input logic is_new, input logic [XLEN-1:0] plain,
                                                input logic [MAX_SALU-1:0] cand,
                                                input salu_res_t [MAX_SALU-1:0] res);
    logic [XLEN-1:0] value;
    value = plain;
    for (int unsigned k = 0; k < MAX_SALU; k++) begin
      if (is_new && cand[k] && res[k].pass && res[k].wr_reg) begin
        value = res[k].data;
      end
    end
    return value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // LOOP BODY COMPARES
  // A body whose end lies below its start runs across the top of the ITCM.
  // The wrap is judged from the loop registers alone, so it only picks the
  // AND or the OR of the two address compares.
  function automatic logic within_body(input logic [XLEN-1:0] addr, input logic [XLEN-1:0] start,
                                       input logic [XLEN-1:0] last);
    logic wrapped;
    wrapped = last < start;
    return wrapped ? (addr >= start || addr <= last) : (addr >= start && addr <= last);
  endfunction

  // Going on from addr, the start packet comes before the back-edge.
  function automatic logic start_ahead(input logic [XLEN-1:0] addr, input logic [XLEN-1:0] start,
                                       input logic [XLEN-1:0] last);
    logic wrapped;
    wrapped = last < start;
    return addr <= start && !(wrapped && addr <= last);
  endfunction

  // A wrapped outer body holds an inner one that lies on either side of the
  // top, and a body that does not wrap holds no wrapped one.
  function automatic logic body_holds(
      input logic [XLEN-1:0] outer_start, input logic [XLEN-1:0] outer_last,
      input logic [XLEN-1:0] inner_start, input logic [XLEN-1:0] inner_last);
    logic outer_wrapped;
    logic inner_wrapped;
    logic starts_inside;
    logic ends_inside;
    outer_wrapped = outer_last < outer_start;
    inner_wrapped = inner_last < inner_start;
    starts_inside = outer_start <= inner_start;
    ends_inside   = inner_last <= outer_last;
    if (outer_wrapped && !inner_wrapped) begin
      return starts_inside || ends_inside;
    end
    return (outer_wrapped || !inner_wrapped) && starts_inside && ends_inside;
  endfunction

endpackage
