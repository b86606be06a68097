// Stores under write back-pressure, MMU requests per page, and the core's scalar accesses

  // Compare a stored span with the bytes the model took from the source group at acceptance
  task automatic check_span(input string where, input longint unsigned va,
                            input byte unsigned expected[$]);
    int mismatches = 0;
    foreach (expected[b]) begin
      byte unsigned seen = bus_read(va_to_pa(va + 64'(b)));
      if (seen != expected[b]) begin
        if (mismatches < 4)
          tb_error($sformatf("%s: byte %0d at 0x%0h expected 0x%02h, seen 0x%02h", where, b,
                             va + 64'(b), expected[b], seen));
        mismatches++;
      end
    end
    if (mismatches > 4) tb_error($sformatf("%s: %0d bytes differ", where, mismatches));
  endtask

  function automatic void span_of_model(input longint unsigned va, input int bytes,
                                        output byte unsigned span[$]);
    span.delete();
    for (int b = 0; b < bytes; b++) span.push_back(model_read(va_to_pa(va + 64'(b))));
  endfunction

  // Whole-register stores to misaligned addresses while the bus takes writes slowly and answers
  // late. Younger instructions write the store's source registers right behind it (FP and
  // integer adds, a load, a single-register write at LMUL 1), so every source byte must leave
  // before its register is overwritten. Half the rounds put an older LMUL 8 store in front.
  task automatic test_memwait_whole_store();
    int sizes[4] = '{8, 4, 2, 8};
    init_registers();
    bus_quiet();
    u_axi.latency_min = 150;
    u_axi.latency_max = 400;
    u_axi.aw_ready_pct = 8;
    u_axi.w_ready_pct = 8;
    u_axi.b_valid_pct = 30;
    u_axi.ar_ready_pct = 70;
    u_axi.r_valid_pct = 70;
    u_issue.mode = MODE_MEMWAIT;
    for (int round = 0; round < 12; round++) begin
      int nreg = sizes[round%4];
      int source = (nreg == 8) ? 8 : (nreg == 4) ? 8 + 4 * (round / 4 % 2) :
          10 + 4 * (round / 4 % 2);
      longint unsigned va = VA_DATA + 64'((1 + 3 * round) * 4096);
      byte unsigned expected[$];
      string where;
      // every third round straddles a page, the others start at an odd offset inside one
      va += (round % 3 == 2) ? 64'(4096 - 200 + 8 * round + 5) : 64'(37 + 3 * round);
      where = $sformatf("round %0d: vs%0dr.v v%0d at 0x%0h", round, nreg, source, va);
      vsetvli(64, 3, -1);
      if (round % 2 == 1) vse(64, 24, VA_DATA + 64'(50 * 4096 + 512 * (round % 8)) + 64'h8);
      u_issue.issue(enc_vsr(nreg, source, X_BASE), va);
      span_of_model(va, nreg * VLENB, expected);

      // younger writers of the source group
      fma_vv(OP_FADD, 8, 16, 24);
      op_vv("vadd", 8, 24, 16);
      vle(64, 8, VA_DATA + 64'(48 * 4096) + 64'(8 * round));
      fma_vf(OP_FMACC, 8, 64'h3FF8_0000_0000_0000, 16);
      vsetvli(64, 0, -1);
      op_vv("vxor", source + nreg - 1, 17, 18);
      op_vx("vadd", source, 19, 64'h55);
      wait_drained();
      check_span(where, va, expected);
    end
    u_issue.mode = MODE_STEP;
  endtask

  // One mask writer of v0: a carry or borrow out with v0 as carry-in, an unmasked one, a compare
  // masked by v0 or a mask-logical instruction
  task automatic mask_write_v0(input int kind, input int src);
    case (kind % 6)
      0: op_vv("vmsbc", 0, src, src + 1, 0);
      1: op_vv("vmadc", 0, src + 2, src + 3, 0);
      2: op_vx("vmadc", 0, src, 64'h7F, 1);
      3: op_vv("vmseq", 0, src + 1, src + 1, 0);
      4: begin
        if (ev_ref_model_pkg::sew() >= 16) op_vv("vmflt", 0, src + 2, src, 0);
        else op_vv("vmsltu", 0, src + 2, src, 0);
      end
      default: op_vv("vmxor", 0, 0, 1);
    endcase
  endtask

  // Mask writes of v0 through ev_perm right in front of a whole-register store of a group that
  // starts at v0, to a misaligned address, on a bus that takes writes slowly. The store must
  // read every v0 row after the last older mask write of it. Younger instructions then write
  // v0 and the rest of the group again. Half the rounds put an older LMUL 8 store in front, so
  // the whole-register store waits longer for the write port.
  task automatic test_memwait_v0_store();
    int sews[4] = '{8, 16, 32, 64};
    int sizes[4] = '{8, 1, 2, 4};
    init_registers();
    bus_quiet();
    u_axi.latency_min = 100;
    u_axi.latency_max = 300;
    u_axi.aw_ready_pct = 10;
    u_axi.w_ready_pct = 10;
    u_axi.b_valid_pct = 30;
    u_axi.ar_ready_pct = 70;
    u_axi.r_valid_pct = 70;
    u_mmu.latency_min = 1;
    u_mmu.latency_max = 30;
    u_mmu.ready_pct = 50;
    // The case of random_review_memwait seed 77 before the generator split: at SEW 16, LMUL 8
    // and vl 256, two FMAs and two mask writes of v0, then vs8r.v v0 eight bytes into a beat
    u_issue.mode = MODE_MEMWAIT;
    begin
      byte unsigned expected[$];
      longint unsigned va = VA_DATA + 64'(60 * 4096) + 64'h788;
      vsetvli(16, 3, 256);
      u_issue.frm = FRM_RTZ;
      u_issue.issue(enc_fma_vv(OP_FNMSAC, 0, 8, 8, 1));
      op_vv("vmsbc", 0, 0, 0);
      op_vv("vmadc", 0, 0, 8);
      u_issue.issue(enc_fma_vv(OP_FMADD, 0, 16, 8, 1));
      op_v("vfsqrt", 16, 8);
      op_vv("vfdiv", 16, 0, 24);
      u_issue.frm = FRM_RNE;
      vsetvli(64, 3, 64);
      u_issue.issue(enc_vsr(8, 0, X_BASE), va);
      span_of_model(va, 8 * VLENB, expected);
      u_issue.issue(enc_fma_vv(OP_FNMSAC, 8, 0, 0, 1));
      wait_drained();
      check_span("seed 77 sequence: vs8r.v v0 behind vfnmsac, vmsbc, vmadc and vfmadd of v0", va,
                 expected);
    end

    for (int round = 0; round < 24; round++) begin
      int sew = sews[round % 4];
      int nreg = sizes[round / 4 % 4];
      int writers = 1 + round % 4;
      int avl = (round % 3 == 0) ? 16 : rnd_range(1, 64);
      longint unsigned va = VA_DATA + 64'((2 + 2 * round) * 4096) + 64'(1 + 2 * rnd_range(0, 40));
      byte unsigned expected[$];
      string where;
      if (round % 6 == 5) va = VA_DATA + 64'((3 + 2 * round) * 4096) - 64'(2 * nreg * 8 + 3);
      where = $sformatf("round %0d: %0d mask writes of v0 at SEW %0d, vl %0d, then vs%0dr.v v0 at 0x%0h",
                        round, writers, sew, avl, nreg, va);
      u_issue.mode = (round % 2 == 0) ? MODE_MEMWAIT : MODE_B2B;
      vsetvli(64, 3, -1);
      if (round % 4 >= 2) vse(64, 24, VA_DATA + 64'(56 * 4096) + 64'(512 * (round % 8)) + 64'h18);
      vsetvli(sew, 0, avl);
      for (int w = 0; w < writers; w++) mask_write_v0(round + w, 8 + 4 * (w % 3));
      u_issue.issue(enc_vsr(nreg, 0, X_BASE), va);
      span_of_model(va, nreg * VLENB, expected);

      // younger writers of v0 and of the rest of the group
      mask_write_v0(round + 3, 16);
      if (nreg > 1) op_vv("vadd", 1, 20, 21);
      op_vv("vmseq", 0, 12, 13);
      wait_drained();
      check_span(where, va, expected);
    end
    u_issue.mode = MODE_STEP;
  endtask

  // One memory instruction alone with the micro-TLB flushed, counting MMU requests per page.
  // Every page it touches must be asked for exactly once.
  task automatic count_page_requests(input string where, input logic [31:0] insn,
                                     input logic [63:0] rs1, input logic [63:0] rs2,
                                     input int pages);
    int repeated = 0;
    int requests = 0;
    wait_drained();
    u_mmu.flush();
    u_mmu.page_requests.delete();
    u_mmu.page_count_on = 1;
    u_issue.issue(insn, rs1, rs2);
    wait_drained();
    u_mmu.page_count_on = 0;
    foreach (u_mmu.page_requests[key]) begin
      requests += u_mmu.page_requests[key];
      if (u_mmu.page_requests[key] > 1) begin
        if (repeated < 4)
          tb_error($sformatf("%s: page %0d:0x%0h asked for %0d times", where, key >> 40,
                             key & 64'hFF_FFFF_FFFF, u_mmu.page_requests[key]));
        repeated++;
      end
    end
    if (repeated > 4)
      tb_error($sformatf("%s: %0d pages asked for more than once", where, repeated));
    if (u_mmu.page_requests.size() != pages)
      tb_error($sformatf("%s: %0d distinct pages asked for, the instruction touches %0d", where,
                         u_mmu.page_requests.size(), pages));
    tb_info($sformatf("%s: %0d requests for %0d distinct pages (%0d touched)", where, requests,
                      u_mmu.page_requests.size(), pages));
  endtask

  // Strided stores and loads over 24 to 48 pages of 4 KiB, forward, backward and every other
  // page, then over 24 pages of 2 MiB
  task automatic test_mmu_once_per_page();
    init_registers();
    bus_noisy();
    u_issue.mode = MODE_STEP;
    for (int k = 1; k < 24; k++) map_2m(VA_2M + 64'(k) * 64'h20_0000, PA_2M + 64'(k) * 64'h20_0000);

    vsetvli(64, 3, 40);
    count_page_requests("vsse64 over 40 pages", enc_vsse(64, 8, X_BASE, X_STRIDE, 1),
                        VA_DATA + 64'h10, 64'(4096 + 8), 40);
    count_page_requests("vlse64 over 40 pages", enc_vlse(64, 16, X_BASE, X_STRIDE, 1),
                        VA_DATA + 64'h20, 64'(4096 + 24), 40);
    vsetvli(32, 3, 48);
    count_page_requests("vsse32 backward over 48 pages", enc_vsse(32, 8, X_BASE, X_STRIDE, 1),
                        VA_DATA + 64'(60 * 4096 + 100), -64'(4096 + 4), 48);
    count_page_requests("vlse32 backward over 48 pages", enc_vlse(32, 16, X_BASE, X_STRIDE, 1),
                        VA_DATA + 64'(60 * 4096 + 300), -64'(4096 + 12), 48);
    vsetvli(64, 3, 24);
    count_page_requests("vsse64 on every other page", enc_vsse(64, 24, X_BASE, X_STRIDE, 1),
                        VA_DATA + 64'h400, 64'(2 * 4096), 24);
    count_page_requests("vlse64 on every other page", enc_vlse(64, 0, X_BASE, X_STRIDE, 1),
                        VA_DATA + 64'h408, 64'(2 * 4096), 24);
    count_page_requests("vsse64 over 24 pages of 2 MiB", enc_vsse(64, 8, X_BASE, X_STRIDE, 1),
                        VA_2M + 64'h40, 64'h20_0000 + 64'h40, 24);
    count_page_requests("vlse64 over 24 pages of 2 MiB", enc_vlse(64, 16, X_BASE, X_STRIDE, 1),
                        VA_2M + 64'h80, 64'h20_0000 + 64'h48, 24);
    dump_and_check("mmu_once_per_page");
  endtask

  // One indexed access alone with the micro-TLB flushed, counting MMU requests per page. The
  // specification asks for one request per distinct page, except that an indexed access asks
  // again for a page the micro-TLB has evicted. With at most 16 distinct pages nothing is
  // evicted, so every page is asked for exactly once. Above that every page is asked for at
  // least once and at most once per visit, a visit being a run of consecutive elements on it.
  task automatic count_indexed_requests(input string where, input logic [31:0] insn,
                                        input longint unsigned base,
                                        input longint unsigned offsets[$]);
    int visits[longint unsigned];
    longint unsigned previous = '1;
    int wrong = 0;
    int requests = 0;
    foreach (offsets[k]) begin
      longint unsigned vpn = ((base + offsets[k]) >> 12) & 64'h7FF_FFFF;
      if (vpn != previous) visits[vpn] = visits.exists(vpn) ? visits[vpn] + 1 : 1;
      previous = vpn;
    end
    wait_drained();
    u_mmu.flush();
    u_mmu.page_requests.delete();
    u_mmu.page_count_on = 1;
    u_issue.issue(insn, base, 0);
    wait_drained();
    u_mmu.page_count_on = 0;
    foreach (u_mmu.page_requests[key]) begin
      requests += u_mmu.page_requests[key];
      if (!visits.exists(key)) begin
        if (wrong < 4)
          tb_error($sformatf("%s: page %0d:0x%0h asked for, no element touches it", where,
                             key >> 40, key & 64'hFF_FFFF_FFFF));
        wrong++;
      end
    end
    foreach (visits[vpn]) begin
      int asked = u_mmu.page_requests.exists(vpn) ? u_mmu.page_requests[vpn] : 0;
      int most = (visits.size() <= 16) ? 1 : visits[vpn];
      if (asked == 0 || asked > most) begin
        if (wrong < 4)
          tb_error($sformatf("%s: page 0x%0h asked for %0d times, %0d visits of %0d pages", where,
                             vpn, asked, visits[vpn], visits.size()));
        wrong++;
      end
    end
    if (wrong > 4) tb_error($sformatf("%s: %0d pages asked for wrongly", where, wrong));
    tb_info($sformatf("%s: %0d requests for %0d distinct pages (%0d touched)", where, requests,
                      u_mmu.page_requests.size(), visits.size()));
  endtask

  // Indexed accesses that come back to each page: element k is on page k mod 16, then on page
  // k mod 24, and last on 12 pages in a scattered order
  task automatic test_mmu_once_indexed();
    int page_counts[3] = '{16, 24, 12};
    int scatter[12] = '{5, 0, 11, 3, 8, 1, 10, 6, 2, 9, 4, 7};
    init_registers();
    bus_noisy();
    u_issue.mode = MODE_STEP;
    foreach (page_counts[p]) begin
      longint unsigned offsets[$];
      int pages = page_counts[p];
      for (int k = 0; k < 48; k++) begin
        int page = (pages == 12) ? scatter[(k * 5) % 12] : k % pages;
        offsets.push_back(64'(page * 4096 + 8 * (k / pages) + 16));
      end
      load_indices(64, 3, INDEX_GROUP - 8, offsets);
      vsetvli(64, 3, 48);
      count_indexed_requests($sformatf("vluxei64 over %0d pages", pages),
                             enc_indexed(0, 0, 64, 0, INDEX_GROUP - 8, 1, 1), VA_DATA, offsets);
      count_indexed_requests($sformatf("vsoxei64 over %0d pages", pages),
                             enc_indexed(1, 1, 64, 8, INDEX_GROUP - 8, 1, 1), VA_DATA, offsets);
      count_indexed_requests($sformatf("vsuxei64 over %0d pages", pages),
                             enc_indexed(1, 0, 64, 24, INDEX_GROUP - 8, 1, 1), VA_DATA + 64'h100,
                             offsets);
    end
    dump_and_check("mmu_once_indexed");
  endtask

  // The core's scalar loads and stores on bytes of in-flight vector stores. The issue BFM holds
  // each one while mem_busy_o is high and then acts on the testbench memory at once, so a load
  // must see every older vector store and a store must not be overwritten by one of them.
  task automatic test_scalar_mem_busy();
    init_registers();
    bus_quiet();
    u_axi.latency_min = 80;
    u_axi.latency_max = 200;
    u_axi.aw_ready_pct = 20;
    u_axi.w_ready_pct = 20;
    u_axi.b_valid_pct = 40;
    u_issue.mode = MODE_B2B;
    for (int round = 0; round < 16; round++) begin
      longint unsigned va = VA_DATA + 64'(2 * round * 4096) + 64'(8 * round + 3);
      logic [63:0] value;
      int held = u_issue.scalar_busy_cycles;
      vsetvli(64, 3, -1);
      case (round % 4)
        0: vse(64, 8 * (round / 4), va);
        1: u_issue.issue(enc_vsr(8, 8 * (round / 4), X_BASE), va);
        2: vsse(64, 8 * (round / 4), va, 24);
        default: begin
          vsetvli(8, 3, -1);
          vse(8, 8 * (round / 4), va);
        end
      endcase
      value = 0;
      u_issue.scalar_access(0, va + 64'(8 * round), 8, value);
      if (u_issue.scalar_busy_cycles == held)
        tb_error($sformatf("round %0d: scalar load went out without waiting for mem_busy_o",
                           round));
      value = rnd64();
      u_issue.scalar_access(1, va + 64'(8 * round + 1), 4, value);
      // a younger store on half the bytes, then a load of both halves
      vsetvli(8, 0, 2);
      if (round % 2 == 1) vse(8, 1, va + 64'(8 * round + 3));
      value = 0;
      u_issue.scalar_access(0, va + 64'(8 * round + 1), 4, value);
      vsetvli(8, 0, 16);
      vle(8, 2 + round % 4, va + 64'(8 * round));
      value = rnd64();
      u_issue.scalar_access(1, va + 64'(8 * round + 2), 2, value);
      vse(64, 16, va + 64'(700));
      u_issue.scalar_access(1, va + 64'(700 + 5), 1, value);
    end
    wait_drained();
    tb_info($sformatf("scalar_mem_busy: %0d loads, %0d stores, held %0d cycles in all",
                      u_issue.scalar_loads, u_issue.scalar_stores, u_issue.scalar_busy_cycles));
    u_issue.mode = MODE_STEP;
  endtask

  // A scalar access on the bytes of the last vector store of a random stream

  task automatic random_scalar(input longint unsigned va_base);
    bit store = rnd_pct(40);
    int size = 1 << rnd_range(0, 3);
    longint unsigned va = va_base + 64'(rnd_range(0, 64));
    logic [63:0] value = rnd64();
    for (int k = 0; k < size; k++) begin
      logic [3:0] cause;
      void'(translate(va + 64'(k), store, cause));
      if (cause != 0) return;
    end
    u_issue.scalar_access(store, va, size, value);
  endtask

  `EV_TEST("memwait_whole_store", test_memwait_whole_store())
  `EV_TEST("memwait_v0_store", test_memwait_v0_store())
  `EV_TEST("mmu_once_per_page", test_mmu_once_per_page())
  `EV_TEST("mmu_once_indexed", test_mmu_once_indexed())
  `EV_TEST("scalar_mem_busy", test_scalar_mem_busy())
