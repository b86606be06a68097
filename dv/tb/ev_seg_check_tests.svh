// Unit-stride segment cases with a check after every access

  // Some segment in [first, limit) crosses a beat boundary inside a 64-byte block (block = 0)
  // or a block boundary (block = 1)
  function automatic bit seg_crosses(longint unsigned base, int seg_bytes, int first, int limit,
                                     bit block);
    for (int i = first; i < limit; i++) begin
      longint unsigned lo = base + 64'(i * seg_bytes);
      longint unsigned hi = lo + 64'(seg_bytes - 1);
      if (block && (lo >> 6) != (hi >> 6)) return 1;
      if (!block && ((lo - 64'd32) >> 6) != ((hi - 64'd32) >> 6)) return 1;
    end
    return 0;
  endfunction

  // A segment load of the same bytes leaves the read-only page in the micro-TLB with read
  // permission only, so the store's check hits on it and must fault on the write bit. Without
  // the load, the MMU answers the store's request with the fault.
  task automatic test_seg_store_ro_page();
    longint unsigned boundary = VA_DATA + 64'(46 * 4096);
    longint unsigned upper_pa = data_pa(46);
    init_registers();
    u_issue.mode = MODE_STEP;
    for (int nf = 2; nf <= 8; nf++) begin
      for (int eew = 8; eew <= 64; eew *= 2) begin
        int eb = eew / 8;
        int seg_bytes = nf * eb;
        int count = 64 / eb;
        int at = count / 2 + nf % 3 - 1;
        for (int variant = 0; variant < 3; variant++) begin
          int below = (variant == 0) ? 1 : (variant == 1) ? seg_bytes - 1 : (seg_bytes + 1) / 2;
          bit cached = variant < 2;
          longint unsigned base = boundary - 64'(at * seg_bytes) - 64'(below);
          logic [31:0] store = enc_segment(1, nf, eew, 16);
          string where = $sformatf("%s, segment %0d starts %0d bytes below a read-only page%s",
                                   seg_name(1, nf, eew), at, below,
                                   string'(cached ? " held in the micro-TLB" : ""));
          wait_drained();
          map_4k(boundary, upper_pa, 1, 0);
          u_mmu.flush();
          vsetvli(eew, 0, -1);
          if (cached) begin
            u_issue.issue(enc_segment(0, nf, eew, 8), base);
            expect_response({where, ", load"}, RESP_NOFAULT);
            wait_drained();
          end

          // fault at the straddling segment
          forbidden_q.push_back('{upper_pa, upper_pa + 64'h1000, "the read-only page"});
          seg_quiet_store(base, seg_bytes, count, 0, at, 1, '1);
          u_issue.issue(store, base);
          expect_response(where, RESP_FAULT, at, boundary);
          wait_drained();
          seg_quiet.delete();
          forbidden_q.delete();
          compare_memory_now(where);

          // writable again, resumed from vstart
          map_4k(boundary, upper_pa, 1, 1);
          u_mmu.flush();
          seg_quiet_store(base, seg_bytes, count, at, count, 1, '1);
          u_issue.issue(store, base);
          expect_response({where, ", resumed"}, RESP_NOFAULT);
          wait_drained();
          seg_quiet.delete();
          compare_memory_now({where, ", resumed"});
        end
      end
      dump_and_check($sformatf("seg_store_ro_page nf %0d", nf));
    end
  endtask

  // Fault-only-first segment loads trimmed by a segment that starts inside the last 64-byte
  // block below an unmapped or access-faulting page. The registers are compared after every
  // load, and no read may touch the access-faulting page.
  task automatic test_seg_ff_trim_each();
    longint unsigned boundary = VA_DATA + 64'(47 * 4096);
    logic [63:0] value;
    init_registers();
    u_issue.mode = MODE_STEP;
    for (int how = 0; how < 2; how++) begin
      seg_set_page(boundary, 47, how);
      if (how == 1)
        forbidden_q.push_back('{data_pa(47), data_pa(47) + 64'h1000, "the faulting page"});
      for (int nf = 2; nf <= 8; nf++) begin
        for (int eew = 8; eew <= 64; eew += 56) begin
          int eb = eew / 8;
          int seg_bytes = nf * eb;
          int count = 64 / eb;
          int ats[2] = '{1, count / 2 + nf % 3};
          for (int a = 0; a < 2; a++) begin
            for (int variant = 0; variant < 4; variant++) begin
              int at = ats[a];
              int below = (variant % 2 == 0) ? 1 + (seg_bytes - 1) / 2 : seg_bytes - 1;
              int trim = at;
              int start = 0;
              bit vm = 1;
              logic [511:0] mask = '1;
              longint unsigned base = boundary - 64'(at * seg_bytes) - 64'(below);
              string where;
              // masked: segment at is inactive, so the next one trims
              if (variant == 2) begin
                vm = 0;
                mask = rnd_mask(70);
                mask[at] = 0;
                mask[at+1] = 1;
                trim = at + 1;
              end
              // from vstart at the trimming segment: vl becomes vstart
              if (variant == 3) start = at;
              where = $sformatf("%s%s trimmed at %0d, %0d bytes below the %s page, vstart %0d",
                                seg_name(0, nf, eew, 1), string'(vm ? "" : " masked"), trim,
                                below, string'(how ? "access-faulting" : "unmapped"), start);
              vsetvli(eew, 0, -1);
              if (!vm) set_mask(0, mask);
              if (start > 0) csr_write_vstart(start);
              u_issue.issue(enc_segment_ff(nf, eew, 8, vm), base);
              expect_response(where, RESP_TRIM, trim);
              csr_read(CSR_VL, value);
              if (value != 64'(trim)) tb_error($sformatf("%s: vl %0d after the trim", where, value));
              dump_and_check(where);
            end
          end
        end
      end
      forbidden_q.delete();
    end
    seg_set_page(boundary, 47, 2);
  endtask

  // Segment loads back to back into overlapping register groups
  task automatic seg_shape(input bit store, input int nf, input int eew, input int lcode,
                           input int vd, input longint unsigned va, input int vl = -1);
    vsetvli(eew, lcode, vl);
    u_issue.issue(enc_segment(store, nf, eew, vd), va);
  endtask

  task automatic seg_overlap_set(input int set, input longint unsigned area,
                                 input longint unsigned out);
    case (set)
      // the younger over the older's upper fields
      0: begin
        seg_shape(0, 4, 32, 0, 8, area + 64'd3);
        seg_shape(0, 3, 32, 0, 10, area + 64'd70);
        seg_shape(1, 3, 32, 0, 10, out + 64'd1);
      end
      // the younger's upper fields over the older's lower ones
      1: begin
        seg_shape(0, 3, 32, 0, 10, area + 64'd5);
        seg_shape(0, 4, 32, 0, 8, area + 64'd41);
        seg_shape(1, 4, 32, 0, 8, out + 64'd2);
      end
      // the same group, the younger shorter, so the older's tail stays
      2: begin
        seg_shape(0, 2, 64, 1, 8, area + 64'd9);
        seg_shape(0, 2, 64, 1, 8, area + 64'd100, 5);
        seg_shape(1, 2, 64, 1, 8, out + 64'd3);
      end
      3: begin
        seg_shape(0, 8, 8, 0, 8, area + 64'd1);
        seg_shape(0, 2, 16, 1, 12, area + 64'd33);
        seg_shape(1, 2, 16, 1, 12, out + 64'd4);
      end
      4: begin
        seg_shape(0, 5, 64, 0, 8, area + 64'd17);
        seg_shape(0, 7, 8, 0, 9, area + 64'd2);
        seg_shape(1, 7, 8, 0, 9, out + 64'd5);
      end
      5: begin
        seg_shape(0, 2, 8, 2, 8, area + 64'd7);
        seg_shape(0, 4, 16, 1, 10, area + 64'd59);
        seg_shape(0, 2, 32, 0, 12, area + 64'd61);
        seg_shape(1, 2, 32, 0, 12, out + 64'd6);
      end
      // a store, then loads over its source
      default: begin
        seg_shape(1, 3, 32, 0, 10, out + 64'd7);
        seg_shape(0, 2, 32, 0, 10, area + 64'd9);
        seg_shape(0, 4, 32, 0, 8, area + 64'd77);
        seg_shape(1, 4, 32, 0, 8, out + 64'd700);
      end
    endcase
  endtask

  task automatic test_seg_overlap_each();
    longint unsigned area = VA_DATA + 64'(48 * 4096);
    longint unsigned out = VA_DATA + 64'(45 * 4096);
    init_registers();
    for (int round = 0; round < 2; round++) begin
      for (int set = 0; set < 7; set++) begin
        string where = $sformatf("seg_overlap_each set %0d, %s bus", set,
                                 string'(round ? "noisy" : "40-cycle"));
        u_issue.mode = MODE_STEP;
        if (round == 0) begin
          bus_quiet();
          u_axi.latency_min = 40;
          u_axi.latency_max = 40;
        end else begin
          bus_noisy();
        end
        u_issue.mode = MODE_B2B;
        seg_overlap_set(set, area + 64'(set * 512) + 64'(round), out + 64'(set * 512));
        wait_drained();
        u_issue.mode = MODE_STEP;
        dump_and_check(where);
        compare_memory_now(where);
      end
    end
    bus_quiet();
  endtask

  // Reset while a segment store's writes are cut off: after its write address only, or after
  // one to three W beats. A whole-register load is offered in the first cycle after reset, then
  // the same store writes those bytes again and a segment load reads them back.
  task automatic test_seg_reset_store();
    longint unsigned area = VA_DATA + 64'(42 * 4096);
    int nfs[4] = '{8, 3, 4, 2};
    int eews[4] = '{64, 8, 16, 64};
    int lcodes[4] = '{0, 1, 1, 2};
    int offsets[4] = '{0, 5, 32, 17};
    int cuts[4] = '{1, 3, 0, 2};
    int mid_burst = 0;
    for (int round = 0; round < 4; round++) begin
      int waited = 0;
      longint rise;
      longint unsigned w_start;
      longint unsigned aw_start;
      longint unsigned base = area + 64'(round * 2048) + 64'(offsets[round]);
      logic [31:0] store = enc_segment(1, nfs[round], eews[round], 16);
      string where = $sformatf("seg_reset_store round %0d (%s %s at offset %0d, cut after %0d W beats)",
                               round, seg_name(1, nfs[round], eews[round]),
                               lmul_name(lcodes[round]), offsets[round], cuts[round]);
      init_registers();
      bus_quiet();
      u_issue.mode = MODE_B2B;
      vsetvli(eews[round], lcodes[round], -1);
      wait_drained();
      w_start = u_axi.w_beats;
      aw_start = u_axi.aw_count;
      u_axi.latency_min = 40;
      u_axi.latency_max = 40;
      if (cuts[round] == 0) u_axi.w_ready_pct = 0;
      u_issue.issue(store, base);
      u_issue.issue(store, base + 64'd1024);
      if (cuts[round] == 0) begin
        while (u_axi.aw_count == aw_start && waited < 2000) begin
          @(negedge clk);
          waited++;
        end
      end else begin
        while (u_axi.w_beats < w_start + 64'(cuts[round]) && waited < 2000) begin
          @(negedge clk);
          waited++;
        end
        u_axi.w_ready_pct = 0;
      end
      repeat (10) @(negedge clk);
      tb_info($sformatf("%s: %0d W beats sent, at beat %0d of a burst, %0d writes outstanding",
                        where, u_axi.w_beats - w_start, u_axi.w_beat, u_axi.writes_pending()));
      if (u_axi.writes_pending() == 0 && !awvalid && !wvalid)
        tb_error($sformatf("%s: no write outstanding at reset, the case is not reached", where));
      if (u_axi.w_beat != 0) mid_burst++;

      rst_n = 0;
      u_issue.issue_valid = 0;
      repeat (3) @(negedge clk);
      models_after_reset();
      bus_quiet();
      u_issue.mode = MODE_STEP;
      u_issue.offer_in_reset = 1;
      rise = longint'(cycle);
      // v16 to v23 get other values than the cut store had, so a late beat of it shows
      fork
        u_issue.issue(enc_vlr(8, 8, 16, X_BASE), VA_INIT);
        rst_n = 1;
      join
      u_issue.offer_in_reset = 0;
      if (u_issue.last_accept_cycle != rise)
        tb_error($sformatf("%s: access offered in the first cycle after reset taken %0d cycles later",
                           where, u_issue.last_accept_cycle - rise));
      expect_response({where, ", first access after reset"}, RESP_NOFAULT);
      wait_drained();
      repeat (100) @(negedge clk);
      compare_memory_now({where, ", before the next store"});

      // the cut bytes written again and read back
      u_issue.mode = MODE_B2B;
      vsetvli(eews[round], lcodes[round], -1);
      u_issue.issue(store, base);
      u_issue.issue(enc_segment(0, nfs[round], eews[round], 8), base + 64'd1);
      wait_drained();
      u_issue.mode = MODE_STEP;
      compare_memory_now(where);
      dump_and_check(where);
    end
    if (mid_burst == 0)
      tb_error("seg_reset_store: no reset came between the beats of a write burst, the case is not reached");
  endtask

  // Misaligned segment accesses whose segments cross a beat and a 64-byte block at nf 2 to 8 and
  // EEW 8 and 64. A register dump follows every load, and a memory compare every store, with no
  // WSTRB on the bytes around the range, below vstart or in the tail.
  task automatic test_seg_misaligned_each();
    int offsets[3] = '{1, 29, 63};
    longint unsigned area = VA_DATA + 64'(41 * 4096);
    longint unsigned out = VA_DATA + 64'(43 * 4096);
    init_registers();
    for (int nf = 2; nf <= 8; nf++) begin
      for (int eew = 8; eew <= 64; eew += 56) begin
        foreach (offsets[o]) begin
          int eb = eew / 8;
          int seg_bytes = nf * eb;
          int lcode = (o == 1 && nf <= 4) ? 1 : 0;
          int count = 64 * lmul_eighths(lcode) / eew;
          int vl = (o == 1) ? count - 1 : count;
          int start = (o == 2) ? 1 + nf % 3 : 0;
          longint unsigned load_base = area + 64'(o * 1024) + 64'(offsets[o]);
          longint unsigned store_base = out + 64'(o * 1024) + 64'(offsets[o]);
          string where = $sformatf("%s %s at offset %0d, vl %0d, vstart %0d", seg_name(0, nf, eew),
                                   lmul_name(lcode), offsets[o], vl, start);
          if (!seg_crosses(load_base, seg_bytes, start, vl, 0) ||
              !seg_crosses(load_base, seg_bytes, start, vl, 1))
            tb_error($sformatf("%s: no segment crosses both a beat and a block, the case is not reached",
                               where));
          u_issue.mode = MODE_STEP;
          if (o == 1) bus_quiet();
          else bus_noisy();
          vsetvli(eew, lcode, vl);
          if (start > 0) csr_write_vstart(start);
          u_issue.issue(enc_segment(0, nf, eew, 8), load_base);
          expect_response(where, RESP_NOFAULT);
          dump_and_check(where);

          where = $sformatf("%s %s at offset %0d, vl %0d, vstart %0d", seg_name(1, nf, eew),
                            lmul_name(lcode), offsets[o], vl, start);
          seg_quiet_va(store_base - 64'd64, 64);
          seg_quiet_va(store_base + 64'(count * seg_bytes), 64);
          seg_quiet_store(store_base, seg_bytes, count, start, vl, 1, '1);
          if (start > 0) csr_write_vstart(start);
          u_issue.issue(enc_segment(1, nf, eew, 16), store_base);
          expect_response(where, RESP_NOFAULT);
          wait_drained();
          seg_quiet.delete();
          compare_memory_now(where);
        end
      end
    end

    // vstart at and above vl: the store moves no byte
    bus_quiet();
    vsetvli(64, 0, 5);
    for (int start = 5; start <= 7; start += 2) begin
      string where = $sformatf("vsseg8e64 from vstart %0d of vl 5", start);
      seg_quiet_va(out + 64'd3073, 8 * 64);
      csr_write_vstart(start);
      u_issue.issue(enc_segment(1, 8, 64, 16), out + 64'd3073);
      expect_response(where, RESP_NOFAULT);
      wait_drained();
      seg_quiet.delete();
      compare_memory_now(where);
    end
  endtask

  `EV_TEST("seg_store_ro_page", test_seg_store_ro_page())
  `EV_TEST("seg_ff_trim_each", test_seg_ff_trim_each())
  `EV_TEST("seg_overlap_each", test_seg_overlap_each())
  `EV_TEST("seg_reset_store", test_seg_reset_store())
  `EV_TEST("seg_misaligned_each", test_seg_misaligned_each())
