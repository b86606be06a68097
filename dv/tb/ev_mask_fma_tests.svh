// Masked accesses right behind an FMA writer of v0, and random masked accesses with whole pages
// inactive

  // Pages of these tests, apart from the data area, on frames in another order
  localparam longint unsigned VA_MASK_AREA = 64'h4800_0000;
  localparam longint unsigned PA_MASK_AREA = 64'h21_0000_0000;
  localparam int MASK_AREA_PAGES = 64;

  function automatic longint unsigned mp_va(int page);
    return VA_MASK_AREA + 64'(page * 4096);
  endfunction

  function automatic longint unsigned mp_pa(int page);
    return PA_MASK_AREA + 64'(((page * 29) % MASK_AREA_PAGES) * 4096);
  endfunction

  function automatic int mp_page_of(longint unsigned va);
    return int'((va - VA_MASK_AREA) >> 12);
  endfunction

  function automatic void mp_map_area();
    for (int p = 0; p < MASK_AREA_PAGES; p++) map_4k(mp_va(p), mp_pa(p));
  endfunction

  // One masked access. nf is the field count, eew the data EEW, or the index EEW of an indexed
  // access, whose data have the SEW of vtype.
  typedef enum int {
    MP_UNIT,
    MP_FF,
    MP_STRIDED,
    MP_INDEXED
  } mp_form_e;

  typedef struct {
    mp_form_e form;
    bit store;
    bit ordered;
    int nf;
    int eew;
    int sew;
    int vd;
    int vs2;
    longint unsigned base;
    longint signed stride;
  } mp_access_t;

  function automatic logic [31:0] mp_insn(mp_access_t a);
    case (a.form)
      MP_UNIT: return enc_mem(a.store, a.nf - 1, 0, 1'b0, 5'b00000, X_BASE, a.eew, a.vd);
      MP_FF: return enc_mem(0, a.nf - 1, 0, 1'b0, 5'b10000, X_BASE, a.eew, a.vd);
      MP_STRIDED: return enc_mem(a.store, a.nf - 1, 2, 1'b0, X_STRIDE, X_BASE, a.eew, a.vd);
      default:
      return enc_mem(a.store, a.nf - 1, a.ordered ? 3 : 1, 1'b0, a.vs2, X_BASE, a.eew, a.vd);
    endcase
  endfunction

  function automatic string mp_name(mp_access_t a);
    string fields = (a.nf > 1) ? $sformatf("seg%0d", a.nf) : "";
    string op = a.store ? "vs" : "vl";
    case (a.form)
      MP_UNIT: return $sformatf("%s%se%0d.v", op, fields, a.eew);
      MP_FF: return $sformatf("vl%se%0dff.v", fields, a.eew);
      MP_STRIDED: return $sformatf("%ss%se%0d.v", op, fields, a.eew);
      default: return $sformatf("%s%s%sei%0d.v", op, a.ordered ? "ox" : "ux", fields, a.eew);
    endcase
  endfunction

  // First byte of element (segment) i and its size; an indexed access takes its offset from the
  // model's index group
  function automatic longint unsigned mp_elem(mp_access_t a, int i, output int bytes);
    bit known;
    bytes = a.nf * ((a.form == MP_INDEXED) ? a.sew : a.eew) / 8;
    case (a.form)
      MP_STRIDED: return a.base + 64'(longint'(i) * a.stride);
      MP_INDEXED: return a.base + ev_ref_model_pkg::get_elem(a.vs2, i, a.eew / 8, known);
      default: return a.base + 64'(i * bytes);
    endcase
  endfunction

  // Pages of the area under the first and the last byte of each element, less first_page
  function automatic void mp_elem_pages(mp_access_t a, int count, int first_page, ref int lo[$],
                                        ref int hi[$]);
    lo.delete();
    hi.delete();
    for (int i = 0; i < count; i++) begin
      int bytes;
      longint unsigned va = mp_elem(a, i, bytes);
      lo.push_back(mp_page_of(va) - first_page);
      hi.push_back(mp_page_of(va + 64'(bytes - 1)) - first_page);
    end
  endfunction

  function automatic void mp_note_page(ref longint unsigned pages[$], input longint unsigned va,
                                       input bit store);
    logic [3:0] cause;
    longint unsigned pa = translate(va, store, cause) & ~64'hFFF;
    if (cause != 0) return;
    foreach (pages[k]) if (pages[k] == pa) return;
    pages.push_back(pa);
  endfunction

  // Physical pages that the elements from first to count - 1 with their bit set touch. A page
  // that faults for the access is left out, because no transfer may reach it either.
  function automatic void mp_active_pages(mp_access_t a, int first, int count, logic [511:0] bits,
                                          ref longint unsigned pages[$]);
    pages.delete();
    for (int i = first; i < count; i++) begin
      int bytes;
      longint unsigned va;
      if (!bits[i]) continue;
      va = mp_elem(a, i, bytes);
      mp_note_page(pages, va, a.store);
      mp_note_page(pages, va + 64'(bytes - 1), a.store);
    end
  endfunction

  function automatic logic [511:0] mp_model_v0();
    logic [511:0] bits;
    for (int b = 0; b < VLENB; b++) bits[8*b+:8] = ev_ref_model_pkg::vrf[0][b];
    return bits;
  endfunction

  // FP elements of a mask register

  function automatic logic [63:0] fp_elem_of(logic [511:0] bits, int sew, int j);
    return 64'(bits >> (j * sew)) & umax(sew);
  endfunction

  function automatic logic [511:0] fp_elem_set(logic [511:0] bits, int sew, int j,
                                               logic [63:0] value);
    logic [511:0] field = 512'(umax(sew)) << (j * sew);
    return (bits & ~field) | ((512'(value) << (j * sew)) & field);
  endfunction

  // The pattern with the fewest bits cleared that an FMA gives back exactly: no infinity, no
  // NaN and no -0. The top exponent bit goes when the exponent is all ones, and a lone sign bit
  // goes too.
  function automatic logic [63:0] fp_plain(logic [63:0] value, int sew);
    int fraction = (sew == 16) ? 10 : (sew == 32) ? 23 : 52;
    logic [63:0] expo = umax(sew - 1 - fraction) << fraction;
    value &= umax(sew);
    if ((value & expo) == expo) value[sew-2] = 1'b0;
    if (value == 64'd1 << (sew - 1)) value = 0;
    return value;
  endfunction

  function automatic logic [511:0] fp_plain_all(logic [511:0] bits, int sew);
    for (int j = 0; j < 512 / sew; j++)
    bits = fp_elem_set(bits, sew, j, fp_plain(fp_elem_of(bits, sew, j), sew));
    return bits;
  endfunction

  function automatic logic [63:0] fp_box(logic [63:0] value, int sew);
    return (sew == 64) ? value : (value | ~umax(sew));
  endfunction

  // Masked unit-stride, segment, fault-only-first, strided and indexed accesses right behind an
  // FMA that writes v0 (vfmacc or vfmadd, .vv or .vf, at SEW 64, 32 and 16, LMUL 1 and a group
  // from v0). The FMA leaves a chosen new v0 whatever the old one held. vfmadd takes the new
  // elements from v8 under a zero factor, and vfmacc adds 1.0 times v8 to the old v0, with v8
  // zero (keep), the negated old element (clear) or the new element over an old zero (set).
  // Each page of an access is on or off in the old and in the new v0, at least one page turns
  // off, and a page that turns off is unmapped in every other case.

  localparam int MF_FORMS = 9;
  localparam int MF_GAPS = 13;
  localparam int MF_FIRST_PAGE = 8;
  string mf_form_names[MF_FORMS] = '{"vle", "vse", "vlseg", "vsseg", "vleff", "vlse", "vsse",
                                     "vluxei", "vsuxei"};
  string mf_writer_names[4] = '{"vfmacc.vv v0, v16, v8", "vfmadd.vv v0, v16, v8",
                                "vfmacc.vf v0, f, v8", "vfmadd.vf v0, f, v8"};

  int mf_turned_off[3][MF_FORMS];
  int mf_turned_on[3][MF_FORMS];
  int mf_closest[MF_GAPS];
  int mf_cases = 0;
  int mf_unpredicted = 0;
  logic [31:0] mf_vadd;
  logic [31:0] mf_vxor;
  logic [31:0] mf_vmseq;
  logic [31:0] mf_vmv_x_s;
  logic [31:0] mf_vfmv_f_s;

  function automatic void mf_encodings();
    mf_vadd = enc_op("vadd", "vv", 4, 8, 8);
    mf_vxor = enc_op("vxor", "vi", 12, 5, 8);
    mf_vmseq = enc_op("vmseq", "vv", 4, 8, 8);
    mf_vmv_x_s = enc_op("vmv.x.s", "v", X_RD, 0, 8);
    mf_vfmv_f_s = enc_op("vfmv.f.s", "v", F_SCALAR, 0, 8);
    if (mf_vadd == 0 || mf_vxor == 0 || mf_vmseq == 0 || mf_vmv_x_s == 0 || mf_vfmv_f_s == 0)
      tb_error("mask_fma_v0: an encoding of the independent instructions was not found");
  endfunction

  // Mask bits for count elements whose first and last bytes lie on pages lo[i] and hi[i]. An
  // element can be active only when every page it touches is on, and every page that is on
  // gets an active element. Bits from count up are random. Every FMA element stays plain.
  function automatic logic [511:0] mf_mask(int count, int lo[$], int hi[$], bit on[$], int sew,
                                           int density);
    logic [511:0] bits = rnd_mask(50);
    for (int i = 0; i < count; i++) bits[i] = on[lo[i]] && on[hi[i]] && rnd_pct(density);
    bits = fp_plain_all(bits, sew);
    foreach (on[p]) if (on[p]) bits = mf_cover(bits, p, count, lo, hi, on, sew, 0, '0);
    return bits;
  endfunction

  // Give page p an active element if it has none, through a bit that stays set in a plain
  // number. With beside_zero, only FMA elements where other is zero may change.
  function automatic logic [511:0] mf_cover(logic [511:0] bits, int p, int count, int lo[$],
                                            int hi[$], bit on[$], int sew, bit beside_zero,
                                            logic [511:0] other);
    for (int i = 0; i < count; i++) if (bits[i] && (lo[i] == p || hi[i] == p)) return bits;
    for (int i = 0; i < count; i++) begin
      logic [511:0] trial;
      int j = i / sew;
      if (lo[i] != p && hi[i] != p) continue;
      if (!on[lo[i]] || !on[hi[i]]) continue;
      if (beside_zero && fp_elem_of(other, sew, j) != 0) continue;
      trial = bits;
      trial[i] = 1'b1;
      trial = fp_elem_set(trial, sew, j, fp_plain(fp_elem_of(trial, sew, j), sew));
      if (trial[i]) return trial;
    end
    return bits;
  endfunction

  // Pages (of pages) that the elements below count touch under bits
  function automatic void mf_pages_on(logic [511:0] bits, int count, int lo[$], int hi[$],
                                      int pages, ref bit on[$]);
    on.delete();
    for (int p = 0; p < pages; p++) on.push_back(0);
    for (int i = 0; i < count; i++) begin
      if (!bits[i]) continue;
      if (lo[i] >= 0 && lo[i] < pages) on[lo[i]] = 1;
      if (hi[i] >= 0 && hi[i] < pages) on[hi[i]] = 1;
    end
  endfunction

  // An instruction between the FMA and the access that touches neither v0 nor the registers of
  // the case. A group of eight leaves no register to write, so there it only reads v8.
  task automatic mf_independent(input int kind, input int sew, input int l8);
    if (l8 == 64) begin
      case (kind % 3)
        0: u_issue.issue(mf_vmv_x_s);
        1: u_issue.issue(enc_csrr(X_RD, CSR_VL));
        default: u_issue.issue(mf_vfmv_f_s);
      endcase
    end else begin
      case (kind % 7)
        0: fma_vv(OP_FADD, 4, 8, 8);
        1: fma_vf(OP_FMUL, 12, fp_box(fp_one(sew), sew), 8);
        2: u_issue.issue(mf_vadd);
        3: u_issue.issue(mf_vxor);
        4: u_issue.issue(mf_vmseq);
        5: u_issue.issue(mf_vmv_x_s);
        default: u_issue.issue(enc_csrr(X_RD, CSR_VL));
      endcase
    end
  endtask

  // One case: form 0 to 8 as in mf_form_names, gap instructions between the FMA and the access.
  // With gap 0 the access runs at the FMA's vtype. Otherwise two cases in three give the access
  // a vtype of its own, set by the last of the gap instructions. At SEW 8 and LMUL 8 its mask
  // takes both rows of v0, so the second row, which the FMA writes last, decides a page.
  task automatic mf_case(input int sew, input int lcode, input int writer_pick, input int form,
                         input int gap, input int variant);
    int l8 = lmul_eighths(lcode);
    int nreg = ev_ref_model_pkg::regs_of(l8);
    int fma_vl = 64 * l8 / sew;
    int sew_index = (sew == 64) ? 0 : (sew == 32) ? 1 : 2;
    bit wide = gap > 0 && (variant % 3) != 2;
    bit faulting = (variant % 2) == 1;
    int writer = (form >= 7) ? 2 + writer_pick % 2 : writer_pick;
    bit vf = writer >= 2;
    bit macc = (writer % 2) == 0;
    mp_access_t a;
    int acc_sew = sew;
    int acc_lcode = lcode;
    int acc_vl = fma_vl;
    int pages = 2;
    int index_regs = 1;
    int order[$];
    logic [63:0] indices[$];
    int lo[$];
    int hi[$];
    bit on_old[$];
    bit on_new[$];
    bit seen_on_old[$];
    bit seen_on_new[$];
    bit turned_off = 0;
    bit turned_on = 0;
    logic [511:0] new_bits;
    logic [511:0] old_bits;
    logic [511:0] seen_old;
    logic [511:0] seen_new;
    logic [63:0] old_values[$];
    logic [63:0] control[$];
    logic [63:0] factor[$];
    longint unsigned allowed[$];
    string where;
    int first;
    int spacing;

    // the access and its pages
    a.store = form inside {1, 3, 6, 8};
    a.ordered = (variant % 4) == 3;
    a.nf = 1;
    a.vd = 24;
    a.vs2 = 16;
    a.stride = 0;
    case (form)
      0, 1, 4: begin
        a.form = (form == 4) ? MP_FF : MP_UNIT;
        if (wide) begin
          acc_sew = 8;
          acc_lcode = 3;
          acc_vl = 512;
        end
        a.eew = acc_sew;
        a.base = mp_va(MF_FIRST_PAGE + 1) - 64'(acc_vl * a.eew / 16);
      end
      2, 3: begin
        a.form = MP_UNIT;
        if (wide) begin
          a.nf = 2 << ((variant / 2) % 3);
          a.eew = 8;
          acc_sew = 8;
          acc_lcode = (a.nf == 2) ? 2 : (a.nf == 4) ? 1 : 0;
          acc_vl = 512 / a.nf;
        end else begin
          a.nf = 2;
          a.eew = (l8 <= 32) ? sew : sew / 2;
        end
        a.base = mp_va(MF_FIRST_PAGE + 1) - 64'(acc_vl * a.nf * a.eew / 16);
      end
      5, 6: begin
        // eight pages, acc_vl / 8 elements on each, upwards or downwards
        a.form = MP_STRIDED;
        if (wide) begin
          acc_sew = 8;
          acc_lcode = 3;
          acc_vl = 512;
        end
        a.eew = acc_sew;
        a.stride = 32768 / acc_vl;
        pages = 8;
        if ((variant / 2) % 2 == 1) begin
          a.base = mp_va(MF_FIRST_PAGE + 8) - 64'd56;
          a.stride = -a.stride;
        end else begin
          a.base = mp_va(MF_FIRST_PAGE) + 64'd8;
        end
      end
      default: begin
        a.form = MP_INDEXED;
        if (wide) begin
          // two pages, in blocks of 64 elements that alternate, so both rows of v0 hold both
          acc_sew = 8;
          acc_lcode = 3;
          acc_vl = 512;
          a.eew = 8;
          index_regs = 8;
          a.base = mp_va(MF_FIRST_PAGE + 1) - 64'd128;
          for (int i = 0; i < acc_vl; i++)
          indices.push_back(64'((((i / 64) + variant) % 2 == 1) ? rnd_range(128, 255) :
                                                                    rnd_range(0, 127)));
        end else begin
          // eight pages in shuffled order, acc_vl / 8 elements on each
          a.eew = 16;
          index_regs = ev_ref_model_pkg::regs_of(16 * l8 / sew);
          pages = 8;
          a.base = mp_va(MF_FIRST_PAGE);
          for (int p = 0; p < 8; p++) order.push_back(p);
          order.shuffle();
          for (int i = 0; i < acc_vl; i++)
          indices.push_back(64'(order[i*8/acc_vl] * 4096 + rnd_range(0, 4096 / (sew / 8) - 1) *
                                (sew / 8)));
        end
      end
    endcase
    a.sew = acc_sew;

    // which pages are on under the old and the new v0: at least one turns off
    for (int p = 0; p < pages; p++) begin
      on_old.push_back(rnd_pct(50));
      on_new.push_back(rnd_pct(50));
    end
    begin
      int off = rnd_range(0, pages - 1);
      int other = (off + rnd_range(1, pages - 1)) % pages;
      int pick = rnd_range(0, 99);
      on_old[off] = 1;
      on_new[off] = 0;
      // the other page turns on, stays on, or the new v0 has no active element at all
      if (pages == 2) begin
        on_new[other] = pick < 85;
        on_old[other] = pick >= 60 && pick < 85;
      end else begin
        on_old[other] = 0;
        on_new[other] = 1;
      end
    end

    u_issue.mode = MODE_STEP;
    wait_drained();
    if (faulting) begin
      for (int p = 0; p < pages; p++)
      if (on_old[p] && !on_new[p]) unmap_4k(mp_va(MF_FIRST_PAGE + p));
      u_mmu.flush();
    end
    if (a.form == MP_INDEXED) set_group(16, index_regs, a.eew, indices);
    vsetvli(sew, lcode, -1);
    mp_elem_pages(a, acc_vl, MF_FIRST_PAGE, lo, hi);

    // the old and the new v0; vfmacc needs every FMA element to keep, clear or set
    new_bits = mf_mask(acc_vl, lo, hi, on_new, sew, rnd_range(20, 90));
    old_bits = mf_mask(acc_vl, lo, hi, on_old, sew, rnd_range(20, 90));
    if (macc) begin
      for (int j = 0; j < 512 / sew; j++) begin
        logic [63:0] o = fp_elem_of(old_bits, sew, j);
        logic [63:0] n = fp_elem_of(new_bits, sew, j);
        if (o != 0 && n != 0 && o != n) old_bits = fp_elem_set(old_bits, sew, j, 64'd0);
      end
      foreach (on_old[p])
      if (on_old[p]) old_bits = mf_cover(old_bits, p, acc_vl, lo, hi, on_old, sew, 1, new_bits);
    end

    // the destination group before the FMA, v8 and the factors
    for (int j = 0; j < nreg * 512 / sew; j++) begin
      logic [63:0] o = (j < 512 / sew) ? fp_elem_of(old_bits, sew, j) : fp_plain(rnd64(), sew);
      logic [63:0] n = (j < 512 / sew) ? fp_elem_of(new_bits, sew, j) :
          (macc ? o : fp_plain(rnd64(), sew));
      old_values.push_back(o);
      if (!macc || o == 0) control.push_back(n);
      else if (n == o) control.push_back(64'd0);
      else control.push_back(o ^ (64'd1 << (sew - 1)));
    end
    set_group(0, nreg, sew, old_values);
    set_group(8, nreg, sew, control);
    if (!vf) begin
      factor.push_back(macc ? fp_one(sew) : 64'd0);
      set_group(16, nreg, sew, factor);
    end

    // every mapped page of the access into the micro-TLB
    for (int p = 0; p < pages; p++)
    if (!(faulting && on_old[p] && !on_new[p])) vle(8, 24, mp_va(MF_FIRST_PAGE + p));
    wait_drained();
    seen_old = mp_model_v0();

    port_log.delete();
    port_log_on = 1;
    u_issue.answer_log.delete();
    u_issue.record_answers = 1;
    u_issue.mode = MODE_B2B;
    u_issue.no_gap = 1;
    first = u_issue.accepted;
    case (writer)
      0: fma_vv(OP_FMACC, 0, 16, 8);
      1: fma_vv(OP_FMADD, 0, 16, 8);
      2: fma_vf(OP_FMACC, 0, fp_box(fp_one(sew), sew), 8);
      default: fma_vf(OP_FMADD, 0, fp_box(64'd0, sew), 8);
    endcase
    for (int k = 0; k < gap - (wide ? 1 : 0); k++) mf_independent(k + variant, sew, l8);
    if (wide) vsetvli(acc_sew, acc_lcode, acc_vl);
    seen_new = mp_model_v0();
    mp_active_pages(a, 0, acc_vl, seen_new, allowed);
    u_issue.issue(mp_insn(a), a.base, 64'(a.stride));
    u_issue.no_gap = 0;
    wait_drained();
    u_issue.record_answers = 0;
    port_log_on = 0;
    u_issue.mode = MODE_STEP;
    if (faulting)
      for (int p = 0; p < pages; p++) map_4k(mp_va(MF_FIRST_PAGE + p), mp_pa(MF_FIRST_PAGE + p));
    u_issue.issue(enc_csrwi(0, CSR_VSTART));

    where = $sformatf("mask_fma_v0, %s at SEW %0d %s, %0d between, %s at SEW %0d %s vl %0d%s",
                      mf_writer_names[writer], sew, lmul_name(lcode), gap, mp_name(a), acc_sew,
                      lmul_name(acc_lcode), acc_vl,
                      faulting ? ", the pages it leaves inactive unmapped" : "");
    check_port_pages(where, allowed);
    compare_memory_now(where);
    if (!a.store) mv_check_group(where, 24, 8);

    // what the case covered, from the model's v0 before and after the FMA
    if (seen_new != new_bits) begin
      mf_unpredicted++;
      tb_info($sformatf("%s: the FMA left v0 0x%0h, not the chosen 0x%0h", where, seen_new,
                        new_bits));
    end
    mf_pages_on(seen_old, acc_vl, lo, hi, pages, seen_on_old);
    mf_pages_on(seen_new, acc_vl, lo, hi, pages, seen_on_new);
    for (int p = 0; p < pages; p++) begin
      if (seen_on_old[p] && !seen_on_new[p]) turned_off = 1;
      if (!seen_on_old[p] && seen_on_new[p]) turned_on = 1;
    end
    if (turned_off) mf_turned_off[sew_index][form]++;
    if (turned_on) mf_turned_on[sew_index][form]++;
    spacing = int'(mv_accept_cycle(first + gap + 1) - mv_accept_cycle(first));
    if (spacing < mf_closest[gap]) mf_closest[gap] = spacing;
    mf_cases++;
  endtask

  task automatic test_mask_fma_v0();
    int sews[3] = '{64, 32, 16};
    int group_codes[3] = '{1, 2, 3};
    int only_sew;
    // +SEW=<n> runs the cases of one SEW alone
    if (!$value$plusargs("SEW=%d", only_sew)) only_sew = 0;
    if (!(only_sew inside {0, 16, 32, 64})) tb_error($sformatf("mask_fma_v0: +SEW=%0d", only_sew));
    init_registers();
    bus_quiet();
    u_axi.latency_min = 8;
    u_axi.latency_max = 8;
    mp_map_area();
    mf_encodings();
    foreach (mf_closest[g]) mf_closest[g] = 1000;
    for (int s = 0; s < 3; s++) begin
      if (only_sew != 0 && sews[s] != only_sew) continue;
      for (int grouped = 0; grouped < 2; grouped++) begin
        int lcode = grouped ? group_codes[s] : 0;
        for (int form = 0; form < MF_FORMS; form++) begin
          int combination = (2 * s + grouped) * MF_FORMS + form;
          int gaps[4];
          gaps[0] = 0;
          gaps[1] = 1 + combination % 3;
          gaps[2] = 4 + combination % 4;
          gaps[3] = 8 + combination % 5;
          foreach (gaps[k]) mf_case(sews[s], lcode, (combination + k) % 4, form, gaps[k],
                                    combination + k);
        end
        dump_and_check($sformatf("mask_fma_v0, SEW %0d %s", sews[s], lmul_name(lcode)));
      end
    end
    check_flags("mask_fma_v0");

    for (int g = 0; g < MF_GAPS; g++)
    if (mf_closest[g] < 1000)
      tb_info($sformatf("mask_fma_v0: %0d between, the access accepted %0d cycles after the FMA at the closest",
                        g, mf_closest[g]));
    if (mf_closest[0] > 3)
      tb_error($sformatf("mask_fma_v0: no masked access came within 3 cycles of its FMA (closest %0d)",
                         mf_closest[0]));
    foreach (sews[s]) begin
      if (only_sew != 0 && sews[s] != only_sew) continue;
      foreach (mf_form_names[f]) begin
        tb_info($sformatf("mask_fma_v0: SEW %0d, %s: a page turned off in %0d cases, on in %0d",
                          sews[s], mf_form_names[f], mf_turned_off[s][f], mf_turned_on[s][f]));
        if (mf_turned_off[s][f] == 0)
          tb_error($sformatf("mask_fma_v0: no %s behind an FMA at SEW %0d lost a page to the new v0",
                             mf_form_names[f], sews[s]));
      end
    end
    tb_info($sformatf("mask_fma_v0: %0d cases, %0d with v0 other than chosen", mf_cases,
                      mf_unpredicted));
  endtask

  // A masked access that is already waiting for v0 when its FMA writer writes the last row,
  // because the FMA's source comes from a slow load:
  //   vle64.v v8, (a1); vfmacc.vv v0, v16, v8; <0 to 8 others>; vsetvli e8, m8, vl 512;
  //   vle8.v or vse8.v v24, (a0), v0.t
  // The FMA runs at SEW 64 and LMUL 1 with v16 = 1.0. a0 is 256 bytes below a page boundary,
  // so bits 256 to 511 of v0, the FMA's second row, decide the upper page. The FMA clears
  // them all where the old v0 had them set, and only inactive elements touch that page.

  localparam int ML_PAGE = 24;
  localparam int ML_SOURCE_PAGE = 30;
  localparam int ML_MAX_GAP = 8;
  int ml_latencies[3] = '{40, 16, 72};
  int ml_rounds = 0;
  int ml_waiting = 0;
  int ml_first_min = 1_000_000;
  int ml_first_max = -1_000_000;

  function automatic longint unsigned ml_page_of(longint unsigned va);
    return va_to_pa(va) & ~64'hFFF;
  endfunction

  task automatic ml_round(input int gap, input bit store, input int latency);
    longint unsigned a0 = mp_va(ML_PAGE + 1) - 64'd256;
    longint unsigned a1 = mp_va(ML_SOURCE_PAGE) + 64'h140;
    longint unsigned source_page = ml_page_of(a1);
    longint unsigned lower_page = ml_page_of(a0);
    longint unsigned upper_page = ml_page_of(a0 + 64'd256);
    mp_access_t a;
    logic [63:0] old_values[$];
    logic [63:0] control[$];
    logic [63:0] one[$];
    logic [511:0] new_bits;
    logic [511:0] seen_new;
    longint unsigned allowed[$];
    longint source_ar = -1;
    longint first_transfer = -1;
    longint accepted;
    string where;
    int first;

    a.form = MP_UNIT;
    a.store = store;
    a.ordered = 0;
    a.nf = 1;
    a.eew = 8;
    a.sew = 8;
    a.vd = 24;
    a.vs2 = 0;
    a.base = a0;
    a.stride = 0;
    where = $sformatf("mask_fma_v0_late, %s v24 at SEW 8 LMUL 8 vl 512 behind vfmacc.vv v0 with %0d between, latency %0d",
                      store ? "vse8.v" : "vle8.v", gap, latency);

    // Old and new v0 element by element. Elements 4 to 7 are cleared, element 0 is kept or
    // set, and elements 1 to 3 are kept, cleared or set, so the lower page stays active.
    for (int j = 0; j < 8; j++) begin
      logic [63:0] o = fp_plain(rnd64(), 64);
      logic [63:0] n = fp_plain(rnd64(), 64);
      int pick = (j >= 4) ? 1 : (j == 0) ? 2 * rnd_range(0, 1) : rnd_range(0, 2);
      if (o == 0) o = fp_one(64);
      if (n == 0) n = fp_one(64);
      case (pick)
        0: n = o;
        1: n = 0;
        default: o = 0;
      endcase
      old_values.push_back(o);
      if (pick == 0) control.push_back(64'd0);
      else if (pick == 1) control.push_back(o ^ (64'd1 << 63));
      else control.push_back(n);
      new_bits[64*j+:64] = n;
    end

    // the old v0, the factor and the FMA's source in memory, then every page into the micro-TLB
    u_issue.mode = MODE_STEP;
    wait_drained();
    u_axi.latency_min = latency;
    u_axi.latency_max = latency;
    vsetvli(64, 0, -1);
    set_group(0, 1, 64, old_values);
    one.push_back(fp_one(64));
    set_group(16, 1, 64, one);
    foreach (control[j]) preload_elem(a1 + 64'(8 * j), 8, control[j]);
    vle(64, 4, a1);
    vle(8, 4, mp_va(ML_PAGE));
    vle(8, 4, mp_va(ML_PAGE + 1));
    wait_drained();

    port_log.delete();
    port_log_on = 1;
    u_issue.answer_log.delete();
    u_issue.record_answers = 1;
    u_issue.mode = MODE_B2B;
    u_issue.no_gap = 1;
    first = u_issue.accepted;
    vle(64, 8, a1);
    fma_vv(OP_FMACC, 0, 16, 8);
    for (int k = 0; k < gap; k++) mf_independent(k + gap + int'(store), 64, 8);
    vsetvli(8, 3, 512);
    seen_new = mp_model_v0();
    mp_active_pages(a, 0, 512, seen_new, allowed);
    allowed.push_back(source_page);
    u_issue.issue(mp_insn(a), a.base, 64'(a.stride));
    u_issue.no_gap = 0;
    wait_drained();
    u_issue.record_answers = 0;
    port_log_on = 0;
    u_issue.mode = MODE_STEP;

    if (seen_new != new_bits)
      tb_error($sformatf("%s: the model's v0 after the FMA is 0x%0h, not the chosen 0x%0h", where,
                         seen_new, new_bits));
    check_port_pages(where, allowed);
    compare_memory_now(where);
    if (!store) mv_check_group(where, 24, 8);

    // The access waited for v0 if it was accepted before the data of v8 were due. Its first
    // transfer is counted from that cycle.
    foreach (port_log[k]) begin
      longint unsigned page = port_log[k].addr & ~64'hFFF;
      if (port_log[k].channel == "AR" && page == source_page && source_ar < 0)
        source_ar = port_log[k].at;
      if (port_log[k].channel != "W" && (page == lower_page || page == upper_page) &&
          first_transfer < 0)
        first_transfer = port_log[k].at;
    end
    accepted = mv_accept_cycle(first + gap + 3);
    if (source_ar < 0 || first_transfer < 0 || accepted < 0) begin
      tb_error($sformatf("%s: the read of v8, the access's first transfer or its acceptance was not seen",
                         where));
    end else begin
      int after = int'(first_transfer - (source_ar + longint'(latency)));
      if (accepted < source_ar + longint'(latency)) ml_waiting++;
      if (after < ml_first_min) ml_first_min = after;
      if (after > ml_first_max) ml_first_max = after;
      tb_info($sformatf("%s: accepted %0d cycles and first transfer %0d cycles after the data of v8 were due",
                        where, int'(accepted - (source_ar + longint'(latency))), after));
    end
    ml_rounds++;
  endtask

  task automatic test_mask_fma_v0_late();
    init_registers();
    bus_quiet();
    mp_map_area();
    mf_encodings();
    for (int gap = 0; gap <= ML_MAX_GAP; gap++)
    for (int store = 0; store < 2; store++)
    ml_round(gap, store, ml_latencies[(gap + store) % 3]);
    bus_quiet();
    dump_and_check("mask_fma_v0_late");
    check_flags("mask_fma_v0_late");
    tb_info($sformatf("mask_fma_v0_late: %0d rounds, %0d accepted before the FMA's source, first transfer %0d to %0d cycles after it",
                      ml_rounds, ml_waiting, ml_first_min, ml_first_max));
    if (ml_waiting == 0)
      tb_error("mask_fma_v0_late: no access was accepted before the data of its FMA's source were due");
  endtask

  // Random masked accesses of every form with long runs of inactive elements and whole pages
  // inactive, near page ends, with faults on pages with and without active elements, under
  // random bus timing. v0 is loaded ahead, or written right before the access by vmv1r.v,
  // vlm.v or vfmadd.vf. No transfer may reach a page without an active element.

  localparam int MR_ROUNDS = 150;
  int mr_rounds = MR_ROUNDS;
  localparam longint unsigned MR_MASK_VA = VA_INIT + 64'h3000;

  int mr_inactive_rounds = 0;
  int mr_faults_active = 0;
  int mr_faults_inactive = 0;
  int mr_answers[8];
  logic [31:0] mr_vmv1r;

  // Runs of inactive elements, some as long as the access, between runs of any density
  function automatic logic [511:0] mr_mask(int count);
    logic [511:0] bits = rnd_mask(50);
    int pick = rnd_range(0, 99);
    int i = 0;
    if (pick < 5) begin
      for (int k = 0; k < count; k++) bits[k] = 1'b0;
      return bits;
    end
    if (pick < 10) begin
      for (int k = 0; k < count; k++) bits[k] = 1'b1;
      return bits;
    end
    while (i < count) begin
      bit zeros = rnd_pct(55);
      int density = rnd_range(5, 100);
      int run = rnd_range(1, count / 4 + 1);
      if (zeros && rnd_pct(30)) run = rnd_range(count / 4 + 1, count);
      for (int k = 0; k < run && i < count; k++) begin
        bits[i] = !zeros && rnd_pct(density);
        i++;
      end
    end
    return bits;
  endfunction

  task automatic mr_round(input int n);
    int sew = 8 << rnd_range(0, 3);
    int lcode;
    int l8;
    int vlmax;
    int vl;
    int vstart = 0;
    int kind = rnd_range(0, 3);
    int writer = rnd_range(0, 3);
    int emul8;
    int field_regs;
    int index_regs = 1;
    int first_page = rnd_range(2, 40);
    int fault_pct;
    mp_access_t a;
    logic [63:0] indices[$];
    logic [511:0] bits;
    longint unsigned allowed[$];
    int lo[$];
    int hi[$];
    int touched[$];
    bit touched_on[int];
    int changed[$];
    string where;

    // vtype, vl and vstart
    do lcode = rnd_range(0, 7); while (lcode == 4 || lmul_eighths(lcode) * 8 < sew);
    l8 = lmul_eighths(lcode);
    vlmax = 64 * l8 / sew;
    vl = rnd_pct(5) ? 0 : rnd_pct(50) ? vlmax : rnd_range(1, vlmax);
    if (vl > 0 && rnd_pct(15)) vstart = rnd_range(1, vl);

    // the access
    a.form = mp_form_e'(kind);
    a.store = kind != MP_FF && rnd_pct(45);
    a.ordered = rnd_pct(50);
    a.sew = sew;
    a.vd = 8;
    a.vs2 = 16;
    a.stride = 0;
    a.nf = rnd_pct(40) ? rnd_range(2, 8) : 1;
    a.eew = 8 << rnd_range(0, 3);
    emul8 = a.eew * l8 / sew;
    if (emul8 < 1 || emul8 > 64) begin
      a.eew = sew;
      emul8 = l8;
    end
    if (kind == MP_INDEXED) begin
      index_regs = ev_ref_model_pkg::regs_of(emul8);
      field_regs = ev_ref_model_pkg::regs_of(l8);
    end else begin
      field_regs = ev_ref_model_pkg::regs_of(emul8);
    end
    if (a.nf * field_regs > 8) a.nf = 8 / field_regs;

    // addresses: near a page end, strides up to a few pages, indices in runs on a few pages
    case (kind)
      MP_STRIDED: begin
        int bytes = a.nf * a.eew / 8;
        longint signed stride;
        case (rnd_range(0, 7))
          0: stride = 0;
          1: stride = bytes;
          2: stride = -bytes;
          3: stride = bytes + rnd_range(1, 40);
          4: stride = rnd_range(-300, 300);
          5: stride = rnd_pct(50) ? 4096 + rnd_range(-64, 64) : -4096 - rnd_range(-64, 64);
          6: stride = rnd_range(-2048, 2048);
          default: stride = rnd_range(1, 8) * 4096;
        endcase
        while ((stride < 0 ? -stride : stride) * longint'(vl) > 40 * 4096) stride = stride / 2;
        a.stride = stride;
        first_page = (stride >= 0) ? rnd_range(2, 20) : rnd_range(43, 60);
        a.base = mp_va(first_page + 1) -
            64'(rnd_pct(70) ? rnd_range(1, 700) : rnd_range(1, 4096));
      end
      MP_INDEXED: begin
        int distance = rnd_range(1, 255);
        bit upper = 0;
        int pages_at[4];
        int at = 0;
        foreach (pages_at[k]) pages_at[k] = rnd_range(1, 15);
        if (a.eew == 8) a.base = mp_va(first_page + 1) - 64'(distance);
        else a.base = mp_va(first_page) + 64'(rnd_range(0, 4095));
        for (int i = 0; i < vlmax; i++) begin
          if (rnd_pct(12)) begin
            upper = !upper;
            at = rnd_range(0, 3);
          end
          if (a.eew == 8)
            indices.push_back(64'(upper ? rnd_range(distance, 255) : rnd_range(0, distance - 1)));
          else
            indices.push_back(mp_va(first_page + pages_at[at]) + 64'(rnd_range(0, 4095)) - a.base);
        end
      end
      default:
      a.base = mp_va(first_page + 1) - 64'(rnd_pct(70) ? rnd_range(0, 600) : rnd_range(0, 4095));
    endcase

    u_issue.mode = MODE_STEP;
    wait_drained();
    u_axi.latency_min = rnd_range(1, 10);
    u_axi.latency_max = u_axi.latency_min + rnd_range(0, 40);
    u_axi.ar_ready_pct = rnd_range(30, 100);
    u_axi.aw_ready_pct = rnd_range(30, 100);
    u_axi.w_ready_pct = rnd_range(30, 100);
    u_axi.r_valid_pct = rnd_range(40, 100);
    u_axi.b_valid_pct = rnd_range(40, 100);
    u_mmu.latency_min = rnd_range(1, 4);
    u_mmu.latency_max = u_mmu.latency_min + rnd_range(0, 20);
    u_mmu.ready_pct = rnd_range(50, 100);
    if (kind == MP_INDEXED) set_group(16, index_regs, a.eew, indices);

    // the mask, with some of the touched pages emptied whole
    mp_elem_pages(a, vl, 0, lo, hi);
    for (int i = vstart; i < vl; i++) begin
      if (!touched_on.exists(lo[i])) touched.push_back(lo[i]);
      touched_on[lo[i]] = 1;
      if (!touched_on.exists(hi[i])) touched.push_back(hi[i]);
      touched_on[hi[i]] = 1;
    end
    bits = mr_mask(vl);
    foreach (touched[k]) begin
      if (!rnd_pct(30)) continue;
      for (int i = 0; i < vl; i++) if (lo[i] == touched[k] || hi[i] == touched[k]) bits[i] = 1'b0;
    end

    // in half of the rounds, faults on some touched pages, whether active elements lie there
    // or not
    fault_pct = rnd_pct(50) ? 0 : rnd_range(5, 40);
    foreach (touched[k]) begin
      int p = touched[k];
      if (!rnd_pct(fault_pct)) continue;
      case (rnd_range(0, 3))
        0: unmap_4k(mp_va(p));
        1: set_fault_4k(mp_va(p), 1, 0);
        2: set_fault_4k(mp_va(p), 0, 1);
        default: map_4k(mp_va(p), mp_pa(p), !a.store, a.store);
      endcase
      changed.push_back(p);
    end
    if (changed.size() > 0) u_mmu.flush();

    // v0 ahead of the access
    case (writer)
      0: set_mask(0, bits);
      1: set_mask(1, bits);
      2: for (int b = 0; b < VLENB; b++) preload_va(MR_MASK_VA + 64'(b), bits[8*b+:8]);
      default: begin
        set_mask(1, fp_plain_all(bits, 64));
        set_mask(0, fp_plain_all(rnd_mask(50), 64));
      end
    endcase
    vsetvli(sew, lcode, vl);
    wait_drained();

    port_log.delete();
    port_log_on = 1;
    u_issue.mode = MODE_B2B;
    u_issue.no_gap = rnd_pct(70);
    case (writer)
      1: u_issue.issue(mr_vmv1r);
      2: u_issue.issue(enc_vlm(0, X_BASE), MR_MASK_VA);
      3: begin
        vsetvli(64, 0, -1);
        fma_vf(OP_FMADD, 0, 64'd0, 1);
        vsetvli(sew, lcode, vl);
      end
      default: ;
    endcase
    if (vstart > 0) csr_write_vstart(vstart);
    bits = mp_model_v0();
    mp_active_pages(a, vstart, vl, bits, allowed);
    if (writer == 2) mp_note_page(allowed, MR_MASK_VA, 0);
    u_issue.issue(mp_insn(a), a.base, 64'(a.stride));
    u_issue.no_gap = 0;
    wait_drained();
    port_log_on = 0;
    u_issue.mode = MODE_STEP;
    mr_answers[u_issue.last_resp.kind]++;
    u_issue.issue(enc_csrwi(0, CSR_VSTART));

    // what the round covered
    begin
      bit active_on[int];
      bit inactive = 0;
      for (int i = vstart; i < vl; i++) begin
        if (!bits[i]) continue;
        active_on[lo[i]] = 1;
        active_on[hi[i]] = 1;
      end
      foreach (touched[k]) if (!active_on.exists(touched[k])) inactive = 1;
      foreach (changed[k]) begin
        if (active_on.exists(changed[k])) mr_faults_active++;
        else mr_faults_inactive++;
      end
      if (inactive) mr_inactive_rounds++;
    end
    foreach (changed[k]) map_4k(mp_va(changed[k]), mp_pa(changed[k]));

    where = $sformatf("mask_noaccess_random round %0d, %s at SEW %0d %s vl %0d vstart %0d, base 0x%0h stride %0d",
                      n, mp_name(a), sew, lmul_name(lcode), vl, vstart, a.base, a.stride);
    check_port_pages(where, allowed);
    compare_memory_now(where);
    if (!a.store) mv_check_group(where, 8, 8);
  endtask

  task automatic test_mask_noaccess_random();
    // +ROUNDS changes the number of accesses
    if (!$value$plusargs("ROUNDS=%d", mr_rounds)) mr_rounds = MR_ROUNDS;
    init_registers();
    mp_map_area();
    mr_vmv1r = enc_op("vmvnr", "vi", 0, 0, 1);
    for (int n = 0; n < mr_rounds; n++) mr_round(n);
    bus_quiet();
    check_flags("mask_noaccess_random");
    tb_info($sformatf({"mask_noaccess_random: %0d rounds, %0d with a touched page without an",
                       " active element, faults on %0d pages with active elements and on %0d",
                       " without, answers no-fault %0d, fault %0d, trim %0d"}, mr_rounds,
                      mr_inactive_rounds, mr_faults_active, mr_faults_inactive,
                      mr_answers[RESP_NOFAULT], mr_answers[RESP_FAULT], mr_answers[RESP_TRIM]));
    if (mr_inactive_rounds == 0 || mr_faults_inactive == 0)
      tb_error("mask_noaccess_random: no round had a touched page without an active element, or a fault there");
  endtask

  `EV_TEST("mask_fma_v0", test_mask_fma_v0())
  `EV_TEST("mask_fma_v0_late", test_mask_fma_v0_late())
  `EV_TEST("mask_noaccess_random", test_mask_noaccess_random())
