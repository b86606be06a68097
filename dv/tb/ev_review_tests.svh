// Review cases: reduction windows, indexed accesses, compare mask credits, pending values, and
// traps and flags behind long divides

  // Responses as they leave the port, while a test logs them
  typedef struct {
    longint cycle;
    logic [2:0] kind;
  } review_resp_t;
  bit review_log_on = 0;
  review_resp_t review_resp_log[$];

  always @(posedge clk) begin
    if (rst_n && review_log_on && resp_valid && resp_ready) begin
      review_resp_t r;
      r.cycle = longint'(cycle);
      r.kind = resp_kind;
      review_resp_log.push_back(r);
    end
  end

  task automatic review_log_start();
    wait_drained();
    review_resp_log.delete();
    u_issue.accept_cycles.delete();
    review_log_on = 1;
    u_issue.record_accepts = 1;
  endtask

  task automatic review_log_stop();
    wait_drained();
    review_log_on = 0;
    u_issue.record_accepts = 0;
  endtask

  // Reductions between an older vfdiv at LMUL 8 that writes vs2 and a younger writer of vs2
  // right behind, with vd read by the next instruction (a reduction that takes it as vs1) and
  // by a store. vd and vs1 move onto vs2 and v0, and the masked rounds take v0 from an older
  // compare and see it overwritten by a younger one.
  task automatic test_rev_red_window();
    string names[6] = '{"vfredusum", "vfredosum", "vfredmax", "vredsum", "vfwredusum",
                        "vredmaxu"};
    int vds[6] = '{1, 8, 9, 0, 12, 3};
    int vs1s[6] = '{2, 8, 15, 0, 0, 11};
    init_registers();
    bus_noisy();
    for (int round = 0; round < 24; round++) begin
      int sew = (round % 3 == 0) ? 64 : (round % 3 == 1) ? 32 : 16;
      string name = names[round%6];
      int vd = vds[(round/2)%6];
      int vs1 = vs1s[(round/2)%6];
      bit masked = (round % 4) >= 2 || vd == 0;
      int vlmax = 8 * VLENB / (sew / 8);
      int length = (round % 8 == 5) ? 0 : (round % 8 == 6) ? rnd_range(1, vlmax) : vlmax;
      longint unsigned va = VA_DATA + 64'h2_0000 + 64'(round * 256);
      string where = $sformatf("round %0d: %s v%0d, v8, v%0d at SEW %0d vl %0d%s", round, name, vd,
                               vs1, sew, length, string'(masked ? " masked" : ""));
      if (sew == 64 && name == "vfwredusum") name = "vfredusum";
      u_issue.mode = MODE_B2B;
      u_issue.frm = 3'(rnd_range(0, 4));
      vsetvli(sew, 3, length);
      if (masked) op_vv("vmflt", 0, 16, 24);
      op_vv("vfdiv", 8, 16, 24);
      red(name, vd, 8, vs1, !masked);
      if (round % 2 == 0) begin
        // younger writers of vs2 and v0 first, then the readers of vd
        fma_vv(OP_FMACC, 8, 16, 24);
        if (masked && vd != 0) op_vv("vmfle", 0, 24, 16);
        red("vfredosum", 4, 16, vd);
        u_issue.issue(enc_vsr(1, vd, X_BASE), va);
      end else begin
        red("vfredosum", 4, 16, vd);
        u_issue.issue(enc_vsr(1, vd, X_BASE), va);
        fma_vv(OP_FMACC, 8, 16, 24);
        if (masked && vd != 0) op_vv("vmfle", 0, 24, 16);
      end
      // a younger writer of vs1 where vs1 lies outside vs2
      if (vs1 < 8 || vs1 > 15) u_issue.issue(enc_vlr(1, 64, vs1, X_BASE), VA_INIT + 64'(vs1 * VLENB));
      // an illegal reduction (vs2 not aligned) behind them, so entry closes for a trap
      if (round % 6 == 1) red("vfredusum", 5, 9, 1);
      u_issue.frm = FRM_RNE;
      if (round % 3 == 2) begin
        wait_drained();
        check_flags(where);
        dump_and_check(where);
      end
    end

    // a load into vs2 faults at element 40, is resumed from vstart 40 after the trap, and the
    // reduction follows it at once
    begin
      longint unsigned page = VA_DATA + 64'(52 * 4096);
      longint unsigned base = page - 64'(40 * 8);
      u_issue.mode = MODE_STEP;
      unmap_4k(page);
      vsetvli(64, 3, -1);
      vle(64, 8, base);
      expect_response("vle64 into the reduction source", RESP_FAULT, 40, page);
      wait_drained();
      u_mmu.flush();
      map_4k(page, data_pa(52));
      u_issue.mode = MODE_B2B;
      csr_write_vstart(40);
      vle(64, 8, base);
      red("vfredosum", 1, 8, 2);
      red("vredxor", 0, 8, 0, 0);
      fma_vv(OP_FMACC, 8, 16, 24);
      u_issue.issue(enc_vsr(1, 1, X_BASE), VA_DATA + 64'h2_3000);
      wait_drained();
      u_issue.mode = MODE_STEP;
      check_flags("reduction behind a resumed load");
      dump_and_check("reduction behind a resumed load");
    end
    bus_quiet();
  endtask

  // Reset while an ordered sum at LMUL 8 holds its sources against a younger writer, then an
  // instruction in the first cycle after reset and the same hazard again
  task automatic test_rev_red_reset();
    int waited = 0;
    longint rise;
    init_registers();
    bus_quiet();
    u_issue.mode = MODE_B2B;
    vsetvli(64, 3, -1);
    op_vv("vfdiv", 8, 16, 24);
    red("vfredosum", 1, 8, 2);
    fma_vv(OP_FMACC, 8, 16, 24);
    red("vfredusum", 3, 16, 1);
    repeat (60) @(negedge clk);
    while ((u_issue.requests_done != u_issue.requests_posted || u_axi.reads_pending() > 0 ||
            u_axi.writes_pending() > 0) && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (drained) tb_error("rev_red_reset: drained before the reset, the case is not reached");
    rst_n = 0;
    u_issue.issue_valid = 0;
    repeat (3) @(negedge clk);
    u_issue.reset_state();
    u_mmu.reset_state();
    ev_ref_model_pkg::reset_state();
    u_issue.fflags_seen = 0;
    u_issue.vxsat_seen = 0;
    ev_ref_model_pkg::clear_flags();
    u_issue.mode = MODE_STEP;
    u_issue.offer_in_reset = 1;
    rise = longint'(cycle);
    fork
      u_issue.issue(enc_vsetvli(X_RD, X_AVL, vtypei(64, 3, 0, 0)), 64'd64);
      rst_n = 1;
    join
    u_issue.offer_in_reset = 0;
    if (u_issue.last_accept_cycle != rise)
      tb_error($sformatf("rev_red_reset: instruction offered in the first cycle after reset taken %0d cycles later",
                         u_issue.last_accept_cycle - rise));
    init_registers();
    u_issue.mode = MODE_B2B;
    vsetvli(64, 3, -1);
    op_vv("vfdiv", 8, 16, 24);
    red("vfredosum", 1, 8, 2);
    fma_vv(OP_FMACC, 8, 16, 24);
    red("vfredusum", 3, 16, 1);
    u_issue.issue(enc_vsr(1, 1, X_BASE), VA_DATA + 64'h2_4000);
    wait_drained();
    u_issue.mode = MODE_STEP;
    check_flags("after reset");
  endtask

  // Indexed accesses whose index group comes from an older vdivu (the long integer divide) and
  // is overwritten right behind them, whose store data comes from an older FMA chain and is
  // overwritten right behind, and whose gathered data is read at once. SEW 64, LMUL 4, 32
  // elements; index EEW 64, 32 and 16.
  task automatic test_rev_idx_window();
    longint unsigned base = VA_DATA + 64'(8 * 4096);
    init_registers();
    bus_noisy();
    u_axi.latency_min = 20;
    u_axi.latency_max = 40;
    for (int round = 0; round < 12; round++) begin
      int ieew = 64 >> (round % 3);
      int icode = (ieew == 64) ? 2 : (ieew == 32) ? 1 : 0;
      bit masked = (round % 4) >= 2;
      bit ordered = round[0];
      logic [63:0] raw[$];
      string where = $sformatf("round %0d: index EEW %0d%s%s", round, ieew,
                               string'(ordered ? " ordered" : " unordered"),
                               string'(masked ? " masked" : ""));
      // byte offsets times 7; the divide makes the offsets, a few repeat
      raw.delete();
      for (int i = 0; i < 32; i++) begin
        int offset = ((i * 13 + round) % 32) * 8;
        if (i % 8 == 7) offset = ((i * 13 + round - 13) % 32) * 8;
        raw.push_back(64'(offset * 7));
      end
      u_issue.mode = MODE_STEP;
      vsetvli(ieew, icode, 32);
      set_group(12, 4 * ieew / 64, ieew, raw);
      wait_drained();
      u_issue.mode = MODE_B2B;
      u_issue.frm = 3'(rnd_range(0, 4));

      // producers: the long divide of the index, the FMA chain of the store data, the mask
      op_vx("vdivu", 16, 12, 64'd7);
      vsetvli(64, 2, 32);
      fma_vv(OP_FMUL, 8, 4, 20);
      fma_vf(OP_FMACC, 8, 64'h3FF8_0000_0000_0000, 20);
      fma_vv(OP_FMACC, 8, 20, 4);
      if (masked) op_vv("vmflt", 0, 4, 20);

      // the gather and the scatter read the divide's index
      u_issue.issue(enc_indexed(0, ordered, ieew, 24, 16, 1, !masked), base);
      u_issue.wait_response(u_issue.accepted - 1);
      tb_info($sformatf("%s: gather behind the divide of its index answered %0d cycles after acceptance",
                        where, u_issue.last_answer_latency));
      u_issue.issue(enc_indexed(1, !ordered, ieew, 8, 16, 1, !masked), base + 64'h4000);

      // younger writers of the index, the store data and v0, then the readers of the gather
      vsetvli(ieew, icode, 32);
      op_vx("vadd", 16, 12, 64'd8);
      vsetvli(64, 2, 32);
      fma_vv(OP_FMACC, 8, 4, 4);
      if (masked) op_vv("vmfle", 0, 20, 4);
      fma_vv(OP_FADD, 28, 24, 24);
      vse(64, 24, base + 64'h8000 + 64'(round * 256));
      // a second scatter through the new index
      u_issue.issue(enc_indexed(1, 1, ieew, 24, 16), base + 64'h1_0000);
      // gathers whose data group overlaps the index group as RVV allows: equal widths on the
      // same group, and a narrower group at the lowest register of the index group
      if (ieew == 64) begin
        vsetvli(64, 2, 32);
        op_vx("vdivu", 16, 12, 64'd7);
        u_issue.issue(enc_indexed(0, ordered, 64, 16, 16), base);
        op_vx("vdivu", 16, 12, 64'd7);
        vsetvli(32, 1, 32);
        u_issue.issue(enc_indexed(0, !ordered, 64, 16, 16), base + 64'h100);
        vsetvli(64, 2, 32);
      end
      u_issue.frm = FRM_RNE;
      if (round % 3 == 2) begin
        wait_drained();
        check_flags(where);
        dump_and_check(where);
        compare_memory_now(where);
      end
    end
    u_issue.mode = MODE_STEP;
    bus_quiet();
    rev_choice_self_check();
    rev_idx_resume();
  endtask

  // The check of an unordered store on one address must refuse an element put together from the
  // bytes of two candidates. One span is mixed on the bus, checked and put back.
  function automatic void rev_choice_self_check();
    bit tried = 0;
    foreach (choice_pas[id]) begin
      int span = choice_pas[id].size();
      int count = choice_values[id].size() / span;
      byte unsigned mixed[$];
      byte unsigned saved[$];
      bit distinct = 1;
      int k = 0;
      if (tried || count < 2 || !choice_whole(id)) continue;
      // candidate 0 with the first byte in which candidate 1 differs
      while (k < span && choice_values[id][k] == choice_values[id][span+k]) k++;
      if (k == span) continue;
      mixed.delete();
      for (int j = 0; j < span; j++)
      mixed.push_back((j == k) ? choice_values[id][span+j] : choice_values[id][j]);
      for (int c = 0; c < count; c++) begin
        bit same = 1;
        for (int j = 0; j < span; j++) if (mixed[j] != choice_values[id][c*span+j]) same = 0;
        if (same) distinct = 0;
      end
      if (!distinct) continue;
      saved.delete();
      foreach (choice_pas[id][j]) saved.push_back(bus_read(choice_pas[id][j]));
      foreach (choice_pas[id][j]) bus_mem[choice_pas[id][j]] = mixed[j];
      if (bus_byte_allowed(choice_pas[id][k], mixed[k]))
        tb_error("rev_idx_window: the unordered store check accepts an element mixed from two");
      foreach (choice_pas[id][j]) bus_mem[choice_pas[id][j]] = saved[j];
      tried = 1;
    end
    if (!tried) tb_error("rev_idx_window: no unordered store on one address left a choice to check");
  endfunction

  // An indexed access faults at element k, the trap handler fixes the index through the divide
  // and resumes from vstart k, for each kind of indexed access
  task automatic rev_idx_resume();
    longint unsigned hole = VA_DATA + 64'(50 * 4096);
    longint unsigned base = hole - 64'h1000;
    unmap_4k(hole);
    for (int kind = 0; kind < 4; kind++) begin
      bit store = kind >= 2;
      bit ordered = kind[0];
      int at = 5 + 7 * kind;
      logic [63:0] raw[$];
      string where = $sformatf("%s %s faulting at element %0d",
                               string'(ordered ? "ordered" : "unordered"),
                               string'(store ? "scatter" : "gather"), at);
      u_issue.mode = MODE_STEP;
      raw.delete();
      for (int i = 0; i < 32; i++) raw.push_back(64'(((i * 5) % 32) * 8 * 7));
      raw[at] = 64'((4096 + 16) * 7);
      vsetvli(64, 2, 32);
      set_group(12, 4, 64, raw);
      op_vx("vdivu", 16, 12, 64'd7);
      u_issue.issue(enc_indexed(store, ordered, 64, store ? 8 : 24, 16), base);
      expect_response(where, RESP_FAULT, 64'(at), hole + 64'd16);
      // the handler: vstart to 0, a new index through the divide, vstart back to k
      u_issue.mode = MODE_B2B;
      csr_write_vstart(0);
      raw[at] = 64'(8 * 7);
      set_group(12, 4, 64, raw);
      op_vx("vdivu", 16, 12, 64'd7);
      csr_write_vstart(at);
      u_issue.issue(enc_indexed(store, ordered, 64, store ? 8 : 24, 16), base);
      fma_vv(OP_FADD, 28, 24, 24);
      wait_drained();
      check_flags(where);
      dump_and_check(where);
      compare_memory_now(where);
    end
    map_4k(hole, data_pa(50));
  endtask

  // Back-to-back compares at LMUL 1 and 1/2 into one and into different mask registers. The rate
  // is printed, because the specification gives no figure. Then compares into v0 and v1 with
  // masked FMAs that read v0 between them, loads and stores beside them, under backpressure.
  int rev_compares = 0;

  task automatic rev_compare(input int k, input int vd, input bit vm = 1);
    case (k % 3)
      0: op_vv("vmfeq", vd, 8 + k % 4, 16 + k % 5, vm);
      1: op_vx("vmslt", vd, 9 + k % 3, 64'(k) - 3, vm);
      default: op_vv("vmadc", vd, 10 + k % 2, 17 + k % 3, vm);
    endcase
    rev_compares++;
  endtask

  task automatic test_rev_compare_rate();
    int lcodes[3] = '{0, 7, 0};
    int sews[3] = '{32, 32, 16};
    init_registers();
    bus_quiet();
    for (int shape = 0; shape < 3; shape++) begin
      for (int same = 0; same < 2; same++) begin
        int count = 48;
        int first;
        real rate;
        vsetvli(sews[shape], lcodes[shape], -1);
        review_log_start();
        u_issue.mode = MODE_B2B;
        for (int k = 0; k < count; k++) rev_compare(k, same ? 1 : 1 + k % 6);
        review_log_stop();
        u_issue.mode = MODE_STEP;
        first = u_issue.accept_cycles[0];
        rate = real'(count) / real'(longint'(cycle) - longint'(first));
        tb_info($sformatf("compare rate: %0d compares at SEW %0d %s into %s, %.3f per cycle from the first acceptance to drained",
                          count, sews[shape], lmul_name(lcodes[shape]),
                          string'(same ? "one mask register" : "six mask registers"), rate));
        dump_and_check($sformatf("compares at SEW %0d %s, %s", sews[shape], lmul_name(lcodes[shape]),
                                 string'(same ? "one destination" : "six destinations")));
      end
    end

    // mixed with masked FMAs on v0, loads and stores, under AXI and response backpressure
    bus_noisy();
    for (int round = 0; round < 8; round++) begin
      int sew = (round % 3 == 2) ? 64 : (round % 3 == 1) ? 16 : 32;
      int lcode = (sew == 64 || round % 2 == 0) ? 0 : 7;
      longint unsigned va = VA_DATA + 64'h3_0000 + 64'(round * 512);
      int first;
      int compares_before = rev_compares;
      string where = $sformatf("mixed compares, SEW %0d %s", sew, lmul_name(lcode));
      vsetvli(sew, lcode, -1);
      review_log_start();
      u_issue.mode = MODE_B2B;
      u_issue.frm = 3'(rnd_range(0, 4));
      vle(sew, 24, va);
      rev_compare(0, 0);
      fma_vv(OP_FMACC, 4, 8, 16, 0);
      rev_compare(1, 0, 0);
      rev_compare(2, 0, 0);
      fma_vf(OP_FMACC, 5, rnd_scalar(sew), 9, 0);
      rev_compare(3, 1);
      rev_compare(4, 1);
      vse(8, 1, va + 64'h100);
      rev_compare(5, 2, 0);
      fma_vv(OP_FMACC, 6, 8, 16, 0);
      vle(sew, 25, va + 64'h80);
      rev_compare(6, 0);
      rev_compare(7, 3);
      rev_compare(8, 0, 0);
      fma_vv(OP_FMSAC, 7, 9, 17, 0);
      vse(sew, 7, va + 64'h180);
      review_log_stop();
      u_issue.mode = MODE_STEP;
      u_issue.frm = FRM_RNE;
      first = u_issue.accept_cycles[0];
      tb_info($sformatf("compare rate: %s under backpressure, %0d compares among 17 instructions in %0d cycles",
                        where, rev_compares - compares_before, longint'(cycle) - longint'(first)));
      check_flags(where);
      dump_and_check(where);
    end
    bus_quiet();
  endtask

  // A scalar result behind a long divide and three younger instructions: entry stays open for
  // the three, closes for the fourth until the value leaves, and every younger answer, the
  // load's no-fault answer included, comes after the value
  task automatic test_rev_pending_value();
    string scalars[4] = '{"vmv.x.s", "vfmv.f.s", "vcpop", "vfirst"};
    init_registers();
    bus_quiet();
    for (int round = 0; round < 8; round++) begin
      string name = scalars[round%4];
      bit pressure = round >= 4;
      int accepts[$];
      longint value_cycle;
      string where = $sformatf("%s behind vfdiv and vfsqrt%s", name,
                               string'(pressure ? ", response backpressure" : ""));
      u_issue.mode = MODE_STEP;
      vsetvli(64, 3, -1);
      if (pressure) u_issue.resp_ready_pct = 40;
      review_log_start();
      u_issue.mode = MODE_B2B;
      op_vv("vfdiv", 8, 16, 24);
      op_v("vfsqrt", 16, 8);
      op_v(name, X_RD, 16);
      vsetvli(64, 0, (round % 3 == 1) ? 0 : 7);
      vle(64, 2, VA_DATA + 64'h5000 + 64'(round * 64));
      fma_vv(OP_FADD, 3, 2, 4);
      u_issue.issue(enc_csrr(X_RD, CSR_VL));
      review_log_stop();
      u_issue.mode = MODE_STEP;
      u_issue.resp_ready_pct = 100;
      check_flags(where);
      accepts = u_issue.accept_cycles;
      // vfdiv, vfsqrt, the scalar, three younger instructions and the fourth
      if (accepts.size() != 7 || review_resp_log.size() != 7) begin
        tb_error($sformatf("%s: %0d acceptances and %0d responses logged, expected 7 each", where,
                           accepts.size(), review_resp_log.size()));
        continue;
      end
      value_cycle = review_resp_log[2].cycle;
      tb_info($sformatf("%s: value %0d cycles after acceptance, the younger load answered %0d cycles after its acceptance, the fourth younger instruction accepted %0d cycles after the value",
                        where, value_cycle - accepts[2], review_resp_log[4].cycle - accepts[4],
                        longint'(accepts[6]) - value_cycle));
      if (review_resp_log[2].kind != RESP_VALUE)
        tb_error($sformatf("%s: response 2 is kind %0d, not the value", where,
                           review_resp_log[2].kind));
      for (int k = 3; k < 7; k++)
      if (review_resp_log[k].cycle <= value_cycle)
        tb_error($sformatf("%s: younger response %0d left in cycle %0d, not after the value (cycle %0d)",
                           where, k, review_resp_log[k].cycle, value_cycle));
      // Under response backpressure the older answers can fill the queue as well, so entry
      // timing is checked with the core always ready only.
      if (pressure) continue;
      if (value_cycle - accepts[2] < 20) begin
        tb_error($sformatf("%s: the value came %0d cycles after acceptance, too early to reach the case",
                           where, value_cycle - accepts[2]));
        continue;
      end
      if (accepts[5] >= value_cycle)
        tb_error($sformatf("%s: the third younger instruction was accepted %0d cycles after the value, entry must not wait for it",
                           where, longint'(accepts[5]) - value_cycle));
      if (accepts[6] <= value_cycle)
        tb_error($sformatf("%s: the fourth younger instruction was accepted %0d cycles before the value left, with the response queue full",
                           where, value_cycle - longint'(accepts[6])));
    end
    dump_and_check("pending values");
  endtask

  // One random divide, compare or reduction for the review stream; destinations stay below the
  // index group
  string rev_divides[7] = '{"vfdiv", "vfrdiv", "vfsqrt", "vdiv", "vdivu", "vrem", "vremu"};
  string rev_cmps[11] = '{"vmfeq", "vmfne", "vmflt", "vmfle", "vmfgt", "vmseq", "vmslt",
                          "vmsltu", "vmsle", "vmadc", "vmsbc"};

  task automatic rev_random_op(input int what);
    int l8 = ev_ref_model_pkg::vill() ? 8 : ev_ref_model_pkg::lmul8();
    int s = ev_ref_model_pkg::sew();
    bit vm = !rnd_pct(30);
    string name;
    string forms[$];
    string form;
    int vd;
    int vs2 = rnd_group(l8, 0, 31);
    int vs1 = rnd_group(l8, 0, 31);
    if (what == 0) begin
      name = rnd_pct(55) ? red_fp_names[rnd_range(0, red_fp_names.size() - 1)] :
          red_int_names[rnd_range(0, red_int_names.size() - 1)];
      u_issue.frm = rnd_frm();
      red(name, rnd_range(0, 23), vs2, rnd_range(0, 31), vm);
      u_issue.frm = FRM_RNE;
      return;
    end
    if (what == 1) begin
      name = rev_divides[rnd_range(0, 6)];
      vd = rnd_group(l8, 0, 23);
      if (!vm && vd == 0) vd = rnd_group(l8, 8, 23);
    end else begin
      name = rev_cmps[rnd_range(0, 10)];
      vd = rnd_range(0, 23);
      if (rnd_pct(30) && vs2 < INDEX_GROUP) vd = vs2;
      if (name inside {"vmadc", "vmsbc"} && rnd_pct(40)) vm = 0;
    end
    u_issue.frm = rnd_frm();
    if (name == "vfsqrt") begin
      op_v(name, vd, vs2, vm);
      u_issue.frm = FRM_RNE;
      return;
    end
    for (int k = 0; k < 3; k++) begin
      string f = k == 0 ? "vv" : k == 1 ? "vx" : "vf";
      if (has_form(name, f)) forms.push_back(f);
    end
    form = forms[rnd_range(0, forms.size() - 1)];
    case (form)
      "vv": op_vv(name, vd, vs2, vs1, vm);
      "vx": op_vx(name, vd, vs2, rnd_x(s), vm);
      default: op_vf(name, vd, vs2, rnd_scalar(s < 16 ? 16 : s), vm);
    endcase
    u_issue.frm = FRM_RNE;
  endtask

  // Random stream of reductions, divides, indexed and segment accesses, compares and FMAs
  task automatic random_review(input int count, input issue_mode_e mode);
    bus_noisy();
    inject_page_faults();
    u_axi.err_windows.push_back('{data_pa(40), data_pa(40) + 64'h100, 2'b10});
    expect_bus_error = 1;
    init_registers();
    load_random_indices();
    u_issue.mode = mode;
    skip_unknown_start();
    vsetvli(32, 1, -1);
    for (int n = 0; n < count; n++) begin
      int p = rnd_range(0, 99);
      if (ev_ref_model_pkg::vill() && p < 60) random_vset();
      else if (p < 8) random_vset();
      else if (p < 22) rev_random_op(0);
      else if (p < 32) rev_random_op(1);
      else if (p < 52) random_segidx();
      else if (p < 64) rev_random_op(2);
      else if (p < 82) random_fma(0, INDEX_GROUP - 1);
      else if (p < 92) random_mem(0, INDEX_GROUP - 1);
      else if (p < 96) csr_write_vstart(rnd_range(0, ev_ref_model_pkg::vl));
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
    skip_unknown_stop("random review");
  endtask

  // The answer of the illegal instruction the trap was taken for
  function automatic void expect_illegal(string where, logic [31:0] insn);
    resp_t r = u_issue.last_resp;
    if (r.kind != RESP_ILLEGAL || r.cause != 4'd2 || r.tval != 64'(insn))
      tb_error($sformatf("%s: expected ILLEGAL cause=2 tval=0x%0h, seen %s", where, insn,
                         resp_str(r)));
  endfunction

  // A vsetvli offered from the cycle after an illegal instruction is accepted until the trap is
  // taken. The handler must then read the vtype, vl and vstart of the illegal instruction. The
  // last round sets vstart 5 first, because a vsetvli let in would clear it.
  task automatic test_rev_vset_illegal();
    int delays[4] = '{0, 6, 20, 3};
    int ready_pcts[4] = '{100, 100, 100, 30};
    init_registers();
    bus_quiet();
    for (int round = 0; round < 4; round++) begin
      logic [31:0] illegal = enc_fma_vv(OP_FMACC, 0, 4, 5, 0);
      int start = (round == 3) ? 5 : 0;
      bit accepted;
      longint accept_cycle;
      logic [63:0] vtype_read;
      logic [63:0] vl_read;
      logic [63:0] vstart_read;
      string where = $sformatf("round %0d, trap delay up to %0d, response ready %0d%%", round,
                               delays[round], ready_pcts[round]);
      u_issue.mode = MODE_B2B;
      u_issue.trap_delay_max = delays[round];
      u_issue.resp_ready_pct = ready_pcts[round];
      vsetvli(64, 0, 8, 0, 0);
      if (start != 0) csr_write_vstart(start);

      // the vsetvli goes on the port in the cycle after the illegal instruction is taken
      u_issue.no_gap = 1;
      u_issue.issue(illegal);
      accept_cycle = u_issue.last_accept_cycle;
      u_issue.offer_until_trap(enc_vsetvli(X_RD, X_AVL, vtypei(32, 2, 0, 0)), 64'd17, 0,
                               accepted);
      u_issue.no_gap = 0;
      if (accepted) tb_error($sformatf("%s: the vsetvli was accepted before the trap", where));
      expect_illegal(where, illegal);
      tb_info($sformatf("%s: vsetvli offered until the trap, %0d cycles after the illegal instruction was accepted",
                        where, longint'(cycle) - accept_cycle));

      // e64, m1, tu, mu
      u_issue.resp_ready_pct = 100;
      csr_read(CSR_VTYPE, vtype_read);
      csr_read(CSR_VL, vl_read);
      csr_read(CSR_VSTART, vstart_read);
      if (vtype_read != 64'h18 || vl_read != 64'd8 || vstart_read != 64'(start))
        tb_error($sformatf("%s: vtype 0x%0h, vl %0d, vstart %0d read after the trap, expected 0x18, 8, %0d",
                           where, vtype_read, vl_read, vstart_read, start));
    end
    u_issue.trap_delay_max = 2;
    u_issue.mode = MODE_STEP;
  endtask

  // An illegal instruction right behind a vfdiv at LMUL 8, and a vadd that rewrites the divide's
  // vs2 offered from the next cycle until the trap. The vadd must stay out, and once the divide
  // has finished only its destination group may have changed.
  task automatic test_rev_illegal_divide();
    int delays[3] = '{0, 8, 40};
    init_registers();
    bus_quiet();
    vsetvli(64, 3, -1);
    for (int round = 0; round < 3; round++) begin
      logic [31:0] illegal = enc_fma_vv(OP_FMACC, 9, 16, 24, 1);
      logic [31:0] younger = enc_op("vadd", "vi", 16, 1, 24);
      logic [63:0] dividends[$];
      logic [63:0] divisors[$];
      byte unsigned original[32][VLENB];
      bit known[32][VLENB];
      bit accepted;
      longint accept_cycle;
      int mismatches = 0;
      string where = $sformatf("round %0d, trap delay up to %0d", round, delays[round]);

      // normal operands and divisors that are not powers of two, so every word iterates
      for (int i = 0; i < 64; i++) begin
        dividends.push_back($realtobits(real'(i + 2) * (1.25 + real'(round))));
        divisors.push_back($realtobits(3.0 + 2.0 * real'(i % 5)));
      end
      u_issue.mode = MODE_STEP;
      set_group(16, 8, 64, dividends);
      set_group(24, 8, 64, divisors);
      wait_drained();
      original = ev_ref_model_pkg::vrf;
      known = ev_ref_model_pkg::vrf_known;

      u_issue.mode = MODE_B2B;
      u_issue.trap_delay_max = delays[round];
      op_vv("vfdiv", 8, 16, 24);
      u_issue.no_gap = 1;
      u_issue.issue(illegal);
      accept_cycle = u_issue.last_accept_cycle;
      u_issue.offer_until_trap(younger, 0, 0, accepted);
      u_issue.no_gap = 0;
      if (accepted) tb_error($sformatf("%s: the vadd was accepted before the trap", where));
      if (drained)
        tb_error($sformatf("%s: the vfdiv had finished by the trap, the case is not reached",
                           where));
      expect_illegal(where, illegal);
      tb_info($sformatf("%s: vadd offered until the trap, %0d cycles after the illegal instruction was accepted",
                        where, longint'(cycle) - accept_cycle));

      // the dump is compared with the model, and every register outside v8-v15 with its
      // contents before the divide
      u_issue.mode = MODE_STEP;
      wait_drained();
      dump_and_check(where);
      for (int r = 0; r < 32; r++) begin
        if (r >= 8 && r < 16) continue;
        for (int b = 0; b < VLENB; b++) begin
          byte unsigned seen = bus_read(PA_DUMP + 64'(r * VLENB + b));
          if (known[r][b] && seen != original[r][b]) begin
            if (mismatches < 4)
              tb_error($sformatf("%s: v%0d byte %0d changed from 0x%02h to 0x%02h", where, r, b,
                                 original[r][b], seen));
            mismatches++;
          end
        end
      end
      if (mismatches > 4)
        tb_error($sformatf("%s: %0d bytes outside v8-v15 changed", where, mismatches));
    end
    u_issue.trap_delay_max = 2;
  endtask

  // Flag updates as they arrive, while a test logs them
  longint rev_flag_cycle = -1;
  logic [4:0] rev_flag_bits = 0;

  always @(posedge clk) begin
    if (rst_n && fflags_valid && fflags != 0) begin
      rev_flag_cycle = longint'(cycle);
      rev_flag_bits = fflags;
    end
  end

  // A vfdiv at LMUL 8 divides 1.0 by +0 in one element and every other quotient is exact, so it
  // raises DZ alone. The core waits for drained_o, reads the flags and clears them, and sends a
  // vfdiv that raises nothing (x / x). DZ must have arrived by drained_o and nothing after the
  // clear.
  task automatic test_rev_flags_divide();
    int zero_elements[2] = '{63, 0};
    init_registers();
    bus_quiet();
    vsetvli(64, 3, -1);
    for (int round = 0; round < 2; round++) begin
      int zero = zero_elements[round];
      logic [63:0] dividends[$];
      logic [63:0] divisors[$];
      string where = $sformatf("1.0 / +0 in element %0d", zero);
      for (int i = 0; i < 64; i++) begin
        dividends.push_back((i == zero) ? $realtobits(1.0) : $realtobits(3.0 * real'(i + 1)));
        divisors.push_back((i == zero) ? 64'h0 : $realtobits(3.0));
      end
      u_issue.mode = MODE_STEP;
      set_group(16, 8, 64, dividends);
      set_group(24, 8, 64, divisors);
      clear_flags_after_drained();

      u_issue.mode = MODE_B2B;
      op_vv("vfdiv", 8, 16, 24);
      rev_flag_cycle = -1;
      wait_drained();
      check_flags({where, ", before the clear"});
      if (u_issue.fflags_seen != 5'b01000)
        tb_error($sformatf("%s: fflags 0x%02h by drained, expected DZ alone (0x08)", where,
                           u_issue.fflags_seen));
      tb_info($sformatf("%s: last flag update 0x%02h in cycle %0d, drained seen in cycle %0d",
                        where, rev_flag_bits, rev_flag_cycle, cycle));

      clear_flags_after_drained();
      rev_flag_cycle = -1;
      op_vv("vfdiv", 8, 16, 16);
      wait_drained();
      check_flags({where, ", after the clear"});
      if (u_issue.fflags_seen != 0 || rev_flag_cycle >= 0)
        tb_error($sformatf("%s: fflags 0x%02h after the clear, the last update 0x%02h in cycle %0d",
                           where, u_issue.fflags_seen, rev_flag_bits, rev_flag_cycle));
      dump_and_check(where);
    end
    u_issue.mode = MODE_STEP;
  endtask
