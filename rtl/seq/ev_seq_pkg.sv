// Types shared by the sequencer submodules
package ev_seq_pkg;
  import ev_pkg::*;

  // Decoded instruction as it waits in the instruction and unit queues
  typedef struct packed {
    unit_e                unit;
    logic [UOP_OP_W-1:0]  op;
    vsew_e                sew;
    vlmul_e               vlmul;
    logic                 widen;
    logic                 vs2_wide;
    logic                 narrow;
    logic [1:0]           ext;
    logic                 reads_vs1;
    logic                 reads_vs2;
    logic                 reads_vd;
    logic                 mask_dst;
    logic                 use_scalar;
    logic                 vm;
    logic [REG_IDX_W-1:0] vd;
    logic [REG_IDX_W-1:0] vs1;
    logic [REG_IDX_W-1:0] vs2;
    logic [VL_W-1:0]      vl;
    logic [VSTART_W-1:0]  vstart;
    logic [2:0]           frm;
    logic [1:0]           vxrm;
    logic [XLEN-1:0]      opnd_a;
    logic [XLEN-1:0]      opnd_b;
    logic                 store;
    mem_mode_e            mode;
    logic [2:0]           nf;
    vsew_e                eew;
    vsew_e                mem_sew;
    vlmul_e               mem_vlmul;
    logic                 wr_v0;
    sb_entry_t            sb;
  } seq_instr_t;

  // Decode of an ev_ialu, ev_cvt or ev_fdiv instruction
  typedef struct packed {
    logic                known;
    logic                legal;
    unit_e               unit;
    logic [UOP_OP_W-1:0] op;
    logic                widen;
    logic                vs2_wide;
    logic                narrow;
    logic [1:0]          ext;
    logic                reads_vs1;
    logic                reads_vs2;
    logic                reads_vd;
    logic                mask_dst;
    logic                use_scalar;
    logic [XLEN-1:0]     scalar;
    sb_entry_t           sb;
  } lane_dec_t;

  // Unit queue entry
  typedef struct packed {
    logic [ID_W-1:0] id;
    seq_instr_t      instr;
  } seq_uq_entry_t;

  typedef enum logic [1:0] {
    DEC_ILLEGAL = 2'd0,
    DEC_VSET    = 2'd1,
    DEC_CSR     = 2'd2,
    DEC_VEC     = 2'd3
  } dec_kind_e;

  // Decode result, registered between the issue port and the queues
  typedef struct packed {
    dec_kind_e           kind;
    logic                mem;
    logic [XLEN-1:0]     value;
    logic                vtype_we;
    vtype_t              vtype;
    logic [VL_W-1:0]     vl;
    logic                vstart_we;
    logic [VSTART_W-1:0] vstart;
    seq_instr_t          instr;
  } seq_dec_t;

  // Register groups
  // log2 of LMUL, -3 to 3
  function automatic logic signed [3:0] lmul_log(vlmul_e lmul);
    return signed'({lmul[2], lmul});
  endfunction

  // registers in a group of EMUL 2^log, at least one
  function automatic logic [3:0] group_regs(logic signed [3:0] emul_log);
    logic [3:0] regs;
    regs = 4'd1;
    if (emul_log > 0) regs = 4'd1 << emul_log[1:0];
    return regs;
  endfunction

  function automatic logic aligned(logic [REG_IDX_W-1:0] vreg, logic [3:0] regs);
    return (vreg & REG_IDX_W'(regs - 4'd1)) == '0;
  endfunction

  // Sources that overlap a wider destination must sit in its upper half
  function automatic logic narrow_overlap_ok(logic [REG_IDX_W-1:0] src, logic [3:0] src_regs,
                                             logic [REG_IDX_W-1:0] dst, logic [3:0] dst_regs,
                                             logic src_frac);
    logic [REG_IDX_W:0] src_end;
    logic [REG_IDX_W:0] dst_end;
    logic overlap;
    src_end = {1'b0, src} + (REG_IDX_W + 1)'(src_regs);
    dst_end = {1'b0, dst} + (REG_IDX_W + 1)'(dst_regs);
    overlap = ({1'b0, src} < dst_end) && ({1'b0, dst} < src_end);
    return !overlap || (!src_frac && ({1'b0, src} == dst_end - (REG_IDX_W + 1)'(src_regs)));
  endfunction

  function automatic sb_opnd_t opnd(logic [REG_IDX_W-1:0] vreg, logic [3:0] regs, sb_rate_e rate);
    sb_opnd_t o;
    o.valid = 1'b1;
    o.base  = {vreg, 1'b0};
    o.rows  = ROW_LIM_W'(regs) << 1;
    o.rate  = rate;
    return o;
  endfunction

  // A narrower destination may overlap a source only in the source's lowest register
  function automatic logic low_overlap_ok(logic [REG_IDX_W-1:0] src, logic [3:0] src_regs,
                                          logic [REG_IDX_W-1:0] dst, logic [3:0] dst_regs);
    logic [REG_IDX_W:0] src_end;
    logic [REG_IDX_W:0] dst_end;
    logic overlap;
    src_end = {1'b0, src} + (REG_IDX_W + 1)'(src_regs);
    dst_end = {1'b0, dst} + (REG_IDX_W + 1)'(dst_regs);
    overlap = ({1'b0, src} < dst_end) && ({1'b0, dst} < src_end);
    return !overlap || (src == dst);
  endfunction

  // Instruction for ev_perm
  /* verilator lint_off UNUSEDSIGNAL */
  // the record also holds the fields of the other units, unused here
  function automatic perm_instr_t seq_perm_instr(seq_instr_t instr, logic [ID_W-1:0] id);
    perm_instr_t perm;
    perm.id = id;
    perm.op = perm_op_e'(instr.op);
    perm.sew = instr.sew;
    perm.vlmul = instr.vlmul;
    perm.vm = instr.vm;
    perm.vd = instr.vd;
    perm.vs1 = instr.vs1;
    perm.vs2 = instr.vs2;
    perm.vl = instr.vl;
    perm.vstart = instr.vstart;
    perm.scalar = instr.opnd_a;
    return perm;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Instruction for ev_red
  /* verilator lint_off UNUSEDSIGNAL */
  // the record also holds the fields of the other units, unused here
  function automatic red_instr_t seq_red_instr(seq_instr_t instr, logic [ID_W-1:0] id);
    red_instr_t red;
    red.id = id;
    red.op = red_op_e'(instr.op);
    red.sew = instr.sew;
    red.vlmul = instr.vlmul;
    red.widen = instr.widen;
    red.vm = instr.vm;
    red.vd = instr.vd;
    red.vs1 = instr.vs1;
    red.vs2 = instr.vs2;
    red.vl = instr.vl;
    red.frm = instr.frm;
    return red;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Memory instruction for the page checker and the pipes
  /* verilator lint_off UNUSEDSIGNAL */
  // the record also holds the FMA fields and the registration, unused here
  function automatic mem_instr_t seq_mem_instr(seq_instr_t instr, logic [ID_W-1:0] id);
    mem_instr_t mem;
    mem.id = id;
    mem.store = instr.store;
    mem.mode = instr.mode;
    mem.nf = instr.nf;
    mem.eew = instr.eew;
    mem.sew = instr.mem_sew;
    mem.vlmul = instr.mem_vlmul;
    mem.vd = instr.vd;
    mem.vs2 = instr.vs2;
    mem.vm = instr.vm;
    mem.evl = instr.vl;
    mem.vstart = instr.vstart;
    mem.base = instr.opnd_a;
    mem.stride = instr.opnd_b;
    return mem;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
