// Younger writers right behind a store of their registers: segment stores, whose rows are read
// out of order, and plain stores, on a slow W channel and with slow MMU answers

  // The writers' loads read pages 40 to 43, and the stores write ten slots of two pages from
  // page 44. The writers of an index group load a second table.
  localparam longint unsigned WAR_IN = VA_DATA + 64'(40 * 4096);
  localparam longint unsigned WAR_OUT = VA_DATA + 64'(44 * 4096);
  localparam int WAR_SLOTS = 10;
  localparam int WAR_SLOT_BYTES = 8192;
  localparam longint unsigned WAR_ALT_INDEX = VA_INIT + 64'h2000;
  localparam int WAR_INDEX = INDEX_GROUP;

  typedef enum int {
    WAR_UNIT_SEG,
    WAR_STRIDED_SEG,
    WAR_INDEXED_SEG,
    WAR_UNIT,
    WAR_STRIDED,
    WAR_INDEXED
  } war_form_e;

  // Strides of the strided forms: up, down, zero, and up or down by a page and more
  typedef enum int {
    WAR_UP,
    WAR_DOWN,
    WAR_ZERO,
    WAR_PAGES_UP,
    WAR_PAGES_DOWN
  } war_stride_e;

  localparam int WAR_KINDS = 5;
  string war_kind_names[WAR_KINDS] = '{"integer", "FMA", "load", "move", "permutation"};

  // One store and the instructions behind it. eew is the data EEW of the unit-stride and strided
  // forms and the index EEW of the indexed ones, whose data is at SEW.
  typedef struct {
    war_form_e form;
    bit ordered;
    int nf;
    int eew;
    int sew;
    int lcode;
    int avl;
    war_stride_e stride_kind;
    int src;
    bit vm;
    int gap;
    int first;
    int kind;
    int timing;
  } war_case_t;

  // Placement of the current case, set by war_place
  longint unsigned war_va;
  longint signed war_stride;
  logic [511:0] war_mask;

  function automatic bit war_indexed(war_case_t c);
    return c.form == WAR_INDEXED_SEG || c.form == WAR_INDEXED;
  endfunction

  function automatic int war_data_emul8(war_case_t c);
    int l8 = lmul_eighths(c.lcode);
    return war_indexed(c) ? l8 : c.eew * l8 / c.sew;
  endfunction

  function automatic int war_index_emul8(war_case_t c);
    return c.eew * lmul_eighths(c.lcode) / c.sew;
  endfunction

  function automatic int war_source_regs(war_case_t c);
    return c.nf * ev_ref_model_pkg::regs_of(war_data_emul8(c));
  endfunction

  function automatic int war_elem_bytes(war_case_t c);
    return (war_indexed(c) ? c.sew : c.eew) / 8;
  endfunction

  function automatic string war_name(war_case_t c);
    string order = c.ordered ? "o" : "u";
    string text;
    case (c.form)
      WAR_UNIT_SEG: text = $sformatf("vsseg%0de%0d.v", c.nf, c.eew);
      WAR_STRIDED_SEG: text = $sformatf("vssseg%0de%0d.v", c.nf, c.eew);
      WAR_INDEXED_SEG: text = $sformatf("vs%sxseg%0dei%0d.v", order, c.nf, c.eew);
      WAR_UNIT: text = $sformatf("vse%0d.v", c.eew);
      WAR_STRIDED: text = $sformatf("vsse%0d.v", c.eew);
      default: text = $sformatf("vs%sxei%0d.v", order, c.eew);
    endcase
    text = {text, $sformatf(" v%0d", c.src)};
    if (war_indexed(c)) text = {text, $sformatf(", v%0d", WAR_INDEX)};
    if (!c.vm) text = {text, ", v0.t"};
    if (c.form == WAR_STRIDED_SEG || c.form == WAR_STRIDED)
      text = {text, $sformatf(" stride %0d", war_stride)};
    return $sformatf("%s at e%0d %s vl %0d, gap %0d, %s writer first on v%0d", text, c.sew,
                     lmul_name(c.lcode), ev_ref_model_pkg::vl, c.gap, war_kind_names[c.kind],
                     c.src + c.first);
  endfunction

  // A case at vtype e<eew> with the data EMUL given in eighths. With wide set, an e8 access
  // runs at SEW 16 and twice the LMUL instead, so the FMA can write its group with no
  // vsetvli in between.
  function automatic war_case_t war_shape(war_form_e form, int nf, int eew, int emul8,
                                          bit wide = 0);
    war_case_t c;
    int l8 = emul8;
    c.form = form;
    c.ordered = 1;
    c.nf = nf;
    c.eew = eew;
    c.sew = eew;
    if (wide && eew == 8 && emul8 <= 32) begin
      c.sew = 16;
      l8 = 2 * emul8;
    end
    case (l8)
      1: c.lcode = 5;
      2: c.lcode = 6;
      4: c.lcode = 7;
      8: c.lcode = 0;
      16: c.lcode = 1;
      32: c.lcode = 2;
      default: c.lcode = 3;
    endcase
    c.avl = -1;
    c.stride_kind = WAR_UP;
    c.src = 16;
    c.vm = 1;
    c.gap = 0;
    c.first = 0;
    c.kind = 0;
    c.timing = 0;
    return c;
  endfunction

  // An indexed case: data at SEW and LMUL, indices at EEW ieew
  function automatic war_case_t war_indexed_shape(bit segment, bit ordered, int nf, int sew,
                                                  int lcode, int ieew);
    war_case_t c = war_shape(segment ? WAR_INDEXED_SEG : WAR_INDEXED, nf, ieew, 8);
    c.ordered = ordered;
    c.sew = sew;
    c.lcode = lcode;
    c.src = 8;
    return c;
  endfunction

  // Bus settings of a case: 0 a slow W channel, 1 slow MMU answers after a micro-TLB flush,
  // 2 a noisy bus with a slow W channel, 3 both slow, with the flush
  task automatic war_timing(input int timing);
    bus_quiet();
    case (timing % 4)
      0: begin
        u_axi.latency_min = 20;
        u_axi.latency_max = 60;
        u_axi.aw_ready_pct = 40;
        u_axi.w_ready_pct = 25;
        u_axi.b_valid_pct = 50;
      end
      1: begin
        u_axi.latency_min = 10;
        u_axi.latency_max = 30;
        u_axi.w_ready_pct = 40;
        u_mmu.latency_min = 30;
        u_mmu.latency_max = 80;
        u_mmu.ready_pct = 50;
      end
      2: begin
        bus_noisy();
        u_axi.w_ready_pct = 20;
      end
      default: begin
        u_axi.latency_min = 10;
        u_axi.latency_max = 40;
        u_axi.aw_ready_pct = 50;
        u_axi.w_ready_pct = 25;
        u_mmu.latency_min = 20;
        u_mmu.latency_max = 60;
        u_mmu.ready_pct = 60;
      end
    endcase
    if (timing % 2 == 1) begin
      wait_drained();
      u_mmu.flush();
    end
  endtask

  // vtype, index tables and mask of a case, then its address and stride. The index table
  // places every segment apart in shuffled order, and the second table shuffles them again,
  // so a store that took a rewritten index would write other bytes.
  task automatic war_place(input war_case_t c, input int n);
    int eb = war_elem_bytes(c);
    int seg_bytes = c.nf * eb;
    int count;
    longint unsigned slot = WAR_OUT + 64'((n % WAR_SLOTS) * WAR_SLOT_BYTES) + 64'((n * 13) % 61);
    if (war_indexed(c)) begin
      longint unsigned indices[$];
      int order[$];
      int index_regs = ev_ref_model_pkg::regs_of(war_index_emul8(c));
      int entries = index_regs * VLENB / (c.eew / 8);
      vsetvli(c.sew, c.lcode, c.avl);
      count = int'(ev_ref_model_pkg::vl);
      for (int i = 0; i < count; i++) order.push_back(i);
      order.shuffle();
      foreach (order[i]) indices.push_back(64'(order[i] * (seg_bytes + eb)));
      load_indices(c.eew, lmul_code_for(count, c.eew), WAR_INDEX, indices);
      order.shuffle();
      for (int i = 0; i < entries; i++)
      preload_elem(WAR_ALT_INDEX + 64'(i * c.eew / 8), c.eew / 8,
                   (i < count) ? 64'(order[i] * (seg_bytes + eb)) : 64'd0);
    end
    vsetvli(c.sew, c.lcode, c.avl);
    count = int'(ev_ref_model_pkg::vl);
    if (!c.vm) begin
      war_mask = rnd_mask(70);
      war_mask[count-1] = 1;
      set_mask(0, war_mask);
    end
    war_va = slot;
    war_stride = 0;
    case (c.stride_kind)
      WAR_UP: war_stride = longint'(seg_bytes + eb * (1 + n % 2) + n % 3);
      WAR_DOWN: war_stride = -longint'(seg_bytes + eb + n % 3);
      WAR_PAGES_UP: war_stride = longint'(4096 + seg_bytes + 8);
      WAR_PAGES_DOWN: war_stride = -longint'(4096 + seg_bytes + 8);
      default: war_stride = 0;
    endcase
    if (c.form != WAR_STRIDED_SEG && c.form != WAR_STRIDED) war_stride = 0;
    if (c.stride_kind == WAR_PAGES_UP || c.stride_kind == WAR_PAGES_DOWN)
      war_va = WAR_OUT + 64'((n * 13) % 61);
    if (war_stride < 0) war_va += 64'((count - 1) * (-war_stride));
  endtask

  task automatic war_store(input war_case_t c);
    case (c.form)
      WAR_UNIT_SEG: u_issue.issue(enc_segment(1, c.nf, c.eew, c.src, c.vm), war_va);
      WAR_STRIDED_SEG:
      u_issue.issue(enc_strided_segment(1, c.nf, c.eew, c.src, c.vm), war_va, war_stride);
      WAR_UNIT: vse(c.eew, c.src, war_va, c.vm);
      WAR_STRIDED: vsse(c.eew, c.src, war_va, war_stride, c.vm);
      default:
      u_issue.issue(enc_indexed(1, c.ordered, c.eew, c.src, WAR_INDEX, c.nf, c.vm), war_va);
    endcase
  endtask

  // A free group of eight for the writers' other operands and the fillers
  function automatic int war_scratch(war_case_t c);
    int regs = war_source_regs(c);
    for (int g = 8; g < 32; g += 8) begin
      if (ev_ref_model_pkg::groups_overlap(g, 8, c.src, regs)) continue;
      if (war_indexed(c) && g == WAR_INDEX) continue;
      return g;
    end
    return -1;
  endfunction

  // Instructions between the store and its first writer, none of which writes a register the
  // store reads
  task automatic war_filler(input war_case_t c, input int j, input int scratch);
    int group = ev_ref_model_pkg::regs_of(lmul_eighths(c.lcode));
    case (j % 5)
      0: vsetvli(c.sew, c.lcode, int'(ev_ref_model_pkg::vl));
      1: op_vi("vadd", scratch, scratch, 5);
      2: u_issue.issue(enc_csrr(X_RD, CSR_VL));
      3: op_vv("vxor", scratch, c.src - c.src % group, scratch);
      default: op_vx("vmv.v", scratch, 0, rnd64());
    endcase
  endtask

  // One younger writer of register r. At the current vtype it writes the group that holds r.
  // A move or load writes r alone in one of its forms.
  task automatic war_write(input int kind, input int r, input int scratch, input int k);
    int s = ev_ref_model_pkg::sew();
    int l8 = ev_ref_model_pkg::lmul8();
    int group = ev_ref_model_pkg::regs_of(l8);
    int vd = r - r % group;
    int lcode = int'(ev_ref_model_pkg::vtype[2:0]);
    int vl = int'(ev_ref_model_pkg::vl);
    longint unsigned va = WAR_IN + 64'((k % 15) * 1024) + 64'(8 * (k % 5));
    case (kind)
      0: begin
        if (k % 2 == 0) op_vi("vadd", vd, vd, 1);
        else op_vv("vxor", vd, scratch, vd);
      end
      1: begin
        // no FP at SEW 8, so the FMA comes behind a vsetvli to SEW 16 (LMUL 1/4 for 1/8)
        if (s == 8) vsetvli(16, (lcode == 5) ? 6 : lcode, vl);
        if (k % 2 == 0) fma_vv(OP_FADD, vd, scratch, vd);
        else fma_vf(OP_FMACC, vd, rnd_scalar(s == 8 ? 16 : s), scratch);
        if (s == 8) vsetvli(8, lcode, vl);
      end
      2: begin
        if (k % 2 == 0) vle(s, vd, va);
        else u_issue.issue(enc_vlr(1, 8, r, X_BASE), va);
      end
      3: begin
        case (k % 3)
          0: op_vv("vmv.v", vd, 0, scratch);
          1: op_vx("vmv.v", vd, 0, rnd64());
          default: issue_op(enc_op("vmvnr", "vi", r, 0, scratch), "vmvnr");
        endcase
      end
      default: begin
        case (k % 3)
          0: op_vx("vslidedown", vd, vd, 64'd1);
          1: op_vx("vslideup", vd, scratch, 64'(1 + k % 4));
          default: op_vi("vrgather", vd, scratch, 3);
        endcase
      end
    endcase
  endtask

  task automatic war_write_v0(input int scratch, input int k);
    case (k % 3)
      0: op_vv("vmslt", 0, scratch, scratch);
      1: u_issue.issue(enc_vlm(0, X_BASE), WAR_IN + 64'((k % 15) * 1024) + 64'h200);
      default: issue_op(enc_op("vmvnr", "vi", 0, 0, scratch), "vmvnr");
    endcase
  endtask

  // The whole index group from the second table
  task automatic war_write_index(input war_case_t c);
    int index_regs = ev_ref_model_pkg::regs_of(war_index_emul8(c));
    u_issue.issue(enc_vlr(index_regs, c.eew, WAR_INDEX, X_BASE), WAR_ALT_INDEX);
  endtask

  // The store, c.gap fillers, then a writer of every register it reads, from register
  // c.src + c.first on and with the kinds in turn from c.kind. The mask and the index group
  // take their writer after the data registers.
  task automatic war_sequence(input war_case_t c, input int n);
    int regs = war_source_regs(c);
    int scratch = war_scratch(c);
    war_store(c);
    for (int j = 0; j < c.gap; j++) war_filler(c, n + j, scratch);
    for (int i = 0; i < regs; i++)
    war_write((c.kind + i) % WAR_KINDS, c.src + (c.first + i) % regs, scratch, n + i);
    if (!c.vm) war_write_v0(scratch, n);
    if (war_indexed(c)) war_write_index(c);
  endtask

  // One directed case on a drained unit; memory is compared once it drains again
  task automatic war_case(input war_case_t c, input int n);
    string where;
    war_timing(c.timing);
    u_issue.mode = MODE_B2B;
    war_place(c, n);
    where = war_name(c);
    if (verbose) tb_info({"seg_store_war: ", where});
    war_sequence(c, n);
    wait_drained();
    compare_memory_now(where);
  endtask

  task automatic test_seg_store_war();
    int k = 0;
    init_registers();
    u_issue.mode = MODE_B2B;

    // The case of the design review: vssseg2e8.v v16 with v17 rewritten first, every gap and
    // stride, the writers' kinds in turn
    for (int stride = 0; stride < 3; stride++) begin
      for (int gap = 0; gap <= 8; gap++) begin
        war_case_t c = war_shape(WAR_STRIDED_SEG, 2, 8, 8);
        c.stride_kind = war_stride_e'(stride);
        c.gap = gap;
        c.first = 1;
        c.kind = (gap + stride) % WAR_KINDS;
        c.timing = gap % 4;
        war_case(c, k);
        k++;
      end
    end
    dump_and_check("seg_store_war after vssseg2e8.v v16");

    // Strided segment stores at every nf, EEW and EMUL with nf times EMUL at most 8; e8 runs
    // at SEW 16 in every other case, up to LMUL 8
    for (int nf = 2; nf <= 8; nf++) begin
      for (int eew = 8; eew <= 64; eew *= 2) begin
        for (int emul8 = 8; emul8 * nf <= 64; emul8 *= 2) begin
          war_case_t c = war_shape(WAR_STRIDED_SEG, nf, eew, emul8, k % 2 == 1);
          int count = lmul_eighths(c.lcode) * 64 / c.sew;
          c.stride_kind = war_stride_e'(k % 3);
          if (count <= 16 && k % 6 >= 3 && c.stride_kind != WAR_ZERO)
            c.stride_kind = (c.stride_kind == WAR_UP) ? WAR_PAGES_UP : WAR_PAGES_DOWN;
          c.src = (k % 3 == 2) ? 24 : 16;
          c.gap = k % 9;
          c.first = k % war_source_regs(c);
          c.kind = k % WAR_KINDS;
          c.timing = k % 4;
          c.vm = k % 7 != 3;
          if (k % 5 == 4) c.avl = count - 1 - k % 3;
          war_case(c, k);
          k++;
        end
      end
      dump_and_check($sformatf("seg_store_war after vssseg%0d", nf));
    end

    // Unit-stride segment stores: every nf at the largest EMUL for e8 and e64, smaller groups
    // at e16 and e32, and one register per field at EMUL 1/2
    for (int nf = 2; nf <= 8; nf++) begin
      for (int e = 0; e < 4; e++) begin
        int eew = 8 << e;
        int emul8 = 8 << seg_lmul_code(nf);
        war_case_t c;
        if (eew == 16) emul8 = (nf >= 6) ? 4 : 8;
        if (eew == 32) emul8 = (nf <= 4) ? 16 : 8;
        c = war_shape(WAR_UNIT_SEG, nf, eew, emul8, k % 2 == 1);
        c.src = (k % 2 == 0) ? 8 : 16;
        c.gap = k % 9;
        c.first = k % war_source_regs(c);
        c.kind = k % WAR_KINDS;
        c.timing = k % 4;
        c.vm = k % 5 != 2;
        war_case(c, k);
        k++;
      end
      dump_and_check($sformatf("seg_store_war after vsseg%0d", nf));
    end

    // Indexed segment stores, ordered and unordered, with the index group rewritten as well
    begin
      int shapes[8][5] = '{
          '{2, 8, 0, 16, 1},
          '{3, 16, 0, 8, 0},
          '{4, 32, 1, 32, 1},
          '{8, 64, 0, 16, 0},
          '{2, 64, 2, 64, 1},
          '{5, 16, 0, 16, 0},
          '{7, 8, 0, 16, 1},
          '{3, 16, 7, 8, 1}
      };
      foreach (shapes[s]) begin
        war_case_t c = war_indexed_shape(1, shapes[s][4], shapes[s][0], shapes[s][1],
                                         shapes[s][2], shapes[s][3]);
        c.gap = s;
        c.first = s % war_source_regs(c);
        c.kind = s % WAR_KINDS;
        c.timing = s % 4;
        c.vm = s % 3 != 1;
        war_case(c, k);
        k++;
      end
      dump_and_check("seg_store_war after the indexed segment stores");
    end

    // Plain stores with a writer of their group right behind
    begin
      int unit_shapes[5][2] = '{'{8, 64}, '{16, 32}, '{32, 16}, '{64, 8}, '{32, 4}};
      int strided_shapes[5][3] = '{'{64, 64, 0}, '{32, 32, 1}, '{16, 16, 2}, '{8, 8, 0},
                                   '{64, 8, 1}};
      int indexed_shapes[4][4] = '{'{64, 3, 16, 1}, '{32, 1, 32, 0}, '{8, 0, 8, 1},
                                   '{16, 2, 32, 0}};
      foreach (unit_shapes[s]) begin
        war_case_t c = war_shape(WAR_UNIT, 1, unit_shapes[s][0], unit_shapes[s][1]);
        c.src = 8 * (1 + s % 3);
        c.gap = (s == 4) ? 2 : 0;
        c.kind = s % WAR_KINDS;
        c.timing = s % 4;
        c.vm = s != 1;
        war_case(c, k);
        k++;
      end
      foreach (strided_shapes[s]) begin
        war_case_t c = war_shape(WAR_STRIDED, 1, strided_shapes[s][0], strided_shapes[s][1]);
        c.stride_kind = war_stride_e'(strided_shapes[s][2]);
        c.src = 8 * (1 + (s + 1) % 3);
        c.gap = (s == 3) ? 1 : 0;
        c.kind = (s + 2) % WAR_KINDS;
        c.timing = (s + 1) % 4;
        c.vm = s != 2;
        war_case(c, k);
        k++;
      end
      foreach (indexed_shapes[s]) begin
        war_case_t c = war_indexed_shape(0, indexed_shapes[s][3], 1, indexed_shapes[s][0],
                                         indexed_shapes[s][1], indexed_shapes[s][2]);
        c.src = 8 * (1 + s % 2);
        c.kind = (s + 4) % WAR_KINDS;
        c.timing = (s + 2) % 4;
        c.vm = s != 3;
        war_case(c, k);
        k++;
      end
      dump_and_check("seg_store_war after the plain stores");
    end
    u_issue.mode = MODE_STEP;
    bus_quiet();
  endtask

  // Random forms, register groups, gaps and writers. The cases follow one another without a
  // drain, and every sixth case drains, compares memory and draws new bus settings.
  task automatic war_random_case(input int n, output war_case_t c);
    war_form_e form = war_form_e'(rnd_range(0, 5));
    bit segment = form == WAR_UNIT_SEG || form == WAR_STRIDED_SEG || form == WAR_INDEXED_SEG;
    int sew = 8 << rnd_range(0, 3);
    int lcodes[7] = '{0, 1, 2, 3, 5, 6, 7};
    int lcode = lcodes[rnd_range(0, 6)];
    int l8 = lmul_eighths(lcode);
    int eew = 8 << rnd_range(0, 3);
    int data8;
    int field_regs;
    int max_nf;
    int count;
    // SEW at most LMUL times ELEN
    while (sew > 8 * l8) sew /= 2;
    if (sew < 8) sew = 8;
    count = l8 * 64 / sew;
    if (form == WAR_INDEXED_SEG || form == WAR_INDEXED) begin
      int choices[$];
      data8 = l8;
      for (int ie = 8; ie <= 64; ie *= 2) begin
        int index8 = ie * l8 / sew;
        int span = count * (8 * (sew / 8) + sew / 8);
        if (index8 < 1 || index8 > 64) continue;
        if (ie < 32 && span >= (1 << ie)) continue;
        choices.push_back(ie);
      end
      if (choices.size() == 0) begin
        form = WAR_STRIDED_SEG;
        segment = 1;
      end else begin
        eew = choices[rnd_range(0, choices.size() - 1)];
      end
    end
    if (form != WAR_INDEXED_SEG && form != WAR_INDEXED) begin
      data8 = eew * l8 / sew;
      if (data8 < 1 || data8 > 64) begin
        eew = sew;
        data8 = l8;
      end
    end
    field_regs = ev_ref_model_pkg::regs_of(data8);
    max_nf = 8 / field_regs;
    c.form = form;
    c.ordered = rnd_pct(50);
    c.nf = (segment && max_nf >= 2) ? rnd_range(2, max_nf) : 1;
    if (segment && c.nf == 1) c.form = (form == WAR_INDEXED_SEG) ? WAR_INDEXED :
        (form == WAR_STRIDED_SEG) ? WAR_STRIDED : WAR_UNIT;
    c.eew = eew;
    c.sew = sew;
    c.lcode = lcode;
    c.avl = rnd_pct(60) ? -1 : rnd_range(1, count);
    c.stride_kind = war_stride_e'(rnd_range(0, 2));
    if (count <= 16 && rnd_pct(30) && c.stride_kind != WAR_ZERO)
      c.stride_kind = (c.stride_kind == WAR_UP) ? WAR_PAGES_UP : WAR_PAGES_DOWN;
    // any group that fits below the index group, off v0, and leaves a group of eight free
    c.src = field_regs * rnd_range(1, (WAR_INDEX - c.nf * field_regs) / field_regs);
    if (war_scratch(c) < 0) c.src = field_regs;
    c.vm = !rnd_pct(25);
    c.gap = rnd_pct(40) ? 0 : rnd_range(1, 8);
    c.first = rnd_range(0, c.nf * field_regs - 1);
    c.kind = rnd_range(0, WAR_KINDS - 1);
    c.timing = rnd_range(0, 3);
  endtask

  // Writers of random registers of the group, some at another vtype whose groups overlap the
  // store's in part, and now and then a second store of the same group behind them
  task automatic war_random_sequence(input war_case_t c, input int n);
    int regs = war_source_regs(c);
    int scratch = war_scratch(c);
    int writers = rnd_range(1, regs + 1);
    war_store(c);
    for (int j = 0; j < c.gap; j++) war_filler(c, rnd_range(0, 4), scratch);
    if (rnd_pct(25)) begin
      int sew = 8 << rnd_range(0, 3);
      int lcode = rnd_range(0, 2);
      vsetvli(sew, lcode, rnd_pct(50) ? -1 : rnd_range(1, 64));
    end
    for (int i = 0; i < writers; i++) begin
      int p = rnd_range(0, 99);
      if (!c.vm && p < 10) war_write_v0(scratch, rnd_range(0, 2));
      else if (war_indexed(c) && p < 20) war_write_index(c);
      else war_write(rnd_range(0, WAR_KINDS - 1), c.src + rnd_range(0, regs - 1), scratch,
                     rnd_range(0, 59));
    end
    if (rnd_pct(20)) begin
      vsetvli(c.sew, c.lcode, c.avl);
      war_va -= 64'd4096;
      war_store(c);
    end
  endtask

  task automatic random_store_war(input int count);
    war_case_t c;
    init_registers();
    skip_unknown_start();
    for (int n = 0; n < count; n++) begin
      war_random_case(n, c);
      // the index tables and the micro-TLB flush need a drained unit
      if (n % 6 == 0 || war_indexed(c)) begin
        wait_drained();
        if (n % 6 == 0) begin
          compare_memory_now($sformatf("random_store_war before case %0d", n));
          war_timing(c.timing);
        end
      end
      u_issue.mode = MODE_B2B;
      war_place(c, n);
      if (verbose) tb_info($sformatf("random_store_war case %0d: %s", n, war_name(c)));
      war_random_sequence(c, n);
    end
    wait_drained();
    compare_memory_now("random_store_war at the end");
    u_issue.mode = MODE_STEP;
    skip_unknown_stop("random store WAR stream");
  endtask

  `EV_TEST("seg_store_war", test_seg_store_war())
  `EV_TEST("random_store_war", random_store_war(32))
