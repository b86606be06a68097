// Page table, memory images and reference functions of the ev_lsu testbench
package ev_lsu_tb_pkg;
  import ev_pkg::*;

  typedef struct {
    bit valid;
    bit r;
    bit w;
    bit afault;
    longint unsigned frame;  // physical 4 KiB frame of the page base
    int size;  // PGSIZE_4K or PGSIZE_2M
  } pte_t;

  pte_t pt4k[longint unsigned];
  pte_t pt2m[longint unsigned];

  // error frames: 2 = SLVERR, 3 = DECERR
  int err_frame[longint unsigned];

  logic [VLEN-1:0] v0_ref;

  typedef struct {
    bit store;
    mem_mode_e mode;
    vsew_e eew;
    int regs;  // registers per segment field
    int nf;  // segment fields after the first
    int vd;
    bit vm;
    int evl;
    int vstart;
    longint unsigned base;
    longint signed stride;
    int limit;
    // indexed accesses: eew above is the data width (SEW), ieew the index width
    bit indexed;
    vsew_e ieew;
    int vs2;
    longint unsigned offs[VLMAX_MAX];
  } ins_t;

  function automatic int ew(ins_t ins);
    return 1 << int'(ins.eew);
  endfunction

  // bytes of one element, all segment fields
  function automatic int seg_bytes(ins_t ins);
    return (ins.mode == MEM_WHOLE || ins.mode == MEM_MASK) ? ew(ins) : ew(ins) * (ins.nf + 1);
  endfunction

  // first byte of element (segment) e
  function automatic longint unsigned elem_addr(ins_t ins, int e);
    if (ins.mode == MEM_STRIDED) return ins.base + longint'(e) * ins.stride;
    if (ins.indexed) return ins.base + ins.offs[e];
    return ins.base + longint'(e * seg_bytes(ins));
  endfunction

  function automatic bit active(ins_t ins, int e);
    return ins.vm || v0_ref[e];
  endfunction

  function automatic bit lookup(longint unsigned va, output pte_t p, output longint unsigned pa);
    longint unsigned vpn = va >> 12;
    p  = '{default: 0};
    pa = 0;
    if (pt2m.exists(va >> 21) && pt2m[va>>21].valid) begin
      p  = pt2m[va>>21];
      pa = (p.frame << 12) | (va & 64'h1f_ffff);
      return 1;
    end
    if (pt4k.exists(vpn) && pt4k[vpn].valid) begin
      p  = pt4k[vpn];
      pa = (p.frame << 12) | (va & 64'hfff);
      return 1;
    end
    return 0;
  endfunction

  function automatic bit byte_ok(ins_t ins, longint unsigned va);
    pte_t p;
    longint unsigned pa;
    if (!lookup(va, p, pa)) return 0;
    if (p.afault) return 0;
    return ins.store ? p.w : p.r;
  endfunction

  // first active element that touches a bad page, or evl
  function automatic int calc_limit(ins_t ins);
    for (int e = ins.vstart; e < ins.evl; e++) begin
      if (!active(ins, e)) continue;
      for (int i = 0; i < seg_bytes(ins); i++) begin
        if (!byte_ok(ins, elem_addr(ins, e) + longint'(i))) return e;
      end
    end
    return ins.evl;
  endfunction

  function automatic byte unsigned init_byte(longint unsigned pa);
    longint unsigned h = pa * 64'h9E37_79B9_7F4A_7C15;
    return byte'(h >> 56);
  endfunction

  // Page visits in the order the pipes walk them: every piece of every element
  // below the limit (whole 32-byte-bounded pieces for strided, pages of the byte
  // range for unit-stride); a page that no active piece touches is no_access.
  function automatic void visits(ins_t ins, ref xlat_t list[$]);
    longint unsigned cur_va = 0;
    int cur_size = 0;
    bit have = 0;
    list.delete();
    for (int e = ins.vstart; e < ins.limit; e++) begin
      longint unsigned a = elem_addr(ins, e);
      int w = ew(ins);
      int n0 = (int'(a % 32) + w > 32) ? 32 - int'(a % 32) : w;
      for (int pc = 0; pc < 2; pc++) begin
        longint unsigned pva;
        longint unsigned mask;
        pte_t p;
        longint unsigned pa;
        bit ok;
        if (pc == 1 && n0 == w) break;
        pva  = (pc == 0) ? a : a + longint'(n0);
        mask = (cur_size == int'(PGSIZE_2M)) ? ~64'h1f_ffff : ~64'hfff;
        if (have && ((pva & mask) == (cur_va & mask))) begin
          if (active(ins, e)) list[$].no_access = 1'b0;
          continue;
        end
        ok = lookup(pva, p, pa);
        have = 1;
        cur_va = pva;
        cur_size = ok ? p.size : int'(PGSIZE_4K);
        list.push_back('{ppn: PPN_W'(pa >> 12), size: PGSIZE_W'(cur_size),
                       no_access: !(ok && active(ins, e))});
      end
    end
  endfunction

endpackage
