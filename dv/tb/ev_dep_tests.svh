// Dependencies between units at the tightest issue spacing: RAW over every producer and
// consumer pair, WAR, WAW, ID reuse, v0 masks and a trap behind chained work

  // Register roles for LMUL up to 4: v0 mask, v1 compress selector, v2 and v3 mask operands and
  // destinations, then groups of four
  localparam int DEP_SEL = 1;
  localparam int DEP_MASK2 = 2;
  localparam int DEP_MASK3 = 3;
  localparam int DEP_S1 = 4;
  localparam int DEP_S2 = 8;
  localparam int DEP_P = 12;
  localparam int DEP_D = 16;
  localparam int DEP_INDEX = 24;

  // Loads read pages 48 to 51 and stores write pages 52 to 62, away from set_group's pages
  localparam longint unsigned DEP_IN = VA_DATA + 64'(48 * 4096);
  localparam longint unsigned DEP_OUT = VA_DATA + 64'(52 * 4096);

  localparam int DEP_PRODUCERS = 16;
  localparam int DEP_CONSUMERS = 24;

  string dep_producer_names[DEP_PRODUCERS] = '{"vfmacc", "vadd", "vmul", "vfsgnjn", "vfdiv",
                                               "vle", "vlse", "vslidedown", "vrgather",
                                               "vcompress", "vredsum", "vfredosum", "vmsltu",
                                               "vmand", "vmflt", "viota"};
  string dep_consumer_names[DEP_CONSUMERS] = '{"vfmacc vs1", "vfmul.vf vs2", "vfmadd vd",
                                               "vadd vs2", "vmacc vd", "vfcvt.x.f", "vfmax vs1",
                                               "vfdiv", "vse", "vsse", "vse masked",
                                               "vslideup", "vslidedown", "vrgather data",
                                               "vrgather index", "vcompress", "vredxor vs2",
                                               "vfredusum vs1", "vmslt", "vmfle", "vmxor",
                                               "vmv.x.s", "vcpop", "vmv<nr>r"};

  function automatic int dep_regs();
    int l8 = ev_ref_model_pkg::lmul8();
    return (l8 < 8) ? 1 : l8 / 8;
  endfunction

  function automatic longint unsigned dep_in(int k);
    return DEP_IN + 64'((k % 16) * 1024) + 64'(8 * rnd_range(0, 4));
  endfunction

  function automatic longint unsigned dep_out(int k);
    return DEP_OUT + 64'((k % 44) * 1024);
  endfunction

  // Whole-register store of a group, for the instruction that reads the result last
  task automatic dep_store_group(input int vd, input int nreg, input longint unsigned va);
    u_issue.issue(enc_vsr(nreg, vd, X_BASE), va);
  endtask

  // Masks and the gather index table for the current vtype
  task automatic dep_setup(input int sew, input int lcode, input bit full = 0);
    int vlmax = lmul_eighths(lcode) * VLEN / (8 * sew);
    int nreg = lmul_eighths(lcode) < 8 ? 1 : lmul_eighths(lcode) / 8;
    logic [63:0] indices[$];
    vsetvli(sew, lcode, full ? vlmax : vlmax - rnd_range(0, vlmax / 4));
    set_mask(0, rnd_mask(60));
    set_mask(DEP_SEL, rnd_mask(40));
    set_mask(DEP_MASK2, rnd_mask());
    for (int i = 0; i < nreg * VLENB / (sew / 8); i++)
    indices.push_back(64'(rnd_range(0, vlmax - 1)));
    set_group(DEP_INDEX, nreg, sew, indices);
  endtask

  // Producers write p from the source groups
  task automatic dep_produce(input int kind, input int p, input int k);
    int s = ev_ref_model_pkg::sew();
    case (kind)
      0: fma_vv(OP_FMACC, p, DEP_S1, DEP_S2);
      1: op_vv("vadd", p, DEP_S2, DEP_S1);
      2: op_vx("vmul", p, DEP_S2, rnd64());
      3: op_vv("vfsgnjn", p, DEP_S2, DEP_S1);
      4: op_vv("vfdiv", p, DEP_S2, DEP_S1);
      5: vle(s, p, (k % 4 == 3) ? dep_out(k - 3) : dep_in(k));
      6: vlse(s, p, dep_in(k), longint'(3 * s / 8));
      7: op_vx("vslidedown", p, DEP_S2, 64'd1);
      8: op_vv("vrgather", p, DEP_S2, DEP_INDEX);
      9: op_vv("vcompress", p, DEP_S2, DEP_SEL);
      10: red("vredsum", p, DEP_S2, DEP_S1);
      11: red("vfredosum", p, DEP_S2, DEP_S1);
      12: op_vv("vmsltu", p, DEP_S2, DEP_S1);
      13: op_vv("vmand", p, DEP_SEL, DEP_MASK2);
      14: op_vv("vmflt", p, DEP_S2, DEP_S1);
      default: op_v("viota", p, DEP_SEL);
    endcase
  endtask

  // Consumers read p at once; written gives the register the store behind them takes, with
  // nreg 0 when they leave nothing to store
  task automatic dep_consume(input int kind, input int p, input int k, output int written,
                             output int nreg);
    int s = ev_ref_model_pkg::sew();
    int group = dep_regs();
    written = DEP_D;
    nreg = group;
    case (kind)
      0: fma_vv(OP_FMACC, DEP_D, p, DEP_S1);
      1: fma_vf(OP_FMUL, DEP_D, rnd_scalar(s), p);
      2: begin
        fma_vv(OP_FMADD, p, DEP_S1, DEP_S2);
        written = p;
      end
      3: op_vv("vadd", DEP_D, p, DEP_S1);
      4: begin
        op_vv("vmacc", p, DEP_S1, DEP_S2);
        written = p;
      end
      5: op_v("vfcvt.x.f", DEP_D, p);
      6: op_vv("vfmax", DEP_D, DEP_S1, p);
      7: op_vv("vfdiv", DEP_D, p, DEP_S1);
      8: begin
        vse(s, p, dep_out(k) + 64'h200);
        nreg = 0;
      end
      9: begin
        vsse(s, p, dep_out(k) + 64'h100, longint'(s / 4));
        nreg = 0;
      end
      10: begin
        vse(s, p, dep_out(k) + 64'h208, 0);
        nreg = 0;
      end
      11: op_vi("vslideup", DEP_D, p, 1);
      12: op_vx("vslidedown", DEP_D, p, 64'd2);
      13: op_vv("vrgather", DEP_D, p, DEP_INDEX);
      14: op_vv("vrgather", DEP_D, DEP_S2, p);
      15: op_vv("vcompress", DEP_D, p, DEP_SEL);
      16: begin
        red("vredxor", DEP_D, p, DEP_S1);
        nreg = 1;
      end
      17: begin
        red("vfredusum", DEP_D, DEP_S2, p);
        nreg = 1;
      end
      18: begin
        op_vv("vmslt", DEP_MASK3, p, DEP_S1);
        written = DEP_MASK3;
        nreg = 1;
      end
      19: begin
        op_vv("vmfle", DEP_MASK3, p, DEP_S1);
        written = DEP_MASK3;
        nreg = 1;
      end
      20: begin
        op_vv("vmxor", DEP_MASK3, p, DEP_SEL);
        written = DEP_MASK3;
        nreg = 1;
      end
      21: begin
        op_v("vmv.x.s", X_RD, p);
        nreg = 0;
      end
      22: begin
        op_v("vcpop", X_RD, p);
        nreg = 0;
      end
      default: issue_op(enc_op("vmvnr", "vi", DEP_D, group - 1, p), "vmvnr");
    endcase
  endtask

  // Every producer followed with no gap by a consumer of its destination, and a store of the
  // consumer's result right behind it, at one vtype. Part 0 to 2 takes the pairs whose producer
  // and consumer numbers add up to it modulo 3, so the three parts cover every pair once, and
  // part 3 takes them all.
  task automatic test_dep_raw(input int sew, input int lcode, input int part);
    int k = 0;
    init_registers();
    bus_quiet();
    u_issue.mode = MODE_B2B;
    dep_setup(sew, lcode);
    for (int p = 0; p < DEP_PRODUCERS; p++) begin
      for (int c = 0; c < DEP_CONSUMERS; c++) begin
        int written;
        int nreg;
        if (part < 3 && (p + c) % 3 != part) continue;
        dep_produce(p, DEP_P, k);
        dep_consume(c, DEP_P, k, written, nreg);
        if (nreg > 0) dep_store_group(written, nreg, dep_out(k));
        k++;
      end
      dump_and_check($sformatf("dep_raw SEW %0d %s after producer %s", sew, lmul_name(lcode),
                               dep_producer_names[p]));
      check_flags($sformatf("dep_raw producer %s", dep_producer_names[p]));
      clear_flags_after_drained();
      u_issue.mode = MODE_B2B;
      // fresh masks now and then, because the producers overwrite nothing of them
      if (p % 4 == 3) dep_setup(sew, lcode);
    end
    u_issue.mode = MODE_STEP;
  endtask

  // WAR: a slow reader of a register, then a fast writer of it with no gap
  localparam int DEP_READERS = 16;
  localparam int DEP_WRITERS = 10;

  string dep_reader_names[DEP_READERS] = '{"vse", "vsse", "vse masked (v0)", "vsoxei index",
                                           "vluxei index", "vrgather data", "vrgather index",
                                           "vcompress", "vfredosum", "vfdiv", "vfsqrt",
                                           "vfmacc masked (v0)", "vfdiv masked (v0)", "vzext",
                                           "vslideup", "vredsum masked"};

  // Readers 2, 11 and 12 read v0 and their writer writes v0
  function automatic bit dep_reads_v0(int reader);
    return reader == 2 || reader == 11 || reader == 12;
  endfunction

  task automatic dep_read_slow(input int kind, input int k, output int nreg);
    int s = ev_ref_model_pkg::sew();
    nreg = dep_regs();
    case (kind)
      0: begin
        vse(s, DEP_P, dep_out(k));
        nreg = 0;
      end
      1: begin
        vsse(s, DEP_P, dep_out(k), longint'(s / 4));
        nreg = 0;
      end
      2: begin
        vse(s, DEP_S2, dep_out(k), 0);
        nreg = 0;
      end
      3: begin
        u_issue.issue(enc_indexed(1, 1, s, DEP_S1, DEP_P, 1, 1), dep_out(k));
        nreg = 0;
      end
      4: u_issue.issue(enc_indexed(0, 0, s, DEP_D, DEP_P, 1, 1), dep_in(k));
      5: op_vv("vrgather", DEP_D, DEP_P, DEP_INDEX);
      6: op_vv("vrgather", DEP_D, DEP_S2, DEP_P);
      7: op_vv("vcompress", DEP_D, DEP_P, DEP_SEL);
      8: begin
        red("vfredosum", DEP_D, DEP_P, DEP_S1);
        nreg = 1;
      end
      9: op_vv("vfdiv", DEP_D, DEP_P, DEP_S1);
      10: op_v("vfsqrt", DEP_D, DEP_P);
      11: fma_vv(OP_FMACC, DEP_D, DEP_S1, DEP_S2, 0);
      12: op_vv("vfdiv", DEP_D, DEP_S1, DEP_S2, 0);
      13: op_v((s >= 32) ? "vzext.vf4" : "vzext.vf2", DEP_D, DEP_P);
      14: op_vi("vslideup", DEP_D, DEP_P, 3);
      default: begin
        red("vredsum", DEP_D, DEP_P, DEP_S1, 0);
        nreg = 1;
      end
    endcase
  endtask

  // Fast writers of p, or of v0
  task automatic dep_write_fast(input int kind, input bit v0, input int k);
    int s = ev_ref_model_pkg::sew();
    if (v0) begin
      case (kind % 6)
        0: op_vv("vmslt", 0, DEP_S2, DEP_S1);
        1: op_vv("vmflt", 0, DEP_S2, DEP_S1);
        2: op_vv("vmand", 0, DEP_SEL, DEP_MASK2);
        3: u_issue.issue(enc_vlm(0, X_BASE), dep_in(k));
        4: op_vx("vmv.s.x", 0, 0, rnd64());
        default: red("vredsum", 0, DEP_S2, DEP_S1);
      endcase
      return;
    end
    case (kind)
      0: fma_vv(OP_FADD, DEP_P, DEP_S1, DEP_S2);
      1: op_vi("vadd", DEP_P, DEP_S2, 1);
      2: op_vv("vfsgnj", DEP_P, DEP_S1, DEP_S2);
      3: vle(s, DEP_P, dep_in(k + 5));
      4: op_vx("vslidedown", DEP_P, DEP_S2, 64'd1);
      5: red("vredsum", DEP_P, DEP_S2, DEP_S1);
      6: op_vv("vmseq", DEP_P, DEP_S2, DEP_S1);
      7: op_vv("vmand", DEP_P, DEP_SEL, DEP_MASK2);
      8: op_v("vid", DEP_P, 0);
      default: op_vx("vmv.s.x", DEP_P, 0, rnd64());
    endcase
  endtask

  // Each reader meets three writers (every writer about five times), or every writer when full
  task automatic test_dep_war(input bit full);
    int lcodes[4] = '{0, 2, 7, 1};
    int sews[4] = '{64, 32, 16, 32};
    int k = 0;
    init_registers();
    bus_noisy();
    // stores read their data at the pace of a slow W channel
    u_axi.w_ready_pct = 30;
    u_issue.resp_ready_pct = 100;
    u_issue.mode = MODE_B2B;
    for (int r = 0; r < DEP_READERS; r++) begin
      for (int w = 0; w < DEP_WRITERS; w++) begin
        int nreg;
        int v = k % 4;
        if (!full && w != r % 10 && w != (r + 3) % 10 && w != (r + 7) % 10) continue;
        if (k % 5 == 0) dep_setup(sews[v], lcodes[v]);
        else vsetvli(sews[v], lcodes[v], -1);
        // index readers need small offsets in p
        if (r == 3 || r == 4) op_vx("vand", DEP_P, DEP_S2, 64'h1F8);
        dep_read_slow(r, k, nreg);
        dep_write_fast(w, dep_reads_v0(r), k);
        if (nreg > 0) dep_store_group(DEP_D, nreg, dep_out(k) + 64'h200);
        // the new value read back
        if (dep_reads_v0(r)) vse(sews[v], DEP_S1, dep_out(k) + 64'h300, 0);
        else dep_store_group(DEP_P, dep_regs(), dep_out(k) + 64'h300);
        k++;
      end
      dump_and_check($sformatf("dep_war after reader %s", dep_reader_names[r]));
      u_issue.mode = MODE_B2B;
    end
    u_issue.mode = MODE_STEP;
  endtask

  // WAW: a slow writer and a fast one on the same register, the fast one unmasked, masked (so
  // both results merge) or at another vtype on part of the group, then a store of the group
  localparam int DEP_SLOW = 11;

  string dep_slow_names[DEP_SLOW] = '{"vfdiv", "vfredosum", "vle", "vlse", "vrgather",
                                      "vcompress", "vfmacc", "vmsltu", "vdivu", "vfsqrt",
                                      "vfcvt.f.x"};

  task automatic dep_write_slow(input int kind, input int k);
    int s = ev_ref_model_pkg::sew();
    case (kind)
      0: op_vv("vfdiv", DEP_P, DEP_S2, DEP_S1);
      1: red("vfredosum", DEP_P, DEP_S2, DEP_S1);
      2: vle(s, DEP_P, dep_in(k));
      3: vlse(s, DEP_P, dep_in(k), longint'(3 * s / 8));
      4: op_vv("vrgather", DEP_P, DEP_S2, DEP_INDEX);
      5: op_vv("vcompress", DEP_P, DEP_S2, DEP_SEL);
      6: fma_vv(OP_FMACC, DEP_P, DEP_S1, DEP_S2);
      7: op_vv("vmsltu", DEP_P, DEP_S2, DEP_S1);
      8: op_vv("vdivu", DEP_P, DEP_S2, DEP_S1);
      9: op_v("vfsqrt", DEP_P, DEP_S2);
      default: op_v("vfcvt.f.x", DEP_P, DEP_S2);
    endcase
  endtask

  task automatic dep_write_second(input int kind, input int vd, input bit vm, input int k);
    int s = ev_ref_model_pkg::sew();
    case (kind)
      0: fma_vv(OP_FADD, vd, DEP_S1, DEP_S2, vm);
      1: op_vx("vadd", vd, DEP_S2, rnd64(), vm);
      2: op_vv("vfsgnjx", vd, DEP_S2, DEP_S1, vm);
      3: vle(s, vd, dep_in(k + 7), vm);
      4: op_vx("vslidedown", vd, DEP_S2, 64'd2, vm);
      5: op_vx("vmv.s.x", vd, 0, rnd64());
      6: red("vredsum", vd, DEP_S2, DEP_S1, vm);
      7: op_vv("vmseq", vd, DEP_S2, DEP_S1, vm);
      8: op_vv("vmand", vd, DEP_SEL, DEP_MASK2);
      default: op_v("vid", vd, 0, vm);
    endcase
  endtask

  // Each slow writer meets four fast ones in one pass, or every fast one in two passes when
  // full
  task automatic test_dep_waw(input bit full);
    int lcodes[4] = '{0, 2, 1, 7};
    int sews[4] = '{64, 32, 16, 32};
    int k = 0;
    init_registers();
    u_issue.mode = MODE_B2B;
    for (int pass = 0; pass < (full ? 2 : 1); pass++) begin
      for (int a = 0; a < DEP_SLOW; a++) begin
        if (full ? pass == 0 : a[0] == 0) bus_quiet();
        else bus_noisy();
        for (int b = 0; b < 10; b++) begin
          int v = k % 4;
          int variant = (a + b + pass) % 3;
          int group;
          if (!full && b != a % 10 && b != (a + 2) % 10 && b != (a + 5) % 10 && b != (a + 7) % 10)
            continue;
          if (k % 4 == 0) dep_setup(sews[v], lcodes[v]);
          else vsetvli(sews[v], lcodes[v], -1);
          group = dep_regs();
          dep_write_slow(a, k);
          if (variant == 2) begin
            // another SEW at LMUL 1 on the second register of the group (or the register)
            vsetvli(sews[v] == 64 ? 16 : 64, 0, -1);
            dep_write_second(b, DEP_P + (group > 1 ? 1 : 0), 1, k);
            vsetvli(sews[v], lcodes[v], -1);
          end else begin
            dep_write_second(b, DEP_P, variant == 0, k);
          end
          dep_store_group(DEP_P, group, dep_out(k));
          k++;
        end
        dump_and_check($sformatf("dep_waw pass %0d after slow writer %s", pass,
                                 dep_slow_names[a]));
        u_issue.mode = MODE_B2B;
      end
    end
    u_issue.mode = MODE_STEP;
  endtask

  // One step of a chain at LMUL 1: reads src, writes dst (or stores src)
  task automatic dep_chain_step(input int unit, input int dst, input int src, input int other,
                                input int k);
    int s = ev_ref_model_pkg::sew();
    case (unit % 10)
      0: fma_vf(OP_FMUL, dst, rnd_scalar(s), src);
      1: op_vx("vadd", dst, src, 64'(k));
      2: op_vv("vfsgnjn", dst, src, other);
      3: op_vx("vslidedown", dst, src, 64'd1);
      4: red("vredsum", dst, src, other);
      5: vse(s, src, dep_out(k));
      6: vle(s, dst, dep_out(k + 43));
      7: op_vv("vmseq", dst, src, other);
      8: op_vv("vrgather", dst, src, other);
      default: op_vv("vfmax", dst, other, src);
    endcase
  endtask

  // All 16 IDs in use and freed and allocated again back to back
  task automatic test_dep_ids();
    logic [63:0] value;
    init_registers();
    bus_quiet();
    u_axi.latency_min = 40;
    u_axi.latency_max = 40;
    u_issue.mode = MODE_B2B;

    // a slow head at LMUL 8 holds the oldest ID, and a chain of short instructions on v1 to
    // v6 behind it runs out of IDs and gets them back in a burst when the head retires
    for (int round = 0; round < 5; round++) begin
      vsetvli(64, 3, -1);
      case (round % 5)
        0: op_vv("vfdiv", 8, 16, 24);
        1: red("vfredosum", 7, 16, 24);
        2: vlse(64, 8, DEP_IN, 72);
        3: vsse(64, 24, DEP_OUT + 64'h8000, -40);
        default: op_vv("vrgather", 8, 16, 24);
      endcase
      vsetvli(round[0] ? 32 : 16, round[1] ? 7 : 0, -1);
      for (int j = 0; j < 40; j++) begin
        int dst = 1 + (j % 6);
        int src = 1 + ((j + 5) % 6);
        int other = 1 + ((j + 3) % 6);
        dep_chain_step(j + round, dst, src, other, 64 * round + j);
      end
      dump_and_check($sformatf("dep_ids slow head round %0d", round));
      u_issue.mode = MODE_B2B;
    end

    // the consumer gets the ID of its producer: 16 producers, then 16 consumers each reading
    // the register of the producer 16, 15 or 17 instructions before it
    for (int round = 0; round < 6; round++) begin
      int offset = (round % 3 == 0) ? 0 : (round % 3 == 1) ? 1 : 15;
      vsetvli(round < 3 ? 64 : 32, 0, -1);
      for (int i = 0; i < 16; i++) begin
        int dst = 16 + i;
        case ((i + round) % 8)
          0: op_vv("vfdiv", dst, 8, 9);
          1: fma_vv(OP_FMACC, dst, 8, 9);
          2: op_vv("vadd", dst, 8, 9);
          3: op_vv("vfsgnjx", dst, 8, 9);
          4: vle(ev_ref_model_pkg::sew(), dst, dep_in(i));
          5: op_vv("vrgather", dst, 8, 9);
          6: red("vfredusum", dst, 8, 9);
          default: op_vv("vmsleu", dst, 8, 9);
        endcase
      end
      for (int i = 0; i < 16; i++) begin
        int src = 16 + ((i + offset) % 16);
        int dst = 1 + (i % 7);
        case ((i + round) % 5)
          0: fma_vv(OP_FADD, dst, src, 10);
          1: op_vv("vxor", dst, src, 10);
          2: op_vx("vslideup", dst, src, 64'd1);
          3: op_v("vfcvt.x.f", dst, src);
          default: red("vredmaxu", dst, src, 10);
        endcase
      end
      for (int g = 0; g < 4; g++) dep_store_group(8 * g, 8, DEP_OUT + 64'(512 * g));
      dump_and_check($sformatf("dep_ids ID reuse round %0d offset %0d", round, offset));
      u_issue.mode = MODE_B2B;
    end

    // a long chain of tiny instructions, so the IDs wrap about fifteen times, with a divide
    // every 32 instructions whose result the chain takes a few steps later
    bus_quiet();
    for (int j = 0; j < 240; j++) begin
      int dst = 1 + (j % 6);
      int src = 1 + ((j + 5) % 6);
      int other = 1 + ((j + 3) % 6);
      if (j % 40 == 0) vsetvli(j % 80 == 0 ? 64 : 16, 0, rnd_range(1, 4));
      if (j % 32 == 7) op_vv("vfdiv", 7, src, other);
      else if (j % 32 == 10) fma_vv(OP_FMACC, dst, 7, src);
      else dep_chain_step(j * 7, dst, src, other, 1000 + j);
    end
    csr_read(CSR_VL, value);
    u_issue.mode = MODE_STEP;
  endtask

  // v0 written by every kind of mask writer and used at once as a mask by every kind of
  // masked instruction, at SEW 8 LMUL 8 (both rows of v0), SEW 16 LMUL 2, SEW 64 LMUL 1 and
  // SEW 32 LMUL 1/2
  localparam int DEP_V0_WRITERS = 11;
  localparam int DEP_V0_USERS = 19;

  task automatic dep_v0_write(input int kind, input int k);
    bit fp = ev_ref_model_pkg::sew() >= 16;
    case (kind)
      0: op_vv("vmslt", 0, 8, 24);
      1: op_vv("vmadc", 0, 8, 24);
      2: op_vv(fp ? "vmflt" : "vmsleu", 0, 8, 24);
      3: op_vv("vmand", 0, 1, 2);
      4: op_vv("vmxor", 0, 1, 2);
      5: op_v("vmsbf", 0, 1);
      6: u_issue.issue(enc_vlm(0, X_BASE), dep_in(k));
      7: u_issue.issue(enc_vlr(1, 8, 0, X_BASE), dep_in(k + 1));
      8: op_vx("vmv.s.x", 0, 0, rnd64());
      9: red("vredor", 0, 8, 24);
      default: op_vv("vmsltu", 0, 8, 24, 0);
    endcase
  endtask

  task automatic dep_v0_use(input int kind, input int k, output int written, output int nreg);
    int s = ev_ref_model_pkg::sew();
    bit fp = s >= 16;
    written = 16;
    nreg = dep_regs();
    case (kind)
      0: vle(s, 16, dep_in(k), 0);
      1: begin
        vse(s, 8, dep_out(k) + 64'h200, 0);
        nreg = 0;
      end
      2: vlse(s, 16, dep_in(k), longint'(s / 4), 0);
      3: begin
        if (fp) fma_vv(OP_FMACC, 16, 8, 24, 0);
        else op_vv("vmacc", 16, 8, 24, 0);
      end
      4: op_vv("vadd", 16, 8, 24, 0);
      5: op_vv(fp ? "vfsgnj" : "vand", 16, 8, 24, 0);
      6: op_vv(fp ? "vfdiv" : "vdivu", 16, 8, 24, 0);
      7: op_vx("vslideup", 16, 8, 64'd3, 0);
      8: op_vi("vrgather", 16, 8, 1, 0);
      9: begin
        red("vredsum", 16, 8, 24, 0);
        nreg = 1;
      end
      10: begin
        op_vv("vmseq", 3, 8, 24, 0);
        written = 3;
        nreg = 1;
      end
      11: op_vv("vmerge", 16, 8, 24, 0);
      12: op_vv("vadc", 16, 8, 24, 0);
      13: op_vv("vcompress", 16, 8, 0);
      14: begin
        op_v("vcpop", X_RD, 0);
        nreg = 0;
      end
      15: begin
        op_v("vfirst", X_RD, 1, 0);
        nreg = 0;
      end
      16: begin
        u_issue.issue(enc_vsm(0, X_BASE), dep_out(k) + 64'h300);
        nreg = 0;
      end
      17: op_v("vid", 16, 0, 0);
      default: op_v("viota", 16, 1, 0);
    endcase
  endtask

  // Half of the pairs, or all of them when full
  task automatic test_dep_mask(input bit full);
    int lcodes[4] = '{3, 1, 0, 7};
    int sews[4] = '{8, 16, 64, 32};
    int k = 0;
    init_registers();
    bus_quiet();
    u_issue.mode = MODE_B2B;
    set_mask(1, rnd_mask(50));
    set_mask(2, rnd_mask(50));
    for (int w = 0; w < DEP_V0_WRITERS; w++) begin
      for (int u = 0; u < DEP_V0_USERS; u++) begin
        int v = k % 4;
        int written;
        int nreg;
        int vlmax = lmul_eighths(lcodes[v]) * VLEN / (8 * sews[v]);
        if (!full && (w + u) % 2 != 0) continue;
        vsetvli(sews[v], lcodes[v], vlmax - rnd_range(0, vlmax / 8));
        dep_v0_write(w, k);
        dep_v0_use(u, k, written, nreg);
        if (nreg > 0) dep_store_group(written, nreg, dep_out(k));
        k++;
      end
      dump_and_check($sformatf("dep_mask after v0 writer %0d", w));
      u_issue.mode = MODE_B2B;
      set_mask(1, rnd_mask(50));
    end
    u_issue.mode = MODE_STEP;
  endtask

  // A load or store that faults right behind a load, an FMA chained on it, a compare and a
  // store of the FMA result, all still in flight. The faulting load writes the FMA's
  // destination and the store's source. The handler reads vstart, and then the load is run
  // again on the mapped page, or the next instruction runs from vstart.
  task automatic test_dep_trap();
    logic [63:0] value;
    init_registers();
    bus_quiet();
    u_axi.latency_min = 12;
    u_axi.latency_max = 12;
    u_issue.mode = MODE_B2B;
    u_issue.trap_delay_max = 4;
    for (int r = 0; r < 12; r++) begin
      int sew = (r % 3 == 0) ? 64 : (r % 3 == 1) ? 32 : 16;
      int lcode = (r % 4 == 3) ? 2 : r % 2;
      int eb = sew / 8;
      int vl;
      int fault_at;
      bit store_fault = r >= 8;
      bit masked = r[0];
      longint unsigned page = VA_DATA + 64'((65 + 2 * r) * 4096);
      longint unsigned base;
      // the page below is mapped, the fault page unmapped or read-only
      map_4k(page - 64'h1000, PA_DATA + 64'((64 + 2 * r) * 4096));
      if (store_fault) map_4k(page, PA_DATA + 64'((65 + 2 * r) * 4096), 1, 0);
      vsetvli(sew, lcode, -1);
      vl = ev_ref_model_pkg::vl;
      fault_at = (r % 4 == 0) ? 0 : rnd_range(1, vl - 1);
      base = page - 64'(fault_at * eb);
      vle(sew, 8, dep_in(r));
      fma_vf(OP_FMACC, 16, rnd_scalar(sew), 8);
      if (masked) op_vv("vmslt", 0, 16, 24);
      vse(sew, 16, dep_out(r));
      // at rounds 4 to 7 a chain of short instructions fills the IDs in front of the fault
      if (r >= 4 && r < 8) begin
        for (int j = 0; j < 12; j++) op_vx("vadd", j[0] ? 12 : 4, j[0] ? 4 : 12, 64'(j));
      end
      if (store_fault) vse(sew, 16, base, !masked);
      else vle(sew, 16, base, !masked);
      u_issue.wait_response(u_issue.accepted - 1);
      csr_read(CSR_VSTART, value);
      u_issue.mode = MODE_B2B;
      if (!store_fault && r % 2 == 0) begin
        map_4k(page, PA_DATA + 64'((65 + 2 * r) * 4096));
        vle(sew, 16, base, !masked);
        fma_vv(OP_FADD, 4, 16, 8);
      end else if (!store_fault) begin
        // runs from the vstart of the fault
        fma_vv(OP_FADD, 16, 16, 8);
        vse(sew, 16, dep_out(r) + 64'h200);
      end else if (r % 2 == 0) begin
        u_issue.issue(enc_csrwi(0, CSR_VSTART));
        op_vv("vadd", 16, 16, 8);
      end else begin
        // the store runs again from vstart into a writable area
        vse(sew, 16, dep_out(r) + 64'h200 - 64'(fault_at * eb), !masked);
      end
      for (int g = 0; g < 2; g++) dep_store_group(16 * g, 8, dep_out(r) + 64'h400 + 64'(512 * g));
      dump_and_check($sformatf("dep_trap round %0d (SEW %0d, fault at %0d)", r, sew, fault_at));
      u_issue.mode = MODE_B2B;
    end
    u_issue.mode = MODE_STEP;
  endtask

  // Random stream on a small pool of register groups, so that nearly every instruction reads
  // the result of one just before it (RAW) or writes what one just before it reads or writes
  // (WAR, WAW), across every unit
  int dep_recent[$];

  function automatic int dep_slot_reg(int slot);
    int l8 = ev_ref_model_pkg::lmul8();
    if (l8 >= 64) return 8 * (1 + slot % 3);
    return 4 * slot;
  endfunction

  // A slot of the pool: recent ones mostly
  function automatic int dep_pick(int recent_pct);
    if (dep_recent.size() > 0 && rnd_pct(recent_pct))
      return dep_recent[rnd_range(0, dep_recent.size() > 3 ? 3 : dep_recent.size() - 1)];
    return rnd_range(1, 7);
  endfunction

  function automatic void dep_wrote(int slot);
    dep_recent.push_front(slot);
    if (dep_recent.size() > 4) void'(dep_recent.pop_back());
  endfunction

  task automatic random_dep_op(input int n);
    int s = ev_ref_model_pkg::sew();
    bit fp = s >= 16;
    int a = dep_pick(75);
    int b = dep_pick(40);
    int d = dep_pick(60);
    int ra = dep_slot_reg(a);
    int rb = dep_slot_reg(b);
    int rd = dep_slot_reg(d);
    int pick = rnd_range(0, 99);
    bit vm = !rnd_pct(30);
    int tries = 0;
    // an in-place update now and then, otherwise a destination apart from the sources
    while (tries < 8 && (rd == rb || (rd == ra && !(pick < 37 && rnd_pct(20))))) begin
      d = rnd_range(1, 7);
      rd = dep_slot_reg(d);
      tries++;
    end
    if (pick < 14) begin
      if (fp) random_fma_on(rd, ra, rb, vm);
      else op_vv("vmacc", rd, ra, rb, vm);
    end else if (pick < 26) begin
      case (rnd_range(0, 4))
        0: op_vv("vadd", rd, ra, rb, vm);
        1: op_vx("vsll", rd, ra, 64'(rnd_range(0, 9)), vm);
        2: op_vv("vmul", rd, ra, rb, vm);
        3: op_vv("vmerge", rd, ra, rb, 0);
        default: op_vv("vsaddu", rd, ra, rb, vm);
      endcase
    end else if (pick < 34 && fp) begin
      case (rnd_range(0, 3))
        0: op_vv("vfsgnjx", rd, ra, rb, vm);
        1: op_v("vfcvt.x.f", rd, ra, vm);
        2: op_vv("vfmin", rd, ra, rb, vm);
        default: op_v("vfcvt.f.xu", rd, ra, vm);
      endcase
    end else if (pick < 37) begin
      op_vv(fp && rnd_pct(70) ? "vfdiv" : "vdivu", rd, ra, rb, vm);
    end else if (pick < 50) begin
      longint unsigned va = DEP_IN + 64'(rnd_range(0, 5000) * (s / 8));
      if (rnd_pct(30)) va = DEP_OUT + 64'(rnd_range(0, 3000) * (s / 8));
      if (rnd_pct(70)) vle(s, rd, va, vm);
      else vlse(s, rd, va, longint'(rnd_range(-3, 3) * (s / 8)), vm);
    end else if (pick < 62) begin
      longint unsigned va = DEP_OUT + 64'(rnd_range(0, 3000) * (s / 8));
      if (rnd_pct(70)) vse(s, ra, va, vm);
      else vsse(s, ra, va, longint'(rnd_range(-3, 3) * (s / 8)), vm);
      return;
    end else if (pick < 76) begin
      // at LMUL 8 the pool has three groups, so a slide down stands in for an overlap
      if (rd == ra || rd == rb) op_vx("vslidedown", rd, ra, 64'(rnd_range(0, 9)), vm);
      else case (rnd_range(0, 5))
        0: op_vx("vslidedown", rd, ra, 64'(rnd_range(0, 9)), vm);
        1: op_vi("vslideup", rd, ra, rnd_range(0, 9), vm);
        2: op_vv("vrgather", rd, ra, rb, vm);
        3: op_vv("vcompress", rd, ra, DEP_SEL);
        4: op_vx("vmv.s.x", rd, 0, rnd64());
        default: op_v("viota", rd, DEP_SEL, vm);
      endcase
    end else if (pick < 84) begin
      string names[6] = '{"vredsum", "vredmaxu", "vfredusum", "vfredosum", "vfredmax", "vredxor"};
      red(names[fp ? rnd_range(0, 5) : rnd_range(0, 1)], rd, ra, rb, vm);
    end else if (pick < 92) begin
      // a mask into v0 from a recent result, or into the selector
      int mask_vd = rnd_pct(70) ? 0 : DEP_SEL;
      case (rnd_range(0, 3))
        0: op_vv("vmslt", mask_vd, ra, rb);
        1: op_vv(fp ? "vmfle" : "vmsltu", mask_vd, ra, rb);
        2: op_vv("vmand", mask_vd, ra, DEP_SEL);
        default: op_vx("vmseq", mask_vd, ra, 64'(rnd_range(0, 3)));
      endcase
      return;
    end else if (pick < 96) begin
      case (rnd_range(0, 2))
        0: op_v("vmv.x.s", X_RD, ra);
        1: op_v("vcpop", X_RD, ra, vm);
        default: op_v("vfirst", X_RD, ra, vm);
      endcase
      return;
    end else begin
      if (rnd_pct(30)) csr_write_vstart(rnd_range(0, ev_ref_model_pkg::vl));
      else dep_random_vset();
      return;
    end
    dep_wrote(d);
  endtask

  task automatic random_fma_on(input int vd, input int vs1, input int vs2, input bit vm);
    fma_op_e op = fma_op_e'(rnd_pct(50) ? rnd_range(0, 7) : rnd_range(OP_FADD, OP_FMUL));
    u_issue.frm = rnd_frm();
    if (rnd_pct(30) || !fma_has_vv(op))
      fma_vf(op, vd, rnd_scalar(ev_ref_model_pkg::sew()), vs2, vm);
    else fma_vv(op, vd, vs1, vs2, vm);
    u_issue.frm = FRM_RNE;
  endtask

  task automatic dep_random_vset();
    int sews[4] = '{16, 32, 64, 8};
    int lcodes[5] = '{0, 1, 2, 7, 3};
    int sew = sews[rnd_pct(92) ? rnd_range(0, 2) : 3];
    int lcode = lcodes[rnd_pct(90) ? rnd_range(0, 3) : 4];
    if (sew == 64 && lcode == 7) lcode = 0;
    vsetvli(sew, lcode, rnd_pct(60) ? -1 : rnd_range(1, 300), rnd64()[0], rnd64()[0]);
  endtask

  task automatic random_dep(input int count, input issue_mode_e mode, input bit noisy);
    bit step_dumps = $test$plusargs("STEP_DUMPS");
    if (step_dumps) mode = MODE_STEP;
    if (noisy) bus_noisy();
    else bus_quiet();
    init_registers();
    set_mask(0, rnd_mask(60));
    set_mask(DEP_SEL, rnd_mask(40));
    dep_recent.delete();
    u_issue.mode = mode;
    skip_unknown_start();
    vsetvli(32, 0, -1);
    for (int n = 0; n < count; n++) begin
      random_dep_op(n);
      if (mode == MODE_STEP) begin
        wait_drained();
        check_flags($sformatf("after instruction %0d", n));
        dump_and_check($sformatf("after instruction %0d", n));
      end
      if (noisy && n % 80 == 79) begin
        if (rnd_pct(50)) bus_quiet();
        else bus_noisy();
      end
    end
    u_issue.mode = MODE_STEP;
    skip_unknown_stop("random dependency stream");
  endtask

  `EV_TEST("dep_ids", test_dep_ids())
  `EV_TEST("dep_trap", test_dep_trap())

  initial begin
    bit chosen;
    int sew;
    int lcode;
    int part;
    test_processes++;
    wait (test_start);
    chosen = 1;
    sew = 64;
    lcode = 0;
    part = 3;
    case (test_name)
      "dep_raw_e64m1": part = 0;
      "dep_raw_e32m2": begin
        sew = 32;
        lcode = 1;
        part = 1;
      end
      "dep_raw_e16mf2": begin
        sew = 16;
        lcode = 7;
        part = 2;
      end
      "dep_raw_full_e64m1": ;
      "dep_raw_full_e32m4": begin
        sew = 32;
        lcode = 2;
      end
      "dep_raw_full_e16mf2": begin
        sew = 16;
        lcode = 7;
      end
      default: chosen = 0;
    endcase
    if (chosen) begin
      tests_chosen++;
      test_dep_raw(sew, lcode, part);
    end
    test_processes_done++;
  end

  initial begin
    test_processes++;
    wait (test_start);
    case (test_name)
      "dep_war", "dep_war_full": begin
        tests_chosen++;
        test_dep_war(test_name == "dep_war_full");
      end
      "dep_waw", "dep_waw_full": begin
        tests_chosen++;
        test_dep_waw(test_name == "dep_waw_full");
      end
      "dep_mask", "dep_mask_full": begin
        tests_chosen++;
        test_dep_mask(test_name == "dep_mask_full");
      end
      default: ;
    endcase
    test_processes_done++;
  end

  initial begin
    int count;
    issue_mode_e mode;
    bit noisy;
    test_processes++;
    wait (test_start);
    count = 0;
    mode  = MODE_B2B;
    noisy = 0;
    case (test_name)
      "random_dep_b2b": count = 300;
      "random_dep_noisy": begin
        count = 300;
        noisy = 1;
      end
      "random_dep_memwait": begin
        count = 300;
        mode  = MODE_MEMWAIT;
        noisy = 1;
      end
      "random_dep_long": begin
        count = 3000;
        noisy = 1;
      end
      default: ;
    endcase
    if (count != 0) begin
      tests_chosen++;
      random_dep(count, mode, noisy);
    end
    test_processes_done++;
  end
