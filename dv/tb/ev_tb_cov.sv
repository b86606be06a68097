// Functional coverage of the test plan, written out with +COVERAGE_FILE=<file>
module ev_tb_cov
  import ev_tb_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       resp_valid,
    input logic       resp_ready,
    input logic [2:0] resp_kind,
    input logic [3:0] resp_cause,
    input logic [8:0] resp_elem,
    input logic       rvalid,
    input logic       rready,
    input logic [1:0] rresp,
    input logic       bvalid,
    input logic       bready,
    input logic [1:0] bresp,
    input logic       mmu_resp_valid,
    input logic [1:0] mmu_resp_size,
    input logic       mmu_resp_page_fault,
    input logic       mmu_resp_access_fault
);

  // Instruction classes
  localparam int CL_VSET = 0;
  localparam int CL_CSR = 1;
  localparam int CL_FMA = 2;
  localparam int CL_WFMA = 3;
  localparam int CL_FARITH = 4;
  localparam int CL_WFARITH = 5;
  localparam int CL_LOAD_UNIT = 6;
  localparam int CL_LOAD_STRIDED = 7;
  localparam int CL_LOAD_WHOLE = 8;
  localparam int CL_LOAD_MASK = 9;
  localparam int CL_LOAD_FF = 10;
  localparam int CL_STORE_UNIT = 11;
  localparam int CL_STORE_STRIDED = 12;
  localparam int CL_STORE_WHOLE = 13;
  localparam int CL_STORE_MASK = 14;
  localparam int CL_OTHER = 15;
  localparam int CL_IALU = 16;
  localparam int CL_IWIDE = 17;
  localparam int CL_FIXED = 18;
  localparam int CL_CVT = 19;
  localparam int CL_FDIV = 20;
  localparam int CL_PERM = 21;
  localparam int CL_MASK = 22;
  localparam int CL_SCALAR = 23;
  localparam int CL_LOAD_IDX_UNORD = 24;
  localparam int CL_LOAD_IDX_ORD = 25;
  localparam int CL_STORE_IDX_UNORD = 26;
  localparam int CL_STORE_IDX_ORD = 27;
  localparam int CL_LOAD_SEG = 28;
  localparam int CL_LOAD_SEG_STRIDED = 29;
  localparam int CL_LOAD_SEG_IDX = 30;
  localparam int CL_LOAD_SEG_FF = 31;
  localparam int CL_STORE_SEG = 32;
  localparam int CL_STORE_SEG_STRIDED = 33;
  localparam int CL_STORE_SEG_IDX = 34;

  // Kinds of the indexed and segment accesses
  localparam int MK_UNIT = 0;
  localparam int MK_STRIDED = 1;
  localparam int MK_IDX_UNORD = 2;
  localparam int MK_IDX_ORD = 3;
  localparam int MK_FF = 4;

  // Class of an instruction of the integer, conversion, divide and permutation units
  function automatic int unit_class_of(logic [31:0] insn);
    string name = ev_ref_model_pkg::opv_name(insn[14:12], insn[31:26], int'(insn[19:15]),
                                             int'(insn[24:20]), insn[25]);
    if (name == "") return CL_OTHER;
    if (ev_ref_model_pkg::in_list(name, "vmv.x.s vfmv.f.s vcpop vfirst vmv.s.x vfmv.s.f"))
      return CL_SCALAR;
    if (ev_ref_model_pkg::in_list(name, {"vmand vmnand vmandn vmxor vmor vmnor vmorn vmxnor ",
                                         "vmsbf vmsif vmsof"}))
      return CL_MASK;
    if (ev_ref_model_pkg::in_list(name, {"vslideup vslidedown vslide1up vslide1down vfslide1up ",
                                         "vfslide1down vrgather vrgatherei16 vcompress viota ",
                                         "vid vmvnr"}))
      return CL_PERM;
    if (ev_ref_model_pkg::in_list(name, "vfdiv vfrdiv vfsqrt vfrec7 vfrsqrt7 vdivu vdiv vremu vrem"))
      return CL_FDIV;
    if (ev_ref_model_pkg::in_list(name, {"vsaddu vsadd vssubu vssub vaaddu vaadd vasubu vasub ",
                                         "vsmul vssrl vssra vnclipu vnclip"}))
      return CL_FIXED;
    if (insn[14:12] == F3_OPFVV || insn[14:12] == F3_OPFVF) return CL_CVT;
    if (name.substr(0, 1) == "vw" ||
        ev_ref_model_pkg::in_list(name, {"vnsrl vnsra vzext.vf2 vsext.vf2 vzext.vf4 vsext.vf4 ",
                                         "vzext.vf8 vsext.vf8"}))
      return CL_IWIDE;
    return CL_IALU;
  endfunction

  function automatic int fp_op_of(logic [31:0] insn);
    for (int k = 0; k < NUM_FMA_OPS; k++) if (fma_funct6(fma_op_e'(k)) == insn[31:26]) return k;
    return -1;
  endfunction

  function automatic int class_of(logic [31:0] insn);
    bit store = insn[6:0] == OPC_STOREFP;
    int mop = int'(insn[27:26]);
    int umop = int'(insn[24:20]);
    int op;
    if (insn[6:0] == OPC_OPV && insn[14:12] == F3_OPCFG) return CL_VSET;
    if (insn[6:0] == OPC_SYSTEM) return CL_CSR;
    if (insn[6:0] == OPC_OPV && (insn[14:12] == F3_OPFVV || insn[14:12] == F3_OPFVF)) begin
      op = fp_op_of(insn);
      if (op < 0 || (insn[14:12] == F3_OPFVV && op == OP_FRSUB)) return unit_class_of(insn);
      if (fma_reads_vd(fma_op_e'(op))) return fma_is_widening(fma_op_e'(op)) ? CL_WFMA : CL_FMA;
      return fma_is_widening(fma_op_e'(op)) ? CL_WFARITH : CL_FARITH;
    end
    if ((insn[6:0] == OPC_LOADFP || store) && insn[14:12] inside {3'b000, 3'b101, 3'b110, 3'b111}
        && !insn[28]) begin
      bit segment = insn[31:29] != 0;
      if (mop == 1 || mop == 3) begin
        if (segment) return store ? CL_STORE_SEG_IDX : CL_LOAD_SEG_IDX;
        if (mop == 3) return store ? CL_STORE_IDX_ORD : CL_LOAD_IDX_ORD;
        return store ? CL_STORE_IDX_UNORD : CL_LOAD_IDX_UNORD;
      end
      if (mop == 2) begin
        if (segment) return store ? CL_STORE_SEG_STRIDED : CL_LOAD_SEG_STRIDED;
        return store ? CL_STORE_STRIDED : CL_LOAD_STRIDED;
      end
      if (umop == 5'b01000) return store ? CL_STORE_WHOLE : CL_LOAD_WHOLE;
      if (umop == 5'b01011) return store ? CL_STORE_MASK : CL_LOAD_MASK;
      if (umop == 5'b10000 && !store) return segment ? CL_LOAD_SEG_FF : CL_LOAD_FF;
      if (umop == 0 && segment) return store ? CL_STORE_SEG : CL_LOAD_SEG;
      if (umop == 0) return store ? CL_STORE_UNIT : CL_LOAD_UNIT;
    end
    if (insn[6:0] == OPC_OPV) return unit_class_of(insn);
    return CL_OTHER;
  endfunction

  // Instruction class x SEW x LMUL, mask and vstart; SEW 0 stands for vill and hits no bin
  covergroup cg_insn with function sample (
      int cls, int sew, int lmul_code, bit masked, bit vstart_nonzero
  );
    cp_class: coverpoint cls {
      bins vset = {CL_VSET};
      bins csr = {CL_CSR};
      bins fma = {CL_FMA};
      bins wfma = {CL_WFMA};
      bins farith = {CL_FARITH};
      bins wfarith = {CL_WFARITH};
      bins load_unit = {CL_LOAD_UNIT};
      bins load_strided = {CL_LOAD_STRIDED};
      bins load_whole = {CL_LOAD_WHOLE};
      bins load_mask = {CL_LOAD_MASK};
      bins load_ff = {CL_LOAD_FF};
      bins store_unit = {CL_STORE_UNIT};
      bins store_strided = {CL_STORE_STRIDED};
      bins store_whole = {CL_STORE_WHOLE};
      bins store_mask = {CL_STORE_MASK};
      bins other = {CL_OTHER};
      bins ialu = {CL_IALU};
      bins iwide = {CL_IWIDE};
      bins fixed = {CL_FIXED};
      bins cvt = {CL_CVT};
      bins fdiv = {CL_FDIV};
      bins perm = {CL_PERM};
      bins mask = {CL_MASK};
      bins scalar = {CL_SCALAR};
      bins load_idx_unord = {CL_LOAD_IDX_UNORD};
      bins load_idx_ord = {CL_LOAD_IDX_ORD};
      bins store_idx_unord = {CL_STORE_IDX_UNORD};
      bins store_idx_ord = {CL_STORE_IDX_ORD};
      bins load_seg = {CL_LOAD_SEG};
      bins load_seg_strided = {CL_LOAD_SEG_STRIDED};
      bins load_seg_idx = {CL_LOAD_SEG_IDX};
      bins load_seg_ff = {CL_LOAD_SEG_FF};
      bins store_seg = {CL_STORE_SEG};
      bins store_seg_strided = {CL_STORE_SEG_STRIDED};
      bins store_seg_idx = {CL_STORE_SEG_IDX};
    }
    cp_sew: coverpoint sew {bins e8 = {8}; bins e16 = {16}; bins e32 = {32}; bins e64 = {64};}
    cp_lmul: coverpoint lmul_code {
      bins mf8 = {5};
      bins mf4 = {6};
      bins mf2 = {7};
      bins m1 = {0};
      bins m2 = {1};
      bins m4 = {2};
      bins m8 = {3};
    }
    cp_masked: coverpoint masked {bins unmasked = {0}; bins masked = {1};}
    cp_vstart: coverpoint vstart_nonzero {bins zero = {0}; bins nonzero = {1};}
    x_class_sew_lmul: cross cp_class, cp_sew, cp_lmul;
    x_class_masked: cross cp_class, cp_masked;
    x_class_vstart: cross cp_class, cp_vstart;
  endgroup

  // FP operation x form, and the rounding mode
  covergroup cg_fp with function sample (int op, bit scalar, int frm);
    cp_op: coverpoint op {bins op[] = {[0 : NUM_FMA_OPS - 1]};}
    cp_form: coverpoint scalar {bins vv = {0}; bins vf = {1};}
    cp_frm: coverpoint frm {
      bins rne = {0};
      bins rtz = {1};
      bins rdn = {2};
      bins rup = {3};
      bins rmm = {4};
      bins reserved = {[5 : 7]};
    }
    x_op_form: cross cp_op, cp_form;
  endgroup

  // Response kinds by issue mode, fault causes by element position
  covergroup cg_resp with function sample (int kind, int mode, int cause, int fault_elem);
    cp_kind: coverpoint kind {
      bins accept = {0};
      bins value = {1};
      bins illegal = {2};
      bins nofault = {3};
      bins fault = {4};
      bins trim = {5};
    }
    cp_mode: coverpoint mode {
      bins step = {MODE_STEP}; bins b2b = {MODE_B2B}; bins memwait = {MODE_MEMWAIT};
    }
    cp_cause: coverpoint cause {
      bins illegal = {2};
      bins load_access = {5};
      bins store_access = {7};
      bins load_page = {13};
      bins store_page = {15};
    }
    cp_fault_cause: coverpoint cause {
      bins load_access = {5};
      bins store_access = {7};
      bins load_page = {13};
      bins store_page = {15};
    }
    cp_fault_elem: coverpoint fault_elem {bins first = {0}; bins later = {[1 : 511]};}
    x_kind_mode: cross cp_kind, cp_mode;
    x_cause_elem: cross cp_fault_cause, cp_fault_elem;
  endgroup

  // AXI response kinds per direction
  covergroup cg_axi with function sample (bit write, int resp);
    cp_dir: coverpoint write {bins read = {0}; bins write = {1};}
    cp_resp: coverpoint resp {bins okay = {0}; bins slverr = {2}; bins decerr = {3};}
    x_dir_resp: cross cp_dir, cp_resp;
  endgroup

  // MMU answers by page size and outcome
  covergroup cg_mmu with function sample (int size, int outcome);
    cp_size: coverpoint size {bins page_4k = {0}; bins page_2m = {1}; bins page_1g = {2};}
    cp_outcome: coverpoint outcome {bins ok = {0}; bins page_fault = {1}; bins access_fault = {2};}
    x_size_outcome: cross cp_size, cp_outcome;
  endgroup

  // Indexed and segment accesses: kind x direction x fields, and the index EEW of the indexed
  // kinds. Fault-only-first exists for loads only.
  covergroup cg_segidx with function sample (int kind, bit store, int nf, int index_eew);
    cp_kind: coverpoint kind {
      bins unit = {MK_UNIT};
      bins strided = {MK_STRIDED};
      bins idx_unord = {MK_IDX_UNORD};
      bins idx_ord = {MK_IDX_ORD};
      bins ff = {MK_FF};
    }
    cp_indexed: coverpoint kind {bins idx_unord = {MK_IDX_UNORD}; bins idx_ord = {MK_IDX_ORD};}
    cp_dir: coverpoint store {bins load = {0}; bins store = {1};}
    cp_nf: coverpoint nf {bins nf[] = {[1 : 8]};}
    cp_index_eew: coverpoint index_eew {bins e8 = {8}; bins e16 = {16}; bins e32 = {32}; bins e64 = {64};}
    x_kind_dir_nf: cross cp_kind, cp_dir, cp_nf;
    x_indexed_dir_eew: cross cp_indexed, cp_dir, cp_index_eew;
  endgroup

  // Scenarios of the test plan that no cross above shows
  localparam int SC_OSUM_VL_ZERO = 0;
  localparam int SC_OSUM_NAN_MIDDLE = 1;
  localparam int SC_RESUME_MASK_UNDISTURBED = 2;
  localparam int SC_FF_FAULT_FIRST = 3;
  localparam int SC_FF_TRIM = 4;
  localparam int SC_SCATTER_ORDERED_OVERLAP = 5;
  localparam int SC_FMA_RDN = 6;
  localparam int SC_RESET_BUSY = 7;
  localparam int SC_ACCEPT_AFTER_RESET = 8;
  localparam int SC_FLUSH_TRANSLATING = 9;
  localparam int SC_FLAG_NX = 10;
  localparam int SC_FLAG_UF = 11;
  localparam int SC_FLAG_OF = 12;
  localparam int SC_FLAG_DZ = 13;
  localparam int SC_FLAG_NV = 14;
  localparam int SC_VXSAT = 15;
  localparam int SC_BUS_ERROR = 16;
  localparam int SC_VL_ZERO = 17;
  localparam int SC_SEG_FAULT_LATER = 18;
  localparam int SC_IDX_FAULT_LATER = 19;

  covergroup cg_plan with function sample (int scenario);
    cp_scenario: coverpoint scenario {
      bins osum_vl_zero = {SC_OSUM_VL_ZERO};
      bins osum_nan_middle = {SC_OSUM_NAN_MIDDLE};
      bins resume_mask_undisturbed = {SC_RESUME_MASK_UNDISTURBED};
      bins ff_fault_first = {SC_FF_FAULT_FIRST};
      bins ff_trim = {SC_FF_TRIM};
      bins scatter_ordered_overlap = {SC_SCATTER_ORDERED_OVERLAP};
      bins fma_rdn = {SC_FMA_RDN};
      bins reset_busy = {SC_RESET_BUSY};
      bins accept_after_reset = {SC_ACCEPT_AFTER_RESET};
      bins flush_translating = {SC_FLUSH_TRANSLATING};
      bins flag_nx = {SC_FLAG_NX};
      bins flag_uf = {SC_FLAG_UF};
      bins flag_of = {SC_FLAG_OF};
      bins flag_dz = {SC_FLAG_DZ};
      bins flag_nv = {SC_FLAG_NV};
      bins vxsat = {SC_VXSAT};
      bins bus_error = {SC_BUS_ERROR};
      bins vl_zero = {SC_VL_ZERO};
      bins seg_fault_later = {SC_SEG_FAULT_LATER};
      bins idx_fault_later = {SC_IDX_FAULT_LATER};
    }
  endgroup

  // Shared register write ports in one cycle: each writer idle, writing (fire) or held off
  // (valid without ready), sampled when two or more are not idle
  localparam int WR_IDLE = 0;
  localparam int WR_FIRE = 1;
  localparam int WR_HELD = 2;

  covergroup cg_wrport with function sample (int lsu, int perm, int red, int div);
    cp_lsu: coverpoint lsu {bins fire = {WR_FIRE}; bins held = {WR_HELD};}
    cp_perm: coverpoint perm {bins fire = {WR_FIRE}; bins held = {WR_HELD};}
    cp_red: coverpoint red {bins fire = {WR_FIRE}; bins held = {WR_HELD};}
    cp_div: coverpoint div {bins fire = {WR_FIRE}; bins held = {WR_HELD};}
    x_lsu_perm: cross cp_lsu, cp_perm;
    x_lsu_red: cross cp_lsu, cp_red;
    x_lsu_div: cross cp_lsu, cp_div;
    x_perm_red: cross cp_perm, cp_red;
    x_perm_div: cross cp_perm, cp_div;
    x_red_div: cross cp_red, cp_div;
  endgroup

  // A lane's divide result held because its bank is taken, by the writer that takes it (the
  // lane's own pipelines when no shared port writes)
  localparam int WB_LSU = 0;
  localparam int WB_PERM = 1;
  localparam int WB_RED = 2;
  localparam int WB_OWN = 3;

  covergroup cg_wrport_lane with function sample (int lane, int taker);
    cp_lane: coverpoint lane {bins lane[] = {[0 : 3]};}
    cp_taker: coverpoint taker {
      bins lsu = {WB_LSU}; bins perm = {WB_PERM}; bins red = {WB_RED}; bins own = {WB_OWN};
    }
    x_lane_taker: cross cp_lane, cp_taker;
  endgroup

  cg_insn insn_cov = new;
  cg_segidx segidx_cov = new;
  cg_fp   fp_cov = new;
  cg_resp resp_cov = new;
  cg_axi  axi_cov = new;
  cg_mmu  mmu_cov = new;
  cg_plan plan_cov = new;
  cg_wrport wrport_cov = new;
  cg_wrport_lane wrport_lane_cov = new;

  // Classes of the accepted instructions whose response is still due, oldest first
  int resp_class_q[$];
  int early_answers;
  int translations;
  bit busy_q;
  bit reset_after_traffic;
  bit first_after_reset;
  bit bus_error_q;


  function automatic bit is_nan(logic [63:0] value, int sew_bits);
    case (sew_bits)
      16: return value[14:10] == '1 && value[9:0] != 0;
      32: return value[30:23] == '1 && value[22:0] != 0;
      64: return value[62:52] == '1 && value[51:0] != 0;
      default: return 0;
    endcase
  endfunction

  // Ordered reductions with vl 0 or a NaN on an active element between the first and the last
  function automatic void sample_osum(logic [31:0] insn);
    int vs2 = int'(insn[24:20]);
    int sew_bits = ev_ref_model_pkg::sew();
    bit known;
    if (ev_ref_model_pkg::vl == 0) begin
      plan_cov.sample(SC_OSUM_VL_ZERO);
      return;
    end
    for (int i = 1; i + 1 < int'(ev_ref_model_pkg::vl); i++) begin
      if ((insn[25] || ev_ref_model_pkg::mask_bit(i)) &&
          is_nan(ev_ref_model_pkg::get_elem(vs2, i, sew_bits / 8, known), sew_bits)) begin
        plan_cov.sample(SC_OSUM_NAN_MIDDLE);
        return;
      end
    end
  endfunction

  // An ordered scatter in which two active elements write a common byte
  function automatic void sample_scatter(logic [31:0] insn);
    int vs2 = int'(insn[24:20]);
    int sew_bytes = ev_ref_model_pkg::sew() / 8;
    int index_bytes = (insn[14:12] == 3'b000) ? 1 : (insn[14:12] == 3'b101) ? 2 :
        (insn[14:12] == 3'b110) ? 4 : 8;
    bit written[longint unsigned];
    bit known;
    for (int i = int'(ev_ref_model_pkg::vstart); i < int'(ev_ref_model_pkg::vl); i++) begin
      longint unsigned offset;
      if (!insn[25] && !ev_ref_model_pkg::mask_bit(i)) continue;
      offset = ev_ref_model_pkg::get_elem(vs2, i, index_bytes, known);
      for (int k = 0; k < sew_bytes; k++) begin
        if (written.exists(offset + longint'(k))) begin
          plan_cov.sample(SC_SCATTER_ORDERED_OVERLAP);
          return;
        end
        written[offset+longint'(k)] = 1;
      end
    end
  endfunction

  function automatic void sample_plan(logic [31:0] insn, logic [2:0] frm, int cls);
    bit vill = ev_ref_model_pkg::vill();
    bit arithmetic = cls inside {[CL_FMA : CL_WFARITH], [CL_IALU : CL_FDIV]};
    if (vill) return;
    if (cls inside {CL_FMA, CL_WFMA} && frm == 3'd2) plan_cov.sample(SC_FMA_RDN);
    if (arithmetic && ev_ref_model_pkg::vl == 0) plan_cov.sample(SC_VL_ZERO);
    if (arithmetic && !insn[25] && ev_ref_model_pkg::vstart != 0 && !ev_ref_model_pkg::vtype[7])
      plan_cov.sample(SC_RESUME_MASK_UNDISTURBED);
    if (insn[6:0] == OPC_OPV && insn[14:12] == F3_OPFVV &&
        insn[31:26] inside {6'b000011, 6'b110011})
      sample_osum(insn);
    if (cls == CL_STORE_IDX_ORD) sample_scatter(insn);
  endfunction

  // Memory answers by the class of the instruction they answer
  function automatic void sample_answer(logic [2:0] kind, int elem);
    int cls;
    // An answer in the cycle of its acceptance may come before the push of its class
    if (resp_class_q.size() == 0) begin
      early_answers++;
      if (kind == RESP_TRIM) plan_cov.sample(SC_FF_TRIM);
      return;
    end
    cls = resp_class_q.pop_front();
    if (kind == RESP_FAULT && elem == 0 && cls inside {CL_LOAD_FF, CL_LOAD_SEG_FF})
      plan_cov.sample(SC_FF_FAULT_FIRST);
    if (kind == RESP_TRIM) plan_cov.sample(SC_FF_TRIM);
    if (kind == RESP_FAULT && elem > 0 &&
        cls inside {[CL_LOAD_SEG : CL_STORE_SEG_IDX]} && !(cls inside {CL_LOAD_IDX_UNORD,
        CL_LOAD_IDX_ORD, CL_STORE_IDX_UNORD, CL_STORE_IDX_ORD}))
      plan_cov.sample(SC_SEG_FAULT_LATER);
    if (kind == RESP_FAULT && elem > 0 && cls inside {[CL_LOAD_IDX_UNORD : CL_STORE_IDX_ORD]})
      plan_cov.sample(SC_IDX_FAULT_LATER);
  endfunction

  // Called by the issue model for every accepted instruction, before the model executes it
  function automatic void sample_insn(logic [31:0] insn, logic [2:0] frm);
    int cls = class_of(insn);
    bit vill = ev_ref_model_pkg::vill();
    bit has_vm = cls inside {[CL_FMA : CL_WFARITH], CL_LOAD_UNIT, CL_LOAD_STRIDED, CL_LOAD_FF,
                             CL_STORE_UNIT, CL_STORE_STRIDED, [CL_IALU : CL_STORE_SEG_IDX]};
    insn_cov.sample(cls, vill ? 0 : ev_ref_model_pkg::sew(),
                    vill ? -1 : int'(ev_ref_model_pkg::vtype[2:0]), has_vm && !insn[25],
                    ev_ref_model_pkg::vstart != 0);
    sample_plan(insn, frm, cls);
    if (early_answers > 0) early_answers--;
    else resp_class_q.push_back(cls);
    if (cls inside {[CL_FMA : CL_WFARITH]})
      fp_cov.sample(fp_op_of(insn), insn[14:12] == F3_OPFVF, int'(frm));
    if (cls inside {[CL_LOAD_IDX_UNORD : CL_STORE_SEG_IDX]} && !vill) begin
      int mop = int'(insn[27:26]);
      int kind = (mop == 1) ? MK_IDX_UNORD : (mop == 3) ? MK_IDX_ORD : (mop == 2) ? MK_STRIDED :
          (cls == CL_LOAD_SEG_FF) ? MK_FF : MK_UNIT;
      int index_eew = (insn[14:12] == 3'b000) ? 8 : (insn[14:12] == 3'b101) ? 16 :
          (insn[14:12] == 3'b110) ? 32 : 64;
      segidx_cov.sample(kind, insn[6:0] == OPC_STOREFP, int'(insn[31:29]) + 1,
                        (mop == 1 || mop == 3) ? index_eew : 0);
    end
  endfunction

  function automatic int wr_state(logic valid, logic ready);
    return !valid ? WR_IDLE : ready ? WR_FIRE : WR_HELD;
  endfunction

  // The ports as ev_top connects them; the divide result goes in all lanes at once
  logic [3:0] div_valid;
  logic [3:0] div_ready;
  logic div_go;
  assign div_valid = {ev_tb_top.u_dut.g_lane[3].u_lane.fdiv_wr_valid_o,
                      ev_tb_top.u_dut.g_lane[2].u_lane.fdiv_wr_valid_o,
                      ev_tb_top.u_dut.g_lane[1].u_lane.fdiv_wr_valid_o,
                      ev_tb_top.u_dut.g_lane[0].u_lane.fdiv_wr_valid_o};
  assign div_ready = {ev_tb_top.u_dut.g_lane[3].u_lane.fdiv_wr_ready_o,
                      ev_tb_top.u_dut.g_lane[2].u_lane.fdiv_wr_ready_o,
                      ev_tb_top.u_dut.g_lane[1].u_lane.fdiv_wr_ready_o,
                      ev_tb_top.u_dut.g_lane[0].u_lane.fdiv_wr_ready_o};
  assign div_go = ev_tb_top.u_dut.g_lane[0].u_lane.fdiv_wr_go_i;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      automatic int lsu = wr_state(ev_tb_top.u_dut.lsu_wr.valid, ev_tb_top.u_dut.lsu_wr.ready);
      automatic int perm = wr_state(ev_tb_top.u_dut.perm_wr.valid, ev_tb_top.u_dut.perm_wr.ready);
      automatic int red = wr_state(ev_tb_top.u_dut.red_wr.valid, ev_tb_top.u_dut.red_wr.ready);
      automatic int div = wr_state(div_valid != 0, div_go);
      if (int'(lsu != WR_IDLE) + int'(perm != WR_IDLE) + int'(red != WR_IDLE) +
          int'(div != WR_IDLE) >= 2)
        wrport_cov.sample(lsu, perm, red, div);
      for (int l = 0; l < 4; l++) begin
        if (div_valid[l] && !div_ready[l])
          wrport_lane_cov.sample(l, lsu == WR_FIRE ? WB_LSU : perm == WR_FIRE ? WB_PERM :
                                 red == WR_FIRE ? WB_RED : WB_OWN);
      end
      if (resp_valid && resp_ready) begin
        resp_cov.sample(
            int'(resp_kind), int'(ev_tb_top.u_issue.mode),
            (resp_kind == RESP_FAULT || resp_kind == RESP_ILLEGAL) ? int'(resp_cause) : 0,
            (resp_kind == RESP_FAULT) ? int'(resp_elem) : -1);
        sample_answer(resp_kind, int'(resp_elem));
      end
      if (rvalid && rready) axi_cov.sample(1'b0, int'(rresp));
      if (bvalid && bready) axi_cov.sample(1'b1, int'(bresp));
      if (mmu_resp_valid)
        mmu_cov.sample(int'(mmu_resp_size),
                       mmu_resp_page_fault ? 1 : mmu_resp_access_fault ? 2 : 0);

      // Flags, saturation and bus errors as the core sees them
      if (ev_tb_top.fflags_valid)
        for (int f = 0; f < 5; f++) if (ev_tb_top.fflags[f]) plan_cov.sample(SC_FLAG_NX + f);
      if (ev_tb_top.vxsat_valid) plan_cov.sample(SC_VXSAT);
      if (ev_tb_top.bus_error && !bus_error_q) plan_cov.sample(SC_BUS_ERROR);
      bus_error_q <= ev_tb_top.bus_error;

      // A flush while a translation is outstanding
      if (ev_tb_top.mmu_flush_req && translations > 0) plan_cov.sample(SC_FLUSH_TRANSLATING);
      translations <= translations + int'(ev_tb_top.mmu_req_valid && ev_tb_top.mmu_req_ready) -
          int'(mmu_resp_valid);

      // Reset in mid-traffic and an instruction taken in the first cycle after it
      if (first_after_reset && reset_after_traffic && ev_tb_top.issue_valid &&
          ev_tb_top.issue_ready)
        plan_cov.sample(SC_ACCEPT_AFTER_RESET);
      first_after_reset <= 1'b0;
      busy_q <= !ev_tb_top.drained;
    end else begin
      if (busy_q) plan_cov.sample(SC_RESET_BUSY);
      reset_after_traffic <= reset_after_traffic | busy_q;
      busy_q <= 1'b0;
      first_after_reset <= 1'b1;
      translations <= 0;
      bus_error_q <= 1'b0;
      resp_class_q.delete();
      early_answers = 0;
    end
  end

endmodule
