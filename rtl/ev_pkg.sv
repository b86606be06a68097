// Shared constants, encodings and transfer types of the vector unit
package ev_pkg;

  // Geometry
  localparam int unsigned VLEN = 512;
  localparam int unsigned ELEN = 64;
  localparam int unsigned NUM_LANES = 4;
  localparam int unsigned LANE_W = 64;
  localparam int unsigned LANE_BYTES = LANE_W / 8;
  localparam int unsigned ROW_W = NUM_LANES * LANE_W;
  localparam int unsigned ROW_BYTES = ROW_W / 8;
  localparam int unsigned ROWS_PER_REG = VLEN / ROW_W;
  localparam int unsigned NUM_VREGS = 32;
  localparam int unsigned NUM_ROWS = NUM_VREGS * ROWS_PER_REG;
  localparam int unsigned ROW_IDX_W = $clog2(NUM_ROWS);
  localparam int unsigned ROW_LIM_W = ROW_IDX_W + 1;
  localparam int unsigned REG_IDX_W = 5;
  localparam int unsigned VLMAX_MAX = VLEN;
  localparam int unsigned VL_W = $clog2(VLMAX_MAX) + 1;
  localparam int unsigned VSTART_W = $clog2(VLMAX_MAX);
  localparam int unsigned VLENB = VLEN / 8;

  // Operand exchange between lanes: vs1, vs2 and vd words of one micro-op
  localparam int unsigned XCHG_OPNDS = 3;
  localparam int unsigned XCHG_VS1 = 0;
  localparam int unsigned XCHG_VS2 = 1;
  localparam int unsigned XCHG_VD = 2;

  // Steps of one instruction: at most 8 registers of 2 rows, or 16 rows
  localparam int unsigned MAX_STEPS = 8 * ROWS_PER_REG;
  localparam int unsigned STEP_W = $clog2(MAX_STEPS);
  localparam int unsigned STEP_CNT_W = STEP_W + 1;

  // Queues and in-flight tracking
  localparam int unsigned IQ_DEPTH = 16;
  localparam int unsigned NUM_IDS = 16;
  localparam int unsigned ID_W = $clog2(NUM_IDS);
  localparam int unsigned UQ_DEPTH = 4;
  localparam int unsigned RESPQ_DEPTH = 4;

  // Addresses and memory
  localparam int unsigned XLEN = 64;
  localparam int unsigned VADDR_W = 64;
  localparam int unsigned PADDR_W = 56;
  localparam int unsigned PAGE_OFFSET_W = 12;
  localparam int unsigned VPN_W = 27;
  localparam int unsigned PPN_W = PADDR_W - PAGE_OFFSET_W;
  localparam int unsigned UTLB_ENTRIES = 16;
  localparam int unsigned XLAT_DEPTH = 512;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_ADDR_W = PADDR_W;
  localparam int unsigned MAX_READS = 32;
  localparam int unsigned BURST_BYTES = 64;
  localparam logic [AXI_ID_W-1:0] AXI_RD_ID = '0;
  localparam logic [AXI_ID_W-1:0] AXI_WR_ID = '0;

  // AXI4 codes
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // Page sizes reported by the MMU
  localparam int unsigned PGSIZE_W = 2;
  localparam logic [PGSIZE_W-1:0] PGSIZE_4K = 2'd0;
  localparam logic [PGSIZE_W-1:0] PGSIZE_2M = 2'd1;
  localparam logic [PGSIZE_W-1:0] PGSIZE_1G = 2'd2;

  // FP flags in fflags bit order: NV DZ OF UF NX
  localparam int unsigned FFLAGS_W = 5;
  localparam int unsigned FLAG_NX = 0;
  localparam int unsigned FLAG_UF = 1;
  localparam int unsigned FLAG_OF = 2;
  localparam int unsigned FLAG_DZ = 3;
  localparam int unsigned FLAG_NV = 4;

  // Vector CSR numbers
  localparam logic [11:0] CSR_VSTART = 12'h008;
  localparam logic [11:0] CSR_VXSAT = 12'h009;
  localparam logic [11:0] CSR_VXRM = 12'h00A;
  localparam logic [11:0] CSR_VCSR = 12'h00F;
  localparam logic [11:0] CSR_VL = 12'hC20;
  localparam logic [11:0] CSR_VTYPE = 12'hC21;
  localparam logic [11:0] CSR_VLENB = 12'hC22;

  // Major opcodes
  localparam logic [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPC_STORE_FP = 7'b0100111;
  localparam logic [6:0] OPC_OP_V = 7'b1010111;
  localparam logic [6:0] OPC_SYSTEM = 7'b1110011;

  // OP-V funct3 categories
  localparam logic [2:0] F3_OPIVV = 3'b000;
  localparam logic [2:0] F3_OPFVV = 3'b001;
  localparam logic [2:0] F3_OPMVV = 3'b010;
  localparam logic [2:0] F3_OPIVI = 3'b011;
  localparam logic [2:0] F3_OPIVX = 3'b100;
  localparam logic [2:0] F3_OPFVF = 3'b101;
  localparam logic [2:0] F3_OPMVX = 3'b110;
  localparam logic [2:0] F3_OPCFG = 3'b111;

  // Exception causes as the core's mcause encodes them
  localparam int unsigned CAUSE_W = 4;
  localparam logic [CAUSE_W-1:0] CAUSE_ILLEGAL = 4'd2;
  localparam logic [CAUSE_W-1:0] CAUSE_LOAD_ACCESS = 4'd5;
  localparam logic [CAUSE_W-1:0] CAUSE_STORE_ACCESS = 4'd7;
  localparam logic [CAUSE_W-1:0] CAUSE_LOAD_PAGE = 4'd13;
  localparam logic [CAUSE_W-1:0] CAUSE_STORE_PAGE = 4'd15;

  // vtype fields
  typedef enum logic [2:0] {
    SEW_8  = 3'd0,
    SEW_16 = 3'd1,
    SEW_32 = 3'd2,
    SEW_64 = 3'd3
  } vsew_e;

  typedef enum logic [2:0] {
    LMUL_1    = 3'd0,
    LMUL_2    = 3'd1,
    LMUL_4    = 3'd2,
    LMUL_8    = 3'd3,
    LMUL_RSVD = 3'd4,
    LMUL_F8   = 3'd5,
    LMUL_F4   = 3'd6,
    LMUL_F2   = 3'd7
  } vlmul_e;

  typedef struct packed {
    logic   vill;
    logic   vma;
    logic   vta;
    logic   sew_hi;
    vsew_e  vsew;
    vlmul_e vlmul;
  } vtype_t;

  localparam vtype_t VTYPE_RESET = '{
      vill: 1'b1,
      vma: 1'b0,
      vta: 1'b0,
      sew_hi: 1'b0,
      vsew: SEW_8,
      vlmul: LMUL_1
  };

  // Response port kinds
  localparam int unsigned RESP_KIND_W = 3;
  typedef enum logic [RESP_KIND_W-1:0] {
    RESP_ACCEPT  = 3'd0,
    RESP_VALUE   = 3'd1,
    RESP_ILLEGAL = 3'd2,
    RESP_NOFAULT = 3'd3,
    RESP_FAULT   = 3'd4,
    RESP_TRIM    = 3'd5
  } resp_kind_e;

  // Execution units behind the dispatcher
  typedef enum logic [2:0] {
    UNIT_LOAD  = 3'd0,
    UNIT_STORE = 3'd1,
    UNIT_FMA   = 3'd2,
    UNIT_IALU  = 3'd3,
    UNIT_CVT   = 3'd4,
    UNIT_FDIV  = 3'd5,
    UNIT_PERM  = 3'd6,
    UNIT_RED   = 3'd7
  } unit_e;

  // Progress and done ports of the units at ev_sb and ev_cmt
  localparam int unsigned PORT_FMA = 0;
  localparam int unsigned PORT_IALU = 1;
  localparam int unsigned PORT_CVT = 2;
  localparam int unsigned PORT_FDIV = 3;
  localparam int unsigned PORT_LD = 4;
  localparam int unsigned PORT_ST = 5;
  localparam int unsigned PORT_PERM = 6;
  localparam int unsigned PORT_RED = 7;
  localparam int unsigned NUM_UNIT_PORTS = 8;

  // Lane units, in unit_e order from UNIT_FMA; each has its own operand queue in every lane
  localparam int unsigned NUM_LANE_UNITS = 4;
  localparam int unsigned LANE_UNIT_W = $clog2(NUM_LANE_UNITS);

  // FMA operations; the lane maps vs1, vs2, vd and the scalar onto a, b and c
  localparam int unsigned UOP_OP_W = 6;
  typedef enum logic [UOP_OP_W-1:0] {
    FMA_ADD   = 6'd0,
    FMA_SUB   = 6'd1,
    FMA_RSUB  = 6'd2,
    FMA_MUL   = 6'd3,
    FMA_MACC  = 6'd4,
    FMA_NMACC = 6'd5,
    FMA_MSAC  = 6'd6,
    FMA_NMSAC = 6'd7,
    FMA_MADD  = 6'd8,
    FMA_NMADD = 6'd9,
    FMA_MSUB  = 6'd10,
    FMA_NMSUB = 6'd11
  } fma_op_e;

  // Integer, multiply and fixed-point operations of ev_ialu
  typedef enum logic [UOP_OP_W-1:0] {
    IALU_ADD     = 6'd0,
    IALU_SUB     = 6'd1,
    IALU_RSUB    = 6'd2,
    IALU_AND     = 6'd3,
    IALU_OR      = 6'd4,
    IALU_XOR     = 6'd5,
    IALU_SLL     = 6'd6,
    IALU_SRL     = 6'd7,
    IALU_SRA     = 6'd8,
    IALU_MINU    = 6'd9,
    IALU_MIN     = 6'd10,
    IALU_MAXU    = 6'd11,
    IALU_MAX     = 6'd12,
    IALU_MERGE   = 6'd13,
    IALU_MV      = 6'd14,
    IALU_ADC     = 6'd15,
    IALU_SBC     = 6'd16,
    IALU_MADC    = 6'd17,
    IALU_MSBC    = 6'd18,
    IALU_MSEQ    = 6'd19,
    IALU_MSNE    = 6'd20,
    IALU_MSLTU   = 6'd21,
    IALU_MSLT    = 6'd22,
    IALU_MSLEU   = 6'd23,
    IALU_MSLE    = 6'd24,
    IALU_MSGTU   = 6'd25,
    IALU_MSGT    = 6'd26,
    IALU_ZEXT    = 6'd27,
    IALU_SEXT    = 6'd28,
    IALU_WADDU   = 6'd29,
    IALU_WADD    = 6'd30,
    IALU_WSUBU   = 6'd31,
    IALU_WSUB    = 6'd32,
    IALU_NSRL    = 6'd33,
    IALU_NSRA    = 6'd34,
    IALU_MUL     = 6'd35,
    IALU_MULH    = 6'd36,
    IALU_MULHU   = 6'd37,
    IALU_MULHSU  = 6'd38,
    IALU_WMUL    = 6'd39,
    IALU_WMULU   = 6'd40,
    IALU_WMULSU  = 6'd41,
    IALU_MACC    = 6'd42,
    IALU_NMSAC   = 6'd43,
    IALU_MADD    = 6'd44,
    IALU_NMSUB   = 6'd45,
    IALU_WMACC   = 6'd46,
    IALU_WMACCU  = 6'd47,
    IALU_WMACCSU = 6'd48,
    IALU_WMACCUS = 6'd49,
    IALU_SADDU   = 6'd50,
    IALU_SADD    = 6'd51,
    IALU_SSUBU   = 6'd52,
    IALU_SSUB    = 6'd53,
    IALU_AADDU   = 6'd54,
    IALU_AADD    = 6'd55,
    IALU_ASUBU   = 6'd56,
    IALU_ASUB    = 6'd57,
    IALU_SMUL    = 6'd58,
    IALU_SSRL    = 6'd59,
    IALU_SSRA    = 6'd60,
    IALU_NCLIPU  = 6'd61,
    IALU_NCLIP   = 6'd62
  } ialu_op_e;

  // Conversions, sign injection, min/max, classify, merge and compares of ev_cvt;
  // the widening and narrowing forms use the same codes with widen or narrow set
  typedef enum logic [UOP_OP_W-1:0] {
    CVT_XU_F     = 6'd0,
    CVT_X_F      = 6'd1,
    CVT_RTZ_XU_F = 6'd2,
    CVT_RTZ_X_F  = 6'd3,
    CVT_F_XU     = 6'd4,
    CVT_F_X      = 6'd5,
    CVT_F_F      = 6'd6,
    CVT_ROD_F_F  = 6'd7,
    CVT_SGNJ     = 6'd8,
    CVT_SGNJN    = 6'd9,
    CVT_SGNJX    = 6'd10,
    CVT_MIN      = 6'd11,
    CVT_MAX      = 6'd12,
    CVT_CLASS    = 6'd13,
    CVT_MERGE    = 6'd14,
    CVT_MV       = 6'd15,
    CVT_MFEQ     = 6'd16,
    CVT_MFNE     = 6'd17,
    CVT_MFLT     = 6'd18,
    CVT_MFLE     = 6'd19,
    CVT_MFGT     = 6'd20,
    CVT_MFGE     = 6'd21
  } cvt_op_e;

  // Divide, square root, estimates and integer divide of ev_fdiv
  typedef enum logic [UOP_OP_W-1:0] {
    FDIV_DIV    = 6'd0,
    FDIV_RDIV   = 6'd1,
    FDIV_SQRT   = 6'd2,
    FDIV_REC7   = 6'd3,
    FDIV_RSQRT7 = 6'd4,
    FDIV_DIVU   = 6'd5,
    FDIV_DIVS   = 6'd6,
    FDIV_REMU   = 6'd7,
    FDIV_REMS   = 6'd8
  } fdiv_op_e;

  // Permutations, mask logic and scalar moves of ev_perm
  typedef enum logic [UOP_OP_W-1:0] {
    PERM_SLIDEUP     = 6'd0,
    PERM_SLIDEDOWN   = 6'd1,
    PERM_SLIDE1UP    = 6'd2,
    PERM_SLIDE1DOWN  = 6'd3,
    PERM_RGATHER     = 6'd4,
    PERM_RGATHER_X   = 6'd5,
    PERM_RGATHEREI16 = 6'd6,
    PERM_COMPRESS    = 6'd7,
    PERM_MAND        = 6'd8,
    PERM_MNAND       = 6'd9,
    PERM_MANDN       = 6'd10,
    PERM_MXOR        = 6'd11,
    PERM_MOR         = 6'd12,
    PERM_MNOR        = 6'd13,
    PERM_MORN        = 6'd14,
    PERM_MXNOR       = 6'd15,
    PERM_CPOP        = 6'd16,
    PERM_FIRST       = 6'd17,
    PERM_MSBF        = 6'd18,
    PERM_MSIF        = 6'd19,
    PERM_MSOF        = 6'd20,
    PERM_IOTA        = 6'd21,
    PERM_ID          = 6'd22,
    PERM_MV_X_S      = 6'd23,
    PERM_MV_S_X      = 6'd24,
    PERM_FMV_F_S     = 6'd25,
    PERM_FMV_S_F     = 6'd26,
    PERM_MV_NR       = 6'd27
  } perm_op_e;

  // Reductions of ev_red; the widening sums set widen
  typedef enum logic [UOP_OP_W-1:0] {
    RED_SUM   = 6'd0,
    RED_MAXU  = 6'd1,
    RED_MAX   = 6'd2,
    RED_MINU  = 6'd3,
    RED_MIN   = 6'd4,
    RED_AND   = 6'd5,
    RED_OR    = 6'd6,
    RED_XOR   = 6'd7,
    RED_SUMU  = 6'd8,
    RED_FUSUM = 6'd9,
    RED_FOSUM = 6'd10,
    RED_FMAX  = 6'd11,
    RED_FMIN  = 6'd12
  } red_op_e;

  // FP formats at the FMA ports
  typedef enum logic [1:0] {
    FMT_FP16 = 2'd0,
    FMT_FP32 = 2'd1,
    FMT_FP64 = 2'd2
  } fp_fmt_e;

  // Rounding modes
  localparam logic [2:0] RM_RNE = 3'd0;
  localparam logic [2:0] RM_RTZ = 3'd1;
  localparam logic [2:0] RM_RDN = 3'd2;
  localparam logic [2:0] RM_RUP = 3'd3;
  localparam logic [2:0] RM_RMM = 3'd4;

  // Lane micro-op: one destination row of one instruction, the same in every lane
  typedef struct packed {
    logic [ID_W-1:0]      id;
    logic                 last;
    unit_e                unit;
    logic [UOP_OP_W-1:0]  op;
    vsew_e                sew;
    logic                 widen;
    logic                 vs2_wide;
    // vs2 holds 2*SEW elements (narrowing); ext is log2 of the vzext/vsext factor
    logic                 narrow;
    logic [1:0]           ext;
    logic [STEP_W-1:0]    step;
    logic [ROW_IDX_W-1:0] vd_row;
    logic [ROW_IDX_W-1:0] vs1_row;
    logic [ROW_IDX_W-1:0] vs2_row;
    logic                 src_half;
    logic                 use_scalar;
    logic [XLEN-1:0]      scalar;
    logic                 vm;
    logic [VL_W-1:0]      vl;
    logic [VSTART_W-1:0]  vstart;
    logic [2:0]           frm;
    logic [1:0]           vxrm;
  } lane_uop_t;

  // Memory instruction as the LSU sees it
  typedef enum logic [2:0] {
    MEM_UNIT    = 3'd0,
    MEM_STRIDED = 3'd1,
    MEM_IDX_UNO = 3'd2,
    MEM_IDX_ORD = 3'd3,
    MEM_WHOLE   = 3'd4,
    MEM_MASK    = 3'd5,
    MEM_FOF     = 3'd6
  } mem_mode_e;

  typedef struct packed {
    logic [ID_W-1:0]      id;
    logic                 store;
    mem_mode_e            mode;
    logic [2:0]           nf;
    vsew_e                eew;
    vsew_e                sew;
    vlmul_e               vlmul;
    logic [REG_IDX_W-1:0] vd;
    logic [REG_IDX_W-1:0] vs2;
    logic                 vm;
    logic [VL_W-1:0]      evl;
    logic [VSTART_W-1:0]  vstart;
    logic [XLEN-1:0]      base;
    logic [XLEN-1:0]      stride;
  } mem_instr_t;

  // Scoreboard registration of one instruction
  localparam int unsigned NUM_SRC = 4;
  localparam int unsigned SRC_VS1 = 0;
  localparam int unsigned SRC_VS2 = 1;
  localparam int unsigned SRC_VD = 2;
  localparam int unsigned SRC_V0 = 3;

  typedef enum logic [1:0] {
    RATE_SAME   = 2'd0,
    RATE_HALF   = 2'd1,
    RATE_DOUBLE = 2'd2,
    RATE_WHOLE  = 2'd3
  } sb_rate_e;

  typedef struct packed {
    logic                 valid;
    logic [ROW_IDX_W-1:0] base;
    logic [ROW_LIM_W-1:0] rows;
    sb_rate_e             rate;
  } sb_opnd_t;

  typedef struct packed {
    sb_opnd_t               dst;
    sb_opnd_t [NUM_SRC-1:0] src;
    logic [STEP_CNT_W-1:0]  steps;
  } sb_entry_t;

  // Response queue entry written at entry
  typedef struct packed {
    resp_kind_e          kind;
    logic [XLEN-1:0]     value;
    logic [CAUSE_W-1:0]  cause;
    logic [VSTART_W-1:0] elem;
    logic [VADDR_W-1:0]  tval;
    logic                mem;
    // the value comes later from ev_perm on the scalar-value channel
    logic                val_pend;
  } resp_entry_t;

  // Page check answer of one memory instruction
  typedef struct packed {
    resp_kind_e          kind;
    logic [CAUSE_W-1:0]  cause;
    logic [VSTART_W-1:0] elem;
    logic [VADDR_W-1:0]  vaddr;
  } mem_ans_t;

  // Checker to pipe: one translation per page visit, in visit order
  typedef struct packed {
    logic [PPN_W-1:0]    ppn;
    logic [PGSIZE_W-1:0] size;
    logic                no_access;
  } xlat_t;

  // Checker to pipe: one result per instruction. For a contiguous access whose
  // elements below the limit have two translations, split_elem is the first
  // element (segment) wholly on the second page and split_straddle says that
  // the element below it has bytes on both pages. Otherwise split_elem is the
  // limit. A pipe takes the element bounds of each page from these.
  typedef struct packed {
    logic [VL_W-1:0] elem_limit;
    logic [VL_W-1:0] split_elem;
    logic            split_straddle;
  } chk_res_t;

  // Instruction of ev_perm as it leaves the PERM unit queue. scalar holds the
  // slide offset, the gather index or the scalar element, already truncated or
  // NaN-boxed to SEW. vmv<nr>r.v comes with nregs registers, vlmul of nregs,
  // and vl of the whole group at SEW.
  typedef struct packed {
    logic [ID_W-1:0]      id;
    perm_op_e             op;
    vsew_e                sew;
    vlmul_e               vlmul;
    logic                 vm;
    logic [REG_IDX_W-1:0] vd;
    logic [REG_IDX_W-1:0] vs1;
    logic [REG_IDX_W-1:0] vs2;
    logic [VL_W-1:0]      vl;
    logic [VSTART_W-1:0]  vstart;
    logic [XLEN-1:0]      scalar;
  } perm_instr_t;

  // Instruction of ev_red as it leaves the RED unit queue. widen marks the
  // widening sums, whose vs1[0] and vd[0] are 2*SEW wide.
  typedef struct packed {
    logic [ID_W-1:0]      id;
    red_op_e              op;
    vsew_e                sew;
    vlmul_e               vlmul;
    logic                 widen;
    logic                 vm;
    logic [REG_IDX_W-1:0] vd;
    logic [REG_IDX_W-1:0] vs1;
    logic [REG_IDX_W-1:0] vs2;
    logic [VL_W-1:0]      vl;
    logic [2:0]           frm;
  } red_instr_t;

  // Rows of vs2 that ev_red may have on the way to one lane's reduction engine
  localparam int unsigned RED_LANE_ROWS = 4;

  // Helpers
  function automatic int unsigned sew_bytes(vsew_e sew);
    return 1 << sew;
  endfunction

  function automatic int unsigned elems_per_row(vsew_e sew);
    return ROW_BYTES >> sew;
  endfunction

  // Exact FP16 to FP32; a NaN keeps its kind and payload
  function automatic logic [31:0] widen16(logic [15:0] x);
    logic [4:0] expo;
    logic [9:0] frac;
    logic [9:0] shifted;
    logic [7:0] biased;
    int unsigned lead;
    expo = x[14:10];
    frac = x[9:0];
    lead = 0;
    for (int b = 0; b < 10; b++) if (frac[b]) lead = 9 - b;
    shifted = frac << (lead + 1);
    biased  = 8'(112 - lead);
    if (expo == '1) return {x[15], 8'hff, frac, 13'd0};
    if (expo != '0) return {x[15], 8'(expo) + 8'd112, frac, 13'd0};
    if (frac == '0) return {x[15], 31'd0};
    return {x[15], biased, shifted, 13'd0};
  endfunction

  // Exact FP32 to FP64
  function automatic logic [63:0] widen32(logic [31:0] x);
    logic [7:0] expo;
    logic [22:0] frac;
    logic [22:0] shifted;
    logic [10:0] biased;
    int unsigned lead;
    expo = x[30:23];
    frac = x[22:0];
    lead = 0;
    for (int b = 0; b < 23; b++) if (frac[b]) lead = 22 - b;
    shifted = frac << (lead + 1);
    biased  = 11'(896 - lead);
    if (expo == '1) return {x[31], 11'h7ff, frac, 29'd0};
    if (expo != '0) return {x[31], 11'(expo) + 11'd896, frac, 29'd0};
    if (frac == '0) return {x[31], 63'd0};
    return {x[31], biased, shifted, 29'd0};
  endfunction

endpackage
