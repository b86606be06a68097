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
    logic                 reads_vd;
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
