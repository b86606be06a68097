// Stress of the shared register write ports: load data, ev_perm, ev_red and the divide results
// landing in the same banks and cycles as each other and as the lanes' own results

  // Register roles: v0 mask, v1 to v3 mask operands, v4 to v7 small destinations, v8 group load
  // destinations, v16 group permutation and divide destinations, v24 group FP sources with the
  // index table in v28 to v31
  localparam int WR_LOAD_VD = 8;
  localparam int WR_PERM_VD = 16;
  localparam int WR_SRC = 24;
  localparam int WR_INDEX = 28;
  localparam longint unsigned WR_AREA = VA_DATA + 64'(16 * 4096);

  string wr_perm_names[$] = '{"vslideup", "vslidedown", "vrgather", "vcompress", "vslide1up",
                              "vslide1down", "vmand", "vmxor", "vmorn", "vcpop", "vfirst",
                              "vmseq", "vmslt", "vmsltu", "vmfle", "viota", "vid", "vmv.s.x",
                              "vmvnr", "vrgatherei16", "vmsbf", "vmadc"};
  string wr_red_names[$] = '{"vredsum", "vredmaxu", "vredxor", "vwredsum", "vfredusum",
                             "vfredosum", "vfredmax", "vfwredusum", "vfwredosum"};
  string wr_div_names[$] = '{"vfdiv", "vfsqrt", "vfrdiv", "vdivu", "vrem"};

  // Index table in v28 to v31: 64-bit words below 2^13, so that an index of any EEW stays
  // inside the 64 data pages from WR_AREA
  task automatic wr_load_indices();
    longint unsigned area = VA_INIT + 64'h3000;
    for (int k = 0; k < 4 * VLENB / 8; k++)
    preload_elem(area + 64'(8 * k), 8, rnd_pct(25) ? 64'(8 * rnd_range(0, 7)) :
                 64'(rnd_range(0, 8191)));
    u_issue.issue(enc_vlr(4, 64, WR_INDEX, X_BASE), area);
  endtask

  function automatic longint unsigned wr_base();
    return WR_AREA + 64'(rnd_range(0, 12000));
  endfunction

  // Group size in registers of an EMUL in eighths
  function automatic int wr_regs(int emul8);
    return (emul8 < 8) ? 1 : emul8 / 8;
  endfunction

  // One load into the v8 group: unit-stride, strided, indexed (ordered or not), segment,
  // strided segment, fault-only-first or whole register; kind -1 draws one
  task automatic wr_load(input int kind = -1, input int vd = WR_LOAD_VD);
    int l8 = ev_ref_model_pkg::lmul8();
    int s = ev_ref_model_pkg::sew();
    int regs = wr_regs(l8);
    bit vm = !rnd_pct(30);
    int eb = s / 8;
    int nf;
    int ieew;
    if (kind < 0) kind = rnd_range(0, 7);
    if (ev_ref_model_pkg::vill()) kind = 7;
    if (!vm && vd == 0) vd = WR_LOAD_VD;
    case (kind)
      0: vle(s, vd, wr_base(), vm);
      1: begin
        longint signed strides[6] = '{0, 1, 2, -1, 3, 9};
        vlse(s, vd, wr_base(), strides[rnd_range(0, 5)] * longint'(eb) + longint'(rnd_pct(20)),
             vm);
      end
      2, 3: begin
        // the index EMUL must stay inside v28 to v31
        ieew = 8 << rnd_range(0, 3);
        while (ieew > 8 && ieew * l8 / s > 32) ieew /= 2;
        if (ieew * l8 / s > 32 || ieew * l8 / s < 1) vle(s, vd, wr_base(), vm);
        else u_issue.issue(enc_indexed(0, kind == 3, ieew, vd, WR_INDEX, 1, vm), wr_base());
      end
      4, 5: begin
        nf = 8 / regs;
        if (nf > 4) nf = 4;
        if (nf < 2) vle(s, vd, wr_base(), vm);
        else begin
          nf = rnd_range(2, nf);
          if (kind == 4) u_issue.issue(enc_segment(0, nf, s, vd, vm), wr_base());
          else
            u_issue.issue(enc_strided_segment(0, nf, s, vd, vm), wr_base(),
                          64'(nf * eb + 8 * rnd_range(0, 3)));
        end
      end
      6: vleff(s, vd, wr_base(), vm);
      default: u_issue.issue(enc_vlr(8, 8 << rnd_range(0, 3), WR_LOAD_VD, X_BASE), wr_base());
    endcase
  endtask

  // One permutation, mask, scalar-result or compare instruction; destinations in v4 to v7 for
  // mask results and in the v16 group for element results
  task automatic wr_perm(input string name, input int vd = WR_PERM_VD);
    int s = ev_ref_model_pkg::sew();
    int vl = int'(ev_ref_model_pkg::vl);
    bit vm = !rnd_pct(30);
    // mask results go to v0 a fifth of the time, so the v0 copies are written as well
    int md = rnd_pct(20) ? 0 : rnd_range(4, 7);
    case (name)
      "vslideup": op_vx(name, vd, WR_SRC, 64'(rnd_range(0, vl + 2)), vm);
      "vslidedown": op_vi(name, vd, rnd_pct(50) ? vd : WR_SRC, rnd_range(0, 31), vm);
      "vrgather": begin
        if (rnd_pct(50)) op_vv(name, vd, WR_SRC, WR_LOAD_VD, vm);
        else op_vx(name, vd, WR_SRC, 64'(rnd_range(0, vl)), vm);
      end
      "vrgatherei16": op_vv(name, vd, WR_SRC, WR_LOAD_VD, vm);
      "vcompress": op_vv(name, vd, WR_SRC, rnd_range(1, 3));
      "vslide1up": op_vx(name, vd, WR_SRC, rnd64(), vm);
      "vslide1down": op_vx(name, vd, WR_LOAD_VD, rnd64(), vm);
      "vmand", "vmxor", "vmorn": op_vv(name, md, rnd_range(0, 3), rnd_range(1, 7));
      "vcpop", "vfirst": op_v(name, X_RD, rnd_range(1, 7), vm);
      "vmseq", "vmslt", "vmsltu": begin
        if (rnd_pct(50)) op_vv(name, md, WR_SRC, WR_LOAD_VD, vm);
        else op_vx(name, md, WR_LOAD_VD, rnd_x(s), vm);
      end
      "vmfle": begin
        if (s == 8) op_vi("vmsne", md, WR_SRC, 0, vm);
        else op_vv(name, md, WR_SRC, WR_PERM_VD, vm);
      end
      "vmadc": op_vv(name, md, WR_LOAD_VD, WR_SRC, 0);
      "viota": op_v(name, vd, rnd_range(1, 3), vm);
      "vid": op_v(name, vd, 0, vm);
      "vmsbf": op_v(name, md, rnd_range(1, 3), vm);
      "vmv.s.x": op_vx(name, vd, 0, rnd64());
      default: begin
        int n = 1 << rnd_range(0, 3);
        issue_op(enc_op("vmvnr", "vi", (vd / n) * n, n - 1, n == 8 ? WR_LOAD_VD : WR_SRC),
                 "vmvnr");
      end
    endcase
  endtask

  task automatic wr_perm_any();
    wr_perm(wr_perm_names[rnd_range(0, wr_perm_names.size() - 1)]);
  endtask

  // One reduction into v4 to v7 over the v24 or v16 group
  task automatic wr_red(input string name, input int vs2 = -1);
    if (vs2 < 0) vs2 = rnd_pct(50) ? WR_SRC : WR_PERM_VD;
    u_issue.frm = 3'(rnd_range(0, 4));
    red(name, rnd_range(4, 7), vs2, rnd_range(4, 7), !rnd_pct(30));
    u_issue.frm = FRM_RNE;
  endtask

  task automatic wr_red_any();
    wr_red(wr_red_names[rnd_range(0, wr_red_names.size() - 1)]);
  endtask

  // One divide or square root into vd over the v24 group and vs1 in the v16 group
  task automatic wr_div(input string name, input int vd = WR_PERM_VD);
    bit vm = !rnd_pct(25);
    u_issue.frm = 3'(rnd_range(0, 4));
    if (name == "vfsqrt") op_v(name, vd, WR_SRC, vm);
    else if (name == "vfrdiv") op_vf(name, vd, WR_SRC, rnd_scalar(ev_ref_model_pkg::sew()), vm);
    else op_vv(name, vd, WR_SRC, WR_PERM_VD, vm);
    u_issue.frm = FRM_RNE;
  endtask

  // Bus timing of a round: quiet, the 40-cycle L2 latency, or random latency and backpressure
  function automatic void wr_bus(int how);
    bus_quiet();
    if (how == 1) begin
      u_axi.latency_min = 40;
      u_axi.latency_max = 40;
    end else if (how == 2) begin
      bus_noisy();
      u_axi.latency_min = 1;
      u_axi.latency_max = 60;
    end
  endfunction

  // Every legal SEW and LMUL pair, fractional ones included, with the tail and mask policy
  // taken from the pair's position
  task automatic wr_vtypes(output int sews[$], output int lcodes[$]);
    int codes[7] = '{5, 6, 7, 0, 1, 2, 3};
    sews.delete();
    lcodes.delete();
    for (int s = 0; s < 4; s++)
    foreach (codes[c]) if (lmul_eighths(codes[c]) * 64 >= (8 << s) * 8) begin
      sews.push_back(8 << s);
      lcodes.push_back(codes[c]);
    end
  endtask

  task automatic wr_set(input int sew, input int lcode, input int round);
    int vlmax = lmul_eighths(lcode) * VLEN / (8 * sew);
    vsetvli(sew, lcode, rnd_pct(30) ? vlmax : rnd_range(vlmax / 2, vlmax), round % 2 == 1,
            round % 4 >= 2);
  endtask

  task automatic wr_prologue();
    init_registers();
    wr_load_indices();
    set_mask(0, rnd_mask(60));
    set_mask(1, rnd_mask(40));
    set_mask(2, rnd_mask(70));
    set_mask(3, rnd_mask(20));
  endtask

  // Loads of every kind, each followed without a gap by a permutation, mask or compare
  // instruction that writes while the load data are still coming in
  task automatic test_wrport_load_perm();
    int sews[$];
    int lcodes[$];
    wr_prologue();
    wr_vtypes(sews, lcodes);
    u_issue.mode = MODE_B2B;
    foreach (sews[v]) begin
      wr_bus(v % 3);
      wr_set(sews[v], lcodes[v], v);
      for (int k = 0; k < 6; k++) begin
        wr_load(k + v % 2);
        wr_perm(wr_perm_names[(v * 6 + k) % wr_perm_names.size()]);
        wr_load();
        wr_perm_any();
      end
      // a destination group that the loads also write, so the two writers take turns
      wr_load(0);
      wr_perm("vslide1down", WR_LOAD_VD);
      wr_load(2);
      wr_perm("vslideup", WR_LOAD_VD);
      dump_and_check($sformatf("loads and permutations at SEW %0d %s", sews[v],
                               lmul_name(lcodes[v])));
    end
  endtask

  // Integer, unordered and ordered FP reductions that finish while loads and an FMA stream write
  task automatic test_wrport_red_load();
    int sews[$];
    int lcodes[$];
    wr_prologue();
    wr_vtypes(sews, lcodes);
    u_issue.mode = MODE_B2B;
    foreach (sews[v]) begin
      if (sews[v] == 8 && v % 2 == 0) continue;
      wr_bus(v % 3);
      wr_set(sews[v], lcodes[v], v);
      foreach (wr_red_names[r]) begin
        wr_load();
        wr_red(wr_red_names[r]);
        wr_load();
        if (sews[v] >= 16) fma_vv(OP_FMACC, WR_PERM_VD, WR_SRC, WR_PERM_VD);
        else op_vv("vadd", WR_PERM_VD, WR_SRC, WR_PERM_VD);
        wr_load();
      end
      dump_and_check($sformatf("reductions and loads at SEW %0d %s", sews[v],
                               lmul_name(lcodes[v])));
      check_flags($sformatf("reductions and loads at SEW %0d %s", sews[v], lmul_name(lcodes[v])));
    end
  endtask

  // Long divides whose results leave while loads, permutations, reductions, compares and FMAs
  // write. The divide is placed at its own LMUL and the writers behind it at LMUL 1 or below
  // outside its groups, so they run in its shadow.
  task automatic test_wrport_div();
    int div_lcodes[4] = '{3, 2, 0, 7};
    int fp_sews[3] = '{16, 32, 64};
    int round = 0;
    wr_prologue();
    u_issue.mode = MODE_B2B;
    foreach (fp_sews[f]) begin
      foreach (div_lcodes[d]) begin
        int sew = fp_sews[f];
        int lcode = div_lcodes[d];
        if (lmul_eighths(lcode) * 64 < sew * 8) continue;
        wr_bus(round % 3);
        wr_set(sew, lcode, round);
        wr_div(round % 2 == 0 ? "vfdiv" : "vfsqrt", (lcode == 3) ? WR_PERM_VD : WR_PERM_VD + 4);
        vsetvli(sew, (lcode == 7) ? 7 : 0, -1, round % 2 == 1, round % 4 >= 2);
        for (int k = 0; k < 6; k++) begin
          wr_load(k);
          wr_perm(wr_perm_names[(round * 6 + k) % wr_perm_names.size()], WR_LOAD_VD + 2);
          wr_red(wr_red_names[(round + k) % wr_red_names.size()], WR_SRC);
          fma_vv(OP_FMUL, WR_LOAD_VD + 3, WR_SRC, WR_SRC);
          if (lcode == 0 || lcode == 7) wr_div("vfrdiv", WR_PERM_VD + 1);
        end
        // a second divide of another format right behind the first
        wr_set(sew == 64 ? 32 : 64, 0, round);
        wr_div("vfdiv", WR_LOAD_VD + 6);
        wr_load(0);
        op_vv("vdivu", WR_LOAD_VD + 1, WR_SRC, WR_LOAD_VD, 1);
        dump_and_check($sformatf("divides at SEW %0d %s with writers behind", sew,
                                 lmul_name(lcode)));
        check_flags($sformatf("divides at SEW %0d %s", sew, lmul_name(lcode)));
        round++;
      end
    end
  endtask

  // A reset with divides, load data, a permutation, a reduction and a store in flight, and a
  // whole-register load in the first cycle after it. Each round resets at another depth.
  task automatic test_wrport_reset();
    int depths[5] = '{3, 17, 45, 120, 220};
    foreach (depths[r]) begin
      longint rise;
      bit rising = 0;
      wr_prologue();
      wr_bus(r % 3);
      u_issue.mode = MODE_B2B;
      // every element of the divide active and with a normal dividend, so it runs about 600
      // cycles and outlasts the deepest reset point
      vsetvli(64, 3, -1);
      op_vv("vfdiv", WR_PERM_VD, WR_PERM_VD, WR_SRC);
      vsetvli(32, 1, -1);
      wr_load(0, WR_LOAD_VD);
      wr_perm("vslideup", WR_LOAD_VD + 4);
      wr_load(2, WR_LOAD_VD + 2);
      wr_red("vfredosum", WR_SRC);
      vse(32, WR_LOAD_VD + 4, WR_AREA + 64'h8000);
      wr_load(4, WR_LOAD_VD);
      op_vv("vmseq", 5, WR_SRC, WR_LOAD_VD);
      // the issue model holds its next instruction while the reset is asserted
      repeat (depths[r]) @(negedge clk);
      if (drained) tb_error($sformatf("wrport_reset round %0d: unit drained before the reset", r));
      rst_n = 0;
      u_issue.issue_valid = 0;
      repeat (1 + r % 3) @(negedge clk);
      models_after_reset();
      bus_quiet();
      u_issue.mode = MODE_STEP;
      u_issue.offer_in_reset = 1;
      rise = longint'(cycle);
      fork
        u_issue.issue(enc_vlr(8, 64, WR_PERM_VD, X_BASE), VA_INIT);
        rst_n = 1;
      join
      u_issue.offer_in_reset = 0;
      if (u_issue.last_accept_cycle != rise)
        tb_error($sformatf("wrport_reset round %0d: load offered in the first cycle after reset taken %0d cycles later",
                           r, u_issue.last_accept_cycle - rise));
      wr_prologue();
      u_issue.mode = MODE_B2B;
      wr_set(16, 1, r);
      wr_div("vfsqrt", WR_PERM_VD);
      wr_load(3, WR_LOAD_VD);
      wr_perm("vrgather", WR_PERM_VD);
      wr_red("vfredusum");
      wr_load(5, WR_LOAD_VD);
      dump_and_check($sformatf("wrport_reset round %0d after the reset", r));
      check_flags($sformatf("wrport_reset round %0d", r));
      clear_flags_after_drained();
    end
  endtask

  // Stores from register bytes that are still undefined after the reset at the start, then
  // stores of known bytes over part of them. The model must take the overwritten bytes as known
  // again, so the final memory comparison and a scalar load check them.
  task automatic test_wild_overwrite();
    longint unsigned area = WR_AREA + 64'h2000;
    logic [63:0] words[$];
    logic [63:0] value = 0;
    int wild = 0;
    bus_quiet();
    u_issue.mode = MODE_B2B;
    vsetvli(64, 1, -1);
    // unknown bytes at 0x000 to 0x07F and, as two 32-bit fields, at 0x200 to 0x27F
    vse(64, 8, area);
    u_issue.issue(enc_segment(1, 2, 32, 12, 1), area + 64'h200);
    words.push_back(64'h0123_4567_89AB_CDEF);
    words.push_back(64'hFEDC_BA98_7654_3210);
    set_group(16, 2, 64, words);
    // known bytes at 0x040 to 0x0BF and 0x220 to 0x29F
    vse(64, 16, area + 64'h40);
    u_issue.issue(enc_segment(1, 2, 32, 16, 1), area + 64'h220);
    wait_drained();
    for (int b = 0; b < 1024; b++) begin
      logic [3:0] cause;
      longint unsigned pa = translate(area + 64'(b), 0, cause);
      bit known_store = (b >= 'h40 && b < 'hC0) || (b >= 'h220 && b < 'h2A0);
      bit wild_store = b < 'h80 || (b >= 'h200 && b < 'h280);
      if (ev_ref_model_pkg::wild_bytes.exists(pa)) wild++;
      if (known_store && ev_ref_model_pkg::wild_bytes.exists(pa))
        tb_error($sformatf("model: byte 0x%0h stored again from a known register is still wild",
                           pa));
      if (wild_store != ev_ref_model_pkg::wild_writes.exists(pa))
        tb_error($sformatf("model: byte 0x%0h %s an earlier store of an unknown byte", pa,
                           string'(wild_store ? "lost" : "gained")));
    end
    // 0x000 to 0x03F and 0x200 to 0x21F stay wild
    if (wild != 96) tb_error($sformatf("model: %0d wild bytes, expected 96", wild));
    compare_memory("wild_overwrite");
    u_issue.scalar_access(0, area + 64'h78, 8, value);
    u_issue.mode = MODE_STEP;
  endtask

  // Random streams weighted to the shared writers, every SEW and LMUL, both policies, masks,
  // vstart and random bus timing; +STEP_DUMPS runs the program in step mode with a dump after
  // every instruction, to find the first wrong write of a failing seed
  task automatic random_wrport(input int count, input issue_mode_e mode);
    bit step_dumps = $test$plusargs("STEP_DUMPS");
    if (step_dumps) mode = MODE_STEP;
    wr_prologue();
    u_issue.mode = mode;
    skip_unknown_start();
    vsetvli(32, 1, -1);
    for (int n = 0; n < count; n++) begin
      int p = rnd_range(0, 99);
      if (n % 60 == 0) wr_bus(rnd_range(0, 2));
      if (ev_ref_model_pkg::vill() && p < 70) random_vset();
      else if (p < 8) random_vset();
      else if (p < 38) wr_load(-1, rnd_pct(10) ? 0 : WR_LOAD_VD);
      else if (p < 56) wr_perm_any();
      else if (p < 66) wr_red_any();
      else if (p < 72) wr_div(wr_div_names[rnd_range(0, wr_div_names.size() - 1)],
                             rnd_pct(50) ? WR_PERM_VD : rnd_group(ev_ref_model_pkg::lmul8(), 8, 23));
      else if (p < 82) random_fma(4, 23, 20, 30);
      else if (p < 88) random_unit_op();
      else if (p < 94) random_mem(4, 23);
      else if (p < 97) csr_write_vstart(rnd_range(0, ev_ref_model_pkg::vl));
      else random_misc();
      if (mode == MODE_STEP) begin
        wait_drained();
        check_flags($sformatf("after instruction %0d", n));
        dump_and_check($sformatf("after instruction %0d", n));
      end
      if (rnd_pct(2)) begin
        wait_drained();
        wr_load_indices();
      end
    end
    u_issue.mode = MODE_STEP;
    skip_unknown_stop("random write port stream");
  endtask

  `EV_TEST("wrport_load_perm", test_wrport_load_perm())
  `EV_TEST("wrport_red_load", test_wrport_red_load())
  `EV_TEST("wrport_div", test_wrport_div())
  `EV_TEST("wrport_reset", test_wrport_reset())
  `EV_TEST("wild_overwrite", test_wild_overwrite())

  initial begin
    int count;
    issue_mode_e mode;
    test_processes++;
    wait (test_start);
    count = 0;
    mode  = MODE_B2B;
    case (test_name)
      "random_wrport_b2b": count = 500;
      "random_wrport_memwait": begin
        count = 500;
        mode  = MODE_MEMWAIT;
      end
      "random_wrport_long": count = 4000;
      default: ;
    endcase
    if (count != 0) begin
      tests_chosen++;
      random_wrport(count, mode);
    end
    test_processes_done++;
  end
