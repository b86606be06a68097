// Architectural reference model of the vector unit, one instruction at a time
package ev_ref_model_pkg;
  import ev_tb_pkg::*;
  import ev_ref_mem_pkg::*;
  import ev_fp_ref_pkg::*;

  // Architectural state
  byte unsigned vrf[32][VLENB];
  bit vrf_known[32][VLENB];
  logic [63:0] vtype;
  int unsigned vl;
  int unsigned vstart;
  logic [4:0] fflags;
  bit fflags_unknown;

  // Facts about the last executed instruction, for the tests
  bit last_is_mem;
  bit last_is_store;
  int unsigned executed = 0;

  // Bytes written by a store of unknown register contents
  bit wild_bytes[longint unsigned];

  function automatic void reset_state();
    vtype = 64'h8000_0000_0000_0000;
    vl = 0;
    vstart = 0;
    foreach (vrf_known[r, b]) vrf_known[r][b] = 0;
  endfunction

  function automatic void clear_flags();
    fflags = 0;
    fflags_unknown = 0;
  endfunction

  function automatic bit vill();
    return vtype[63];
  endfunction

  function automatic int sew();
    return 8 << vtype[5:3];
  endfunction

  function automatic int lmul8(); /*verilator no_inline_task*/
    return lmul_eighths(int'(vtype[2:0]));
  endfunction

  function automatic int vlmax_of(int sew_bits, int lmul8_value); /*verilator no_inline_task*/
    return lmul8_value * VLEN / (8 * sew_bits);
  endfunction

  // Byte of a register group at a byte offset
  function automatic byte unsigned group_byte(int base, int offset);
    return vrf[(base+offset/VLENB)%32][offset%VLENB];
  endfunction

  function automatic bit group_known(int base, int offset);
    return vrf_known[(base+offset/VLENB)%32][offset%VLENB];
  endfunction

  function automatic void set_group_byte(int base, int offset, byte unsigned value, bit known);
    vrf[(base+offset/VLENB)%32][offset%VLENB] = value;
    vrf_known[(base+offset/VLENB)%32][offset%VLENB] = known;
  endfunction

  function automatic logic [63:0] get_elem(int base, int index, int eew_bytes,
                                           output bit known);
    logic [63:0] value = 0;
    known = 1;
    for (int k = 0; k < eew_bytes; k++) begin
      value |= 64'(group_byte(base, index * eew_bytes + k)) << (8 * k);
      known &= group_known(base, index * eew_bytes + k);
    end
    return value;
  endfunction

  function automatic void set_elem(int base, int index, int eew_bytes, logic [63:0] value,
                                   bit known);
    for (int k = 0; k < eew_bytes; k++)
    set_group_byte(base, index * eew_bytes + k, value[8*k+:8], known);
  endfunction

  function automatic bit mask_bit(int index);
    return vrf[0][index/8][index%8];
  endfunction

  function automatic bit mask_known(int index);
    return vrf_known[0][index/8];
  endfunction

  function automatic resp_t illegal(logic [31:0] insn); /*verilator no_inline_task*/
    resp_t r;
    r = '0;
    r.kind = RESP_ILLEGAL;
    r.cause = CAUSE_ILLEGAL;
    r.tval = 64'(insn);
    return r;
  endfunction

  function automatic bit groups_overlap(int a, int an, int b, int bn); /*verilator no_inline_task*/
    return (a < b + bn) && (b < a + an);
  endfunction

  function automatic int regs_of(int emul8); /*verilator no_inline_task*/
    return (emul8 < 8) ? 1 : emul8 / 8;
  endfunction

  // vset*
  function automatic resp_t exec_vset(logic [31:0] insn, logic [63:0] rs1_value,
                                      logic [63:0] rs2_value);
    resp_t r;
    logic [63:0] new_vtype;
    longint unsigned avl;
    int rd = int'(insn[11:7]);
    int rs1 = int'(insn[19:15]);
    bit keep_vl = 0;
    int new_sew;
    int new_lmul8;
    int new_vlmax;
    bit bad;
    r = '0;
    if (!insn[31]) begin
      new_vtype = 64'(insn[30:20]);
      avl = (rs1 != 0) ? rs1_value : (rd != 0) ? '1 : 0;
      keep_vl = (rs1 == 0 && rd == 0);
    end else if (insn[31:30] == 2'b11) begin
      new_vtype = 64'(insn[29:20]);
      avl = 64'(rs1);
    end else if (insn[31:25] == 7'b1000000) begin
      new_vtype = rs2_value;
      avl = (rs1 != 0) ? rs1_value : (rd != 0) ? '1 : 0;
      keep_vl = (rs1 == 0 && rd == 0);
    end else begin
      return illegal(insn);
    end
    new_sew = 8 << new_vtype[5:3];
    new_lmul8 = lmul_eighths(int'(new_vtype[2:0]));
    bad = (new_vtype[63:8] != 0) || new_vtype[5] || (new_lmul8 == 0) ||
          (new_lmul8 * 8 < new_sew);
    new_vlmax = bad ? 0 : vlmax_of(new_sew, new_lmul8);
    if (keep_vl && !bad && (vill() || vlmax_of(sew(), lmul8()) != new_vlmax)) bad = 1;
    if (bad) begin
      vtype = 64'h8000_0000_0000_0000;
      vl = 0;
    end else begin
      vtype = new_vtype;
      if (!keep_vl) vl = (avl > longint'(new_vlmax)) ? new_vlmax : int'(avl);
    end
    vstart = 0;
    r.kind = RESP_VALUE;
    r.value = 64'(vl);
    return r;
  endfunction

  // CSR instructions
  function automatic resp_t exec_csr(logic [31:0] insn, logic [63:0] rs1_value);
    resp_t r;
    int funct3 = int'(insn[14:12]);
    int rs1 = int'(insn[19:15]);
    logic [11:0] csr = insn[31:20];
    logic [63:0] source = funct3[2] ? 64'(rs1) : rs1_value;
    bit writes = ((funct3 & 3) == 1) || (rs1 != 0);
    logic [63:0] old;
    logic [63:0] updated;
    r = '0;
    if ((funct3 & 3) == 0) return illegal(insn);
    case (csr)
      CSR_VSTART: old = 64'(vstart);
      CSR_VL: old = 64'(vl);
      CSR_VTYPE: old = vtype;
      CSR_VLENB: old = 64'(VLENB);
      default: return illegal(insn);
    endcase
    if (writes) begin
      if (csr != CSR_VSTART) return illegal(insn);
      case (funct3 & 3)
        1: updated = source;
        2: updated = old | source;
        default: updated = old & ~source;
      endcase
      vstart = int'(updated[8:0]);
    end
    r.kind = RESP_VALUE;
    r.value = old;
    return r;
  endfunction

  // FP arithmetic: the multiply-add family, add, subtract, multiply and their widening forms
  function automatic resp_t exec_fma(logic [31:0] insn, logic [63:0] rs1_value,
                                     logic [2:0] frm);
    resp_t r;
    fma_op_e op;
    bit found = 0;
    bit scalar = (insn[14:12] == F3_OPFVF);
    bit vm = insn[25];
    int vd = int'(insn[11:7]);
    int vs1 = int'(insn[19:15]);
    int vs2 = int'(insn[24:20]);
    int s;
    int l8;
    bit wide;
    bit wide_vs2;
    int dst_l8;
    int vs2_l8;
    int nb;
    int db;
    int vs2b;
    ev_pkg::fp_fmt_e fmt;
    logic [63:0] scalar_value;
    logic [63:0] c;
    logic [63:0] x;
    logic [63:0] y;
    bit ka;
    bit kb;
    bit kc;
    bit neg_prod;
    bit neg_add;
    fp_result_t res;
    r = '0;
    for (int k = 0; k < NUM_FMA_OPS; k++) begin
      if (fma_funct6(fma_op_e'(k)) == insn[31:26] && (scalar || fma_has_vv(fma_op_e'(k)))) begin
        op = fma_op_e'(k);
        found = 1;
      end
    end
    if (!found) return illegal(insn);
    if (vill()) return illegal(insn);
    s = sew();
    l8 = lmul8();
    wide = fma_is_widening(op);
    wide_vs2 = fma_wide_vs2(op);
    if (s == 8 || (wide && s == 64) || frm > 3'd4) return illegal(insn);
    dst_l8 = wide ? 2 * l8 : l8;
    vs2_l8 = wide_vs2 ? dst_l8 : l8;
    if (dst_l8 > 64) return illegal(insn);
    if (vd % regs_of(dst_l8) != 0 || vs2 % regs_of(vs2_l8) != 0) return illegal(insn);
    if (!scalar && vs1 % regs_of(l8) != 0) return illegal(insn);
    if (!vm && vd == 0) return illegal(insn);
    if (wide) begin
      // a narrow source may overlap only the top half of the wide destination, from LMUL 1
      int dn = regs_of(dst_l8);
      int sn = regs_of(l8);
      if (!wide_vs2 && groups_overlap(vd, dn, vs2, sn) && (l8 < 8 || vs2 != vd + dn - sn))
        return illegal(insn);
      if (!scalar && groups_overlap(vd, dn, vs1, sn) && (l8 < 8 || vs1 != vd + dn - sn))
        return illegal(insn);
    end

    nb = s / 8;
    db = wide ? 2 * nb : nb;
    vs2b = wide_vs2 ? db : nb;
    fmt = (db == 2) ? ev_pkg::FMT_FP16 : (db == 4) ? ev_pkg::FMT_FP32 : ev_pkg::FMT_FP64;
    scalar_value = rs1_value;
    if (s < 64 && (rs1_value >> s) != ((64'd1 << (64 - s)) - 1))
      scalar_value = (s == 16) ? 64'h7E00 : 64'h7FC0_0000;
    if (s < 64) scalar_value &= (64'd1 << s) - 1;

    case (op)
      OP_FNMACC, OP_FNMADD, OP_FWNMACC: begin
        neg_prod = 1;
        neg_add = 1;
      end
      OP_FMSAC, OP_FMSUB, OP_FWMSAC, OP_FWSUB, OP_FWSUBW: begin
        neg_prod = 0;
        neg_add = 1;
      end
      OP_FNMSAC, OP_FNMSUB, OP_FWNMSAC: begin
        neg_prod = 1;
        neg_add = 0;
      end
      default: begin
        neg_prod = 0;
        neg_add = 0;
      end
    endcase

    for (int i = int'(vstart); i < int'(vl); i++) begin
      bit active = vm || mask_bit(i);
      bit known;
      if (!vm && !mask_known(i)) begin
        // unknown mask: the element and the flags cannot be predicted
        set_elem(vd, i, db, 0, 0);
        fflags_unknown = 1;
        continue;
      end
      if (!active) continue;
      if (scalar) begin
        x = scalar_value;
        ka = 1;
      end else x = get_elem(vs1, i, nb, ka);
      y = get_elem(vs2, i, vs2b, kb);
      kc = 1;
      c = 0;
      if (fma_reads_vd(op)) c = get_elem(vd, i, db, kc);
      case (op)
        // vd = vs2 + vs1, vs2 - vs1, f - vs2, vs2 * vs1
        OP_FADD: res = fp_add(fmt, y, x, frm);
        OP_FSUB: res = fp_sub(fmt, y, x, frm);
        OP_FRSUB: res = fp_sub(fmt, x, y, frm);
        OP_FMUL: res = fp_mul(fmt, y, x, frm);
        // widening: vs2 * 1 +- vs1 with narrow operands widened exactly, rounded once
        OP_FWADD, OP_FWSUB:
        res = fp_slot(fmt, y, 0, x, 1'b1, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, neg_add, frm);
        OP_FWADDW, OP_FWSUBW:
        res = fp_slot(fmt, y, 0, x, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, neg_add, frm);
        OP_FWMUL: res = fp_slot(fmt, y, x, 0, 1'b1, 1'b1, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, frm);
        OP_FMACC, OP_FNMACC, OP_FMSAC, OP_FNMSAC, OP_FWMACC, OP_FWNMACC, OP_FWMSAC, OP_FWNMSAC:
        // vd = +-(vs1 * vs2) +- vd
        res = fp_slot(fmt, x, y, c, wide, wide, 1'b0, 1'b0, 1'b0, neg_prod, neg_add, frm);
        default:
        // vd = +-(vs1 * vd) +- vs2
        res = fp_slot(fmt, x, c, y, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, neg_prod, neg_add, frm);
      endcase
      known = ka && kb && kc;
      set_elem(vd, i, db, res.bits, known);
      if (known) fflags |= res.flags;
      else fflags_unknown = 1;
    end
    vstart = 0;
    r.kind = RESP_ACCEPT;
    return r;
  endfunction

  // Vector loads and stores
  typedef enum int {
    MEM_UNIT,
    MEM_STRIDED,
    MEM_WHOLE,
    MEM_MASK,
    MEM_FF
  } mem_kind_e;

  function automatic resp_t exec_mem(logic [31:0] insn, logic [63:0] rs1_value,
                                     logic [63:0] rs2_value);
    resp_t r;
    bit store = (insn[6:0] == OPC_STOREFP);
    int nf = int'(insn[31:29]);
    int mop = int'(insn[27:26]);
    bit vm = insn[25];
    int umop = int'(insn[24:20]);
    int vd = int'(insn[11:7]);
    int eb;
    int evl;
    int emul8;
    int nreg;
    mem_kind_e kind;
    longint signed stride;
    int fault_index = -1;
    logic [3:0] fault_cause = 0;
    longint unsigned fault_addr = 0;
    r = '0;
    case (insn[14:12])
      3'b000: eb = 1;
      3'b101: eb = 2;
      3'b110: eb = 4;
      3'b111: eb = 8;
      default: return illegal(insn);
    endcase
    if (insn[28]) return illegal(insn);
    if (mop == 0 && umop == 5'b01000) kind = MEM_WHOLE;
    else if (mop == 0 && umop == 5'b01011) kind = MEM_MASK;
    else if (mop == 0 && umop == 5'b10000 && !store) kind = MEM_FF;
    else if (mop == 0 && umop == 0) kind = MEM_UNIT;
    else if (mop == 2) kind = MEM_STRIDED;
    else return illegal(insn);

    // legality and effective length
    if (kind == MEM_WHOLE) begin
      if (!(nf inside {0, 1, 3, 7}) || !vm) return illegal(insn);
      if (store && eb != 1) return illegal(insn);
      nreg = nf + 1;
      if (vd % nreg != 0) return illegal(insn);
      evl = nreg * VLENB / eb;
    end else if (kind == MEM_MASK) begin
      if (vill() || !vm || eb != 1 || nf != 0) return illegal(insn);
      evl = (int'(vl) + 7) / 8;
    end else begin
      if (vill() || nf != 0) return illegal(insn);
      emul8 = eb * 8 * lmul8() / sew();
      if (emul8 < 1 || emul8 > 64) return illegal(insn);
      if (vd % regs_of(emul8) != 0) return illegal(insn);
      if (!vm && !store && vd == 0) return illegal(insn);
      evl = int'(vl);
    end
    stride = (kind == MEM_STRIDED) ? longint'(rs2_value) : longint'(eb);

    // first faulting active element
    for (int i = int'(vstart); i < evl; i++) begin
      longint unsigned address = rs1_value + longint'(i) * stride;
      longint unsigned last = address + longint'(eb - 1);
      logic [3:0] cause;
      longint unsigned pa;
      if (!vm && !mask_bit(i)) continue;
      pa = translate(address, store, cause);
      if (cause != 0) begin
        fault_index = i;
        fault_cause = cause;
        fault_addr = address;
        break;
      end
      if ((last >> 12) != (address >> 12)) begin
        pa = translate(last, store, cause);
        if (cause != 0) begin
          fault_index = i;
          fault_cause = cause;
          fault_addr = last & ~64'hFFF;
          break;
        end
      end
    end

    // elements below the fault
    for (int i = int'(vstart); i < ((fault_index < 0) ? evl : fault_index); i++) begin
      longint unsigned address = rs1_value + longint'(i) * stride;
      if (!vm && !mask_bit(i)) continue;
      for (int k = 0; k < eb; k++) begin
        logic [3:0] cause;
        longint unsigned pa = translate(address + longint'(k), store, cause);
        if (store) begin
          if (!group_known(vd, i * eb + k)) wild_bytes[pa] = 1;
          model_write(pa, group_byte(vd, i * eb + k));
        end else begin
          set_group_byte(vd, i * eb + k, model_read(pa), 1);
        end
      end
    end

    if (fault_index < 0) begin
      vstart = 0;
      r.kind = RESP_NOFAULT;
    end else if (kind == MEM_FF && fault_index > 0) begin
      // trimmed whenever the first faulting active element is above 0, whatever lies below it
      vstart = 0;
      vl = fault_index;
      r.kind = RESP_TRIM;
      r.value = 64'(fault_index);
    end else begin
      vstart = fault_index;
      r.kind = RESP_FAULT;
      r.cause = fault_cause;
      r.elem = 9'(fault_index);
      r.tval = fault_addr;
    end
    return r;
  endfunction

  function automatic bit is_mem_insn(logic [31:0] insn); /*verilator no_inline_task*/
    return (insn[6:0] == OPC_LOADFP || insn[6:0] == OPC_STOREFP) &&
        (insn[14:12] inside {3'b000, 3'b101, 3'b110, 3'b111});
  endfunction

  // One instruction, as accepted on the issue port
  function automatic resp_t execute(logic [31:0] insn, logic [63:0] rs1_value,
                                    logic [63:0] rs2_value, logic [2:0] frm, logic [1:0] vxrm);
    resp_t r;
    executed++;
    last_is_mem = is_mem_insn(insn);
    last_is_store = last_is_mem && insn[6:0] == OPC_STOREFP;
    if (insn[6:0] == OPC_OPV && insn[14:12] == F3_OPCFG) r = exec_vset(insn, rs1_value, rs2_value);
    else if (insn[6:0] == OPC_OPV && (insn[14:12] == F3_OPFVV || insn[14:12] == F3_OPFVF))
      r = exec_fma(insn, rs1_value, frm);
    else if (last_is_mem) r = exec_mem(insn, rs1_value, rs2_value);
    else if (insn[6:0] == OPC_SYSTEM) r = exec_csr(insn, rs1_value);
    else r = illegal(insn);
    return r;
  endfunction

endpackage
