// Indexed and segment accesses: directed tests, random streams and the port monitor

  // Encoders
  function automatic logic [31:0] enc_indexed(bit store, bit ordered, int index_eew, int vd,
                                              int vs2, int nf = 1, bit vm = 1); /*verilator no_inline_task*/
    return enc_mem(store, nf - 1, ordered ? 3 : 1, vm, vs2, X_BASE, index_eew, vd);
  endfunction

  function automatic logic [31:0] enc_segment(bit store, int nf, int eew, int vd,
                                              bit vm = 1); /*verilator no_inline_task*/
    return enc_mem(store, nf - 1, 0, vm, 5'b00000, X_BASE, eew, vd);
  endfunction

  function automatic logic [31:0] enc_strided_segment(bit store, int nf, int eew, int vd,
                                                      bit vm = 1); /*verilator no_inline_task*/
    return enc_mem(store, nf - 1, 2, vm, X_STRIDE, X_BASE, eew, vd);
  endfunction

  function automatic logic [31:0] enc_segment_ff(int nf, int eew, int vd, bit vm = 1); /*verilator no_inline_task*/
    return enc_mem(0, nf - 1, 0, vm, 5'b10000, X_BASE, eew, vd);
  endfunction

  // Physical windows that no AXI burst may touch
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    string what;
  } forbidden_t;
  forbidden_t forbidden_q[$];
  int forbidden_hits = 0;

  function automatic void check_forbidden(string ch, logic [55:0] addr, logic [7:0] len);
    longint unsigned lo = 64'(addr) & ~64'h1F;
    longint unsigned hi = lo + 64'(32 * (int'(len) + 1));
    foreach (forbidden_q[k]) begin
      if (lo < forbidden_q[k].hi && forbidden_q[k].lo < hi) begin
        forbidden_hits++;
        tb_error($sformatf("AXI %s: burst at 0x%0h touches %s", ch, addr, forbidden_q[k].what));
      end
    end
  endfunction

  // Burst addresses while a test asks for them
  bit burst_log_on = 0;
  longint unsigned burst_log[$];

  always @(posedge clk) begin
    if (rst_n && arvalid && arready) check_forbidden("AR", araddr, arlen);
    if (rst_n && awvalid && awready) check_forbidden("AW", awaddr, awlen);
    if (rst_n && burst_log_on && arvalid && arready) burst_log.push_back(64'(araddr));
    if (rst_n && burst_log_on && awvalid && awready) burst_log.push_back(64'(awaddr));
  end

  function automatic void check_bursts_on_page(longint unsigned page_pa, string where);
    if (burst_log.size() == 0) tb_error($sformatf("%s: no AXI burst seen", where));
    foreach (burst_log[k])
    if ((burst_log[k] & ~64'hFFF) != page_pa)
      tb_error($sformatf("%s: AXI burst at 0x%0h, outside the page 0x%0h of the active elements",
                         where, burst_log[k], page_pa));
  endfunction

  // Memory area of the index tables, free of the register images
  localparam longint unsigned VA_INDEX = VA_INIT + 64'h1000;
  localparam int INDEX_GROUP = 24;

  // Write an index table at one EEW and load it into a group; vtype is left at e<eew>
  task automatic load_indices(input int eew, input int lmul_code, input int vreg,
                              input longint unsigned indices[$]);
    foreach (indices[k]) preload_elem(VA_INDEX + 64'(k * eew / 8), eew / 8, 64'(indices[k]));
    vsetvli(eew, lmul_code, indices.size());
    vle(eew, vreg, VA_INDEX);
  endtask

  // The LMUL code whose group holds count elements of eew bits
  function automatic int lmul_code_for(int count, int eew);
    int bytes = count * eew / 8;
    if (bytes <= 64) return 0;
    if (bytes <= 128) return 1;
    if (bytes <= 256) return 2;
    return 3;
  endfunction

  function automatic void expect_response(string where, logic [2:0] kind, logic [63:0] value = 0,
                                          logic [63:0] tval = 0);
    resp_t r = u_issue.last_resp;
    bit bad = r.kind != kind;
    if (kind == RESP_FAULT) bad |= 64'(r.elem) != value || r.tval != tval;
    if (kind == RESP_TRIM) bad |= r.value != value;
    if (bad)
      tb_error($sformatf("%s: expected %s %0d tval 0x%0h, seen %s", where, kind_name(kind), value,
                         tval, resp_str(r)));
  endfunction

  function automatic void compare_memory_now(string where);
    compare_memory(where);
  endfunction

  // Ordered scatters onto overlapping addresses, whole elements and partial overlaps, at
  // several SEW and index EEW; memory is compared byte by byte after each one
  task automatic test_idx_scatter_ordered();
    longint unsigned area = VA_DATA + 64'(44 * 4096);
    int sews[4] = '{32, 64, 8, 16};
    int ieews[4] = '{8, 16, 64, 32};
    init_registers();
    u_issue.mode = MODE_STEP;
    for (int t = 0; t < 4; t++) begin
      int s = sews[t];
      int ieew = ieews[t];
      int eb = s / 8;
      int count = 16;
      longint unsigned indices[$];
      for (int k = 0; k < count; k++) begin
        case (k % 4)
          0: indices.push_back(0);
          1: indices.push_back(64'(eb * (k % 3)));
          2: indices.push_back(64'(eb / 2 + 1));
          default: indices.push_back(64'(rnd_range(0, 3 * eb)));
        endcase
      end
      load_indices(ieew, lmul_code_for(count, ieew), INDEX_GROUP, indices);
      vsetvli(s, lmul_code_for(count, s), count);
      u_issue.issue(enc_indexed(1, 1, ieew, 8, INDEX_GROUP), area + 64'(t * 256));
      expect_response($sformatf("vsoxei%0d at SEW %0d", ieew, s), RESP_NOFAULT);
      wait_drained();
      compare_memory_now($sformatf("ordered scatter SEW %0d index EEW %0d", s, ieew));
      u_issue.issue(enc_indexed(1, 1, ieew, 16, INDEX_GROUP, 1, 0), area + 64'(t * 256 + 128));
      wait_drained();
      compare_memory_now($sformatf("masked ordered scatter SEW %0d index EEW %0d", s, ieew));
      vle(s, 8, area + 64'(t * 256));
    end

    // every element on one address: the last active one wins
    begin
      longint unsigned same[$];
      for (int k = 0; k < 64; k++) same.push_back(64'd40);
      load_indices(64, 3, INDEX_GROUP, same);
      vsetvli(64, 3, 64);
      u_issue.mode = MODE_B2B;
      bus_noisy();
      u_issue.issue(enc_indexed(1, 1, 64, 0, INDEX_GROUP), area + 64'h1000 - 64'h20);
      u_issue.issue(enc_indexed(1, 1, 64, 8, INDEX_GROUP, 1, 0), area + 64'h1000 - 64'h10);
      wait_drained();
      u_issue.mode = MODE_STEP;
      bus_quiet();
      compare_memory_now("ordered scatter of 64 elements on one address");
    end
    dump_and_check("ordered scatters");
  endtask

  // Unordered scatters: distinct addresses compare exactly, repeated ones accept any writer
  task automatic test_idx_scatter_unordered();
    longint unsigned area = VA_DATA + 64'(44 * 4096);
    init_registers();
    u_issue.mode = MODE_B2B;
    bus_noisy();
    for (int s = 8; s <= 64; s *= 2) begin
      int eb = s / 8;
      int count = 512 / s < 32 ? 512 / s : 32;
      longint unsigned indices[$];
      int order[$];
      for (int k = 0; k < count; k++) order.push_back(k);
      order.shuffle();
      foreach (order[k]) indices.push_back(64'(order[k] * eb * 3 + (k % 2)));
      load_indices(16, lmul_code_for(count, 16), INDEX_GROUP, indices);
      vsetvli(s, lmul_code_for(count, s), count);
      u_issue.issue(enc_indexed(1, 0, 16, 8, INDEX_GROUP), area + 64'(s * 64) + 64'(1));
      u_issue.issue(enc_indexed(1, 0, 16, 16, INDEX_GROUP, 1, 0), area + 64'h1000 + 64'(s * 64));
      wait_drained();
      compare_memory_now($sformatf("unordered scatter SEW %0d", s));
      u_issue.mode = MODE_B2B;
    end
    begin
      longint unsigned indices[$];
      for (int k = 0; k < 32; k++) indices.push_back(64'(8 * (k % 5)));
      load_indices(64, 2, INDEX_GROUP, indices);
      vsetvli(64, 2, 32);
      u_issue.issue(enc_indexed(1, 0, 64, 8, INDEX_GROUP), area + 64'h2000);
      u_issue.issue(enc_indexed(1, 0, 64, 16, INDEX_GROUP, 1, 0), area + 64'h2004);
      wait_drained();
      compare_memory_now("unordered scatter on repeated addresses");
      // loads of an undecided byte leave the register byte unknown to the model
      vle(64, 0, area + 64'h2000);
    end
    wait_drained();
    u_issue.mode = MODE_STEP;
    bus_quiet();
    dump_and_check("unordered scatters");
  endtask

  // Gathers and scatters that fault at element 0 and in the middle; register and memory bytes
  // at and above the fault stay unchanged. The base lies 128 bytes below an unmapped page, and
  // the page above that one has no permission.
  task automatic test_idx_faults();
    longint unsigned hole = VA_DATA + 64'(46 * 4096);
    longint unsigned base = hole - 64'd128;
    init_registers();
    u_issue.mode = MODE_STEP;
    unmap_4k(hole);
    map_4k(hole + 64'h1000, data_pa(47), 0, 0);
    for (int s = 8; s <= 64; s *= 2) begin
      for (int ieew = 8; ieew <= 64; ieew *= 2) begin
        int eb = s / 8;
        int count = 16;
        int lcode = lmul_code_for(count, s);
        int index_emul8 = ieew * lmul_eighths(lcode) / s;
        if (index_emul8 > 64 || index_emul8 < 1) continue;
        for (int pass = 0; pass < 2; pass++) begin
          int at = (pass == 0) ? 0 : 5 + ieew / 16;
          longint unsigned idx[$];
          longint unsigned tval;
          for (int k = 0; k < count; k++) idx.push_back(64'((k * 7 * eb) % 120));
          if (at == 0) begin
            idx[0] = 129;
            tval = hole + 64'd1;
          end else begin
            // the middle element straddles into the hole where it can
            idx[at] = (eb == 1) ? 128 : 127;
            tval = hole;
          end
          if (ieew > 8) idx[at+2] = 64'h1000 + 64'd128;
          idx[at+1] = 0;
          load_indices(ieew, lmul_code_for(count, ieew), INDEX_GROUP, idx);
          vsetvli(s, lcode, count);
          u_issue.issue(enc_indexed(0, pass, ieew, 8, INDEX_GROUP), base);
          expect_response($sformatf("gather SEW %0d index EEW %0d fault at %0d", s, ieew, at),
                          RESP_FAULT, at, tval);
          u_issue.issue(enc_csrwi(0, CSR_VSTART));
          u_issue.issue(enc_indexed(1, !pass, ieew, 16, INDEX_GROUP), base);
          expect_response($sformatf("scatter SEW %0d index EEW %0d fault at %0d", s, ieew, at),
                          RESP_FAULT, at, tval);
          u_issue.issue(enc_csrwi(0, CSR_VSTART));
          u_issue.issue(enc_indexed(0, pass, ieew, 8, INDEX_GROUP, 1, 0), base);
          u_issue.issue(enc_csrwi(0, CSR_VSTART));
          u_issue.issue(enc_indexed(1, pass, ieew, 16, INDEX_GROUP, 1, 0), base);
          u_issue.issue(enc_csrwi(0, CSR_VSTART));
        end
      end
      dump_and_check($sformatf("indexed faults SEW %0d", s));
      compare_memory_now($sformatf("indexed faults SEW %0d", s));
    end
    map_4k(hole, data_pa(46));
    map_4k(hole + 64'h1000, data_pa(47));
  endtask

  // Indexed accesses whose index group is still being written by an older load or integer
  // instruction, back-to-back with 40-cycle memory
  task automatic test_idx_index_hazard();
    longint unsigned table_va = VA_DATA + 64'(44 * 4096);
    init_registers();
    bus_quiet();
    u_axi.latency_min = 40;
    u_axi.latency_max = 40;
    for (int k = 0; k < 72; k++)
    preload_elem(VA_INDEX + 64'(8 * k), 8, 64'(((k * 37) % 64) * 8 + (k % 3)));
    u_issue.mode = MODE_B2B;
    for (int round = 0; round < 3; round++) begin
      vsetvli(64, 3, -1);
      vle(64, INDEX_GROUP, VA_INDEX);
      u_issue.issue(enc_indexed(0, round % 2, 64, 8, INDEX_GROUP), table_va);
      vle(64, INDEX_GROUP, VA_INDEX + 64'(8 * round));
      u_issue.issue(enc_indexed(1, 1, 64, 16, INDEX_GROUP), table_va + 64'h800);
      // indices made by the integer unit: vid, then a shift to byte offsets
      vsetvli(32, 2, -1);
      op_v("vid", INDEX_GROUP, 0);
      op_vi("vsll", INDEX_GROUP, INDEX_GROUP, 2 + round % 2);
      u_issue.issue(enc_indexed(0, 1, 32, 0, INDEX_GROUP), table_va + 64'(round * 4));
      op_vi("vxor", INDEX_GROUP, INDEX_GROUP, 12);
      u_issue.issue(enc_indexed(1, 0, 32, 8, INDEX_GROUP), table_va + 64'h1000);
      // a segment gather whose fields are read by a younger store
      vsetvli(16, 0, -1);
      op_v("vid", INDEX_GROUP, 0);
      op_vi("vsll", INDEX_GROUP, INDEX_GROUP, 3);
      u_issue.issue(enc_indexed(0, 1, 16, 16, INDEX_GROUP, 4), table_va + 64'h40);
      u_issue.issue(enc_segment(1, 4, 16, 16), table_va + 64'h1800 + 64'(round * 256));
    end
    wait_drained();
    u_issue.mode = MODE_STEP;
  endtask

  // One segment access shape across a page boundary: the middle segment straddles it
  task automatic segment_case(input int kind, input int nf, input int eew, input int lmul_code,
                              input bit faulting, input bit store, input bit vm);
    int eb = eew / 8;
    int l8 = lmul_eighths(lmul_code);
    int count = 64 * l8 / eew;
    int mid;
    int seg_bytes = nf * eb;
    int step;
    longint unsigned boundary = VA_DATA + 64'(49 * 4096);
    longint unsigned base;
    string where;
    if (count > 32) count = 32;
    mid = count / 2;
    step = (kind == 1) ? seg_bytes + 5 : seg_bytes;
    if (kind == 2) step = seg_bytes + 3;
    base = boundary - 64'(mid * step) - 64'(1);
    if (kind == 2) begin
      longint unsigned indices[$];
      // element order differs from address order below the middle
      for (int k = 0; k < count; k++) begin
        if (k < mid) indices.push_back(64'((mid - 1 - k) * step));
        else indices.push_back(64'(k * step));
      end
      load_indices(16, lmul_code_for(count, 16), INDEX_GROUP, indices);
    end
    vsetvli(eew, lmul_code, count);
    where = $sformatf("%s%0d %s EEW %0d %s%s",
                      string'((kind == 0) ? "unit" : (kind == 1) ? "strided" : "indexed"), nf,
                      string'(store ? "store" : "load"), eew, lmul_name(lmul_code),
                      string'(faulting ? " faulting" : ""));
    if (kind == 0) u_issue.issue(enc_segment(store, nf, eew, 8, vm), base);
    else if (kind == 1) u_issue.issue(enc_strided_segment(store, nf, eew, 8, vm), base, step);
    else u_issue.issue(enc_indexed(store, 1, 16, 8, INDEX_GROUP, nf, vm), base);
    if (vm) begin
      if (faulting) expect_response(where, RESP_FAULT, mid, boundary);
      else expect_response(where, RESP_NOFAULT);
    end
    u_issue.issue(enc_csrwi(0, CSR_VSTART));
  endtask

  // Segment loads and stores at nf 2, 3 and 8, misaligned across a page boundary, without and
  // with a fault in the middle segment, unit-stride, strided and indexed
  task automatic test_seg_access();
    int shapes[6][3] = '{'{2, 8, 0}, '{3, 16, 0}, '{8, 32, 0}, '{8, 64, 0}, '{2, 64, 2},
                         '{3, 32, 1}};
    longint unsigned boundary = VA_DATA + 64'(49 * 4096);
    init_registers();
    u_issue.mode = MODE_STEP;
    for (int faulting = 0; faulting < 2; faulting++) begin
      // the micro-TLB holds the page from the pass before, so the change needs a flush
      if (faulting) begin
        unmap_4k(boundary);
        wait_drained();
        u_mmu.flush();
      end
      for (int kind = 0; kind < 3; kind++) begin
        foreach (shapes[k]) begin
          for (int store = 0; store < 2; store++) begin
            segment_case(kind, shapes[k][0], shapes[k][1], shapes[k][2], faulting, store, 1);
            segment_case(kind, shapes[k][0], shapes[k][1], shapes[k][2], faulting, store, 0);
          end
        end
        dump_and_check($sformatf("segments kind %0d%s", kind,
                                 string'(faulting ? " faulting" : "")));
        compare_memory_now($sformatf("segments kind %0d%s", kind,
                                     string'(faulting ? " faulting" : "")));
      end
    end
    // fractional EMUL: nf 8 at EEW 8 and LMUL 1/2, one register per field
    map_4k(boundary, data_pa(49));
    segment_case(0, 8, 8, 7, 0, 0, 1);
    segment_case(0, 8, 8, 7, 0, 1, 1);
    unmap_4k(boundary);
    wait_drained();
    u_mmu.flush();
    segment_case(0, 8, 8, 7, 1, 0, 1);
    segment_case(0, 8, 8, 7, 1, 1, 1);
    map_4k(boundary, data_pa(49));
    dump_and_check("segments at fractional EMUL");
  endtask

  // Fault-only-first segment loads: a fault at segment 0 traps, a later one trims vl
  task automatic test_seg_ff();
    int nfs[3] = '{2, 3, 8};
    longint unsigned boundary = VA_DATA + 64'(49 * 4096);
    logic [63:0] value;
    init_registers();
    u_issue.mode = MODE_STEP;
    unmap_4k(boundary);
    foreach (nfs[n]) begin
      for (int eew = 8; eew <= 64; eew *= 2) begin
        int nf = nfs[n];
        int eb = eew / 8;
        int vlmax = 64 / eb;
        int at = 1 + (vlmax - 2) * (eew / 8 + nf) / 20;
        vsetvli(eew, 0, -1);
        u_issue.issue(enc_segment_ff(nf, eew, 8), boundary - 64'(at * nf * eb) - 64'(1));
        expect_response($sformatf("vlseg%0de%0dff trim", nf, eew), RESP_TRIM, at);
        csr_read(CSR_VL, value);
        if (value != 64'(at))
          tb_error($sformatf("vlseg%0de%0dff: vl %0d after a trim at %0d", nf, eew, value, at));
        vsetvli(eew, 0, -1);
        u_issue.issue(enc_segment_ff(nf, eew, 16), boundary - 64'(1));
        expect_response($sformatf("vlseg%0de%0dff fault", nf, eew), RESP_FAULT, 0, boundary);
        u_issue.issue(enc_csrwi(0, CSR_VSTART));
        // masked, from vstart 1
        vsetvli(eew, 0, -1);
        csr_write_vstart(1);
        u_issue.issue(enc_segment_ff(nf, eew, 8, 0), boundary - 64'(at * nf * eb));
        u_issue.issue(enc_csrwi(0, CSR_VSTART));
        vsetvli(eew, 0, -1);
        u_issue.issue(enc_segment_ff(nf, eew, 8), boundary - 64'(vlmax * nf * eb) - 64'(2));
        expect_response($sformatf("vlseg%0de%0dff whole", nf, eew), RESP_NOFAULT);
      end
      dump_and_check($sformatf("vlseg%0d...ff", nfs[n]));
    end
    map_4k(boundary, data_pa(49));
  endtask

  // Index registers for the random streams: 64-bit words below 2^16, so that indices of every
  // EEW stay inside the data area
  task automatic load_random_indices();
    for (int k = 0; k < 8 * VLENB / 8; k++) begin
      logic [63:0] value = rnd_pct(20) ? 64'(8 * rnd_range(0, 7)) : 64'(rnd_range(0, 65535));
      preload_elem(VA_INDEX + 64'(8 * k), 8, value);
    end
    u_issue.issue(enc_vlr(8, 8, INDEX_GROUP, X_BASE), VA_INDEX);
  endtask

  // One random segment or indexed access for the current vtype, writing below INDEX_GROUP
  task automatic random_segidx();
    int l8 = ev_ref_model_pkg::lmul8();
    int s = ev_ref_model_pkg::sew();
    int kind = rnd_range(0, 5);
    bit store = rnd_pct(45) && kind != 4;
    bit vm = !rnd_pct(35);
    bit indexed = kind == 2 || kind == 3 || kind == 5;
    int eew = 8 << rnd_range(0, 3);
    int data_emul8;
    int index_emul8 = 8;
    int field_regs;
    int max_nf;
    int nf = 1;
    int vd;
    int vs2 = INDEX_GROUP;
    int top = store ? 32 : INDEX_GROUP;
    longint unsigned base = VA_DATA + 64'(32 * 4096) + 64'(rnd_range(-90000, 90000));
    if (ev_ref_model_pkg::vill()) begin
      u_issue.issue(enc_segment(store, 2, 32, 8, vm), base);
      return;
    end
    if (indexed) begin
      index_emul8 = eew * l8 / s;
      if (index_emul8 < 1 || index_emul8 > 64) begin
        eew = s;
        index_emul8 = l8;
      end
      data_emul8 = l8;
      vs2 = INDEX_GROUP + ((index_emul8 >= 64) ? 0 : rnd_range(0, 7) / ev_ref_model_pkg::regs_of(
          index_emul8) * ev_ref_model_pkg::regs_of(index_emul8));
    end else begin
      data_emul8 = eew * l8 / s;
      if (data_emul8 < 1 || data_emul8 > 64) begin
        eew = s;
        data_emul8 = l8;
      end
    end
    field_regs = ev_ref_model_pkg::regs_of(data_emul8);
    max_nf = 8 / field_regs;
    if (kind == 0 || kind == 1 || kind == 4 || kind == 5) nf = (max_nf >= 2) ? rnd_range(2, max_nf) : 1;
    if ((kind == 2 || kind == 3) && rnd_pct(25) && max_nf >= 2) nf = rnd_range(2, max_nf);
    if (nf * field_regs > top) nf = 1;
    vd = rnd_range(0, (top - nf * field_regs) / field_regs) * field_regs;
    if (!vm && !store && vd == 0) vd = field_regs;
    if (vd + nf * field_regs > top) begin
      vm = 1;
      vd = 0;
    end
    case (kind)
      0: u_issue.issue(enc_segment(store, nf, eew, vd, vm), base);
      1: u_issue.issue(enc_strided_segment(store, nf, eew, vd, vm), base,
                       rnd_pct(30) ? rnd_stride(eew / 8) : 64'(nf * eew / 8 + rnd_range(-8, 40)));
      4: u_issue.issue(enc_segment_ff(nf, eew, vd, vm), base);
      default: u_issue.issue(enc_indexed(store, kind == 3 || (kind == 5 && rnd_pct(50)), eew, vd,
                                         vs2, nf, vm), base);
    endcase
  endtask

  // Random streams of memory instructions with indexed and segment accesses among them
  task automatic random_segidx_stream(input int count, input issue_mode_e mode, input bit noisy);
    if (noisy) bus_noisy();
    inject_page_faults();
    u_axi.err_windows.push_back('{data_pa(40), data_pa(40) + 64'h100, 2'b10});
    u_axi.err_windows.push_back('{data_pa(43) + 64'h200, data_pa(43) + 64'h280, 2'b11});
    expect_bus_error = 1;
    init_registers();
    load_random_indices();
    u_issue.mode = mode;
    skip_unknown_start();
    vsetvli(32, 1, -1);
    for (int n = 0; n < count; n++) begin
      int p = rnd_range(0, 99);
      if (ev_ref_model_pkg::vill() && p < 60) random_vset();
      else if (p < 10) random_vset();
      else if (p < 30) random_fma(0, INDEX_GROUP - 1);
      else if (p < 50) random_mem(0, INDEX_GROUP - 1);
      else if (p < 95) random_segidx();
      else random_misc();
      if (mode == MODE_STEP) begin
        wait_drained();
        check_flags($sformatf("after instruction %0d", n));
        dump_and_check($sformatf("after instruction %0d", n));
      end
      if (rnd_pct(2)) begin
        wait_drained();
        load_random_indices();
      end
    end
    u_issue.mode = MODE_STEP;
    skip_unknown_stop("random segment and indexed stream");
  endtask

  // Test processes
  `EV_TEST("idx_scatter_ordered", test_idx_scatter_ordered())
  `EV_TEST("idx_scatter_unordered", test_idx_scatter_unordered())
  `EV_TEST("idx_faults", test_idx_faults())
  `EV_TEST("idx_index_hazard", test_idx_index_hazard())
  `EV_TEST("seg_access", test_seg_access())
  `EV_TEST("seg_ff", test_seg_ff())

  initial begin
    bit chosen;
    int count;
    issue_mode_e mode;
    test_processes++;
    wait (test_start);
    chosen = 1;
    case (test_name)
      "random_segidx_step": begin
        count = 150;
        mode  = MODE_STEP;
      end
      "random_segidx_b2b": begin
        count = 600;
        mode  = MODE_B2B;
      end
      "random_segidx_memwait": begin
        count = 600;
        mode  = MODE_MEMWAIT;
      end
      "random_segidx_long": begin
        count = 4000;
        mode  = MODE_B2B;
      end
      default: chosen = 0;
    endcase
    if (chosen) begin
      tests_chosen++;
      random_segidx_stream(count, mode, 1);
    end
    test_processes_done++;
  end
