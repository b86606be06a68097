// Source rows outside an instruction's groups, and the cost of the registered write owners

  localparam longint unsigned OWN_AREA = VA_DATA + 64'(24 * 4096);
  localparam longint unsigned OWN_LOAD_AREA = VA_DATA + 64'(36 * 4096);

  // W beats and fflags updates with their cycles, while a test logs them
  typedef struct {
    longint cycle;
    longint unsigned addr;
  } own_beat_t;

  bit own_log_on = 0;
  longint unsigned own_aw_q[$];
  int own_w_beat = 0;
  own_beat_t own_w_log[$];
  longint own_flag_log[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      own_aw_q.delete();
      own_w_beat = 0;
    end else begin
      if (awvalid && awready) own_aw_q.push_back(64'(awaddr));
      if (wvalid && wready && own_aw_q.size() > 0) begin
        if (own_log_on) begin
          own_beat_t b;
          b.cycle = longint'(cycle);
          b.addr = (own_aw_q[0] & ~64'h1F) + 64'(32 * own_w_beat);
          own_w_log.push_back(b);
        end
        own_w_beat++;
        if (wlast) begin
          void'(own_aw_q.pop_front());
          own_w_beat = 0;
        end
      end
      if (own_log_on && fflags_valid) own_flag_log.push_back(longint'(cycle));
    end
  end

  task automatic own_log_start();
    wait_drained();
    own_w_log.delete();
    own_flag_log.delete();
    own_log_on = 1;
  endtask

  // First W beat that carries a byte of [va, va + bytes), or -1
  function automatic longint own_first_w(longint unsigned va, int bytes);
    longint unsigned pa = va_to_pa(va);
    foreach (own_w_log[k])
    if (own_w_log[k].addr + 64'd32 > pa && own_w_log[k].addr < pa + 64'(bytes))
      return own_w_log[k].cycle;
    return -1;
  endfunction

  // Sources of the long divide: v8 = v16 / v8 at FP64 and LMUL 8, every element normal and
  // inexact, so every word iterates and the divide retires with NX
  task automatic own_divide_operands();
    logic [63:0] dividends[$];
    logic [63:0] divisors[$];
    for (int i = 0; i < 64; i++) begin
      dividends.push_back(64'h3FF0_0000_0000_0000 + 64'(i) * 64'h0000_0123_4567_89AB);
      divisors.push_back(64'h4008_0000_0000_0000 + 64'(i) * 64'h0000_0000_0011_1111);
    end
    set_group(16, 8, 64, dividends);
    set_group(8, 8, 64, divisors);
  endtask

  // Instruction forms whose steps could name a row past their groups. Sources sit at the top
  // registers, the destination is vd, and scalar results go to x[X_RD].
  typedef enum int {
    OWN_NSRL_WI,
    OWN_NSRA_WX,
    OWN_NCLIPU_WI,
    OWN_NSRL_WV,
    OWN_FNCVT,
    OWN_WADDU_VV,
    OWN_WADD_WV,
    OWN_FWCVT,
    OWN_ZEXT2,
    OWN_ZEXT4,
    OWN_ZEXT8,
    OWN_FWMACC,
    OWN_MSEQ,
    OWN_MADC,
    OWN_MAND,
    OWN_IOTA,
    OWN_GATHER16,
    OWN_LUXEI16,
    OWN_LUXEI64
  } own_form_e;

  function automatic string own_form_name(own_form_e form, int top);
    case (form)
      OWN_NSRL_WI: return $sformatf("vnsrl.wi vd, v%0d, 3", top);
      OWN_NSRA_WX: return $sformatf("vnsra.wx vd, v%0d, x", top);
      OWN_NCLIPU_WI: return $sformatf("vnclipu.wi vd, v%0d, 1", top);
      OWN_NSRL_WV: return $sformatf("vnsrl.wv vd, v%0d, v%0d", top, top - 1);
      OWN_FNCVT: return $sformatf("vfncvt.f.f.w vd, v%0d", top);
      OWN_WADDU_VV: return $sformatf("vwaddu.vv vd, v%0d, v%0d", top, top);
      OWN_WADD_WV: return $sformatf("vwadd.wv vd, v%0d, v%0d", top, top - 1);
      OWN_FWCVT: return $sformatf("vfwcvt.f.f.v vd, v%0d", top);
      OWN_ZEXT2: return $sformatf("vzext.vf2 vd, v%0d", top);
      OWN_ZEXT4: return $sformatf("vzext.vf4 vd, v%0d", top);
      OWN_ZEXT8: return $sformatf("vzext.vf8 vd, v%0d", top);
      OWN_FWMACC: return $sformatf("vfwmacc.vv vd, v%0d, v%0d", top, top - 1);
      OWN_MSEQ: return $sformatf("vmseq.vv vd, v%0d, v%0d", top, top - 1);
      OWN_MADC: return $sformatf("vmadc.vv vd, v%0d, v%0d", top, top - 1);
      OWN_MAND: return $sformatf("vmand.mm vd, v%0d, v%0d", top, top - 1);
      OWN_IOTA: return $sformatf("viota.m vd, v%0d", top);
      OWN_GATHER16: return $sformatf("vrgatherei16.vv vd, v%0d, v%0d", top - 1, top);
      OWN_LUXEI16: return $sformatf("vluxei16.v vd, (a), v%0d", top);
      default: return $sformatf("vluxei64.v vd, (a), v%0d", top);
    endcase
  endfunction

  task automatic own_form_issue(input own_form_e form, input int vd, input int top);
    case (form)
      OWN_NSRL_WI: op_vi("vnsrl", vd, top, 3);
      OWN_NSRA_WX: op_vx("vnsra", vd, top, 64'd5);
      OWN_NCLIPU_WI: op_vi("vnclipu", vd, top, 1);
      OWN_NSRL_WV: op_vv("vnsrl", vd, top, top - 1);
      OWN_FNCVT: op_v("vfncvt.f.f", vd, top);
      OWN_WADDU_VV: op_vv("vwaddu", vd, top, top);
      OWN_WADD_WV: op_vv("vwadd.w", vd, top, top - 1);
      OWN_FWCVT: op_v("vfwcvt.f.f", vd, top);
      OWN_ZEXT2: op_v("vzext.vf2", vd, top);
      OWN_ZEXT4: op_v("vzext.vf4", vd, top);
      OWN_ZEXT8: op_v("vzext.vf8", vd, top);
      OWN_FWMACC: fma_vv(OP_FWMACC, vd, top, top - 1);
      OWN_MSEQ: op_vv("vmseq", vd, top, top - 1);
      OWN_MADC: op_vv("vmadc", vd, top, top - 1);
      OWN_MAND: op_vv("vmand", vd, top, top - 1);
      OWN_IOTA: op_v("viota", vd, top);
      OWN_GATHER16: op_vv("vrgatherei16", vd, top - 1, top);
      OWN_LUXEI16: u_issue.issue(enc_indexed(0, 0, 16, vd, top, 1, 1), OWN_LOAD_AREA);
      default: u_issue.issue(enc_indexed(0, 0, 64, vd, top, 1, 1), OWN_LOAD_AREA);
    endcase
  endtask

  // Offsets below 4 KiB at the index EEW of the indexed forms, in the top register
  task automatic own_form_indices(input own_form_e form, input int top);
    logic [63:0] offsets[$];
    int eew = (form == OWN_LUXEI64) ? 64 : 16;
    if (form != OWN_LUXEI16 && form != OWN_LUXEI64 && form != OWN_GATHER16) return;
    for (int i = 0; i < VLENB * 8 / eew; i++)
    offsets.push_back(form == OWN_GATHER16 ? 64'(rnd_range(0, 40)) : 64'(rnd_range(0, 4095)));
    set_group(top, 1, eew, offsets);
  endtask

  // The writer of the outside register that finishes last. The long divide is followed by a
  // move of its last register into the outside register, through a unit other than the one of
  // the form under test, so that the form does not queue behind it. With direct set, the divide
  // writes v0 to v7 itself.
  task automatic own_blocker(input int outside, input bit direct, input own_form_e form);
    vsetvli(64, 3, -1);
    if (direct) begin
      op_vv("vfdiv", 0, 16, 8);
      return;
    end
    op_vv("vfdiv", 8, 16, 8);
    vsetvli(64, 0, -1);
    if (form == OWN_FWMACC) issue_op(enc_op("vmvnr", "vi", outside, 0, 15), "vmvnr");
    else if (form inside {OWN_FNCVT, OWN_FWCVT}) op_vv("vadd", outside, 15, 15);
    else fma_vv(OP_FADD, outside, 15, 15);
  endtask

  // One case: the blocker, the form at its SEW and LMUL, a store of vd and a store of the outside
  // register. The store of vd must leave before the divide retires (its fflags update), because
  // the form needs nothing the divide or the move writes.
  int own_case_count = 0;
  int own_case_failures = 0;

  task automatic own_outside_case(input own_form_e form, input int sew, input int lcode,
                                  input int top, input int outside, input bit direct = 0);
    longint unsigned va = OWN_AREA + 64'(own_case_count * 256);
    int vd = direct ? 26 : 2;
    int traps_before = u_issue.traps_seen;
    longint form_accept;
    longint vd_w;
    longint outside_w;
    longint retire;
    longint drained_at;
    string where = $sformatf("%s at SEW %0d %s, %s v%0d", own_form_name(form, top), sew,
                             lmul_name(lcode),
                             string'(direct ? "divide into" : "divide and move into"), outside);
    own_case_count++;
    u_issue.mode = MODE_STEP;
    own_divide_operands();
    vsetvli(sew, lcode, -1);
    own_form_indices(form, top);
    own_log_start();
    u_issue.mode = MODE_B2B;
    own_blocker(outside, direct, form);
    vsetvli(sew, lcode, -1);
    own_form_issue(form, vd, top);
    form_accept = u_issue.last_accept_cycle;
    u_issue.issue(enc_vsr(1, vd, X_BASE), va);
    u_issue.issue(enc_vsr(1, outside, X_BASE), va + 64'h80);
    wait_drained();
    drained_at = longint'(cycle);
    own_log_on = 0;
    u_issue.mode = MODE_STEP;
    vd_w = own_first_w(va, VLENB);
    outside_w = own_first_w(va + 64'h80, VLENB);
    retire = own_flag_log.size() > 0 ? own_flag_log[0] : -1;
    tb_info($sformatf("outside row: %s: form accepted at %0d, vd store data at %0d (%0d later), divide retired at %0d, v%0d store data at %0d, drained at %0d",
                      where, form_accept, vd_w, vd_w - form_accept, retire, outside, outside_w,
                      drained_at));
    if (u_issue.traps_seen != traps_before)
      tb_error($sformatf("outside row: %s: an instruction of the case was answered with a trap",
                         where));
    else if (vd_w < 0 || outside_w < 0 || retire < 0)
      tb_error($sformatf("outside row: %s: a store or the divide's fflags update was not seen",
                         where));
    else if (vd_w >= retire) begin
      tb_error($sformatf("outside row: %s: the store of vd left at cycle %0d, %0d cycles after the form's acceptance and after the divide retired (cycle %0d)",
                         where, vd_w, vd_w - form_accept, retire));
      own_case_failures++;
    end
    check_flags(where);
    dump_and_check(where);
  endtask

  // The same forms with a hazard on their own top register, which a step that runs past the
  // group must not lose. With war clear, the long divide and a move write the top register (RAW),
  // and the form must read the moved value. With war set, the form waits in its unit behind an
  // integer add at LMUL 8 that chains on the divide, and a younger FMA overwrites the top register
  // at once (WAR), so the form must still read the old value.
  task automatic own_source_case(input own_form_e form, input int sew, input int lcode,
                                 input int top, input bit war);
    longint unsigned va = OWN_AREA + 64'(own_case_count * 256);
    int vd = 26;
    int traps_before = u_issue.traps_seen;
    longint form_accept;
    longint vd_w;
    string where = $sformatf("%s at SEW %0d %s, %s of v%0d", own_form_name(form, top), sew,
                             lmul_name(lcode), string'(war ? "younger writer" : "older writer"),
                             top);
    own_case_count++;
    u_issue.mode = MODE_STEP;
    own_divide_operands();
    vsetvli(sew, lcode, -1);
    own_form_indices(form, top);
    own_log_start();
    u_issue.mode = MODE_B2B;
    if (war) begin
      vsetvli(64, 3, -1);
      op_vv("vfdiv", 8, 16, 8);
      op_vv("vadd", 0, 8, 8);
    end else begin
      own_blocker(top, 0, form);
    end
    vsetvli(sew, lcode, -1);
    own_form_issue(form, vd, top);
    form_accept = u_issue.last_accept_cycle;
    if (war) begin
      vsetvli(64, 0, -1);
      fma_vv(OP_FADD, top, 20, 20);
    end
    u_issue.issue(enc_vsr(1, vd, X_BASE), va);
    wait_drained();
    own_log_on = 0;
    u_issue.mode = MODE_STEP;
    vd_w = own_first_w(va, VLENB);
    tb_info($sformatf("outside row: %s: form accepted at %0d, vd store data at %0d (%0d later)",
                      where, form_accept, vd_w, vd_w - form_accept));
    if (u_issue.traps_seen != traps_before)
      tb_error($sformatf("outside row: %s: an instruction of the case was answered with a trap",
                         where));
    check_flags(where);
    dump_and_check(where);
  endtask

  // The cases run from tables, so that each case task is expanded once in the testbench
  typedef struct {
    own_form_e form;
    int sew;
    int lcode;
    int top;
    int outside;
    bit direct;
  } own_outside_t;

  typedef struct {
    own_form_e form;
    int sew;
    int lcode;
    int top;
    bit war;
  } own_source_t;

  task automatic test_outside_row();
    own_outside_t outside_cases[$];
    own_source_t source_cases[$];

    init_registers();
    bus_quiet();
    u_issue.frm = FRM_RNE;

    // narrowing: vs2 in v31 runs into v0, vs2 in v30 into v31
    outside_cases.push_back(own_outside_t'{OWN_NSRL_WI, 32, 7, 31, 0, 1'b1});
    outside_cases.push_back(own_outside_t'{OWN_NSRL_WI, 32, 7, 31, 0, 1'b0});
    outside_cases.push_back(own_outside_t'{OWN_NSRL_WI, 16, 6, 31, 0, 1'b0});
    outside_cases.push_back(own_outside_t'{OWN_NSRL_WI, 16, 7, 31, 0, 1'b0});
    outside_cases.push_back(own_outside_t'{OWN_NSRL_WI, 8, 5, 31, 0, 1'b0});
    outside_cases.push_back(own_outside_t'{OWN_NSRL_WI, 8, 6, 31, 0, 1'b1});
    outside_cases.push_back(own_outside_t'{OWN_NSRL_WI, 8, 7, 31, 0, 1'b0});
    outside_cases.push_back(own_outside_t'{OWN_NSRL_WI, 32, 7, 30, 31, 1'b0});
    outside_cases.push_back(own_outside_t'{OWN_NSRA_WX, 8, 6, 31, 0, 1'b0});
    outside_cases.push_back(own_outside_t'{OWN_NCLIPU_WI, 16, 7, 31, 0, 1'b0});
    outside_cases.push_back(own_outside_t'{OWN_NSRL_WV, 32, 7, 31, 0, 1'b0});
    outside_cases.push_back(own_outside_t'{OWN_FNCVT, 32, 7, 31, 0, 1'b0});
    outside_cases.push_back(own_outside_t'{OWN_FNCVT, 16, 6, 31, 0, 1'b0});

    // widening, extension and widening FMA with the narrow sources in v31
    outside_cases.push_back(own_outside_t'{OWN_WADDU_VV, 32, 7, 31, 0, 1'b0});
    outside_cases.push_back(own_outside_t'{OWN_WADDU_VV, 8, 5, 31, 0, 1'b0});
    outside_cases.push_back(own_outside_t'{OWN_WADDU_VV, 32, 0, 31, 0, 1'b0});
    outside_cases.push_back(own_outside_t'{OWN_WADD_WV, 16, 7, 31, 0, 1'b0});
    outside_cases.push_back(own_outside_t'{OWN_FWCVT, 16, 7, 31, 0, 1'b0});
    outside_cases.push_back(own_outside_t'{OWN_ZEXT2, 16, 7, 31, 0, 1'b0});
    outside_cases.push_back(own_outside_t'{OWN_ZEXT4, 32, 7, 31, 0, 1'b0});
    outside_cases.push_back(own_outside_t'{OWN_ZEXT8, 64, 0, 31, 0, 1'b0});
    outside_cases.push_back(own_outside_t'{OWN_FWMACC, 32, 7, 31, 0, 1'b0});

    // mask results and mask and index sources
    outside_cases.push_back(own_outside_t'{OWN_MSEQ, 8, 5, 31, 0, 1'b0});
    outside_cases.push_back(own_outside_t'{OWN_MSEQ, 32, 7, 31, 0, 1'b0});
    outside_cases.push_back(own_outside_t'{OWN_MADC, 16, 6, 31, 0, 1'b0});
    outside_cases.push_back(own_outside_t'{OWN_MAND, 8, 7, 31, 0, 1'b0});
    outside_cases.push_back(own_outside_t'{OWN_IOTA, 8, 7, 31, 0, 1'b0});
    outside_cases.push_back(own_outside_t'{OWN_GATHER16, 8, 7, 31, 0, 1'b0});
    outside_cases.push_back(own_outside_t'{OWN_LUXEI16, 8, 7, 31, 0, 1'b0});
    outside_cases.push_back(own_outside_t'{OWN_LUXEI64, 8, 5, 31, 0, 1'b0});


    // hazards on the top register itself
    source_cases.push_back(own_source_t'{OWN_NSRL_WI, 32, 7, 31, 1'b0});
    source_cases.push_back(own_source_t'{OWN_NSRL_WI, 8, 5, 31, 1'b0});
    source_cases.push_back(own_source_t'{OWN_NSRL_WV, 32, 7, 31, 1'b0});
    source_cases.push_back(own_source_t'{OWN_FNCVT, 32, 7, 31, 1'b0});
    source_cases.push_back(own_source_t'{OWN_WADDU_VV, 32, 7, 31, 1'b0});
    source_cases.push_back(own_source_t'{OWN_WADDU_VV, 32, 0, 31, 1'b0});
    source_cases.push_back(own_source_t'{OWN_ZEXT4, 32, 7, 31, 1'b0});
    source_cases.push_back(own_source_t'{OWN_FWMACC, 32, 7, 31, 1'b0});
    source_cases.push_back(own_source_t'{OWN_MSEQ, 8, 5, 31, 1'b0});
    source_cases.push_back(own_source_t'{OWN_MAND, 8, 7, 31, 1'b0});
    source_cases.push_back(own_source_t'{OWN_GATHER16, 8, 7, 31, 1'b0});
    source_cases.push_back(own_source_t'{OWN_LUXEI16, 8, 7, 31, 1'b0});
    source_cases.push_back(own_source_t'{OWN_NSRL_WI, 32, 7, 31, 1'b1});
    source_cases.push_back(own_source_t'{OWN_NSRL_WI, 16, 6, 31, 1'b1});
    source_cases.push_back(own_source_t'{OWN_NSRL_WI, 8, 5, 31, 1'b1});
    source_cases.push_back(own_source_t'{OWN_NSRL_WI, 32, 7, 30, 1'b1});
    source_cases.push_back(own_source_t'{OWN_NCLIPU_WI, 16, 7, 31, 1'b1});
    source_cases.push_back(own_source_t'{OWN_NSRL_WV, 32, 7, 31, 1'b1});
    source_cases.push_back(own_source_t'{OWN_WADDU_VV, 32, 7, 31, 1'b1});
    source_cases.push_back(own_source_t'{OWN_WADDU_VV, 32, 0, 31, 1'b1});
    source_cases.push_back(own_source_t'{OWN_WADD_WV, 16, 7, 31, 1'b1});
    source_cases.push_back(own_source_t'{OWN_ZEXT2, 16, 7, 31, 1'b1});
    source_cases.push_back(own_source_t'{OWN_ZEXT8, 64, 0, 31, 1'b1});
    source_cases.push_back(own_source_t'{OWN_MSEQ, 32, 7, 31, 1'b1});
    source_cases.push_back(own_source_t'{OWN_MADC, 16, 6, 31, 1'b1});

    foreach (outside_cases[i])
      own_outside_case(outside_cases[i].form, outside_cases[i].sew, outside_cases[i].lcode,
                       outside_cases[i].top, outside_cases[i].outside, outside_cases[i].direct);
    tb_info($sformatf("outside row: %0d of %0d cases waited for the divide", own_case_failures,
                      own_case_count));
    foreach (source_cases[i])
      own_source_case(source_cases[i].form, source_cases[i].sew, source_cases[i].lcode,
                      source_cases[i].top, source_cases[i].war);
  endtask

  // Registered write owners. A shared port that writes a bank owned by another port is turned
  // away once, so its row costs a cycle. The cases put that row on the path to a store, whose
  // first W beat gives the time.
  typedef enum int {
    OWN_AFTER_LOAD,
    OWN_AFTER_LOAD_DRAINED,
    OWN_AFTER_SELF_DRAINED
  } own_before_e;

  function automatic string own_before_name(own_before_e prior);
    case (prior)
      OWN_AFTER_LOAD: return "directly behind a load";
      OWN_AFTER_LOAD_DRAINED: return "behind a drained load";
      default: return "behind a drained write of its own port";
    endcase
  endfunction

  // The writes under test: a slide into v16 (ev_perm), vmand.mm into v0 (ev_perm's mask writer)
  // and vredsum into v4 (ev_red)
  function automatic string own_op_name(int op);
    return op == 0 ? "vslidedown.vi" : op == 1 ? "vmand.mm into v0" : "vredsum.vs";
  endfunction

  task automatic own_op_issue(input int op, input bit other);
    case (op)
      0: op_vi("vslidedown", other ? 20 : 16, 24, 1);
      1: op_vv("vmand", 0, other ? 3 : 1, 2);
      default: red("vredsum", other ? 5 : 4, 24, 6);
    endcase
  endtask

  // The write behind the writer given by prior, then a store of its destination. The load
  // writes v8, or v0 for the mask write.
  task automatic own_bubble_case(input int sew, input int lcode, input own_before_e prior,
                                 input int op, output longint to_store,
                                 output longint to_drained);
    longint unsigned va = OWN_AREA + 64'h8000 + 64'(own_case_count * 256);
    int vd = op == 0 ? 16 : op == 1 ? 0 : 4;
    longint first;
    longint accept;
    longint store_w;
    own_case_count++;
    u_issue.mode = MODE_STEP;
    vsetvli(sew, lcode, -1);
    own_log_start();
    u_issue.accept_cycles.delete();
    u_issue.record_accepts = 1;
    u_issue.mode = MODE_B2B;
    if (prior == OWN_AFTER_SELF_DRAINED) own_op_issue(op, 1);
    else vle(sew, op == 1 ? 0 : 8, OWN_LOAD_AREA + 64'(own_case_count * 128));
    if (prior != OWN_AFTER_LOAD) begin
      wait_drained();
      u_issue.accept_cycles.delete();
    end
    own_op_issue(op, 0);
    accept = u_issue.last_accept_cycle;
    u_issue.issue(enc_vsr(1, vd, X_BASE), va);
    wait_drained();
    own_log_on = 0;
    u_issue.record_accepts = 0;
    u_issue.mode = MODE_STEP;
    first = longint'(u_issue.accept_cycles[0]);
    store_w = own_first_w(va, VLENB);
    to_store = store_w - accept;
    to_drained = longint'(cycle) - first;
    if (store_w < 0) tb_error("owner bubble: the store of the destination was not seen");
  endtask

  task automatic test_owner_bubble();
    int sews[2] = '{32, 64};
    int lcodes[2] = '{7, 0};
    string reds[3] = '{"vredsum", "vfredusum", "vfredosum"};
    int red_sews[3] = '{64, 32, 64};
    int red_lcodes[3] = '{0, 3, 0};
    init_registers();
    bus_quiet();
    set_mask(1, rnd_mask(50));
    set_mask(2, rnd_mask(50));
    set_mask(3, rnd_mask(50));

    // each write behind a load, behind a load that has drained, and behind a drained write of
    // its own port. At LMUL 1/2 the load's one row and the slide's first row share bank 0; at
    // LMUL 1 the load ends in bank 1.
    foreach (sews[s]) begin
      for (int op = 0; op < 3; op++) begin
        longint to_store[3];
        longint to_drained[3];
        for (int b = 0; b < 3; b++) begin
          own_bubble_case(sews[s], lcodes[s], own_before_e'(b), op, to_store[b], to_drained[b]);
          tb_info($sformatf("owner bubble: %s at SEW %0d %s %s: %0d cycles from its acceptance to the first W beat of its store, %0d cycles from the first acceptance to drained",
                            own_op_name(op), sews[s], lmul_name(lcodes[s]),
                            own_before_name(own_before_e'(b)), to_store[b], to_drained[b]));
        end
        tb_info($sformatf("owner bubble: %s at SEW %0d %s: behind a drained load %0d cycles more than behind its own port",
                          own_op_name(op), sews[s], lmul_name(lcodes[s]),
                          to_store[1] - to_store[2]));
      end
      dump_and_check($sformatf("owner bubble at SEW %0d %s", sews[s], lmul_name(lcodes[s])));
    end

    // one reduction and a chain of eight, each taking the result of the one before as vs1
    foreach (reds[r]) begin
      longint cycles[2];
      for (int n = 0; n < 2; n++) begin
        int count = n == 0 ? 1 : 8;
        vsetvli(red_sews[r], red_lcodes[r], -1);
        own_log_start();
        u_issue.accept_cycles.delete();
        u_issue.record_accepts = 1;
        u_issue.mode = MODE_B2B;
        for (int k = 0; k < count; k++) red(reds[r], 4, 24, 4);
        wait_drained();
        own_log_on = 0;
        u_issue.record_accepts = 0;
        u_issue.mode = MODE_STEP;
        cycles[n] = longint'(cycle) - longint'(u_issue.accept_cycles[0]);
      end
      tb_info($sformatf("owner bubble: %s at SEW %0d %s: one takes %0d cycles and a chain of eight %0d from the first acceptance to drained, %.1f cycles for each further one",
                        reds[r], red_sews[r], lmul_name(red_lcodes[r]), cycles[0], cycles[1],
                        real'(cycles[1] - cycles[0]) / 7.0));
      check_flags($sformatf("%s chain", reds[r]));
      dump_and_check($sformatf("%s chain", reds[r]));
    end
  endtask

  `EV_TEST("outside_row", test_outside_row())
  `EV_TEST("owner_bubble", test_owner_bubble())
