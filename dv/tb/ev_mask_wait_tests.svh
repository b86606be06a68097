// Masked unit-stride accesses whose page visits wait for v0: answers behind them, v0 written
// just before them and a micro-TLB flush while they wait

  // Longest answer of a memory instruction in these tests
  int mv_worst = 0;

  // Pages 44 to 59, and 62 and 63 as frames of moved pages, above the areas of set_group
  function automatic longint unsigned mv_va(int page);
    return VA_DATA + 64'(page * 4096);
  endfunction

  // Every memory instruction answered while the log was on must be answered at most three
  // cycles after its acceptance, because every access of these tests is unit-stride on pages
  // the micro-TLB holds. names[k] names instruction first + k.
  function automatic void mv_check_answers(string where, int first, string names[$]);
    foreach (u_issue.answer_log[k]) begin
      int n = u_issue.answer_log[k].number - first;
      int latency = int'(u_issue.answer_log[k].offer_cycle - u_issue.answer_log[k].accept_cycle);
      string name = (n >= 0 && n < names.size()) ? names[n] : $sformatf("instruction %0d", n);
      if (!u_issue.answer_log[k].is_mem) continue;
      if (latency > mv_worst) mv_worst = latency;
      if (latency > 3)
        tb_error($sformatf("%s: %s answered %0d cycles after acceptance, the limit is 3", where,
                           name, latency));
    end
    if (u_issue.answer_log.size() != names.size())
      tb_error($sformatf("%s: %0d answers logged for %0d instructions", where,
                         u_issue.answer_log.size(), names.size()));
  endfunction

  function automatic longint mv_accept_cycle(int number);
    foreach (u_issue.answer_log[k])
    if (u_issue.answer_log[k].number == number) return u_issue.answer_log[k].accept_cycle;
    return -1;
  endfunction

  function automatic longint mv_offer_cycle(int number);
    foreach (u_issue.answer_log[k])
    if (u_issue.answer_log[k].number == number) return u_issue.answer_log[k].offer_cycle;
    return -1;
  endfunction

  // One register group stored to the dump area and compared with the model
  task automatic mv_check_group(input string where, input int vd, input int nreg);
    issue_mode_e saved = u_issue.mode;
    int mismatches = 0;
    u_issue.mode = MODE_STEP;
    u_issue.issue(enc_vsr(nreg, vd, X_BASE), VA_DUMP);
    u_issue.mode = saved;
    wait_drained();
    for (int r = vd; r < vd + nreg; r++) begin
      for (int b = 0; b < VLENB; b++) begin
        byte unsigned seen = bus_read(PA_DUMP + 64'((r - vd) * VLENB + b));
        if (ev_ref_model_pkg::vrf_known[r][b] && seen != ev_ref_model_pkg::vrf[r][b]) begin
          if (mismatches < 4)
            tb_error($sformatf("%s: v%0d byte %0d expected 0x%02h, seen 0x%02h", where, r, b,
                               ev_ref_model_pkg::vrf[r][b], seen));
          mismatches++;
        end
      end
    end
    if (mismatches > 4) tb_error($sformatf("%s: %0d register bytes differ", where, mismatches));
  endtask

  // A mask of 64 elements with its set bits in the lower half (elements 0 to 31), the upper
  // half or anywhere, never empty in its half
  function automatic logic [63:0] mv_mask(int half);
    logic [63:0] bits = rnd64();
    if (half == 0) return {32'h0, bits[31:0] | 32'h1};
    if (half == 1) return {bits[63:32] | 32'h1, 32'h0};
    return bits | 64'h1_0000_0001;
  endfunction

  function automatic logic [511:0] mv_register(logic [63:0] mask);
    logic [511:0] bits = rnd_mask(50);
    bits[63:0] = mask;
    return bits;
  endfunction

  // Answer times behind a masked vle64 whose v0 is still being written, at SEW 64, LMUL 8 and
  // vl 64, 40-cycle memory:
  //   <v0 writer>; vle64.v v8, (a0), v0.t; vle64.v v16, (a1); vse64.v v16, (a3);
  //   vse64.v v24, (a4), v0.t
  // a0 and a4 straddle two pages each, elements 0 to 31 on the lower one. The writer is
  // vlm.v v0, (a2), vmflt.vf v0, v24, f or vmv1r.v v0, v1, and the old v0 is the complement
  // of the new one, so a visit that follows the old v0 takes the wrong page.
  task automatic mv_wait_round(input int writer, input int half);
    longint unsigned a0 = mv_va(45) - 64'd256;
    longint unsigned a1 = mv_va(46) + 64'h200;
    longint unsigned a2 = mv_va(47) + 64'h40;
    longint unsigned a3 = mv_va(48) + 64'h400;
    longint unsigned a4 = mv_va(50) - 64'd256;
    logic [63:0] mask = mv_mask(half);
    logic [63:0] values[$];
    longint unsigned pages[$];
    string names[$];
    string where;
    int first;
    case (writer)
      0: names.push_back("vlm.v v0, (a2)");
      1: names.push_back("vmflt.vf v0, v24, f at LMUL 8");
      default: names.push_back("vmv1r.v v0, v1");
    endcase
    names.push_back("vle64.v v8, (a0), v0.t");
    names.push_back("vle64.v v16, (a1)");
    names.push_back("vse64.v v16, (a3)");
    names.push_back("vse64.v v24, (a4), v0.t");
    where = $sformatf("mask_v0_wait, %s, v0 0x%016h", names[0], mask);

    // sources of the writer, the old v0, then every page once so that all of them hit
    u_issue.mode = MODE_STEP;
    vsetvli(64, 3, 64);
    for (int b = 0; b < 8; b++) preload_va(a2 + 64'(b), mask[8*b+:8]);
    // -1.0 on the elements the compare sets, 1.0 elsewhere
    for (int i = 0; i < 64; i++)
    values.push_back(mask[i] ? 64'hBFF0_0000_0000_0000 : 64'h3FF0_0000_0000_0000);
    set_group(24, 8, 64, values);
    set_mask(1, mv_register(mask));
    set_mask(0, mv_register(~mask));
    wait_drained();
    vle(64, 8, a0);
    vle(64, 8, a1);
    vle(64, 8, a2);
    vle(64, 8, a3);
    vle(64, 8, a4);
    wait_drained();

    port_log.delete();
    port_log_on = 1;
    u_issue.answer_log.delete();
    u_issue.record_answers = 1;
    u_issue.mode = MODE_B2B;
    u_issue.no_gap = 1;
    first = u_issue.accepted;
    case (writer)
      0: u_issue.issue(enc_vlm(0, X_BASE), a2);
      1: op_vf("vmflt", 0, 24, 64'h0);
      default: issue_op(enc_op("vmvnr", "vi", 0, 0, 1), "vmv1r.v");
    endcase
    vle(64, 8, a0, 0);
    vle(64, 16, a1);
    vse(64, 16, a3);
    vse(64, 24, a4, 0);
    u_issue.no_gap = 0;
    wait_drained();
    u_issue.record_answers = 0;
    port_log_on = 0;
    u_issue.mode = MODE_STEP;

    mv_check_answers(where, first, names);
    pages.push_back(data_pa(46));
    pages.push_back(data_pa(47));
    pages.push_back(data_pa(48));
    if (mask[31:0] != 0) begin
      pages.push_back(data_pa(44));
      pages.push_back(data_pa(49));
    end
    if (mask[63:32] != 0) begin
      pages.push_back(data_pa(45));
      pages.push_back(data_pa(50));
    end
    check_port_pages(where, pages);
    compare_memory_now(where);
    dump_and_check(where);
  endtask

  task automatic test_mask_v0_wait();
    init_registers();
    bus_quiet();
    u_axi.latency_min = 40;
    u_axi.latency_max = 40;
    for (int writer = 0; writer < 3; writer++)
    for (int half = 0; half < 3; half++) mv_wait_round(writer, half);
    check_flags("mask_v0_wait");
    tb_info($sformatf("mask_v0_wait: longest answer of a memory instruction %0d cycles (limit 3)",
                      mv_worst));
  endtask

  // v0 written one to three cycles before a masked unit-stride access that hits. The access
  // has 64 elements, 0 to 31 on page 52 and 32 to 63 on page 53. The old v0 makes only one
  // page active and the new v0 only the other, and the page that the new v0 leaves without an
  // active element must see no AR, AW or W.
  localparam int MV_WRITERS = 6;
  string mv_writer_names[MV_WRITERS] = '{"vmseq.vv", "vmadc.vvm", "vmv1r.v", "vmv.v.v", "vlm.v",
                                          "vle8.v"};

  // Closest spacing of a writer and its masked access seen, and the earliest the port allowed.
  // Entry stays closed until the answer of a memory writer, so the masked access can come no
  // earlier than one cycle after that answer.
  int mv_closest[MV_WRITERS];
  int mv_earliest[MV_WRITERS];

  task automatic mv_switch_case(input bit big, input int writer, input int gap, input bit store);
    int sew = big ? 64 : 8;
    int nreg = big ? 8 : 1;
    int eb = sew / 8;
    longint unsigned va = mv_va(53) - 64'(32 * eb);
    longint unsigned source = mv_va(54) + 64'h80;
    bit to_upper = ((writer + gap + int'(store)) % 2) == 0;
    logic [63:0] old_mask = mv_mask(to_upper ? 0 : 1);
    logic [63:0] new_mask = mv_mask(to_upper ? 1 : 0);
    int kept = to_upper ? 53 : 52;
    logic [63:0] a[$];
    logic [63:0] b[$];
    longint unsigned pages[$];
    string names[$];
    string where;
    int first;
    int seen_gap;
    int earliest;
    string access = store ? "vse" : "vle";
    names.push_back({mv_writer_names[writer], " into v0"});
    names.push_back($sformatf("%s%0d.v v8, v0.t", access, sew));
    where = $sformatf("mask_v0_switch, %s at SEW %0d, %s %0d cycles after it, v0 0x%016h to 0x%016h",
                      names[0], sew, names[1], gap, old_mask, new_mask);

    // the writer's sources
    u_issue.mode = MODE_STEP;
    vsetvli(sew, big ? 3 : 0, 64);
    case (writer)
      0: begin
        for (int i = 0; i < 64; i++) begin
          logic [63:0] x = rnd64() & umax(sew);
          b.push_back(x);
          a.push_back(new_mask[i] ? x : x ^ 64'h1);
        end
        set_group(16, nreg, sew, a);
        set_group(24, nreg, sew, b);
      end
      1: begin
        // the carry out is the new bit whatever the carry in from the old v0
        for (int i = 0; i < 64; i++) begin
          a.push_back(new_mask[i] ? 64'h1 : 64'h0);
          b.push_back(new_mask[i] ? umax(sew) : 64'h0);
        end
        set_group(16, nreg, sew, a);
        set_group(24, nreg, sew, b);
      end
      2: set_mask(1, mv_register(new_mask));
      3: begin
        a.push_back(new_mask);
        for (int k = 1; k < 8 * nreg; k++) a.push_back(rnd64());
        set_group(16, nreg, 64, a);
      end
      default: begin
        for (int k = 0; k < 64; k++) preload_va(source + 64'(k), 8'(rnd64()));
        for (int k = 0; k < 8; k++) preload_va(source + 64'(k), new_mask[8*k+:8]);
      end
    endcase
    set_mask(0, mv_register(old_mask));
    wait_drained();
    vle(sew, 8, va);
    vle(sew, 8, source);
    wait_drained();

    port_log.delete();
    port_log_on = 1;
    u_issue.answer_log.delete();
    u_issue.record_answers = 1;
    u_issue.mode = MODE_B2B;
    u_issue.no_gap = 1;
    first = u_issue.accepted;
    case (writer)
      0: op_vv("vmseq", 0, 16, 24);
      1: op_vv("vmadc", 0, 16, 24, 0);
      2: issue_op(enc_op("vmvnr", "vi", 0, 0, 1), "vmv1r.v");
      3: op_vv("vmv.v", 0, 0, 16);
      4: u_issue.issue(enc_vlm(0, X_BASE), source);
      default: u_issue.issue(enc_vle(8, 0, X_BASE, 1), source);
    endcase
    repeat (gap - 1) @(negedge clk);
    if (store) vse(sew, 8, va, 0);
    else vle(sew, 8, va, 0);
    u_issue.no_gap = 0;
    wait_drained();
    u_issue.record_answers = 0;
    port_log_on = 0;
    u_issue.mode = MODE_STEP;

    seen_gap = int'(mv_accept_cycle(first + 1) - mv_accept_cycle(first));
    earliest = (writer >= 4) ? int'(mv_offer_cycle(first) - mv_accept_cycle(first)) + 1 : 1;
    if (seen_gap < mv_closest[writer]) mv_closest[writer] = seen_gap;
    if (earliest > mv_earliest[writer]) mv_earliest[writer] = earliest;
    if (seen_gap != ((gap > earliest) ? gap : earliest))
      tb_info($sformatf("%s: accepted %0d cycles after the writer", where, seen_gap));
    mv_check_answers(where, first, names);
    pages.push_back(data_pa(kept));
    pages.push_back(data_pa(54));
    check_port_pages(where, pages);
    compare_memory_now(where);
    if (!store) mv_check_group(where, 8, nreg);
  endtask

  task automatic test_mask_v0_switch();
    init_registers();
    bus_quiet();
    u_axi.latency_min = 8;
    u_axi.latency_max = 8;
    foreach (mv_closest[w]) begin
      mv_closest[w] = 1000;
      mv_earliest[w] = 1;
    end
    for (int big = 0; big < 2; big++)
    for (int writer = 0; writer < MV_WRITERS; writer++)
    for (int gap = 1; gap <= 3; gap++)
    for (int store = 0; store < 2; store++) mv_switch_case(big, writer, gap, store);
    // the cases count only where an access came within 3 cycles of its writer, or as early as
    // the port allowed behind a memory writer
    foreach (mv_closest[w]) begin
      int bound = (mv_earliest[w] > 3) ? mv_earliest[w] : 3;
      tb_info($sformatf("mask_v0_switch: %s, closest masked access %0d cycles behind it (earliest allowed %0d)",
                        mv_writer_names[w], mv_closest[w], mv_earliest[w]));
      if (mv_closest[w] > bound)
        tb_error($sformatf("mask_v0_switch: no masked access came within %0d cycles of %s", bound,
                           mv_writer_names[w]));
    end
    check_flags("mask_v0_switch");
    tb_info($sformatf("mask_v0_switch: longest answer of a memory instruction %0d cycles (limit 3)",
                      mv_worst));
  endtask

  // A micro-TLB flush requested in one cycle from the answer of a masked access that waits for
  // its v0 (vlm.v at 20-cycle memory) to the access's first burst. Pages 56 and 57 are moved
  // to other physical pages after the acknowledge. The access must have made all its transfers
  // by then, and its data must be those of the old pages. A load of the moved pages follows.
  task automatic mv_flush_case(input bit store, input int delay, output longint window,
                               output bit reached);
    longint unsigned va = mv_va(57) - 64'd256;
    longint unsigned source = mv_va(58) + 64'h40;
    logic [63:0] new_mask = mv_mask(2);
    longint unsigned old_pages[2] = '{data_pa(56), data_pa(57)};
    longint unsigned new_pages[2] = '{data_pa(62), data_pa(63)};
    longint unsigned pages[$];
    longint request_at = -1;
    longint ack_at = -1;
    longint first_burst = -1;
    string names[$];
    string where;
    int first;
    names.push_back("vlm.v v0");
    names.push_back(store ? "vse64.v v8, v0.t" : "vle64.v v8, v0.t");
    where = (delay < 0) ? {"mask_v0_flush, ", names[1], " without a flush"} :
        $sformatf("mask_v0_flush, %s, flush requested %0d cycles after its answer", names[1],
                  delay);

    // the pages back on their own frames, then the old v0, the new one in memory, and the pages
    // in the micro-TLB
    u_issue.mode = MODE_STEP;
    wait_drained();
    map_4k(mv_va(56), data_pa(56));
    map_4k(mv_va(57), data_pa(57));
    u_mmu.flush();
    vsetvli(64, 3, 64);
    for (int b = 0; b < 8; b++) preload_va(source + 64'(b), new_mask[8*b+:8]);
    set_mask(0, mv_register(~new_mask));
    wait_drained();
    vle(64, 16, va);
    vle(64, 16, source);
    wait_drained();

    port_log.delete();
    port_log_on = 1;
    u_issue.answer_log.delete();
    u_issue.record_answers = 1;
    u_issue.mode = MODE_B2B;
    first = u_issue.accepted;
    fork
      begin
        u_issue.issue(enc_vlm(0, X_BASE), source);
        if (store) vse(64, 8, va, 0);
        else vle(64, 8, va, 0);
      end
      if (delay >= 0) begin
        // the answer is offered from this falling edge on
        @(negedge clk);
        while (!(resp_valid && u_issue.oldest_unanswered() == first + 1)) @(negedge clk);
        repeat (delay) @(negedge clk);
        request_at = longint'(cycle);
        u_mmu.flush(20000, 1);
        ack_at = u_mmu.last_ack_cycle;
        map_4k(mv_va(56), new_pages[0]);
        map_4k(mv_va(57), new_pages[1]);
      end
    join
    wait_drained();
    u_issue.record_answers = 0;
    port_log_on = 0;
    u_issue.mode = MODE_STEP;

    mv_check_answers(where, first, names);
    foreach (port_log[k]) begin
      longint unsigned page = port_log[k].addr & ~64'hFFF;
      bit on_old = page == old_pages[0] || page == old_pages[1];
      bit on_new = page == new_pages[0] || page == new_pages[1];
      string translation = on_old ? "old" : "new";
      if (port_log[k].channel == "W") continue;
      if (on_old && first_burst < 0) first_burst = port_log[k].at;
      if (ack_at >= 0 && port_log[k].at >= ack_at && (on_old || on_new))
        tb_error($sformatf("%s: %s burst at 0x%0h %0d cycles after the cycle of the flush acknowledge, on the %s translation",
                           where, port_log[k].channel, port_log[k].addr,
                           port_log[k].at - ack_at, translation));
    end
    if (first_burst < 0) tb_error($sformatf("%s: no burst of the access seen", where));
    window = first_burst - mv_offer_cycle(first + 1);
    reached = delay < 0 || (request_at >= 0 && request_at <= first_burst);
    tb_info($sformatf("%s: answer at %0d, flush requested at %0d, acknowledged at %0d, first burst at %0d",
                      where, mv_offer_cycle(first + 1), request_at, ack_at, first_burst));
    pages.push_back(old_pages[0]);
    pages.push_back(old_pages[1]);
    pages.push_back(data_pa(58));
    check_port_pages(where, pages);
    compare_memory_now(where);
    if (!store) mv_check_group(where, 8, 8);

    // the moved pages through their new frames
    vle(64, 16, va);
    mv_check_group({where, ", a load of the moved pages"}, 16, 8);
  endtask

  task automatic test_mask_v0_flush();
    longint window;
    bit reached;
    init_registers();
    bus_quiet();
    u_axi.latency_min = 20;
    u_axi.latency_max = 20;
    for (int store = 0; store < 2; store++) begin
      longint span;
      int missed;
      string kind;
      kind = store ? "store" : "load";
      missed = 0;
      mv_flush_case(store, -1, span, reached);
      tb_info($sformatf("mask_v0_flush %s: first burst %0d cycles after the answer",
                        kind, span));
      if (span < 1)
        tb_error($sformatf("mask_v0_flush %s: no cycle between answer and first burst", kind));
      // a design that takes longer gets the first 100 cycles of its window tried, and says so
      if (span > 100) begin
        tb_info($sformatf("mask_v0_flush %s: only flushes 0 to 100 cycles after the answer tried",
                          kind));
        span = 100;
      end
      for (int delay = 0; delay <= int'(span); delay++) begin
        mv_flush_case(store, delay, window, reached);
        if (!reached) missed++;
      end
      // a delay whose flush came after the first burst did not test the window
      if (missed > 0)
        tb_error($sformatf("mask_v0_flush %s: %0d of %0d flush requests came after the first burst",
                           kind, missed, span + 1));
    end
    map_4k(mv_va(56), data_pa(56));
    map_4k(mv_va(57), data_pa(57));
    wait_drained();
    u_mmu.flush();
    check_flags("mask_v0_flush");
    tb_info($sformatf("mask_v0_flush: longest answer of a memory instruction %0d cycles (limit 3)",
                      mv_worst));
  endtask

  `EV_TEST("mask_v0_wait", test_mask_v0_wait())
  `EV_TEST("mask_v0_switch", test_mask_v0_switch())
  `EV_TEST("mask_v0_flush", test_mask_v0_flush())
