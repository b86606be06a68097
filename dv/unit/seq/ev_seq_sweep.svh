// Encoding sweep of the ev_seq testbench: every answer against the reference model

  perm_instr_t perm_log[$];
  red_instr_t  red_log [$];
  always @(posedge clk) begin
    if (perm.valid && perm.ready) perm_log.push_back(perm.instr);
    if (red.valid && red.ready) red_log.push_back(red.instr);
  end

  int sweep_errors = 0;
  int sweep_kinds[string];

  function automatic void sweep_fail(string msg);
    sweep_errors++;
    errors++;
    if (sweep_errors <= 40) $display("%0t ERROR %s", $time, msg);
  endfunction

  function automatic void sweep_count(string what);
    if (sweep_kinds.exists(what)) sweep_kinds[what]++;
    else sweep_kinds[what] = 1;
  endfunction

  // Operation names of the model mapped to the unit and operation code of a micro-op

  function automatic bit lane_op_of(string name, output unit_e unit, output int op);
    unit = UNIT_IALU;
    op = -1;
    case (name)
      "vadd": op = IALU_ADD;
      "vsub": op = IALU_SUB;
      "vrsub": op = IALU_RSUB;
      "vminu": op = IALU_MINU;
      "vmin": op = IALU_MIN;
      "vmaxu": op = IALU_MAXU;
      "vmax": op = IALU_MAX;
      "vand": op = IALU_AND;
      "vor": op = IALU_OR;
      "vxor": op = IALU_XOR;
      "vadc": op = IALU_ADC;
      "vmadc": op = IALU_MADC;
      "vsbc": op = IALU_SBC;
      "vmsbc": op = IALU_MSBC;
      "vmerge": op = IALU_MERGE;
      "vmv.v": op = IALU_MV;
      "vmseq": op = IALU_MSEQ;
      "vmsne": op = IALU_MSNE;
      "vmsltu": op = IALU_MSLTU;
      "vmslt": op = IALU_MSLT;
      "vmsleu": op = IALU_MSLEU;
      "vmsle": op = IALU_MSLE;
      "vmsgtu": op = IALU_MSGTU;
      "vmsgt": op = IALU_MSGT;
      "vsaddu": op = IALU_SADDU;
      "vsadd": op = IALU_SADD;
      "vssubu": op = IALU_SSUBU;
      "vssub": op = IALU_SSUB;
      "vsll": op = IALU_SLL;
      "vsmul": op = IALU_SMUL;
      "vsrl": op = IALU_SRL;
      "vsra": op = IALU_SRA;
      "vssrl": op = IALU_SSRL;
      "vssra": op = IALU_SSRA;
      "vnsrl": op = IALU_NSRL;
      "vnsra": op = IALU_NSRA;
      "vnclipu": op = IALU_NCLIPU;
      "vnclip": op = IALU_NCLIP;
      "vaaddu": op = IALU_AADDU;
      "vaadd": op = IALU_AADD;
      "vasubu": op = IALU_ASUBU;
      "vasub": op = IALU_ASUB;
      "vzext.vf2", "vzext.vf4", "vzext.vf8": op = IALU_ZEXT;
      "vsext.vf2", "vsext.vf4", "vsext.vf8": op = IALU_SEXT;
      "vmulhu": op = IALU_MULHU;
      "vmul": op = IALU_MUL;
      "vmulhsu": op = IALU_MULHSU;
      "vmulh": op = IALU_MULH;
      "vmadd": op = IALU_MADD;
      "vnmsub": op = IALU_NMSUB;
      "vmacc": op = IALU_MACC;
      "vnmsac": op = IALU_NMSAC;
      "vwaddu", "vwaddu.w": op = IALU_WADDU;
      "vwadd", "vwadd.w": op = IALU_WADD;
      "vwsubu", "vwsubu.w": op = IALU_WSUBU;
      "vwsub", "vwsub.w": op = IALU_WSUB;
      "vwmulu": op = IALU_WMULU;
      "vwmulsu": op = IALU_WMULSU;
      "vwmul": op = IALU_WMUL;
      "vwmaccu": op = IALU_WMACCU;
      "vwmacc": op = IALU_WMACC;
      "vwmaccus": op = IALU_WMACCUS;
      "vwmaccsu": op = IALU_WMACCSU;
      default: ;
    endcase
    if (op >= 0) return 1;
    unit = UNIT_FDIV;
    case (name)
      "vdivu": op = FDIV_DIVU;
      "vdiv": op = FDIV_DIVS;
      "vremu": op = FDIV_REMU;
      "vrem": op = FDIV_REMS;
      "vfsqrt": op = FDIV_SQRT;
      "vfrsqrt7": op = FDIV_RSQRT7;
      "vfrec7": op = FDIV_REC7;
      "vfdiv": op = FDIV_DIV;
      "vfrdiv": op = FDIV_RDIV;
      default: ;
    endcase
    if (op >= 0) return 1;
    unit = UNIT_CVT;
    case (name)
      "vfmin": op = CVT_MIN;
      "vfmax": op = CVT_MAX;
      "vfsgnj": op = CVT_SGNJ;
      "vfsgnjn": op = CVT_SGNJN;
      "vfsgnjx": op = CVT_SGNJX;
      "vfcvt.xu.f", "vfwcvt.xu.f", "vfncvt.xu.f": op = CVT_XU_F;
      "vfcvt.x.f", "vfwcvt.x.f", "vfncvt.x.f": op = CVT_X_F;
      "vfcvt.f.xu", "vfwcvt.f.xu", "vfncvt.f.xu": op = CVT_F_XU;
      "vfcvt.f.x", "vfwcvt.f.x", "vfncvt.f.x": op = CVT_F_X;
      "vfcvt.rtz.xu.f", "vfwcvt.rtz.xu.f", "vfncvt.rtz.xu.f": op = CVT_RTZ_XU_F;
      "vfcvt.rtz.x.f", "vfwcvt.rtz.x.f", "vfncvt.rtz.x.f": op = CVT_RTZ_X_F;
      "vfwcvt.f.f", "vfncvt.f.f": op = CVT_F_F;
      "vfncvt.rod.f.f": op = CVT_ROD_F_F;
      "vfclass": op = CVT_CLASS;
      "vfmerge": op = CVT_MERGE;
      "vfmv.v.f": op = CVT_MV;
      "vmfeq": op = CVT_MFEQ;
      "vmfle": op = CVT_MFLE;
      "vmflt": op = CVT_MFLT;
      "vmfne": op = CVT_MFNE;
      "vmfgt": op = CVT_MFGT;
      "vmfge": op = CVT_MFGE;
      default: ;
    endcase
    return op >= 0;
  endfunction

  function automatic int perm_op_of(string name, logic [2:0] funct3);
    case (name)
      "vslideup": return PERM_SLIDEUP;
      "vslidedown": return PERM_SLIDEDOWN;
      "vslide1up", "vfslide1up": return PERM_SLIDE1UP;
      "vslide1down", "vfslide1down": return PERM_SLIDE1DOWN;
      "vrgather": return (funct3 == F3_OPIVV) ? PERM_RGATHER : PERM_RGATHER_X;
      "vrgatherei16": return PERM_RGATHEREI16;
      "vcompress": return PERM_COMPRESS;
      "vmand": return PERM_MAND;
      "vmnand": return PERM_MNAND;
      "vmandn": return PERM_MANDN;
      "vmxor": return PERM_MXOR;
      "vmor": return PERM_MOR;
      "vmnor": return PERM_MNOR;
      "vmorn": return PERM_MORN;
      "vmxnor": return PERM_MXNOR;
      "vcpop": return PERM_CPOP;
      "vfirst": return PERM_FIRST;
      "vmsbf": return PERM_MSBF;
      "vmsif": return PERM_MSIF;
      "vmsof": return PERM_MSOF;
      "viota": return PERM_IOTA;
      "vid": return PERM_ID;
      "vmv.x.s": return PERM_MV_X_S;
      "vmv.s.x": return PERM_MV_S_X;
      "vfmv.f.s": return PERM_FMV_F_S;
      "vfmv.s.f": return PERM_FMV_S_F;
      "vmvnr": return PERM_MV_NR;
      default: return -1;
    endcase
  endfunction

  function automatic int red_op_of(string name);
    case (name)
      "vredsum", "vwredsum": return RED_SUM;
      "vwredsumu": return RED_SUMU;
      "vredand": return RED_AND;
      "vredor": return RED_OR;
      "vredxor": return RED_XOR;
      "vredminu": return RED_MINU;
      "vredmin": return RED_MIN;
      "vredmaxu": return RED_MAXU;
      "vredmax": return RED_MAX;
      "vfredusum", "vfwredusum": return RED_FUSUM;
      "vfredosum", "vfwredosum": return RED_FOSUM;
      "vfredmin": return RED_FMIN;
      "vfredmax": return RED_FMAX;
      default: return -1;
    endcase
  endfunction

  // FMA family by funct6, with its widening shape
  function automatic int fma_op_of(logic [5:0] f6, output bit widen, output bit vs2_wide);
    widen = f6[5:4] == 2'b11;
    vs2_wide = f6 == 6'b110100 || f6 == 6'b110110;
    case (f6)
      6'b000000, 6'b110000, 6'b110100: return FMA_ADD;
      6'b000010, 6'b110010, 6'b110110: return FMA_SUB;
      6'b100111: return FMA_RSUB;
      6'b100100, 6'b111000: return FMA_MUL;
      6'b101100, 6'b111100: return FMA_MACC;
      6'b101101, 6'b111101: return FMA_NMACC;
      6'b101110, 6'b111110: return FMA_MSAC;
      6'b101111, 6'b111111: return FMA_NMSAC;
      6'b101000: return FMA_MADD;
      6'b101001: return FMA_NMADD;
      6'b101010: return FMA_MSUB;
      6'b101011: return FMA_NMSUB;
      default: return -1;
    endcase
  endfunction

  // Register group of EMUL eighths (at least one register)
  function automatic int regs8(int emul8);
    return emul8 < 8 ? 1 : emul8 / 8;
  endfunction

  // Scalar operand of a lane micro-op: the element at SEW, replicated over its slots of SEW
  // (2*SEW for a widening operation, with the element in the low half)
  function automatic logic [XLEN-1:0] lane_scalar(logic [XLEN-1:0] element, int sew_bits,
                                                  bit widen);
    int slot = widen ? 2 * sew_bits : sew_bits;
    logic [XLEN-1:0] value = '0;
    logic [XLEN-1:0] narrow;
    narrow = (sew_bits == 64) ? element : element & ((64'd1 << sew_bits) - 1);
    for (int k = 0; k < 64 / slot; k++) value |= narrow << (k * slot);
    return value;
  endfunction

  function automatic logic [XLEN-1:0] fp_boxed(logic [XLEN-1:0] value, int sew_bits);
    if (sew_bits == 64) return value;
    if ((value >> sew_bits) == ((64'd1 << (64 - sew_bits)) - 1)) return value;
    return (sew_bits == 16) ? 64'h7e00 : 64'h7fc0_0000;
  endfunction

  // Architectural state of the model before the instruction
  logic [XLEN-1:0] m_vtype;
  int m_vl;
  int m_vstart;

  function automatic int m_sew();
    return 8 << m_vtype[5:3];
  endfunction

  function automatic int m_lmul8();
    return ev_tb_pkg::lmul_eighths(int'(m_vtype[2:0]));
  endfunction

  function automatic bit in_names(string name, string names);
    return ev_ref_model_pkg::in_list(name, names);
  endfunction

  // Micro-ops of an accepted lane instruction against its name, vtype and the row rules
  task automatic sweep_lane(string what, logic [31:0] insn, unit_e unit, int op, bit widen,
                            bit vs2_wide, bit narrow, int ext, bit mask_dst, bit vs1_vec,
                            bit vs2_vec, bit use_scalar, logic [XLEN-1:0] scalar, bit fp,
                            logic [2:0] frm);
    int l8 = m_lmul8();
    int dst8 = widen ? 2 * l8 : l8;
    int rows = mask_dst ? 2 * regs8(l8) : 2 * regs8(dst8);
    int vd = int'(insn[11:7]);
    int vs1 = int'(insn[19:15]);
    int vs2 = int'(insn[24:20]);
    int n = 0;
    lane_uop_t u;
    for (int s = 0; s < rows; s++) begin
      int exp_vs2;
      int exp_vs1;
      while (uop_log.size() == 0) begin
        @(posedge clk);
        if (++n > 2000) begin
          sweep_fail($sformatf("%s: micro-op %0d of %0d missing", what, s, rows));
          return;
        end
      end
      u = uop_log.pop_front();
      if (narrow && l8 < 8) exp_vs2 = 2 * vs2;
      else if (narrow) exp_vs2 = 2 * vs2 + 2 * s;
      else if (widen && !vs2_wide) exp_vs2 = 2 * vs2 + s / 2;
      else if (ext != 0) exp_vs2 = 2 * vs2 + (s >> ext);
      else exp_vs2 = 2 * vs2 + s;
      exp_vs1 = widen ? 2 * vs1 + s / 2 : 2 * vs1 + s;
      if (u.unit != unit || int'(u.op) != op || int'(u.step) != s || u.last != (s == rows - 1) ||
          u.sew != vsew_e'(m_vtype[5:3]) || u.vm != insn[25] || int'(u.vl) != m_vl ||
          int'(u.vstart) != m_vstart || u.widen != widen || u.vs2_wide != vs2_wide ||
          u.narrow != narrow || int'(u.ext) != ext || u.use_scalar != use_scalar ||
          (use_scalar && u.scalar != scalar) || (!mask_dst && int'(u.vd_row) != 2 * vd + s) ||
          (vs2_vec && int'(u.vs2_row) != exp_vs2) || (vs1_vec && int'(u.vs1_row) != exp_vs1) ||
          (fp && u.frm != frm))
        sweep_fail($sformatf(
                   {"%s: micro-op %0d of %0d: unit %s op %0d step %0d last %0d sew %0d vm %0d ",
                    "vl %0d vstart %0d widen %0d narrow %0d ext %0d vd %0d vs1 %0d vs2 %0d ",
                    "scalar %0d:%h; expected unit %s op %0d vl %0d vstart %0d scalar %0d:%h"},
                   what, s, rows, u.unit.name(), u.op, u.step, u.last, int'(u.sew), u.vm, u.vl,
                   u.vstart, u.widen, u.narrow, u.ext, u.vd_row, u.vs1_row, u.vs2_row,
                   u.use_scalar, u.scalar, unit.name(), op, m_vl, m_vstart, use_scalar, scalar));
    end
  endtask

  task automatic wait_log_perm(string what, output bit found);
    int n = 0;
    found = 1;
    while (perm_log.size() == 0) begin
      @(posedge clk);
      if (++n > 2000) begin
        sweep_fail($sformatf("%s: not sent to ev_perm", what));
        found = 0;
        return;
      end
    end
  endtask

  task automatic wait_log_red(string what, output bit found);
    int n = 0;
    found = 1;
    while (red_log.size() == 0) begin
      @(posedge clk);
      if (++n > 2000) begin
        sweep_fail($sformatf("%s: not sent to ev_red", what));
        found = 0;
        return;
      end
    end
  endtask

  // Where an accepted OP-V instruction goes, and with what
  task automatic sweep_opv(string what, logic [31:0] insn, logic [XLEN-1:0] rs1,
                           logic [2:0] frm);
    logic [2:0] funct3 = insn[14:12];
    logic [5:0] funct6 = insn[31:26];
    int vs1 = int'(insn[19:15]);
    int vs2 = int'(insn[24:20]);
    bit vm = insn[25];
    int s = m_sew();
    bit is_fp = funct3 == F3_OPFVV || funct3 == F3_OPFVF;
    bit is_imm = funct3 == F3_OPIVI;
    bit is_scalar = funct3 == F3_OPIVX || funct3 == F3_OPMVX || funct3 == F3_OPFVF;
    string name;
    string red;
    unit_e unit;
    int op;
    bit widen;
    bit vs2_wide;
    logic [XLEN-1:0] element;
    red = ev_ref_model_pkg::red_name(funct3, funct6);
    name = ev_ref_model_pkg::opv_name(funct3, funct6, vs1, vs2, vm);

    // scalar element at SEW as RVV 1.0 reads it
    if (is_fp) element = fp_boxed(rs1, s);
    else if (is_imm && in_names(name, {"vsll vsrl vsra vssrl vssra vnsrl vnsra vnclipu vnclip ",
                                       "vslideup vslidedown vrgather"}))
      element = XLEN'(vs1);
    else if (is_imm) element = XLEN'(signed'(5'(vs1)));
    else element = rs1;

    if (red != "") begin
      red_instr_t r;
      bit found;
      sweep_count("red");
      wait_log_red(what, found);
      if (!found) return;
      r = red_log.pop_front();
      if (int'(r.op) != red_op_of(red) ||
          r.widen != in_names(red, "vwredsumu vwredsum vfwredusum vfwredosum") ||
          r.sew != vsew_e'(m_vtype[5:3]) || r.vlmul != vlmul_e'(m_vtype[2:0]) || r.vm != vm ||
          int'(r.vd) != int'(insn[11:7]) || int'(r.vs1) != vs1 || int'(r.vs2) != vs2 ||
          int'(r.vl) != m_vl || (funct3 == F3_OPFVV && r.frm != frm))
        sweep_fail($sformatf("%s: ev_red record op %0d widen %0d sew %0d vd %0d vs1 %0d vs2 %0d vl %0d",
                             what, r.op, r.widen, r.sew, r.vd, r.vs1, r.vs2, r.vl));
      return;
    end

    if (perm_op_of(name, funct3) >= 0) begin
      perm_instr_t p;
      bit found;
      int exp_op = perm_op_of(name, funct3);
      bit element_scalar = in_names(name, {"vslide1up vfslide1up vslide1down vfslide1down ",
                                           "vmv.s.x vfmv.s.f"});
      bit offset_scalar = in_names(name, "vslideup vslidedown") ||
          (name == "vrgather" && funct3 != F3_OPIVV);
      bit vs1_vec = in_names(name, {"vrgatherei16 vcompress vmand vmnand vmandn vmxor vmor ",
                                    "vmnor vmorn vmxnor"}) ||
          (name == "vrgather" && funct3 == F3_OPIVV);
      logic [XLEN-1:0] sew_mask = (s == 64) ? '1 : ((64'd1 << s) - 1);
      int exp_vl = m_vl;
      sweep_count("perm");
      if (name == "vmvnr") exp_vl = (vs1 + 1) * VLENB / (s / 8);
      wait_log_perm(what, found);
      if (!found) return;
      p = perm_log.pop_front();
      if (int'(p.op) != exp_op || p.sew != vsew_e'(m_vtype[5:3]) || p.vm != vm ||
          int'(p.vd) != int'(insn[11:7]) || int'(p.vs2) != vs2 || (vs1_vec && int'(p.vs1) != vs1) ||
          int'(p.vl) != exp_vl || int'(p.vstart) != m_vstart ||
          (element_scalar && (p.scalar & sew_mask) != (element & sew_mask)) ||
          (offset_scalar && p.scalar != element) ||
          (name == "vmvnr" && int'(p.vlmul) != $clog2(vs1 + 1)))
        sweep_fail($sformatf(
                   "%s: ev_perm record op %0d sew %0d vm %0d vd %0d vs1 %0d vs2 %0d vl %0d vstart %0d vlmul %0d scalar %h; expected op %0d vl %0d scalar %h",
                   what, p.op, p.sew, p.vm, p.vd, p.vs1, p.vs2, p.vl, p.vstart, p.vlmul,
                   p.scalar, exp_op, exp_vl, element));
      return;
    end

    if (fma_op_of(funct6, widen, vs2_wide) >= 0 && ev_ref_model_pkg::is_fma_insn(insn)) begin
      sweep_count("fma");
      sweep_lane(what, insn, UNIT_FMA, fma_op_of(funct6, widen, vs2_wide), widen, vs2_wide, 0, 0,
                 0, !is_scalar, 1, is_scalar, lane_scalar(element, s, widen), 1, frm);
      return;
    end

    if (lane_op_of(name, unit, op)) begin
      int ext = ev_ref_model_pkg::ext_factor(name) == 8 ? 3 :
          ev_ref_model_pkg::ext_factor(name) == 4 ? 2 : ev_ref_model_pkg::ext_factor(name) == 2;
      bit lane_widen = in_names(name, {"vwaddu vwadd vwsubu vwsub vwaddu.w vwadd.w vwsubu.w ",
                                       "vwsub.w vwmul vwmulu vwmulsu vwmacc vwmaccu vwmaccsu ",
                                       "vwmaccus vfwcvt.xu.f vfwcvt.x.f vfwcvt.f.xu vfwcvt.f.x ",
                                       "vfwcvt.f.f vfwcvt.rtz.xu.f vfwcvt.rtz.x.f"});
      bit lane_vs2_wide = in_names(name, "vwaddu.w vwadd.w vwsubu.w vwsub.w");
      bit narrow = in_names(name, {"vnsrl vnsra vnclipu vnclip vfncvt.xu.f vfncvt.x.f ",
                                   "vfncvt.f.xu vfncvt.f.x vfncvt.f.f vfncvt.rod.f.f ",
                                   "vfncvt.rtz.xu.f vfncvt.rtz.x.f"});
      bit mask_dst = in_names(name, {"vmadc vmsbc vmseq vmsne vmsltu vmslt vmsleu vmsle vmsgtu ",
                                     "vmsgt vmfeq vmfne vmflt vmfle vmfgt vmfge"});
      bit unary = funct6 == 6'b010010 || funct6 == 6'b010011;
      bit no_vs2 = in_names(name, "vmv.v vfmv.v.f");
      bit use_scalar = is_scalar || is_imm;
      sweep_count(unit.name());
      sweep_lane(what, insn, unit, op, lane_widen, lane_vs2_wide, narrow, ext, mask_dst,
                 !use_scalar && !unary, !no_vs2, use_scalar,
                 lane_scalar(element, s, lane_widen), is_fp, frm);
      return;
    end
    sweep_fail($sformatf("%s: accepted, but the testbench knows no unit for it", what));
  endtask

  // A memory instruction's check record against the specification's effective length
  task automatic sweep_mem(string what, logic [31:0] insn, logic [XLEN-1:0] rs1,
                           logic [XLEN-1:0] rs2, int chk_before);
    bit store = insn[6:0] == OPC_STORE_FP;
    int nf = int'(insn[31:29]);
    int mop = int'(insn[27:26]);
    int lumop = int'(insn[24:20]);
    int eb;
    int exp_evl;
    mem_mode_e exp_mode;
    mem_instr_t m;
    int n = 0;
    case (insn[14:12])
      3'b000: eb = 1;
      3'b101: eb = 2;
      3'b110: eb = 4;
      default: eb = 8;
    endcase
    exp_evl = m_vl;
    if (mop == 1) exp_mode = MEM_IDX_UNO;
    else if (mop == 3) exp_mode = MEM_IDX_ORD;
    else if (mop == 2) exp_mode = MEM_STRIDED;
    else if (lumop == 5'b01000) begin
      exp_mode = MEM_WHOLE;
      exp_evl  = (nf + 1) * VLENB / eb;
    end else if (lumop == 5'b01011) begin
      exp_mode = MEM_MASK;
      exp_evl  = (m_vl + 7) / 8;
    end else if (lumop == 5'b10000) exp_mode = MEM_FOF;
    else exp_mode = MEM_UNIT;
    sweep_count(store ? "store" : "load");
    while (chk_log.size() == chk_before) begin
      @(posedge clk);
      if (++n > 2000) begin
        sweep_fail($sformatf("%s: no page check", what));
        return;
      end
    end
    m = chk_log[chk_before];
    if (m.store != store || m.mode != exp_mode || int'(m.nf) != nf || int'(m.evl) != exp_evl ||
        int'(m.vstart) != m_vstart || m.vm != insn[25] || int'(m.vd) != int'(insn[11:7]) ||
        (mop[0] && int'(m.vs2) != int'(insn[24:20])) || m.base != rs1 ||
        (mop == 2 && m.stride != rs2) || int'(m.eew) != $clog2(eb))
      sweep_fail($sformatf(
                 "%s: check record store %0d mode %s nf %0d eew %0d evl %0d vstart %0d vd %0d vs2 %0d; expected mode %s evl %0d vstart %0d",
                 what, m.store, m.mode.name(), m.nf, m.eew, m.evl, m.vstart, m.vd, m.vs2,
                 exp_mode.name(), exp_evl, m_vstart));
  endtask

  // Random encodings, weighted toward the legal neighbourhood of every group

  function automatic int pick_reg();
    case ($urandom % 6)
      0: return 8 * ($urandom % 4);
      1: return 4 * ($urandom % 8);
      2: return 2 * ($urandom % 16);
      3: return 0;
      default: return $urandom % 32;
    endcase
  endfunction

  function automatic logic [31:0] random_opv(output logic [XLEN-1:0] rs1);
    logic [2:0] funct3 = 3'($urandom % 7);
    logic [5:0] funct6 = 6'($urandom);
    bit vm = $urandom % 3 != 0;
    int vd = pick_reg();
    int vs2 = pick_reg();
    int vs1 = pick_reg();
    // the unary groups select by vs1, and a few forms want vs2 = 0
    if ((funct3 == F3_OPMVV || funct3 == F3_OPFVV) && $urandom % 2 == 0)
      funct6 = ($urandom % 2) ? 6'b010010 : ($urandom % 2) ? 6'b010011 :
          ($urandom % 2) ? 6'b010000 : 6'b010100;
    if ((funct3 == F3_OPIVV || funct3 == F3_OPIVX || funct3 == F3_OPIVI) && $urandom % 8 == 0)
      funct6 = ($urandom % 2) ? 6'b001100 : ($urandom % 2) ? 6'b001110 : 6'b001111;
    if (funct3 == F3_OPIVI && $urandom % 6 == 0) begin
      funct6 = 6'b100111;
      vs1 = ($urandom % 4 != 0) ? (1 << ($urandom % 4)) - 1 : $urandom % 32;
    end
    if (funct6 == 6'b010010 && funct3 == F3_OPFVV && $urandom % 4 != 0) vs1 = $urandom % 24;
    if (funct6 == 6'b010010 && funct3 == F3_OPMVV && $urandom % 4 != 0) vs1 = 2 + $urandom % 6;
    if (funct6 == 6'b010011 && $urandom % 4 != 0)
      vs1 = ($urandom % 2) ? 0 : ($urandom % 2) ? 4 + $urandom % 2 : 16;
    if ((funct6 == 6'b010000 || funct6 == 6'b010100) && $urandom % 4 != 0)
      vs1 = ($urandom % 3 == 0) ? $urandom % 4 : 16 + $urandom % 2;
    if ((funct6 inside {6'b010000, 6'b010100, 6'b010111}) && $urandom % 2 == 0) vs2 = 0;
    case ($urandom % 4)
      0: rs1 = {$urandom, $urandom};
      1: rs1 = 64'hffff_ffff_ffff_0000 | 64'($urandom % 65536);
      2: rs1 = 64'hffff_ffff_0000_0000 | 64'($urandom);
      default: rs1 = 64'($urandom % 80);
    endcase
    return {funct6, vm, 5'(vs2), 5'(vs1), funct3, 5'(vd), OPC_OP_V};
  endfunction

  function automatic logic [31:0] random_mem(output logic [XLEN-1:0] rs2);
    bit store = $urandom % 3 == 0;
    int nf = ($urandom % 2) ? 0 : $urandom % 8;
    int mop = $urandom % 4;
    bit mew = $urandom % 16 == 0;
    bit vm = $urandom % 3 != 0;
    int lumop = 0;
    int width;
    int vd = pick_reg();
    int vs2 = pick_reg();
    case ($urandom % 5)
      0: width = 0;
      1: width = 5;
      2: width = 6;
      3: width = 7;
      default: width = $urandom % 8;
    endcase
    if (mop == 0) begin
      case ($urandom % 6)
        0: lumop = 5'b01000;
        1: lumop = 5'b01011;
        2: lumop = 5'b10000;
        3: lumop = $urandom % 32;
        default: lumop = 0;
      endcase
      if (lumop == 5'b01000 && $urandom % 4 != 0) nf = (1 << ($urandom % 4)) - 1;
      vs2 = lumop;
    end
    rs2 = ($urandom % 2) ? 64'($urandom % 64) : {$urandom, $urandom};
    return {3'(nf), mew, 2'(mop), vm, 5'(vs2), 5'd10, 3'(width), 5'(vd),
            store ? OPC_STORE_FP : OPC_LOAD_FP};
  endfunction

  function automatic logic [31:0] random_system(output logic [XLEN-1:0] rs1);
    logic [11:0] numbers[8] = '{CSR_VSTART, CSR_VL, CSR_VTYPE, CSR_VLENB, CSR_VXSAT, CSR_VXRM,
                                12'h001, 12'h300};
    int funct3 = $urandom % 8;
    int rs = ($urandom % 2) ? 0 : $urandom % 32;
    rs1 = 64'($urandom % 700);
    return {numbers[$urandom%8], 5'(rs), 3'(funct3), 5'($urandom % 32), OPC_SYSTEM};
  endfunction

  function automatic logic [31:0] random_vset(output logic [XLEN-1:0] rs1,
                                              output logic [XLEN-1:0] rs2);
    logic [10:0] zimm = {3'b000, 8'($urandom)};
    int rd = ($urandom % 4 == 0) ? 0 : 1 + $urandom % 31;
    int rs = ($urandom % 4 == 0) ? 0 : 1 + $urandom % 31;
    if ($urandom % 4 != 0) zimm[5] = 1'b0;
    if ($urandom % 16 == 0) zimm[10:8] = 3'($urandom);
    rs1 = ($urandom % 8 == 0) ? {$urandom, $urandom} : 64'($urandom % 600);
    rs2 = 64'(zimm[7:0]);
    if ($urandom % 16 == 0) rs2[8+$urandom%56] = 1'b1;
    case ($urandom % 4)
      0: return {2'b11, zimm[9:0], 5'(rs), F3_OPCFG, 5'(rd), OPC_OP_V};
      1: return {7'b1000000, 5'd3, 5'(rs), F3_OPCFG, 5'(rd), OPC_OP_V};
      2: return {1'b1, 6'($urandom), 5'd3, 5'(rs), F3_OPCFG, 5'(rd), OPC_OP_V};
      default: return {1'b0, zimm, 5'(rs), F3_OPCFG, 5'(rd), OPC_OP_V};
    endcase
  endfunction

  // One instruction: the model's answer against the unit's, then what the unit sent on
  task automatic sweep_one(int number, logic [31:0] insn, logic [XLEN-1:0] rs1,
                           logic [XLEN-1:0] rs2, logic [2:0] frm);
    ev_tb_pkg::resp_t expected;
    resp_entry_t seen;
    string what;
    bit model_mem;
    int chk_before;
    logic [XLEN-1:0] vtype_before;
    m_vtype = ev_ref_model_pkg::vtype;
    m_vl = int'(ev_ref_model_pkg::vl);
    m_vstart = int'(ev_ref_model_pkg::vstart);
    vtype_before = m_vtype;
    what = $sformatf("sweep %0d: 0x%08h rs1 %h rs2 %h frm %0d at vtype %h vl %0d vstart %0d",
                     number, insn, rs1, rs2, frm, m_vtype, m_vl, m_vstart);
    expected = ev_ref_model_pkg::execute(insn, rs1, rs2, frm, 2'd1);
    // reserved forms counted on their own, so the summary shows that the sweep reaches them
    if (insn[6:0] == OPC_STORE_FP && insn[27:26] == 2'b00 && insn[24:20] == 5'b10000 &&
        insn[31:29] != 0)
      sweep_count("segment store with sumop 10000");
    if (insn[6:0] == OPC_OP_V && insn[14:12] == F3_OPMVV && insn[31:26] == 6'b010111 &&
        m_lmul8() > 8 && int'(insn[24:20]) % (m_lmul8() / 8) != 0 && !m_vtype[XLEN-1])
      sweep_count("vcompress with vs2 not aligned");
    model_mem = ev_ref_model_pkg::last_is_mem && expected.kind != ev_tb_pkg::RESP_ILLEGAL;
    // the page checker of this testbench finds no fault
    if (model_mem) begin
      ev_ref_model_pkg::vl = m_vl;
      ev_ref_model_pkg::vstart = 0;
    end
    chk_before = chk_log.size();
    uop_log.delete();
    perm_log.delete();
    red_log.delete();
    issue(insn, rs1, rs2, frm);
    get_resp(seen);
    sweep_count(seen.kind.name());

    if (model_mem) begin
      if (!seen.mem || seen.kind != RESP_NOFAULT)
        sweep_fail($sformatf("%s: %s (mem %0d), expected a memory record", what,
                             seen.kind.name(), seen.mem));
    end else if (seen.mem) begin
      sweep_fail($sformatf("%s: memory record, expected %0d", what, expected.kind));
    end else if (int'(seen.kind) != int'(expected.kind)) begin
      sweep_fail($sformatf("%s: %s, expected %0d", what, seen.kind.name(), expected.kind));
    end else if (seen.kind == RESP_VALUE && !seen.val_pend && seen.value != expected.value) begin
      sweep_fail($sformatf("%s: value %h, expected %h", what, seen.value, expected.value));
    end else if (seen.kind == RESP_ILLEGAL &&
                 (seen.cause != CAUSE_ILLEGAL || seen.tval != VADDR_W'(insn))) begin
      sweep_fail($sformatf("%s: illegal with cause %0d tval %h", what, seen.cause, seen.tval));
    end
    if (seen.val_pend != (seen.kind == RESP_VALUE && insn[6:0] == OPC_OP_V &&
                          insn[14:12] != F3_OPCFG))
      sweep_fail($sformatf("%s: value pending %0d", what, seen.val_pend));

    if (seen.kind == RESP_ILLEGAL) begin
      repeat (2) @(posedge clk);
      if (issue_ready) sweep_fail($sformatf("%s: entry open before the trap was taken", what));
      take_trap();
      return;
    end
    if (seen.mem) begin
      if (model_mem) sweep_mem(what, insn, rs1, rs2, chk_before);
      drain();
      return;
    end
    if (insn[6:0] == OPC_OP_V && insn[14:12] != F3_OPCFG && int'(seen.kind) == int'(expected.kind))
      sweep_opv(what, insn, rs1, frm);
    drain();
    if (uop_log.size() != 0 || perm_log.size() != 0 || red_log.size() != 0)
      sweep_fail($sformatf("%s: %0d micro-ops, %0d ev_perm and %0d ev_red records too many",
                           what, uop_log.size(), perm_log.size(), red_log.size()));
  endtask

  task automatic run_sweep(int count);
    logic [31:0] insn;
    logic [XLEN-1:0] rs1;
    logic [XLEN-1:0] rs2;
    logic [2:0] frm;
    ev_ref_model_pkg::reset_state();
    ans_kind  = RESP_NOFAULT;
    ans_delay = 2;
    for (int i = 0; i < count; i++) begin
      int pick = $urandom % 100;
      rs2 = '0;
      frm = ($urandom % 8 == 0) ? 3'(5 + $urandom % 3) : 3'($urandom % 5);
      // a new vtype, or a nonzero vstart, every few instructions
      if (i % 12 == 0) begin
        logic [10:0] zimm = {3'b000, 2'($urandom), 3'($urandom % 4), 3'($urandom)};
        sweep_one(i, {1'b0, zimm, 5'd2, F3_OPCFG, 5'd1, OPC_OP_V},
                  ($urandom % 3 == 0) ? 64'($urandom % 40) : 64'd1000, 0, 0);
        continue;
      end
      if (i % 12 == 6 && $urandom % 2 == 0) begin
        sweep_one(i, {CSR_VSTART, 5'd2, 3'b001, 5'd0, OPC_SYSTEM},
                  64'(1 + $urandom % (ev_ref_model_pkg::vl + 4)), 0, 0);
        continue;
      end
      if (pick < 62) insn = random_opv(rs1);
      else if (pick < 85) begin
        insn = random_mem(rs2);
        rs1  = 64'h1000;
      end else if (pick < 92) insn = random_vset(rs1, rs2);
      else if (pick < 97) insn = random_system(rs1);
      else begin
        insn = $urandom;
        rs1  = '0;
        if (insn[1:0] != 2'b11 || $urandom % 2 == 0) insn[6:0] = 7'($urandom);
      end
      sweep_one(i, insn, rs1, rs2, frm);
    end
    $display("sweep: %0d instructions, %0d mismatches", count, sweep_errors);
    foreach (sweep_kinds[k]) $display("sweep: %0d %s", sweep_kinds[k], k);
  endtask
