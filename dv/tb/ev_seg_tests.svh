// Unit-stride segment accesses: burst rate, bytes on the port and the segment review cases

  // Port monitor. A test names the physical bytes of each access with seg_watch. Every R beat
  // and every strobed W byte on them is counted per byte, the last beat of each access is
  // timed, and every burst that starts on a watched range is checked for its size.
  int seg_owner[longint unsigned];
  int seg_crossings[longint unsigned];
  longint unsigned seg_pas[int][$];
  longint seg_last_beat[int];
  int seg_bad_bursts[int];
  bit seg_mon_on = 0;

  // Bytes that no W strobe may cover, checked whenever the set is not empty
  bit seg_quiet[longint unsigned];
  int seg_quiet_hits = 0;

  typedef struct {
    longint unsigned addr;
    int beats;
  } seg_burst_t;
  seg_burst_t seg_ar_q[$];
  seg_burst_t seg_aw_q[$];
  int seg_r_beat = 0;
  int seg_w_beat = 0;

  function automatic int seg_half_owner(longint unsigned half);
    for (int k = 0; k < 32; k++) if (seg_owner.exists(half + 64'(k))) return seg_owner[half + 64'(k)];
    return -1;
  endfunction

  // As for a unit-stride access, a block that the range touches in both halves is moved by one
  // two-beat burst from its start, and a block that it touches in one half by one beat
  function automatic void seg_check_burst(string ch, longint unsigned addr, int len);
    longint unsigned block = addr & ~64'h3F;
    int owner = seg_half_owner(addr & ~64'h1F);
    bit bad = 0;
    if (owner < 0) return;
    if (len == 1 && (block != addr || seg_half_owner(block + 64'd32) != owner)) bad = 1;
    if (len == 0 && seg_half_owner(block) == owner && seg_half_owner(block + 64'd32) == owner)
      bad = 1;
    if (bad) begin
      if (!seg_bad_bursts.exists(owner)) seg_bad_bursts[owner] = 0;
      seg_bad_bursts[owner]++;
      if (verbose) tb_info($sformatf("seg monitor: %s burst at 0x%0h len %0d of access %0d", ch,
                                     addr, len, owner));
    end
  endfunction

  function automatic void seg_count_beat(longint unsigned beat, logic [31:0] strobe);
    for (int k = 0; k < 32; k++) begin
      longint unsigned pa = beat + 64'(k);
      if (strobe[k] && seg_owner.exists(pa)) begin
        seg_crossings[pa] = seg_crossings.exists(pa) ? seg_crossings[pa] + 1 : 1;
        seg_last_beat[seg_owner[pa]] = longint'(cycle);
      end
    end
  endfunction

  function automatic void seg_check_quiet(longint unsigned beat, logic [31:0] strobe);
    for (int k = 0; k < 32; k++) begin
      if (strobe[k] && seg_quiet.exists(beat + 64'(k))) begin
        seg_quiet_hits++;
        if (seg_quiet_hits <= 4)
          tb_error($sformatf("AXI W: strobe on byte 0x%0h, which the store must leave alone",
                             beat + 64'(k)));
      end
    end
  endfunction

  always @(posedge clk) begin
    longint unsigned beat;
    seg_burst_t burst;
    if (!rst_n) begin
      seg_ar_q.delete();
      seg_aw_q.delete();
      seg_r_beat = 0;
      seg_w_beat = 0;
    end else begin
      if (arvalid && arready) begin
        burst.addr = 64'(araddr);
        burst.beats = int'(arlen) + 1;
        seg_ar_q.push_back(burst);
        if (seg_mon_on) seg_check_burst("AR", 64'(araddr), int'(arlen));
      end
      if (awvalid && awready) begin
        burst.addr = 64'(awaddr);
        burst.beats = int'(awlen) + 1;
        seg_aw_q.push_back(burst);
        if (seg_mon_on) seg_check_burst("AW", 64'(awaddr), int'(awlen));
      end
      if (rvalid && rready && seg_ar_q.size() > 0) begin
        beat = (seg_ar_q[0].addr & ~64'h1F) + 64'(32 * seg_r_beat);
        if (seg_mon_on) seg_count_beat(beat, '1);
        seg_r_beat++;
        if (seg_r_beat == seg_ar_q[0].beats) begin
          void'(seg_ar_q.pop_front());
          seg_r_beat = 0;
        end
      end
      if (wvalid && wready && seg_aw_q.size() > 0) begin
        beat = (seg_aw_q[0].addr & ~64'h1F) + 64'(32 * seg_w_beat);
        if (seg_mon_on) seg_count_beat(beat, wstrb);
        if (seg_quiet.size() > 0) seg_check_quiet(beat, wstrb);
        seg_w_beat++;
        if (seg_w_beat == seg_aw_q[0].beats) begin
          void'(seg_aw_q.pop_front());
          seg_w_beat = 0;
        end
      end
    end
  end

  function automatic void seg_clear();
    seg_owner.delete();
    seg_crossings.delete();
    seg_pas.delete();
    seg_last_beat.delete();
    seg_bad_bursts.delete();
  endfunction

  function automatic void seg_watch(int id, longint unsigned va, int bytes);
    for (int b = 0; b < bytes; b++) begin
      longint unsigned pa = va_to_pa(va + 64'(b));
      seg_owner[pa] = id;
      seg_pas[id].push_back(pa);
    end
  endfunction

  // Bytes of one access that crossed the port twice or more, or never
  function automatic void seg_tally(int id, ref int repeated, ref int missing, ref int bad);
    foreach (seg_pas[id][k]) begin
      int n = seg_crossings.exists(seg_pas[id][k]) ? seg_crossings[seg_pas[id][k]] : 0;
      if (n == 0) missing++;
      if (n > 1) repeated++;
    end
    if (seg_bad_bursts.exists(id)) bad += seg_bad_bursts[id];
  endfunction

  // Mapped bytes of a virtual range, for the quiet set
  function automatic void seg_quiet_va(longint unsigned va, int bytes);
    for (int b = 0; b < bytes; b++) begin
      logic [3:0] cause;
      longint unsigned pa = translate(va + 64'(b), 0, cause);
      if (cause != 0) pa = translate(va + 64'(b), 1, cause);
      if (cause == 0) seg_quiet[pa] = 1;
    end
  endfunction

  // Segments of a unit-stride store that must keep their bytes: below vstart, inactive, and
  // from the limit (vl or the faulting segment) up to count
  function automatic void seg_quiet_store(longint unsigned base, int seg_bytes, int count,
                                          int first, int limit, bit vm, logic [511:0] mask);
    for (int i = 0; i < count; i++)
    if (i < first || i >= limit || (!vm && !mask[i]))
      seg_quiet_va(base + 64'(i * seg_bytes), seg_bytes);
  endfunction

  function automatic string seg_name(bit store, int nf, int eew, bit ff = 0);
    return $sformatf("%sseg%0de%0d%s", store ? "vs" : "vl", nf, eew, string'(ff ? "ff" : ""));
  endfunction

  // The largest register groups with nf * LMUL of at most 8
  function automatic int seg_lmul_code(int nf);
    if (nf == 2) return 2;
    if (nf <= 4) return 1;
    return 0;
  endfunction

  // Steady-state rate of one shape: twelve accesses back to back, 1 KiB apart and 64-byte
  // aligned, with the figure taken between the last beats of accesses 2 and 9. They name v8
  // and v16 in turn, or v8 alone with one_group set. The interface specification gives a
  // target for the two groups only.
  localparam int SEG_RATE_ACCESSES = 12;
  localparam real SEG_RATE_TARGET = 16.0;

  task automatic seg_rate_case(input bit store, input int nf, input int eew, output real steady,
                               input bit one_group = 0);
    int lcode = seg_lmul_code(nf);
    int eb = eew / 8;
    int count = 64 * lmul_eighths(lcode) / eew;
    int bytes = count * nf * eb;
    int repeated = 0;
    int missing = 0;
    int bad = 0;
    longint unsigned area = VA_DATA + 64'(52 * 4096);
    string group = one_group ? " one group" : "";
    string where = $sformatf("%s %s%s", seg_name(store, nf, eew), lmul_name(lcode), group);
    steady = 0.0;
    u_issue.mode = MODE_STEP;
    vsetvli(eew, lcode, -1);
    wait_drained();
    seg_clear();
    for (int k = 0; k < SEG_RATE_ACCESSES; k++) seg_watch(k, area + 64'(k * 1024), bytes);
    seg_mon_on = 1;
    u_issue.mode = MODE_B2B;
    for (int k = 0; k < SEG_RATE_ACCESSES; k++)
    u_issue.issue(enc_segment(store, nf, eew, (k % 2 && !one_group) ? 16 : 8),
                  area + 64'(k * 1024));
    wait_drained();
    seg_mon_on = 0;
    u_issue.mode = MODE_STEP;
    for (int k = 0; k < SEG_RATE_ACCESSES; k++) seg_tally(k, repeated, missing, bad);

    // answer time of one more access on pages the micro-TLB holds, for the record
    u_issue.issue(enc_segment(store, nf, eew, 8), area);
    tb_info($sformatf("seg_rate %s: answered %0d cycles after acceptance", where,
                      u_issue.last_answer_latency));
    if (!seg_last_beat.exists(2) || !seg_last_beat.exists(SEG_RATE_ACCESSES - 3)) begin
      tb_error($sformatf("seg_rate %s: no data beat seen for the window", where));
    end else begin
      steady = real'((SEG_RATE_ACCESSES - 5) * bytes) /
          real'(seg_last_beat[SEG_RATE_ACCESSES-3] - seg_last_beat[2]);
      if (one_group) begin
        tb_info($sformatf("seg_rate %s: %0d bytes per access, %.2f bytes per cycle in steady state",
                          where, bytes, steady));
      end else begin
        tb_info($sformatf(
                "seg_rate %s: %0d bytes per access, %.2f bytes per cycle in steady state (target %.2f)",
                where, bytes, steady, SEG_RATE_TARGET));
        if (steady < SEG_RATE_TARGET)
          tb_error($sformatf("seg_rate %s: %.2f bytes per cycle, below %.2f", where, steady,
                             SEG_RATE_TARGET));
      end
    end
    tb_info($sformatf(
            "seg_rate %s: of %0d bytes, %0d crossed the port more than once and %0d never, %0d bursts off the unit-stride rule",
            where, SEG_RATE_ACCESSES * bytes, repeated, missing, bad));
    if (repeated > 0 || missing > 0 || bad > 0)
      tb_error($sformatf("seg_rate %s: %0d bytes crossed more than once, %0d never, %0d bursts off the unit-stride rule",
                         where, repeated, missing, bad));
  endtask

  // One misaligned access with vl one below VLMAX: port counts only, not timed
  task automatic seg_port_case(input bit store, input int nf, input int eew, input int offset);
    int lcode = seg_lmul_code(nf);
    int eb = eew / 8;
    int count = 64 * lmul_eighths(lcode) / eew - 1;
    int bytes = count * nf * eb;
    int repeated = 0;
    int missing = 0;
    int bad = 0;
    longint unsigned va = VA_DATA + 64'(56 * 4096) + 64'(offset);
    string where = $sformatf("%s %s at offset %0d, vl %0d", seg_name(store, nf, eew),
                             lmul_name(lcode), offset, count);
    u_issue.mode = MODE_STEP;
    vsetvli(eew, lcode, count);
    wait_drained();
    seg_clear();
    seg_watch(0, va, bytes);
    seg_mon_on = 1;
    u_issue.issue(enc_segment(store, nf, eew, 8), va);
    wait_drained();
    seg_mon_on = 0;
    seg_tally(0, repeated, missing, bad);
    if (repeated > 0 || missing > 0 || bad > 0)
      tb_error($sformatf("seg_rate %s: of %0d bytes, %0d crossed the port more than once, %0d never, %0d bursts off the unit-stride rule",
                         where, bytes, repeated, missing, bad));
  endtask

  task automatic test_seg_rate();
    real steady;
    real lowest = 1000.0;
    string lowest_at = "";
    init_registers();
    bus_quiet();
    u_axi.latency_min = 40;
    u_axi.latency_max = 40;
    for (int eew = 8; eew <= 64; eew += 56) begin
      for (int nf = 2; nf <= 8; nf++) begin
        for (int store = 0; store < 2; store++) begin
          seg_rate_case(store, nf, eew, steady);
          if (steady < lowest) begin
            lowest = steady;
            lowest_at = seg_name(store, nf, eew);
          end
        end
        dump_and_check($sformatf("seg_rate nf %0d EEW %0d", nf, eew));
      end
    end
    tb_info($sformatf("seg_rate: lowest steady rate %.2f bytes per cycle (%s), target %.2f",
                      lowest, lowest_at, SEG_RATE_TARGET));
    // misaligned: the range starts in the second beat of a block and ends inside a beat
    for (int eew = 8; eew <= 64; eew += 56) begin
      for (int nf = 2; nf <= 8; nf++) begin
        seg_port_case(0, nf, eew, 37 + nf);
        seg_port_case(1, nf, eew, 37 + nf);
      end
    end
    seg_clear();
  endtask

  // The shapes of seg_rate with every access on v8. Only the figures are printed, besides the
  // port and data checks, because the interface specification gives no target for one group.
  task automatic test_seg_rate_one_group();
    real steady;
    real lowest[2] = '{1000.0, 1000.0};
    real highest[2] = '{0.0, 0.0};
    init_registers();
    bus_quiet();
    u_axi.latency_min = 40;
    u_axi.latency_max = 40;
    for (int eew = 8; eew <= 64; eew += 56) begin
      for (int nf = 2; nf <= 8; nf++) begin
        for (int store = 0; store < 2; store++) begin
          seg_rate_case(store, nf, eew, steady, 1);
          if (steady < lowest[store]) lowest[store] = steady;
          if (steady > highest[store]) highest[store] = steady;
        end
        dump_and_check($sformatf("seg_rate_one_group nf %0d EEW %0d", nf, eew));
      end
    end
    tb_info($sformatf({"seg_rate_one_group: loads %.2f to %.2f bytes per cycle, stores %.2f to",
                       " %.2f, no target in the interface specification"}, lowest[0], highest[0],
                      lowest[1], highest[1]));
    seg_clear();
  endtask

  // Break the page at boundary (0 unmapped, 1 access fault) or mend it, then flush the
  // micro-TLB so that the change is seen
  task automatic seg_set_page(input longint unsigned boundary, input int page, input int how);
    wait_drained();
    map_4k(boundary, data_pa(page));
    if (how == 0) unmap_4k(boundary);
    if (how == 1) set_fault_4k(boundary, 0, 1);
    u_mmu.flush();
  endtask

  // A unit-stride segment access whose segment at straddles the page boundary by d bytes, with
  // the upper page faulting; then the same instruction resumes from vstart once the page is
  // mapped. Masked, segment at is inactive and at + 1, wholly on the upper page, faults.
  task automatic seg_fault_resume(input int how, input bit store, input int nf, input int eew,
                                  input int at, input int d, input bit masked);
    int eb = eew / 8;
    int seg_bytes = nf * eb;
    int count = 64 / eb;
    int fault_at = masked ? at + 1 : at;
    longint unsigned boundary = VA_DATA + 64'(60 * 4096);
    longint unsigned base = boundary - 64'(at * seg_bytes) - 64'(d);
    longint unsigned tval = masked ? base + 64'(fault_at * seg_bytes) : boundary;
    logic [511:0] mask = '1;
    logic [31:0] insn;
    string where = $sformatf("%s%s with segment %0d across the page by %0d bytes, %s",
                             seg_name(store, nf, eew), string'(masked ? " masked" : ""), at, d,
                             string'(how == 0 ? "unmapped" : "access fault"));
    seg_set_page(boundary, 60, how);
    vsetvli(eew, 0, -1, 0, 0);
    if (masked) begin
      mask = rnd_mask(60);
      mask[at] = 0;
      mask[fault_at] = 1;
      set_mask(0, mask);
    end
    insn = enc_segment(store, nf, eew, store ? 16 : 8, !masked);
    if (store) seg_quiet_store(base, seg_bytes, count, 0, fault_at, !masked, mask);
    u_issue.issue(insn, base);
    expect_response(where, RESP_FAULT, fault_at, tval);
    wait_drained();
    seg_quiet.delete();
    if (store) compare_memory_now({where, ", after the fault"});

    // resume from vstart = fault_at
    seg_set_page(boundary, 60, 2);
    if (store) seg_quiet_store(base, seg_bytes, count, fault_at, count, !masked, mask);
    u_issue.issue(insn, base);
    expect_response({where, ", resumed"}, RESP_NOFAULT);
    wait_drained();
    seg_quiet.delete();
    if (store) compare_memory_now({where, ", resumed"});
  endtask

  // Segments that straddle a page boundary and fault on the upper page, loads and stores,
  // unmasked and masked, page and access faults, then resumed from the faulting segment
  task automatic test_seg_fault_page();
    int nfs[4] = '{2, 3, 5, 8};
    init_registers();
    u_issue.mode = MODE_STEP;
    for (int how = 0; how < 2; how++) begin
      foreach (nfs[n]) begin
        for (int eew = 8; eew <= 64; eew *= 2) begin
          int nf = nfs[n];
          int seg_bytes = nf * eew / 8;
          int count = 64 * 8 / eew;
          int at = count / 2 + nf % 3;
          int offsets[3] = '{1, seg_bytes / 2, seg_bytes - 1};
          for (int o = 0; o < 3; o++) begin
            if (o > 0 && offsets[o] == offsets[o-1]) continue;
            for (int masked = 0; masked < 2; masked++) begin
              seg_fault_resume(how, 0, nf, eew, at, offsets[o], masked);
              seg_fault_resume(how, 1, nf, eew, at, offsets[o], masked);
            end
          end
        end
        dump_and_check($sformatf("seg_fault_page nf %0d%s", nfs[n],
                                 string'(how ? " access fault" : "")));
      end
    end
    seg_set_page(VA_DATA + 64'(60 * 4096), 60, 2);
  endtask

  // Fault-only-first segment loads trimmed at a segment inside a 64-byte block: the trimming
  // segment straddles the boundary or starts on it, at LMUL 1 and 2, unmasked, masked and from
  // a nonzero vstart; vl is read back, then a load at the trimmed vl
  task automatic test_seg_ff_burst();
    int nfs[3] = '{2, 4, 7};
    longint unsigned boundary = VA_DATA + 64'(62 * 4096);
    logic [63:0] value;
    init_registers();
    u_issue.mode = MODE_STEP;
    seg_set_page(boundary, 62, 0);
    foreach (nfs[n]) begin
      for (int eew = 8; eew <= 64; eew *= 2) begin
        int nf = nfs[n];
        int eb = eew / 8;
        int seg_bytes = nf * eb;
        int lcode = (nf <= 4 && eew == 16) ? 1 : 0;
        int count = 64 * lmul_eighths(lcode) / eew;
        int ats[3] = '{1, count / 2 + 1, count - 1};
        for (int a = 0; a < 3; a++) begin
          for (int variant = 0; variant < 4; variant++) begin
            int at = ats[a];
            int d = (variant % 2) ? 0 : 1 + (seg_bytes - 1) / 2;
            int trim = at;
            int start = 0;
            bit vm = 1;
            logic [511:0] mask = '1;
            longint unsigned base = boundary - 64'(at * seg_bytes) - 64'(d);
            string where;
            // masked: the segment at is inactive, so the next one trims
            if (variant == 2 && at + 1 < count) begin
              vm = 0;
              mask = rnd_mask(50);
              mask[at] = 0;
              mask[at+1] = 1;
              trim = at + 1;
            end
            if (variant == 3 && at > 2) start = at - 2;
            where = $sformatf("%s %s trimmed at %0d (vstart %0d, %0d bytes below the page)",
                              seg_name(0, nf, eew, 1), lmul_name(lcode), trim, start, d);
            vsetvli(eew, lcode, -1, variant == 1, 0);
            if (!vm) set_mask(0, mask);
            if (start > 0) csr_write_vstart(start);
            u_issue.issue(enc_segment_ff(nf, eew, 8, vm), base);
            expect_response(where, RESP_TRIM, trim);
            csr_read(CSR_VL, value);
            if (value != 64'(trim)) tb_error($sformatf("%s: vl %0d after the trim", where, value));
            // a load below the boundary at the trimmed vl
            u_issue.issue(enc_segment(0, nf, eew, 16, vm), base - 64'(seg_bytes));
            expect_response({where, ", load at the trimmed vl"}, RESP_NOFAULT);
          end
        end
        // segment 0 faults: a trap, vstart 0
        vsetvli(eew, lcode, -1);
        u_issue.issue(enc_segment_ff(nf, eew, 8), boundary - 64'(seg_bytes / 2));
        expect_response($sformatf("%s at segment 0", seg_name(0, nf, eew, 1)), RESP_FAULT, 0,
                        boundary);
        u_issue.issue(enc_csrwi(0, CSR_VSTART));
      end
      dump_and_check($sformatf("seg_ff_burst nf %0d", nfs[n]));
    end
    seg_set_page(boundary, 62, 2);
  endtask

  // Masked segment stores at every nf, misaligned: inactive segments keep their bytes and get no
  // strobe, and masked loads leave inactive segments of every field undisturbed
  task automatic test_seg_masked_store();
    longint unsigned area = VA_DATA + 64'(57 * 4096);
    init_registers();
    u_issue.mode = MODE_STEP;
    for (int nf = 2; nf <= 8; nf++) begin
      for (int eew = 8; eew <= 64; eew *= 2) begin
        for (int pattern = 0; pattern < 4; pattern++) begin
          int eb = eew / 8;
          int lcode = (nf <= 4 && pattern == 1) ? 1 : 0;
          int count = 64 * lmul_eighths(lcode) / eew;
          int vl = (pattern == 3) ? count - 3 : count;
          int offset = (pattern * 23 + nf * 5 + eb) % 64;
          logic [511:0] mask;
          longint unsigned base = area + 64'(pattern * 1024) + 64'(offset);
          string where = $sformatf("masked %s %s, pattern %0d, offset %0d",
                                   seg_name(1, nf, eew), lmul_name(lcode), pattern, offset);
          case (pattern)
            0: for (int i = 0; i < 512; i++) mask[i] = i[0];
            1: mask = rnd_mask(50);
            2: begin
              mask = '0;
              mask[count-1] = 1;
            end
            default: mask = rnd_mask(30);
          endcase
          vsetvli(eew, lcode, vl, 1, 1);
          set_mask(0, mask);
          wait_drained();
          seg_quiet_store(base, nf * eb, count, 0, vl, 0, mask);
          u_issue.issue(enc_segment(1, nf, eew, 8, 0), base);
          expect_response(where, RESP_NOFAULT);
          wait_drained();
          seg_quiet.delete();
          compare_memory_now(where);
          u_issue.issue(enc_segment(0, nf, eew, 16, 0), base + 64'd3);
        end
      end
      dump_and_check($sformatf("seg_masked_store nf %0d", nf));
    end
  endtask

  // Segment loads back to back into overlapping register groups, with a consumer of a loaded
  // field, a store of two groups still being written and a load into the store's source, and a
  // load of the bytes an older segment store writes
  task automatic seg_overlap_round(input int round);
    longint unsigned area = VA_DATA + 64'(58 * 4096) + 64'((round % 4) * 512) + 64'(round);
    longint unsigned out = VA_DATA + 64'(61 * 4096) + 64'((round % 4) * 1024);
    vsetvli(32, 0, -1);
    u_issue.issue(enc_segment(0, 4, 32, 8), area);
    u_issue.issue(enc_segment(0, 3, 32, 10), area + 64'd5);
    fma_vf(OP_FMACC, 12, 64'hFFFF_FFFF_3FC0_0000, 9);
    u_issue.issue(enc_segment(1, 2, 32, 11), out + 64'd1);
    u_issue.issue(enc_segment(0, 2, 32, 11), area + 64'd200);
    u_issue.issue(enc_segment(0, 3, 32, 4), out + 64'd1);
    vsetvli(8, 0, -1);
    u_issue.issue(enc_segment(0, 8, 8, 8), area + 64'd33);
    u_issue.issue(enc_segment(1, 8, 8, 8), out + 64'd300);
    u_issue.issue(enc_segment(0, 5, 8, 12), out + 64'd301);
    vsetvli(16, 1, -1);
    u_issue.issue(enc_segment(0, 4, 16, 8), area + 64'd7);
    u_issue.issue(enc_segment(0, 2, 16, 12), area + 64'd63);
    u_issue.issue(enc_segment(1, 4, 16, 8), out + 64'd600);
    // a consumer of field 0 while a long FMA keeps the lanes writing
    vsetvli(64, 3, -1);
    fma_vv(OP_FMACC, 24, 16, 24);
    vsetvli(64, 2, -1);
    u_issue.issue(enc_segment(0, 2, 64, 8), area + 64'd9);
    fma_vf(OP_FMACC, 16, 64'h3FF8_0000_0000_0000, 8);
    vsetvli(64, 0, -1);
    u_issue.issue(enc_segment(0, 8, 64, 16), area + 64'd31);
    u_issue.issue(enc_segment(0, 7, 64, 17), area + 64'd64);
    fma_vv(OP_FMACC, 24, 17, 23);
    u_issue.issue(enc_segment(1, 8, 64, 16), out + 64'd40);
    u_issue.issue(enc_vsr(8, 16, X_BASE), VA_DATA + 64'(50 * 4096) + 64'(round * 512));
  endtask

  task automatic test_seg_overlap_b2b();
    init_registers();
    u_issue.mode = MODE_B2B;
    for (int round = 0; round < 8; round++) begin
      if (round < 4) begin
        bus_quiet();
        u_axi.latency_min = 40;
        u_axi.latency_max = 40;
      end else begin
        bus_noisy();
      end
      seg_overlap_round(round);
      if (round % 2 == 1) begin
        wait_drained();
        dump_and_check($sformatf("seg_overlap_b2b round %0d", round));
        compare_memory_now($sformatf("seg_overlap_b2b round %0d", round));
        u_issue.mode = MODE_B2B;
      end
    end
    u_issue.mode = MODE_STEP;
    bus_quiet();
  endtask

  // Reset with a segment store's write burst half sent (round 0) or a segment load's reads in
  // flight (round 1); a whole-register access is offered in the first cycle after reset, then
  // segment accesses follow back to back
  task automatic test_seg_reset();
    longint unsigned area = VA_DATA + 64'(54 * 4096);
    for (int round = 0; round < 2; round++) begin
      int waited = 0;
      longint rise;
      longint unsigned r_start;
      longint unsigned w_start;
      init_registers();
      bus_quiet();
      u_issue.mode = MODE_B2B;
      vsetvli(64, 0, -1);
      wait_drained();
      r_start = u_axi.r_beats;
      w_start = u_axi.w_beats;
      if (round == 0) begin
        u_axi.latency_min = 300;
        u_axi.latency_max = 300;
        u_issue.issue(enc_segment(1, 8, 64, 8), area + 64'd32);
        while (u_axi.w_beats == w_start && waited < 2000) begin
          @(negedge clk);
          waited++;
        end
        u_axi.w_ready_pct = 0;
        u_issue.issue(enc_segment(0, 8, 64, 16), area + 64'h400);
        u_issue.wait_all_responses();
        repeat (20) @(negedge clk);
      end else begin
        u_axi.latency_min = 40;
        u_axi.latency_max = 40;
        u_issue.issue(enc_segment(0, 8, 64, 16), area + 64'h800 + 64'd8);
        u_issue.issue(enc_segment(0, 2, 64, 8), area + 64'hC00);
        while (u_axi.r_beats == r_start && waited < 2000) begin
          @(negedge clk);
          waited++;
        end
        waited = 0;
        while (u_axi.r_beat != 1 && waited < 8) begin
          @(negedge clk);
          waited++;
        end
      end
      tb_info($sformatf("seg_reset round %0d: %0d reads outstanding (beat %0d of the burst), %0d writes outstanding (W beat %0d of the burst)",
                        round, u_axi.reads_pending(), u_axi.r_beat, u_axi.writes_pending(),
                        u_axi.w_beat));
      if (u_axi.reads_pending() == 0 && u_axi.writes_pending() == 0)
        tb_error($sformatf("seg_reset round %0d: no transfer outstanding at reset, the case is not reached",
                           round));
      rst_n = 0;
      u_issue.issue_valid = 0;
      repeat (3) @(negedge clk);
      models_after_reset();
      bus_quiet();
      u_issue.mode = MODE_STEP;
      u_issue.offer_in_reset = 1;
      rise = longint'(cycle);
      fork
        if (round == 0) u_issue.issue(enc_vlr(8, 8, 8, X_BASE), VA_INIT);
        else u_issue.issue(enc_vlr(8, 8, 16, X_BASE), VA_INIT + 64'h400);
        rst_n = 1;
      join
      u_issue.offer_in_reset = 0;
      if (u_issue.last_accept_cycle != rise)
        tb_error($sformatf("seg_reset round %0d: access offered in the first cycle after reset taken %0d cycles later",
                           round, u_issue.last_accept_cycle - rise));
      expect_response($sformatf("seg_reset round %0d: first access after reset", round),
                      RESP_NOFAULT);
      u_issue.mode = MODE_B2B;
      vsetvli(64, 0, -1);
      u_issue.issue(enc_segment(0, 8, 64, 16), area + 64'd32);
      u_issue.issue(enc_segment(1, 8, 64, 8), area + 64'h400 + 64'd8);
      vsetvli(8, 1, -1);
      u_issue.issue(enc_segment(0, 3, 8, 24), area + 64'h400 + 64'd5);
      u_issue.issue(enc_segment(1, 3, 8, 16), area + 64'h800 + 64'd1);
      wait_drained();
      u_issue.mode = MODE_STEP;
      dump_and_check($sformatf("seg_reset round %0d", round));
      compare_memory_now($sformatf("seg_reset round %0d", round));
    end
  endtask

  // Misaligned bases at every nf and EEW whose range crosses beats, 64-byte blocks and, for some,
  // a page boundary, with vl below VLMAX and some from a nonzero vstart
  task automatic test_seg_misaligned();
    int offsets[5] = '{1, 31, 33, 63, 4096 - 100};
    longint unsigned area = VA_DATA + 64'(53 * 4096);
    longint unsigned out = VA_DATA + 64'(55 * 4096);
    init_registers();
    u_issue.mode = MODE_B2B;
    bus_noisy();
    for (int nf = 2; nf <= 8; nf++) begin
      for (int eew = 8; eew <= 64; eew *= 2) begin
        foreach (offsets[o]) begin
          int lcode = (nf <= 4 && o % 2 == 1 && eew < 64) ? 1 : 0;
          int count = 64 * lmul_eighths(lcode) / eew;
          int vl = (o == 2) ? count : count - 1 - (nf + o) % 5;
          int start = (o == 3) ? (nf * 3) % vl : 0;
          vsetvli(eew, lcode, vl);
          if (start > 0) csr_write_vstart(start);
          u_issue.issue(enc_segment(0, nf, eew, 8), area + 64'(offsets[o]) + 64'(nf));
          if (start > 0) csr_write_vstart(start);
          u_issue.issue(enc_segment(1, nf, eew, 16), out + 64'(offsets[o]) + 64'(eew));
        end
      end
      wait_drained();
      dump_and_check($sformatf("seg_misaligned nf %0d", nf));
      compare_memory_now($sformatf("seg_misaligned nf %0d", nf));
      u_issue.mode = MODE_B2B;
    end
    u_issue.mode = MODE_STEP;
    bus_quiet();
  endtask

  // Resume with a nonzero vstart under mask undisturbed: masked loads and stores from vstart,
  // vstart at or above vl, and a masked load that faults on an active straddling segment and is
  // resumed from it
  task automatic test_seg_resume_mu();
    int nfs[5] = '{2, 3, 4, 6, 8};
    longint unsigned area = VA_DATA + 64'(56 * 4096);
    longint unsigned boundary = VA_DATA + 64'(60 * 4096);
    init_registers();
    u_issue.mode = MODE_STEP;
    foreach (nfs[n]) begin
      for (int eew = 8; eew <= 64; eew *= 2) begin
        int nf = nfs[n];
        int eb = eew / 8;
        int seg_bytes = nf * eb;
        int count = 64 / eb;
        int vl = count - 1 - nf % 3;
        int start = 1 + (nf * 7) % (vl - 1);
        int at = count / 2;
        logic [511:0] mask = rnd_mask(60);
        longint unsigned base = area + 64'(nf * 5 + eb);
        longint unsigned fbase = boundary - 64'(at * seg_bytes) - 64'(seg_bytes / 2);
        string where = $sformatf("%s from vstart %0d of vl %0d", seg_name(0, nf, eew), start, vl);
        vsetvli(eew, 0, vl, nf % 2, 0);
        set_mask(0, mask);
        csr_write_vstart(start);
        u_issue.issue(enc_segment(0, nf, eew, 8, 0), base);
        expect_response({"masked ", where}, RESP_NOFAULT);
        wait_drained();
        seg_quiet_store(base + 64'd1024, seg_bytes, count, start, vl, 0, mask);
        csr_write_vstart(start);
        u_issue.issue(enc_segment(1, nf, eew, 16, 0), base + 64'd1024);
        expect_response({"masked store ", where}, RESP_NOFAULT);
        wait_drained();
        seg_quiet.delete();
        compare_memory_now({"masked store ", where});
        // vstart at vl: nothing moves
        csr_write_vstart(vl);
        u_issue.issue(enc_segment(0, nf, eew, 8, 0), base + 64'd2048);
        expect_response({where, ", vstart at vl"}, RESP_NOFAULT);
        // fault at an active straddling segment, then resume from it
        mask[at] = 1;
        set_mask(0, mask);
        vsetvli(eew, 0, -1, 0, 0);
        seg_set_page(boundary, 60, 0);
        u_issue.issue(enc_segment(0, nf, eew, 24, 0), fbase);
        expect_response({where, ", faulting"}, RESP_FAULT, at, boundary);
        seg_set_page(boundary, 60, 2);
        u_issue.issue(enc_segment(0, nf, eew, 24, 0), fbase);
        expect_response({where, ", resumed"}, RESP_NOFAULT);
      end
      dump_and_check($sformatf("seg_resume_mu nf %0d", nfs[n]));
    end
  endtask

  `EV_TEST("seg_rate", test_seg_rate())
  `EV_TEST("seg_rate_one_group", test_seg_rate_one_group())
  `EV_TEST("seg_fault_page", test_seg_fault_page())
  `EV_TEST("seg_ff_burst", test_seg_ff_burst())
  `EV_TEST("seg_masked_store", test_seg_masked_store())
  `EV_TEST("seg_overlap_b2b", test_seg_overlap_b2b())
  `EV_TEST("seg_reset", test_seg_reset())
  `EV_TEST("seg_misaligned", test_seg_misaligned())
  `EV_TEST("seg_resume_mu", test_seg_resume_mu())
