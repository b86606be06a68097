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
  bit vxsat;

  // Facts about the last executed instruction, for the tests
  bit last_is_mem;
  bit last_is_store;
  int unsigned executed = 0;

  // Bytes whose latest store took its value from an unknown register byte. The final memory
  // comparison and scalar loads accept any value there.
  bit wild_bytes[longint unsigned];

  // Bytes that any store since the last reset took from an unknown register byte. The AXI write
  // check accepts any value on them, because such a store's beat can reach the port after the
  // model has already executed a younger store of a known byte to the same address.
  bit wild_writes[longint unsigned];

  function automatic void reset_state();
    vtype = 64'h8000_0000_0000_0000;
    vl = 0;
    vstart = 0;
    foreach (vrf_known[r, b]) vrf_known[r][b] = 0;
  endfunction

  // A store of one byte decides whether the byte is known again
  function automatic void mark_stored(longint unsigned pa, bit known);
    if (known) begin
      wild_bytes.delete(pa);
      return;
    end
    wild_bytes[pa] = 1;
    wild_writes[pa] = 1;
  endfunction

  function automatic void clear_wild();
    wild_bytes.delete();
    wild_writes.delete();
  endfunction

  function automatic void clear_flags();
    fflags = 0;
    fflags_unknown = 0;
    vxsat = 0;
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

    // elements below the fault; one under an unknown mask bit may or may not take effect
    for (int i = int'(vstart); i < ((fault_index < 0) ? evl : fault_index); i++) begin
      longint unsigned address = rs1_value + longint'(i) * stride;
      bit certain = vm || mask_known(i);
      if (certain && !vm && !mask_bit(i)) continue;
      for (int k = 0; k < eb; k++) begin
        logic [3:0] cause;
        longint unsigned pa = translate(address + longint'(k), store, cause);
        bit byte_known = certain && group_known(vd, i * eb + k);
        if (cause != 0) continue;
        if (store) begin
          model_write(pa, group_byte(vd, i * eb + k));
          mark_stored(pa, byte_known);
          if (!byte_known) unknown_bytes[pa] = 1;
        end else begin
          set_group_byte(vd, i * eb + k, model_read(pa),
                         certain && !undecided.exists(pa) && !unknown_bytes.exists(pa));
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

  // Segment and indexed loads and stores

  function automatic bit is_segidx_insn(logic [31:0] insn); /*verilator no_inline_task*/
    int nf = int'(insn[31:29]);
    int mop = int'(insn[27:26]);
    int umop = int'(insn[24:20]);
    if (!is_mem_insn(insn) || insn[28]) return 0;
    if (mop == 1 || mop == 3) return 1;
    if (nf == 0) return 0;
    return mop == 2 || (mop == 0 && (umop == 0 || umop == 5'b10000));
  endfunction

  // Destination of an indexed load over its index group, as RVV 1.0 allows it
  function automatic bit index_overlap_ok(int vd, int dest_regs, int data_eb, int vs2,
                                          int index_regs, int index_eb, int index_emul8,
                                          int nf); /*verilator no_inline_task*/
    if (!groups_overlap(vd, dest_regs, vs2, index_regs)) return 1;
    if (nf > 1) return 0;
    if (data_eb == index_eb) return vd == vs2;
    if (data_eb < index_eb) return vd == vs2;
    return index_emul8 >= 8 && vs2 + index_regs == vd + dest_regs;
  endfunction

  function automatic resp_t exec_segidx(logic [31:0] insn, logic [63:0] rs1_value,
                                        logic [63:0] rs2_value);
    resp_t r;
    bit store = (insn[6:0] == OPC_STOREFP);
    int nf = int'(insn[31:29]) + 1;
    int mop = int'(insn[27:26]);
    bit vm = insn[25];
    int vs2 = int'(insn[24:20]);
    int vd = int'(insn[11:7]);
    bit indexed = (mop == 1 || mop == 3);
    bit unordered = (mop == 1);
    bit ff = (mop == 0 && insn[24:20] == 5'b10000);
    int width_eb;
    int data_eb;
    int index_eb = 0;
    int data_emul8;
    int index_emul8 = 8;
    int field_regs;
    int segment_bytes;
    int fault_index = -1;
    logic [3:0] fault_cause = 0;
    longint unsigned fault_addr = 0;
    longint unsigned seg_addr[];
    bit seg_certain[];
    byte unsigned writes[longint unsigned][$];
    bit writes_wild[longint unsigned];
    r = '0;
    case (insn[14:12])
      3'b000: width_eb = 1;
      3'b101: width_eb = 2;
      3'b110: width_eb = 4;
      default: width_eb = 8;
    endcase

    // legality (RVV 1.0 reserves sumop 10000 for stores)
    if (vill()) return illegal(insn);
    if (ff && store) return illegal(insn);
    if (indexed) begin
      data_eb = sew() / 8;
      index_eb = width_eb;
      data_emul8 = lmul8();
      index_emul8 = index_eb * 8 * lmul8() / sew();
      if (index_emul8 < 1 || index_emul8 > 64) return illegal(insn);
      if (vs2 % regs_of(index_emul8) != 0) return illegal(insn);
    end else begin
      data_eb = width_eb;
      data_emul8 = data_eb * 8 * lmul8() / sew();
      if (data_emul8 < 1 || data_emul8 > 64) return illegal(insn);
    end
    field_regs = regs_of(data_emul8);
    if (nf * field_regs > 8 || vd + nf * field_regs > 32) return illegal(insn);
    if (vd % field_regs != 0) return illegal(insn);
    if (!vm && !store && vd == 0) return illegal(insn);
    if (indexed && !store &&
        !index_overlap_ok(vd, nf * field_regs, data_eb, vs2, regs_of(index_emul8), index_eb,
                          index_emul8, nf))
      return illegal(insn);
    segment_bytes = nf * data_eb;

    // segment addresses, and the first segment with a faulting byte
    seg_addr = new[vl];
    seg_certain = new[vl];
    for (int i = int'(vstart); i < int'(vl); i++) begin
      longint unsigned address;
      longint unsigned last;
      logic [3:0] cause;
      longint unsigned pa;
      bit known = 1;
      if (indexed) address = rs1_value + get_elem(vs2, i, index_eb, known);
      else if (mop == 2) address = rs1_value + longint'(i) * longint'(rs2_value);
      else address = rs1_value + longint'(i) * longint'(segment_bytes);
      seg_addr[i] = address;
      seg_certain[i] = known && (vm || mask_known(i));
      if (!vm && !mask_bit(i)) continue;
      last = address + longint'(segment_bytes - 1);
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

    // every field of the segments below the fault, in segment and field order. A segment under
    // an unknown mask bit or with an unknown index byte leaves its bytes unknown, at the address
    // the model has; where the design puts an unknown index is not modelled.
    for (int i = int'(vstart); i < ((fault_index < 0) ? int'(vl) : fault_index); i++) begin
      if (vm || mask_known(i)) begin
        if (!vm && !mask_bit(i)) continue;
      end
      for (int f = 0; f < nf; f++) begin
        for (int k = 0; k < data_eb; k++) begin
          logic [3:0] cause;
          longint unsigned pa = translate(seg_addr[i] + longint'(f * data_eb + k), store, cause);
          int group = vd + f * field_regs;
          bit byte_known = seg_certain[i] && group_known(group, i * data_eb + k);
          if (cause != 0) continue;
          if (store) begin
            writes[pa].push_back(group_byte(group, i * data_eb + k));
            if (!byte_known) writes_wild[pa] = 1;
            if (!unordered) begin
              model_write(pa, group_byte(group, i * data_eb + k));
              mark_stored(pa, byte_known);
              if (!byte_known) unknown_bytes[pa] = 1;
            end
          end else begin
            set_group_byte(group, i * data_eb + k, model_read(pa),
                           seg_certain[i] && !undecided.exists(pa) && !unknown_bytes.exists(pa));
          end
        end
      end
    end

    // an unordered store leaves a byte written with different values undecided
    if (store) begin
      foreach (writes[pa]) begin
        byte unsigned values[$];
        if (!unordered) continue;
        mark_stored(pa, !writes_wild.exists(pa));
        foreach (writes[pa][w]) begin
          bit seen = 0;
          model_write(pa, writes[pa][w]);
          foreach (values[v]) if (values[v] == writes[pa][w]) seen = 1;
          if (!seen) values.push_back(writes[pa][w]);
        end
        if (values.size() > 1) undecided[pa] = values;
        if (writes_wild.exists(pa)) unknown_bytes[pa] = 1;
      end
    end

    // Elements of an unordered store on one start address leave one of them whole. Bytes that
    // an element of another address also writes keep the looser check of each byte.
    if (store && unordered) begin
      int same_start[longint unsigned][$];
      same_start.delete();
      for (int i = int'(vstart); i < ((fault_index < 0) ? int'(vl) : fault_index); i++)
      if (vm || mask_bit(i)) same_start[seg_addr[i]].push_back(i);
      foreach (same_start[address]) begin
        longint unsigned pas[$];
        byte unsigned values[$];
        bit usable = same_start[address].size() > 1;
        pas.delete();
        values.delete();
        for (int b = 0; b < segment_bytes && usable; b++) begin
          logic [3:0] cause;
          longint unsigned pa = translate(address + longint'(b), store, cause);
          pas.push_back(pa);
          if (writes[pa].size() != same_start[address].size() || writes_wild.exists(pa)) usable = 0;
        end
        if (!usable) continue;
        foreach (same_start[address][e]) begin
          for (int f = 0; f < nf; f++) begin
            for (int k = 0; k < data_eb; k++)
            values.push_back(group_byte(vd + f * field_regs, same_start[address][e] * data_eb + k));
          end
        end
        add_choice(pas, values);
      end
    end

    if (fault_index < 0) begin
      vstart = 0;
      r.kind = RESP_NOFAULT;
    end else if (ff && fault_index > 0) begin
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

  // Integer helpers on raw element values
  function automatic logic [63:0] trunc(logic [127:0] value, int bits); /*verilator no_inline_task*/
    return (bits >= 64) ? value[63:0] : value[63:0] & ((64'd1 << bits) - 1);
  endfunction

  function automatic logic [127:0] sext(logic [63:0] value, int bits); /*verilator no_inline_task*/
    logic [127:0] x = 128'(trunc(128'(value), bits));
    if (x[bits-1]) x |= ~((128'd1 << bits) - 1);
    return x;
  endfunction

  function automatic logic [127:0] zext(logic [63:0] value, int bits); /*verilator no_inline_task*/
    return 128'(trunc(128'(value), bits));
  endfunction

  // (value >> shift) plus the rounding increment of vxrm; arith keeps the sign
  function automatic logic [127:0] fx_round(logic [127:0] value, int shift, logic [1:0] mode,
                                            bit arith); /*verilator no_inline_task*/
    logic [127:0] kept;
    logic [127:0] below;
    bit increment;
    if (shift == 0) return value;
    kept = arith ? 128'($signed(value) >>> shift) : value >> shift;
    below = value & ((128'd1 << shift) - 1);
    case (mode)
      2'd0: increment = value[shift-1];
      2'd1:
      increment = value[shift-1] && ((below & ((128'd1 << (shift - 1)) - 1)) != 0 || value[shift]);
      2'd2: increment = 0;
      default: increment = !value[shift] && below != 0;
    endcase
    return kept + 128'(increment);
  endfunction

  function automatic bit slt(logic [127:0] a, logic [127:0] b); /*verilator no_inline_task*/
    return $signed(a) < $signed(b);
  endfunction

  // One element of an integer or fixed-point instruction: a is vs2, b is vs1 or the scalar, c is
  // vd; s is SEW and the result has the destination width
  function automatic logic [63:0] int_elem(string op, logic [63:0] a, logic [63:0] b,
                                           logic [63:0] c, bit carry, int s, logic [1:0] mode,
                                           output bit sat); /*verilator no_inline_task*/
    logic [127:0] x;
    logic [127:0] lo;
    logic [127:0] hi;
    int sh = int'(b & 64'(s - 1));
    int sh2 = int'(b & 64'(2 * s - 1));
    sat = 0;
    case (op)
      "vadd": return trunc(zext(a, s) + zext(b, s), s);
      "vsub": return trunc(zext(a, s) - zext(b, s), s);
      "vrsub": return trunc(zext(b, s) - zext(a, s), s);
      "vand": return trunc(128'(a & b), s);
      "vor": return trunc(128'(a | b), s);
      "vxor": return trunc(128'(a ^ b), s);
      "vsll": return trunc(zext(a, s) << sh, s);
      "vsrl": return trunc(zext(a, s) >> sh, s);
      "vsra": return trunc(128'($signed(sext(a, s)) >>> sh), s);
      "vminu": return (zext(a, s) < zext(b, s)) ? trunc(128'(a), s) : trunc(128'(b), s);
      "vmin": return slt(sext(a, s), sext(b, s)) ? trunc(128'(a), s) : trunc(128'(b), s);
      "vmaxu": return (zext(a, s) > zext(b, s)) ? trunc(128'(a), s) : trunc(128'(b), s);
      "vmax": return slt(sext(b, s), sext(a, s)) ? trunc(128'(a), s) : trunc(128'(b), s);
      "vmerge": return carry ? trunc(128'(b), s) : trunc(128'(a), s);
      "vmv.v": return trunc(128'(b), s);
      "vadc": return trunc(zext(a, s) + zext(b, s) + 128'(carry), s);
      "vsbc": return trunc(zext(a, s) - zext(b, s) - 128'(carry), s);
      "vmadc": return 64'((zext(a, s) + zext(b, s) + 128'(carry)) >> s != 0);
      "vmsbc": return 64'(zext(a, s) < zext(b, s) + 128'(carry));
      "vmseq": return 64'(zext(a, s) == zext(b, s));
      "vmsne": return 64'(zext(a, s) != zext(b, s));
      "vmsltu": return 64'(zext(a, s) < zext(b, s));
      "vmslt": return 64'(slt(sext(a, s), sext(b, s)));
      "vmsleu": return 64'(zext(a, s) <= zext(b, s));
      "vmsle": return 64'(!slt(sext(b, s), sext(a, s)));
      "vmsgtu": return 64'(zext(a, s) > zext(b, s));
      "vmsgt": return 64'(slt(sext(b, s), sext(a, s)));
      // a holds the narrow source element of the extension; b is its width
      "vzext": return trunc(zext(a, int'(b)), s);
      "vsext": return trunc(sext(a, int'(b)), s);
      "vwaddu": return trunc(zext(a, s) + zext(b, s), 2 * s);
      "vwadd": return trunc(sext(a, s) + sext(b, s), 2 * s);
      "vwsubu": return trunc(zext(a, s) - zext(b, s), 2 * s);
      "vwsub": return trunc(sext(a, s) - sext(b, s), 2 * s);
      "vwaddu.w": return trunc(zext(a, 2 * s) + zext(b, s), 2 * s);
      "vwadd.w": return trunc(zext(a, 2 * s) + sext(b, s), 2 * s);
      "vwsubu.w": return trunc(zext(a, 2 * s) - zext(b, s), 2 * s);
      "vwsub.w": return trunc(zext(a, 2 * s) - sext(b, s), 2 * s);
      "vnsrl": return trunc(zext(a, 2 * s) >> sh2, s);
      "vnsra": return trunc(128'($signed(sext(a, 2 * s)) >>> sh2), s);
      "vmul": return trunc(zext(a, s) * zext(b, s), s);
      "vmulh": return trunc((sext(a, s) * sext(b, s)) >> s, s);
      "vmulhu": return trunc((zext(a, s) * zext(b, s)) >> s, s);
      "vmulhsu": return trunc((sext(a, s) * zext(b, s)) >> s, s);
      "vwmul": return trunc(sext(a, s) * sext(b, s), 2 * s);
      "vwmulu": return trunc(zext(a, s) * zext(b, s), 2 * s);
      "vwmulsu": return trunc(sext(a, s) * zext(b, s), 2 * s);
      "vmacc": return trunc(zext(c, s) + zext(b, s) * zext(a, s), s);
      "vnmsac": return trunc(zext(c, s) - zext(b, s) * zext(a, s), s);
      "vmadd": return trunc(zext(b, s) * zext(c, s) + zext(a, s), s);
      "vnmsub": return trunc(zext(a, s) - zext(b, s) * zext(c, s), s);
      "vwmacc": return trunc(zext(c, 2 * s) + sext(b, s) * sext(a, s), 2 * s);
      "vwmaccu": return trunc(zext(c, 2 * s) + zext(b, s) * zext(a, s), 2 * s);
      "vwmaccsu": return trunc(zext(c, 2 * s) + sext(b, s) * zext(a, s), 2 * s);
      "vwmaccus": return trunc(zext(c, 2 * s) + zext(b, s) * sext(a, s), 2 * s);
      "vsaddu": begin
        x = zext(a, s) + zext(b, s);
        sat = (x >> s) != 0;
        return sat ? trunc({128{1'b1}}, s) : trunc(x, s);
      end
      "vsadd", "vssub": begin
        x = (op == "vsadd") ? sext(a, s) + sext(b, s) : sext(a, s) - sext(b, s);
        hi = (128'd1 << (s - 1)) - 1;
        lo = ~hi;
        sat = slt(hi, x) || slt(x, lo);
        return trunc(slt(hi, x) ? hi : slt(x, lo) ? lo : x, s);
      end
      "vssubu": begin
        sat = zext(a, s) < zext(b, s);
        return sat ? 64'd0 : trunc(zext(a, s) - zext(b, s), s);
      end
      "vaaddu": return trunc(fx_round(zext(a, s) + zext(b, s), 1, mode, 0), s);
      "vaadd": return trunc(fx_round(sext(a, s) + sext(b, s), 1, mode, 1), s);
      "vasubu": return trunc(fx_round(zext(a, s) - zext(b, s), 1, mode, 1), s);
      "vasub": return trunc(fx_round(sext(a, s) - sext(b, s), 1, mode, 1), s);
      "vsmul": begin
        hi = (128'd1 << (s - 1)) - 1;
        lo = ~hi;
        x = fx_round(sext(a, s) * sext(b, s), s - 1, mode, 1);
        sat = slt(hi, x) || slt(x, lo);
        return trunc(slt(hi, x) ? hi : slt(x, lo) ? lo : x, s);
      end
      "vssrl": return trunc(fx_round(zext(a, s), sh, mode, 0), s);
      "vssra": return trunc(fx_round(sext(a, s), sh, mode, 1), s);
      "vnclipu": begin
        x = fx_round(zext(a, 2 * s), sh2, mode, 0);
        sat = (x >> s) != 0;
        return sat ? trunc({128{1'b1}}, s) : trunc(x, s);
      end
      "vnclip": begin
        hi = (128'd1 << (s - 1)) - 1;
        lo = ~hi;
        x = fx_round(sext(a, 2 * s), sh2, mode, 1);
        sat = slt(hi, x) || slt(x, lo);
        return trunc(slt(hi, x) ? hi : slt(x, lo) ? lo : x, s);
      end
      "vdivu": return (zext(b, s) == 0) ? trunc({128{1'b1}}, s) : trunc(zext(a, s) / zext(b, s), s);
      "vremu": return (zext(b, s) == 0) ? trunc(128'(a), s) : trunc(zext(a, s) % zext(b, s), s);
      "vdiv": begin
        if (zext(b, s) == 0) return trunc({128{1'b1}}, s);
        return trunc(128'($signed(sext(a, s)) / $signed(sext(b, s))), s);
      end
      "vrem": begin
        if (zext(b, s) == 0) return trunc(128'(a), s);
        return trunc(128'($signed(sext(a, s)) % $signed(sext(b, s))), s);
      end
      default: begin
        $display("model: no integer operation %s", op);
        return 0;
      end
    endcase
  endfunction

  function automatic ev_pkg::fp_fmt_e fmt_of(int bits); /*verilator no_inline_task*/
    return (bits == 16) ? ev_pkg::FMT_FP16 : (bits == 32) ? ev_pkg::FMT_FP32 : ev_pkg::FMT_FP64;
  endfunction

  // One element of an FP instruction outside the FMA: a is vs2, b is vs1 or the scalar; s is
  // SEW (the narrow width of widening and narrowing conversions)
  function automatic fp_result_t fp_elem(string op, logic [63:0] a, logic [63:0] b, bit carry,
                                         int s, logic [2:0] rm); /*verilator no_inline_task*/
    ev_pkg::fp_fmt_e f = fmt_of(s);
    ev_pkg::fp_fmt_e f2 = fmt_of(2 * s);
    logic [63:0] sign_bit = 64'd1 << (s - 1);
    fp_result_t r;
    r = '0;
    case (op)
      "vfsgnj": r.bits = (a & ~sign_bit) | (b & sign_bit);
      "vfsgnjn": r.bits = (a & ~sign_bit) | (~b & sign_bit);
      "vfsgnjx": r.bits = a ^ (b & sign_bit);
      "vfmin": r = fp_minmax(f, a, b, 0);
      "vfmax": r = fp_minmax(f, a, b, 1);
      "vfclass": r.bits = 64'(fp_class(f, a));
      "vfmerge": r.bits = carry ? b : a;
      "vfmv.v.f": r.bits = b;
      "vmfeq": r = fp_compare(f, a, b, CMP_EQ);
      "vmfne": r = fp_compare(f, a, b, CMP_NE);
      "vmflt": r = fp_compare(f, a, b, CMP_LT);
      "vmfle": r = fp_compare(f, a, b, CMP_LE);
      "vmfgt": r = fp_compare(f, a, b, CMP_GT);
      "vmfge": r = fp_compare(f, a, b, CMP_GE);
      "vfdiv": r = fp_div(f, a, b, rm);
      "vfrdiv": r = fp_div(f, b, a, rm);
      "vfsqrt": r = fp_sqrt(f, a, rm);
      "vfrec7": r = fp_rec7(f, a, rm);
      "vfrsqrt7": r = fp_rsqrt7(f, a);
      "vfcvt.xu.f": r = fp_to_int(f, a, s, 0, rm);
      "vfcvt.x.f": r = fp_to_int(f, a, s, 1, rm);
      "vfcvt.rtz.xu.f": r = fp_to_int(f, a, s, 0, FRM_RTZ);
      "vfcvt.rtz.x.f": r = fp_to_int(f, a, s, 1, FRM_RTZ);
      "vfcvt.f.xu": r = int_to_fp(f, a, s, 0, rm);
      "vfcvt.f.x": r = int_to_fp(f, a, s, 1, rm);
      "vfwcvt.xu.f": r = fp_to_int(f, a, 2 * s, 0, rm);
      "vfwcvt.x.f": r = fp_to_int(f, a, 2 * s, 1, rm);
      "vfwcvt.rtz.xu.f": r = fp_to_int(f, a, 2 * s, 0, FRM_RTZ);
      "vfwcvt.rtz.x.f": r = fp_to_int(f, a, 2 * s, 1, FRM_RTZ);
      "vfwcvt.f.xu": r = int_to_fp(f2, a, s, 0, rm);
      "vfwcvt.f.x": r = int_to_fp(f2, a, s, 1, rm);
      "vfwcvt.f.f": r = fp_convert(f, f2, a, rm);
      "vfncvt.xu.f": r = fp_to_int(f2, a, s, 0, rm);
      "vfncvt.x.f": r = fp_to_int(f2, a, s, 1, rm);
      "vfncvt.rtz.xu.f": r = fp_to_int(f2, a, s, 0, FRM_RTZ);
      "vfncvt.rtz.x.f": r = fp_to_int(f2, a, s, 1, FRM_RTZ);
      "vfncvt.f.xu": r = int_to_fp(f, a, 2 * s, 0, rm);
      "vfncvt.f.x": r = int_to_fp(f, a, 2 * s, 1, rm);
      "vfncvt.f.f": r = fp_convert(f2, f, a, rm);
      "vfncvt.rod.f.f": r = fp_convert(f2, f, a, RM_ROD);
      default: $display("model: no FP operation %s", op);
    endcase
    return r;
  endfunction

  // Decoded form of an OP-V instruction outside the FMA
  typedef struct {
    string op;
    // 0 vector, 1 scalar, 2 signed immediate, 3 unsigned immediate
    int src;
    bit fp;
    // destination and vs2 widths in units of SEW/8 bytes: dst_x2 2*SEW, vs2_x2 2*SEW
    bit dst_x2;
    bit vs2_x2;
    bit mask_dst;
    bit reads_vd;
    bit uses_carry;
    bit rounding;
    bit saturating;
    bit narrow_conv;
  } opv_t;

  // op is one of the space-separated names
  function automatic bit in_list(string op, string names); /*verilator no_inline_task*/
    int start = 0;
    for (int i = 0; i <= names.len(); i++) begin
      if (i == names.len() || names[i] == " ") begin
        if (i > start && names.substr(start, i - 1) == op) return 1;
        start = i + 1;
      end
    end
    return 0;
  endfunction

  // Name of the instruction from funct3, funct6 and the unary selector fields; empty when the
  // encoding is reserved or belongs to a unit this model does not cover
  function automatic string opv_name(logic [2:0] funct3, logic [5:0] funct6, int vs1, int vs2,
                                     bit vm); /*verilator no_inline_task*/
    bit v = funct3 == 3'b000;
    bit x = funct3 == 3'b100;
    bit i = funct3 == 3'b011;
    bit mv = funct3 == 3'b010;
    bit mx = funct3 == 3'b110;
    bit fv = funct3 == 3'b001;
    bit ff = funct3 == 3'b101;
    if (v || x || i) begin
      case (funct6)
        6'b000000: return "vadd";
        6'b000010: return i ? "" : "vsub";
        6'b000011: return v ? "" : "vrsub";
        6'b000100: return i ? "" : "vminu";
        6'b000101: return i ? "" : "vmin";
        6'b000110: return i ? "" : "vmaxu";
        6'b000111: return i ? "" : "vmax";
        6'b001001: return "vand";
        6'b001010: return "vor";
        6'b001011: return "vxor";
        6'b001100: return "vrgather";
        6'b001110: return v ? "vrgatherei16" : "vslideup";
        6'b001111: return v ? "" : "vslidedown";
        6'b010000: return vm ? "" : "vadc";
        6'b010001: return "vmadc";
        6'b010010: return (i || vm) ? "" : "vsbc";
        6'b010011: return i ? "" : "vmsbc";
        6'b010111: return vm ? ((vs2 == 0) ? "vmv.v" : "") : "vmerge";
        6'b011000: return "vmseq";
        6'b011001: return "vmsne";
        6'b011010: return i ? "" : "vmsltu";
        6'b011011: return i ? "" : "vmslt";
        6'b011100: return "vmsleu";
        6'b011101: return "vmsle";
        6'b011110: return v ? "" : "vmsgtu";
        6'b011111: return v ? "" : "vmsgt";
        6'b100000: return "vsaddu";
        6'b100001: return "vsadd";
        6'b100010: return i ? "" : "vssubu";
        6'b100011: return i ? "" : "vssub";
        6'b100101: return "vsll";
        6'b100111: return i ? "vmvnr" : "vsmul";
        6'b101000: return "vsrl";
        6'b101001: return "vsra";
        6'b101010: return "vssrl";
        6'b101011: return "vssra";
        6'b101100: return "vnsrl";
        6'b101101: return "vnsra";
        6'b101110: return "vnclipu";
        6'b101111: return "vnclip";
        default: return "";
      endcase
    end
    if (mv || mx) begin
      case (funct6)
        6'b001000: return "vaaddu";
        6'b001001: return "vaadd";
        6'b001010: return "vasubu";
        6'b001011: return "vasub";
        6'b001110: return mx ? "vslide1up" : "";
        6'b001111: return mx ? "vslide1down" : "";
        6'b010000: begin
          if (mx) return (vs2 == 0) ? "vmv.s.x" : "";
          case (vs1)
            0: return "vmv.x.s";
            16: return "vcpop";
            17: return "vfirst";
            default: return "";
          endcase
        end
        6'b010010: begin
          if (mx) return "";
          case (vs1)
            2: return "vzext.vf8";
            3: return "vsext.vf8";
            4: return "vzext.vf4";
            5: return "vsext.vf4";
            6: return "vzext.vf2";
            7: return "vsext.vf2";
            default: return "";
          endcase
        end
        6'b010100: begin
          if (mx) return "";
          case (vs1)
            1: return "vmsbf";
            2: return "vmsof";
            3: return "vmsif";
            16: return "viota";
            17: return "vid";
            default: return "";
          endcase
        end
        6'b010111: return mx ? "" : "vcompress";
        6'b011000: return mx ? "" : "vmandn";
        6'b011001: return mx ? "" : "vmand";
        6'b011010: return mx ? "" : "vmor";
        6'b011011: return mx ? "" : "vmxor";
        6'b011100: return mx ? "" : "vmorn";
        6'b011101: return mx ? "" : "vmnand";
        6'b011110: return mx ? "" : "vmnor";
        6'b011111: return mx ? "" : "vmxnor";
        6'b100000: return "vdivu";
        6'b100001: return "vdiv";
        6'b100010: return "vremu";
        6'b100011: return "vrem";
        6'b100100: return "vmulhu";
        6'b100101: return "vmul";
        6'b100110: return "vmulhsu";
        6'b100111: return "vmulh";
        6'b101001: return "vmadd";
        6'b101011: return "vnmsub";
        6'b101101: return "vmacc";
        6'b101111: return "vnmsac";
        6'b110000: return "vwaddu";
        6'b110001: return "vwadd";
        6'b110010: return "vwsubu";
        6'b110011: return "vwsub";
        6'b110100: return "vwaddu.w";
        6'b110101: return "vwadd.w";
        6'b110110: return "vwsubu.w";
        6'b110111: return "vwsub.w";
        6'b111000: return "vwmulu";
        6'b111010: return "vwmulsu";
        6'b111011: return "vwmul";
        6'b111100: return "vwmaccu";
        6'b111101: return "vwmacc";
        6'b111110: return mx ? "vwmaccus" : "";
        6'b111111: return "vwmaccsu";
        default: return "";
      endcase
    end
    if (fv || ff) begin
      case (funct6)
        6'b000100: return "vfmin";
        6'b000110: return "vfmax";
        6'b001000: return "vfsgnj";
        6'b001001: return "vfsgnjn";
        6'b001010: return "vfsgnjx";
        6'b001110: return ff ? "vfslide1up" : "";
        6'b001111: return ff ? "vfslide1down" : "";
        6'b010000: begin
          if (ff) return (vs2 == 0) ? "vfmv.s.f" : "";
          return (vs1 == 0) ? "vfmv.f.s" : "";
        end
        6'b010010: begin
          if (ff) return "";
          case (vs1)
            0: return "vfcvt.xu.f";
            1: return "vfcvt.x.f";
            2: return "vfcvt.f.xu";
            3: return "vfcvt.f.x";
            6: return "vfcvt.rtz.xu.f";
            7: return "vfcvt.rtz.x.f";
            8: return "vfwcvt.xu.f";
            9: return "vfwcvt.x.f";
            10: return "vfwcvt.f.xu";
            11: return "vfwcvt.f.x";
            12: return "vfwcvt.f.f";
            14: return "vfwcvt.rtz.xu.f";
            15: return "vfwcvt.rtz.x.f";
            16: return "vfncvt.xu.f";
            17: return "vfncvt.x.f";
            18: return "vfncvt.f.xu";
            19: return "vfncvt.f.x";
            20: return "vfncvt.f.f";
            21: return "vfncvt.rod.f.f";
            22: return "vfncvt.rtz.xu.f";
            23: return "vfncvt.rtz.x.f";
            default: return "";
          endcase
        end
        6'b010011: begin
          if (ff) return "";
          case (vs1)
            0: return "vfsqrt";
            4: return "vfrsqrt7";
            5: return "vfrec7";
            16: return "vfclass";
            default: return "";
          endcase
        end
        6'b010111: return ff ? (vm ? ((vs2 == 0) ? "vfmv.v.f" : "") : "vfmerge") : "";
        6'b011000: return "vmfeq";
        6'b011001: return "vmfle";
        6'b011011: return "vmflt";
        6'b011100: return "vmfne";
        6'b011101: return ff ? "vmfgt" : "";
        6'b011111: return ff ? "vmfge" : "";
        6'b100000: return "vfdiv";
        6'b100001: return ff ? "vfrdiv" : "";
        default: return "";
      endcase
    end
    return "";
  endfunction

  // Instructions the random FP test offers with a valid frm only
  function automatic bit frm_open(string op); /*verilator no_inline_task*/
    return in_list(op, {"vfwcvt.f.xu vfwcvt.f.x vfwcvt.f.f vfrec7 vfcvt.rtz.xu.f vfcvt.rtz.x.f ",
                        "vfwcvt.rtz.xu.f vfwcvt.rtz.x.f vfncvt.rtz.xu.f vfncvt.rtz.x.f ",
                        "vfncvt.rod.f.f"});
  endfunction

  function automatic bit mask_bit_of(int reg_index, int index);
    return vrf[reg_index][index/8][index%8];
  endfunction

  function automatic void set_mask_bit(int reg_index, int index, bit value, bit known);
    vrf[reg_index][index/8][index%8] = value;
    if (!known) vrf_known[reg_index][index/8] = 0;
  endfunction

  function automatic bit mask_bit_known(int reg_index, int index);
    return vrf_known[reg_index][index/8];
  endfunction

  // Scalar response of vmv.x.s, vfmv.f.s, vcpop.m and vfirst.m
  function automatic resp_t value_resp(logic [63:0] value); /*verilator no_inline_task*/
    resp_t r;
    r = '0;
    r.kind = RESP_VALUE;
    r.value = value;
    return r;
  endfunction

  function automatic resp_t accept_resp(); /*verilator no_inline_task*/
    resp_t r;
    r = '0;
    r.kind = RESP_ACCEPT;
    return r;
  endfunction

  // Every OP-V instruction other than vset* and the FMA family
  function automatic resp_t exec_opv(logic [31:0] insn, logic [63:0] rs1_value, logic [2:0] frm,
                                     logic [1:0] vxrm);
    logic [2:0] funct3 = insn[14:12];
    logic [5:0] funct6 = insn[31:26];
    bit vm = insn[25];
    int vd = int'(insn[11:7]);
    int vs1 = int'(insn[19:15]);
    int vs2 = int'(insn[24:20]);
    bit is_fp = funct3 == 3'b001 || funct3 == 3'b101;
    bit is_scalar = funct3 == 3'b100 || funct3 == 3'b110 || funct3 == 3'b101;
    bit is_imm = funct3 == 3'b011;
    string op = opv_name(funct3, funct6, vs1, vs2, vm);
    int s;
    int l8;
    int vlmax;
    logic [63:0] scalar;
    if (op == "") return illegal(insn);

    // whole-register moves ignore vl but, in this design, not vill
    if (op == "vmvnr") begin
      int nreg = vs1 + 1;
      int eb = sew() / 8;
      int evl;
      if (vill() || !(vs1 inside {0, 1, 3, 7}) || !vm) return illegal(insn);
      if (vd % nreg != 0 || vs2 % nreg != 0) return illegal(insn);
      evl = nreg * VLENB / eb;
      if (vd != vs2) begin
        for (int i = int'(vstart); i < evl; i++) begin
          bit known;
          logic [63:0] value = get_elem(vs2, i, eb, known);
          set_elem(vd, i, eb, value, known);
        end
      end
      vstart = 0;
      return accept_resp();
    end

    if (vill()) return illegal(insn);
    s = sew();
    l8 = lmul8();
    vlmax = vlmax_of(s, l8);

    // scalar operand at SEW: x truncated, f NaN-boxed, immediates sign- or zero-extended
    if (is_fp) begin
      scalar = rs1_value;
      if (s < 64 && (rs1_value >> s) != ((64'd1 << (64 - s)) - 1))
        scalar = (s == 16) ? 64'h7E00 : 64'h7FC0_0000;
    end else if (is_imm) begin
      if (in_list(op, {"vsll vsrl vsra vssrl vssra vnsrl vnsra vnclipu vnclip vslideup vslidedown ",
                       "vrgather"}))
        scalar = 64'(vs1);
      else scalar = 64'(longint'(signed'(5'(vs1))));
    end else begin
      scalar = rs1_value;
    end

    // FP SEW and frm
    if (is_fp) begin
      bit int8_ok = in_list(op, {"vfwcvt.f.xu vfwcvt.f.x vfncvt.xu.f vfncvt.x.f vfncvt.rtz.xu.f ",
                                 "vfncvt.rtz.x.f"});
      if (s == 8 && !int8_ok) return illegal(insn);
      // RVV 1.0 reserves every vector FP instruction under an invalid frm
      if (frm > 3'd4) return illegal(insn);
    end

    if (in_list(op, "vmv.x.s vfmv.f.s")) begin
      bit known;
      logic [63:0] value;
      if (!vm) return illegal(insn);
      value = get_elem(vs2, 0, s / 8, known);
      if (op == "vmv.x.s") value = 64'(sext(value, s));
      else if (s < 64) value |= ~((64'd1 << s) - 1);
      vstart = 0;
      return value_resp(value);
    end

    if (in_list(op, "vcpop vfirst")) begin
      longint count = 0;
      longint first = -1;
      if (vstart != 0) return illegal(insn);
      for (int i = 0; i < int'(vl); i++) begin
        if (!vm && !mask_bit(i)) continue;
        if (mask_bit_of(vs2, i)) begin
          count++;
          if (first < 0) first = i;
        end
      end
      return value_resp((op == "vcpop") ? 64'(count) : 64'(first));
    end

    // mask-register logical instructions
    if (in_list(op, "vmandn vmand vmor vmxor vmorn vmnand vmnor vmxnor")) begin
      if (!vm) return illegal(insn);
      for (int i = int'(vstart); i < int'(vl); i++) begin
        bit a = mask_bit_of(vs2, i);
        bit b = mask_bit_of(vs1, i);
        bit known = mask_bit_known(vs2, i) && mask_bit_known(vs1, i);
        bit value;
        case (op)
          "vmandn": value = a & !b;
          "vmand": value = a & b;
          "vmor": value = a | b;
          "vmxor": value = a ^ b;
          "vmorn": value = a | !b;
          "vmnand": value = !(a & b);
          "vmnor": value = !(a | b);
          default: value = !(a ^ b);
        endcase
        set_mask_bit(vd, i, value, known);
      end
      vstart = 0;
      return accept_resp();
    end

    if (in_list(op, "vmsbf vmsif vmsof")) begin
      bit seen = 0;
      if (vstart != 0) return illegal(insn);
      if (vd == vs2 || (!vm && vd == 0)) return illegal(insn);
      for (int i = 0; i < int'(vl); i++) begin
        bit a;
        bit value;
        if (!vm && !mask_bit(i)) continue;
        a = mask_bit_of(vs2, i);
        case (op)
          "vmsbf": value = !seen && !a;
          "vmsif": value = !seen;
          default: value = !seen && a;
        endcase
        if (a) seen = 1;
        set_mask_bit(vd, i, value, 1);
      end
      return accept_resp();
    end

    return exec_vector(insn, op, vm, vd, vs1, vs2, is_fp, !is_scalar && !is_imm, scalar, frm,
                       vxrm);
  endfunction

  // Sources are read from a copy taken before the instruction writes
  byte unsigned src_vrf[32][VLENB];
  bit src_known[32][VLENB];

  function automatic logic [63:0] src_elem(int base, int index, int eew_bytes, output bit known);
    logic [63:0] value = 0;
    known = 1;
    for (int k = 0; k < eew_bytes; k++) begin
      int offset = index * eew_bytes + k;
      value |= 64'(src_vrf[(base+offset/VLENB)%32][offset%VLENB]) << (8 * k);
      known &= src_known[(base+offset/VLENB)%32][offset%VLENB];
    end
    return value;
  endfunction

  function automatic bit src_mask(int reg_index, int index);
    return src_vrf[reg_index][index/8][index%8];
  endfunction

  function automatic int ext_factor(string op); /*verilator no_inline_task*/
    if (in_list(op, "vzext.vf2 vsext.vf2")) return 2;
    if (in_list(op, "vzext.vf4 vsext.vf4")) return 4;
    if (in_list(op, "vzext.vf8 vsext.vf8")) return 8;
    return 1;
  endfunction

  function automatic resp_t exec_vector(logic [31:0] insn, string op, bit vm, int vd, int vs1,
                                        int vs2, bit is_fp, bit vector_src,
                                        logic [63:0] scalar, logic [2:0] frm, logic [1:0] vxrm);
    int s = sew();
    int l8 = lmul8();
    int vlmax = vlmax_of(s, l8);
    int nb = s / 8;
    int factor = ext_factor(op);
    bit widen = in_list(op, {"vwaddu vwadd vwsubu vwsub vwaddu.w vwadd.w vwsubu.w vwsub.w vwmul ",
                             "vwmulu vwmulsu vwmacc vwmaccu vwmaccsu vwmaccus vfwcvt.xu.f ",
                             "vfwcvt.x.f vfwcvt.f.xu vfwcvt.f.x vfwcvt.f.f vfwcvt.rtz.xu.f ",
                             "vfwcvt.rtz.x.f"});
    bit wide_vs2 = in_list(op, "vwaddu.w vwadd.w vwsubu.w vwsub.w");
    bit narrow = in_list(op, {"vnsrl vnsra vnclipu vnclip vfncvt.xu.f vfncvt.x.f vfncvt.f.xu ",
                              "vfncvt.f.x vfncvt.f.f vfncvt.rod.f.f vfncvt.rtz.xu.f ",
                              "vfncvt.rtz.x.f"});
    bit mask_dst = in_list(op, {"vmadc vmsbc vmseq vmsne vmsltu vmslt vmsleu vmsle vmsgtu vmsgt ",
                                "vmfeq vmfne vmflt vmfle vmfgt vmfge"});
    bit carry = in_list(op, "vadc vsbc vmerge vfmerge") ||
        (in_list(op, "vmadc vmsbc") && !vm);
    bit unary_vs1 = in_list(op, {"vfcvt.xu.f vfcvt.x.f vfcvt.f.xu vfcvt.f.x vfcvt.rtz.xu.f ",
                                 "vfcvt.rtz.x.f vfwcvt.xu.f vfwcvt.x.f vfwcvt.f.xu vfwcvt.f.x ",
                                 "vfwcvt.f.f vfwcvt.rtz.xu.f vfwcvt.rtz.x.f vfncvt.xu.f ",
                                 "vfncvt.x.f vfncvt.f.xu vfncvt.f.x vfncvt.f.f vfncvt.rod.f.f ",
                                 "vfncvt.rtz.xu.f vfncvt.rtz.x.f vfsqrt vfrsqrt7 vfrec7 vfclass ",
                                 "vzext.vf2 vsext.vf2 vzext.vf4 vsext.vf4 vzext.vf8 vsext.vf8 ",
                                 "vmsbf vmsif vmsof viota vid"});
    bit no_vs2 = in_list(op, "vmv.v vfmv.v.f vmv.s.x vfmv.s.f vid");
    bit reads_vd = in_list(op, "vmacc vnmsac vmadd vnmsub vwmacc vwmaccu vwmaccsu vwmaccus");
    bit perm = in_list(op, {"vslideup vslidedown vslide1up vslide1down vfslide1up vfslide1down ",
                            "vrgather vrgatherei16 vcompress viota vid vmv.s.x vfmv.s.f"});
    int dst_l8 = widen ? 2 * l8 : l8;
    int vs2_l8 = (narrow || wide_vs2) ? 2 * l8 : l8 / factor;
    int vs2_eew = (narrow || wide_vs2) ? 2 * s : s / factor;
    int vs1_l8 = (op == "vrgatherei16") ? 16 * l8 / s : l8;
    int dn = regs_of(dst_l8);
    int db = widen ? 2 * nb : nb;
    bit vs1_vec = vector_src && !unary_vs1 && op != "vcompress";
    bit vs2_vec = !no_vs2 && !in_list(op, "vmsbf vmsif vmsof viota");
    bit masked = !vm && !carry;

    // shapes the configuration cannot hold
    if ((widen || narrow) && (s == 64 || 2 * l8 > 64)) return illegal(insn);
    if (factor > 1 && vs2_eew < 8) return illegal(insn);
    if (op == "vrgatherei16" && (vs1_l8 > 64 || vs1_l8 < 1)) return illegal(insn);

    // group alignment
    if (!mask_dst && !in_list(op, "vmv.s.x vfmv.s.f") && vd % dn != 0) return illegal(insn);
    if (vs2_vec && vs2 % regs_of(vs2_l8) != 0) return illegal(insn);
    if (vs1_vec && vs1 % regs_of(vs1_l8) != 0) return illegal(insn);
    if (in_list(op, "vmv.s.x vfmv.s.f") && !vm) return illegal(insn);

    // v0 and overlaps
    if ((masked || carry) && !mask_dst && vd == 0) return illegal(insn);
    if (widen || factor > 1) begin
      int sn = regs_of(widen ? l8 : vs2_l8);
      int src_l8 = widen ? l8 : vs2_l8;
      if (!wide_vs2 && groups_overlap(vd, dn, vs2, sn) && (src_l8 < 8 || vs2 != vd + dn - sn))
        return illegal(insn);
      if (vs1_vec && groups_overlap(vd, dn, vs1, sn) && (src_l8 < 8 || vs1 != vd + dn - sn))
        return illegal(insn);
    end
    if (narrow && groups_overlap(vd, dn, vs2, regs_of(vs2_l8)) && vd != vs2) return illegal(insn);
    if (mask_dst) begin
      if (groups_overlap(vd, 1, vs2, regs_of(l8)) && vd != vs2) return illegal(insn);
      if (vs1_vec && groups_overlap(vd, 1, vs1, regs_of(l8)) && vd != vs1) return illegal(insn);
    end
    if (in_list(op, "vslideup vslide1up vfslide1up vrgather vrgatherei16 vcompress") &&
        groups_overlap(vd, dn, vs2, regs_of(l8)))
      return illegal(insn);
    if (in_list(op, "vrgather vrgatherei16") && vs1_vec &&
        groups_overlap(vd, dn, vs1, regs_of(vs1_l8)))
      return illegal(insn);
    if (op == "vcompress" && (!vm || groups_overlap(vd, dn, vs1, 1))) return illegal(insn);
    if (op == "viota" && groups_overlap(vd, dn, vs2, 1)) return illegal(insn);
    if (in_list(op, "vcompress viota") && vstart != 0) return illegal(insn);

    if (op == "vid" && vs2 != 0) return illegal(insn);

    src_vrf = vrf;
    src_known = vrf_known;
    if (perm) exec_perm(op, vm, vd, vs1, vs2, vector_src, scalar, vlmax);
    else begin
      for (int i = int'(vstart); i < int'(vl); i++) begin
        bit active = carry || vm || mask_bit(i);
        bit known = 1;
        bit k;
        bit sat = 0;
        logic [63:0] a = 0;
        logic [63:0] b = scalar;
        logic [63:0] c = 0;
        logic [63:0] result;
        fp_result_t fr;
        if ((carry || !vm) && !mask_known(i)) begin
          if (mask_dst) set_mask_bit(vd, i, 0, 0);
          else set_elem(vd, i, db, 0, 0);
          if (is_fp) fflags_unknown = 1;
          continue;
        end
        if (!active) continue;
        if (vs2_vec) begin
          a = src_elem(vs2, i, vs2_eew / 8, k);
          known &= k;
        end
        if (vs1_vec) begin
          b = src_elem(vs1, i, nb, k);
          known &= k;
        end
        if (reads_vd) begin
          c = src_elem(vd, i, db, k);
          known &= k;
        end
        if (factor > 1) b = 64'(vs2_eew);
        if (is_fp) begin
          fr = fp_elem(op, a, b, mask_bit(i), s, frm);
          result = fr.bits;
          if (known) fflags |= fr.flags;
          else fflags_unknown = 1;
        end else begin
          string name = op;
          if (factor > 1) name = op.substr(0, 4);
          result = int_elem(name, a, b, c, carry && mask_bit(i), s, vxrm, sat);
          if (sat && known) vxsat = 1;
          else if (!known && in_list(op, "vsaddu vsadd vssubu vssub vsmul vnclipu vnclip"))
            fflags_unknown = 1;
        end
        if (mask_dst) set_mask_bit(vd, i, result[0], known);
        else set_elem(vd, i, db, result, known);
      end
    end
    vstart = 0;
    return accept_resp();
  endfunction

  // Slides, gathers, compress, iota, id and the scalar moves into element 0
  function automatic void exec_perm(string op, bit vm, int vd, int vs1, int vs2, bit vector_src,
                                    logic [63:0] scalar, int vlmax);
    int s = sew();
    int nb = s / 8;
    logic [63:0] sew_mask = (s == 64) ? {64{1'b1}} : ((64'd1 << s) - 1);
    logic [63:0] value;
    bit known;
    case (op)
      "vmv.s.x", "vfmv.s.f": begin
        if (vstart < vl) set_elem(vd, 0, nb, scalar & sew_mask, 1);
      end
      "vcompress": begin
        int j = 0;
        for (int i = 0; i < int'(vl); i++) begin
          // an unknown selector bit leaves the place of every later element open
          if (!src_known[vs1][i/8]) begin
            for (int e = j; e < int'(vl); e++) set_elem(vd, e, nb, 0, 0);
            break;
          end
          if (!src_mask(vs1, i)) continue;
          value = src_elem(vs2, i, nb, known);
          set_elem(vd, j, nb, value, known);
          j++;
        end
      end
      "viota": begin
        longint sum = 0;
        bit sum_known = 1;
        for (int i = 0; i < int'(vl); i++) begin
          if (!vm && !mask_known(i)) begin
            set_elem(vd, i, nb, 0, 0);
            sum_known = 0;
            continue;
          end
          if (!vm && !mask_bit(i)) continue;
          set_elem(vd, i, nb, 64'(sum) & sew_mask, sum_known);
          if (!src_known[vs2][i/8]) sum_known = 0;
          if (src_mask(vs2, i)) sum++;
        end
      end
      default: begin
        for (int i = int'(vstart); i < int'(vl); i++) begin
          logic [63:0] index;
          if (!vm && !mask_known(i)) begin
            set_elem(vd, i, nb, 0, 0);
            continue;
          end
          if (!vm && !mask_bit(i)) continue;
          known = 1;
          case (op)
            "vid": value = 64'(i) & sew_mask;
            "vslideup": begin
              if (scalar > 64'(i)) continue;
              value = src_elem(vs2, i - int'(scalar), nb, known);
            end
            "vslidedown": begin
              if (scalar >= 64'(vlmax) || 64'(i) + scalar >= 64'(vlmax)) value = 0;
              else value = src_elem(vs2, i + int'(scalar), nb, known);
            end
            "vslide1up", "vfslide1up": begin
              if (i == 0) value = scalar & sew_mask;
              else value = src_elem(vs2, i - 1, nb, known);
            end
            "vslide1down", "vfslide1down": begin
              if (i == int'(vl) - 1) value = scalar & sew_mask;
              else value = src_elem(vs2, i + 1, nb, known);
            end
            default: begin
              bit index_known = 1;
              if (op == "vrgatherei16") index = src_elem(vs1, i, 2, index_known);
              else if (vector_src) index = src_elem(vs1, i, nb, index_known);
              else index = scalar;
              if (index >= 64'(vlmax)) value = 0;
              else value = src_elem(vs2, int'(index), nb, known);
              known &= index_known;
            end
          endcase
          set_elem(vd, i, nb, value, known);
        end
      end
    endcase
  endfunction

  // Reductions

  // Name of a reduction from funct3 and funct6, empty for every other encoding
  function automatic string red_name(logic [2:0] funct3, logic [5:0] funct6); /*verilator no_inline_task*/
    if (funct3 == 3'b010) begin
      case (funct6)
        6'b000000: return "vredsum";
        6'b000001: return "vredand";
        6'b000010: return "vredor";
        6'b000011: return "vredxor";
        6'b000100: return "vredminu";
        6'b000101: return "vredmin";
        6'b000110: return "vredmaxu";
        6'b000111: return "vredmax";
        default: return "";
      endcase
    end
    if (funct3 == 3'b000) begin
      case (funct6)
        6'b110000: return "vwredsumu";
        6'b110001: return "vwredsum";
        default: return "";
      endcase
    end
    if (funct3 == 3'b001) begin
      case (funct6)
        6'b000001: return "vfredusum";
        6'b000011: return "vfredosum";
        6'b000101: return "vfredmin";
        6'b000111: return "vfredmax";
        6'b110001: return "vfwredusum";
        6'b110011: return "vfwredosum";
        default: return "";
      endcase
    end
    return "";
  endfunction

  function automatic bit is_red_insn(logic [31:0] insn); /*verilator no_inline_task*/
    return insn[6:0] == OPC_OPV && red_name(insn[14:12], insn[31:26]) != "";
  endfunction

  // Exact widening of an element of a widening FP sum; a NaN keeps its kind, so a
  // signaling NaN raises NV at the add that takes it
  function automatic logic [63:0] red_widen(int s, logic [63:0] a); /*verilator no_inline_task*/
    ev_pkg::fp_fmt_e f = fmt_of(s);
    ev_pkg::fp_fmt_e wide = fmt_of(2 * s);
    fp_unpacked_t x = unpack(f, a);
    fp_result_t r;
    if (x.nan && x.snan) return canonical_nan(wide) & ~(64'd1 << (fmt_precision(wide) - 2)) | 1;
    if (x.nan) return canonical_nan(wide);
    r = fp_widen(f, a);
    return r.bits;
  endfunction

  // Two-input node of the unordered tree: one valid input passes on without rounding or flags
  function automatic void red_node(ev_pkg::fp_fmt_e f, logic [2:0] rm, bit a_valid,
                                   logic [63:0] a, bit b_valid, logic [63:0] b,
                                   output bit valid, output logic [63:0] value,
                                   inout logic [4:0] flags); /*verilator no_inline_task*/
    fp_result_t r;
    valid = a_valid || b_valid;
    value = a_valid ? a : b;
    if (a_valid && b_valid) begin
      r = fp_add(f, a, b, rm);
      value = r.bits;
      flags |= r.flags;
    end
  endfunction

  // Unordered FP sum of the active elements (already widened), in the association order of
  // the specification: rows, slots, lanes; valid is low when no element is active
  function automatic void red_tree(ev_pkg::fp_fmt_e f, logic [2:0] rm, int s, int l8,
                                   input logic [63:0] elem[$], input bit elem_active[$],
                                   output bit valid, output logic [63:0] value,
                                   inout logic [4:0] flags); /*verilator no_inline_task*/
    int rows = (l8 >= 8) ? 2 * l8 / 8 : 1;
    int slots = 64 / s;
    bit node_valid[4][8][16];
    logic [63:0] node[4][8][16];
    bit lane_valid[4];
    logic [63:0] lane[4];
    bit pair_valid[2];
    logic [63:0] pair[2];
    foreach (node_valid[l, j, r]) begin
      node_valid[l][j][r] = 0;
      node[l][j][r] = 0;
    end
    foreach (elem[i]) begin
      int w = i * s / 64;
      if (!elem_active[i]) continue;
      node_valid[w%4][i%slots][w/4] = 1;
      node[w%4][i%slots][w/4] = elem[i];
    end
    for (int l = 0; l < 4; l++) begin
      // rows of each slot, then the slots
      for (int j = 0; j < slots; j++) begin
        for (int n = rows; n > 1; n /= 2) begin
          for (int k = 0; k < n / 2; k++)
          red_node(f, rm, node_valid[l][j][2*k], node[l][j][2*k], node_valid[l][j][2*k+1],
                   node[l][j][2*k+1], node_valid[l][j][k], node[l][j][k], flags);
        end
      end
      for (int n = slots; n > 1; n /= 2) begin
        for (int k = 0; k < n / 2; k++)
        red_node(f, rm, node_valid[l][2*k][0], node[l][2*k][0], node_valid[l][2*k+1][0],
                 node[l][2*k+1][0], node_valid[l][k][0], node[l][k][0], flags);
      end
      lane_valid[l] = node_valid[l][0][0];
      lane[l] = node[l][0][0];
    end
    red_node(f, rm, lane_valid[0], lane[0], lane_valid[1], lane[1], pair_valid[0], pair[0],
             flags);
    red_node(f, rm, lane_valid[2], lane[2], lane_valid[3], lane[3], pair_valid[1], pair[1],
             flags);
    red_node(f, rm, pair_valid[0], pair[0], pair_valid[1], pair[1], valid, value, flags);
  endfunction

  function automatic resp_t exec_red(logic [31:0] insn, logic [2:0] frm);
    string op = red_name(insn[14:12], insn[31:26]);
    bit vm = insn[25];
    int vd = int'(insn[11:7]);
    int vs1 = int'(insn[19:15]);
    int vs2 = int'(insn[24:20]);
    bit is_fp = insn[14:12] == 3'b001;
    bit widen = in_list(op, "vwredsumu vwredsum vfwredusum vfwredosum");
    int s;
    int l8;
    int db;
    int ds;
    logic [63:0] acc;
    logic [63:0] dmask;
    logic [63:0] elem[$];
    bit elem_active[$];
    bit known;
    bit any_active = 0;
    logic [4:0] flags = 0;
    ev_pkg::fp_fmt_e f;

    // legality
    if (vill() || vstart != 0) return illegal(insn);
    s = sew();
    l8 = lmul8();
    if (is_fp && (s == 8 || frm > 3'd4)) return illegal(insn);
    if (widen && s == 64) return illegal(insn);
    if (vs2 % regs_of(l8) != 0) return illegal(insn);
    if (vl == 0) return accept_resp();

    // operands: vs1[0] at the destination width, every element of vs2 with its activity
    ds = widen ? 2 * s : s;
    db = ds / 8;
    dmask = (ds == 64) ? {64{1'b1}} : ((64'd1 << ds) - 1);
    f = fmt_of(ds);
    acc = get_elem(vs1, 0, db, known);
    for (int i = 0; i < int'(vl); i++) begin
      bit k;
      logic [63:0] x;
      if (!vm && !mask_known(i)) known = 0;
      x = get_elem(vs2, i, s / 8, k);
      elem_active.push_back(vm || mask_bit(i));
      if (!elem_active[i]) begin
        elem.push_back(0);
        continue;
      end
      known &= k;
      any_active = 1;
      if (widen && is_fp) x = red_widen(s, x);
      else if (op == "vwredsum") x = 64'(sext(x, s));
      elem.push_back(x & dmask);
    end

    if (any_active) begin
      case (op)
        "vfredusum", "vfwredusum": begin
          bit valid;
          logic [63:0] sum;
          fp_result_t r;
          red_tree(f, frm, s, l8, elem, elem_active, valid, sum, flags);
          r = fp_add(f, acc, sum, frm);
          acc = r.bits;
          flags |= r.flags;
        end
        default: begin
          foreach (elem[i]) begin
            fp_result_t r;
            logic [63:0] x = elem[i];
            if (!elem_active[i]) continue;
            case (op)
              "vfredosum", "vfwredosum": begin
                r = fp_add(f, acc, x, frm);
                acc = r.bits;
                flags |= r.flags;
              end
              "vfredmax", "vfredmin": begin
                r = fp_minmax(f, acc, x, op == "vfredmax");
                acc = r.bits;
                flags |= r.flags;
              end
              "vredsum", "vwredsum", "vwredsumu": acc = acc + x;
              "vredand": acc = acc & x;
              "vredor": acc = acc | x;
              "vredxor": acc = acc ^ x;
              "vredmaxu": if (x > acc) acc = x;
              "vredminu": if (x < acc) acc = x;
              "vredmax": if (slt(sext(acc, s), sext(x, s))) acc = x;
              default: if (slt(sext(x, s), sext(acc, s))) acc = x;
            endcase
          end
        end
      endcase
    end

    set_elem(vd, 0, db, acc & dmask, known);
    if (is_fp) begin
      if (known) fflags |= flags;
      else fflags_unknown = 1;
    end
    return accept_resp();
  endfunction

  function automatic bit is_fma_insn(logic [31:0] insn); /*verilator no_inline_task*/
    bit scalar = (insn[14:12] == F3_OPFVF);
    if (insn[14:12] != F3_OPFVV && !scalar) return 0;
    for (int k = 0; k < NUM_FMA_OPS; k++)
    if (fma_funct6(fma_op_e'(k)) == insn[31:26] && (scalar || fma_has_vv(fma_op_e'(k)))) return 1;
    return 0;
  endfunction

  // One instruction, as accepted on the issue port
  // Whether the address, the activity or the scalar answer of an instruction rests on register
  // bytes the model does not know (after an undecided load, a reset or an unknown mask). The
  // model cannot predict such an answer, so the random streams skip the instruction.
  function automatic bit unknown_operand(logic [31:0] insn);
    if (is_mem_insn(insn) && !insn[28] && !vill()) begin
      int mop = int'(insn[27:26]);
      bit vm = insn[25];
      int vs2 = int'(insn[24:20]);
      int eb;
      bit whole = (mop == 0 && insn[24:20] == 5'b01000);
      case (insn[14:12])
        3'b000: eb = 1;
        3'b101: eb = 2;
        3'b110: eb = 4;
        default: eb = 8;
      endcase
      if (whole) return 0;
      for (int i = int'(vstart); i < int'(vl); i++) begin
        if (!vm && !mask_known(i)) return 1;
        if (!vm && !mask_bit(i)) continue;
        if (mop == 1 || mop == 3)
          for (int k = 0; k < eb; k++) if (!group_known(vs2, i * eb + k)) return 1;
      end
      return 0;
    end
    if (insn[6:0] == OPC_OPV && insn[14:12] != F3_OPCFG && !vill()) begin
      bit vm = insn[25];
      int vs2 = int'(insn[24:20]);
      string op = opv_name(insn[14:12], insn[31:26], int'(insn[19:15]), vs2, vm);
      if (in_list(op, "vmv.x.s vfmv.f.s"))
        for (int k = 0; k < sew() / 8; k++) if (!vrf_known[vs2][k]) return 1;
      if (in_list(op, "vcpop vfirst"))
        for (int i = 0; i < int'(vl); i++)
        if (!mask_bit_known(vs2, i) || (!vm && !mask_known(i))) return 1;
    end
    return 0;
  endfunction

  function automatic resp_t execute(logic [31:0] insn, logic [63:0] rs1_value,
                                    logic [63:0] rs2_value, logic [2:0] frm, logic [1:0] vxrm);
    resp_t r;
    executed++;
    last_is_mem = is_mem_insn(insn);
    last_is_store = last_is_mem && insn[6:0] == OPC_STOREFP;
    if (insn[6:0] == OPC_OPV && insn[14:12] == F3_OPCFG) r = exec_vset(insn, rs1_value, rs2_value);
    else if (is_red_insn(insn)) r = exec_red(insn, frm);
    else if (insn[6:0] == OPC_OPV && is_fma_insn(insn)) r = exec_fma(insn, rs1_value, frm);
    else if (insn[6:0] == OPC_OPV) r = exec_opv(insn, rs1_value, frm, vxrm);
    else if (last_is_mem && is_segidx_insn(insn)) r = exec_segidx(insn, rs1_value, rs2_value);
    else if (last_is_mem) r = exec_mem(insn, rs1_value, rs2_value);
    else if (insn[6:0] == OPC_SYSTEM) r = exec_csr(insn, rs1_value);
    else r = illegal(insn);
    return r;
  endfunction

endpackage
