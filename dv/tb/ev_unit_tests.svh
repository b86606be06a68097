// Directed and random tests of the integer, fixed-point, conversion, divide and permutation
// instructions

  localparam int X_SCALAR = 5;

  // Encoding by name, found through the model's decoder; form is vv, vx, vi, vf, or v for the
  // unary instructions whose vs1 field selects the operation
  function automatic logic [31:0] enc_op(string name, string form, int vd, int src, int vs2,
                                         bit vm = 1); /*verilator no_inline_task*/
    bit unary = form == "v";
    logic [2:0] categories[$];
    if (form == "vv" || unary) begin
      categories.push_back(3'd0);
      categories.push_back(3'd2);
      categories.push_back(3'd1);
    end else if (form == "vx") begin
      categories.push_back(3'd4);
      categories.push_back(3'd6);
    end else if (form == "vi") begin
      categories.push_back(3'd3);
    end else begin
      categories.push_back(3'd5);
    end
    foreach (categories[k]) begin
      for (int f6 = 0; f6 < 64; f6++) begin
        for (int sel = 0; sel < (unary ? 32 : 1); sel++) begin
          if (ev_ref_model_pkg::opv_name(categories[k], 6'(f6), unary ? sel : src, vs2, vm) == name)
            return {6'(f6), vm, 5'(vs2), unary ? 5'(sel) : 5'(src), categories[k], 5'(vd), OPC_OPV};
        end
      end
    end
    return 0;
  endfunction

  task automatic issue_op(input logic [31:0] insn, input string name, input logic [63:0] rs1 = 0);
    if (insn == 0) tb_error($sformatf("no encoding of %s", name));
    else u_issue.issue(insn, rs1);
  endtask

  // vd, vs2 and vs1 / scalar / immediate in the assembler's order
  task automatic op_vv(string name, int vd, int vs2, int vs1, bit vm = 1);
    issue_op(enc_op(name, "vv", vd, vs1, vs2, vm), name);
  endtask

  task automatic op_vx(string name, int vd, int vs2, logic [63:0] x, bit vm = 1);
    issue_op(enc_op(name, "vx", vd, X_SCALAR, vs2, vm), name, x);
  endtask

  task automatic op_vi(string name, int vd, int vs2, int imm, bit vm = 1);
    issue_op(enc_op(name, "vi", vd, imm & 31, vs2, vm), name);
  endtask

  task automatic op_vf(string name, int vd, int vs2, logic [63:0] f, bit vm = 1);
    issue_op(enc_op(name, "vf", vd, F_SCALAR, vs2, vm), name, f);
  endtask

  task automatic op_v(string name, int vd, int vs2, bit vm = 1);
    issue_op(enc_op(name, "v", vd, 0, vs2, vm), name);
  endtask

  // A register group filled from memory with values[i % size] at eew; the area of each call is
  // new, so an earlier load that has not read yet still finds its own data
  longint unsigned fill_next = 0;

  task automatic set_group(input int vd, input int nreg, input int eew, input logic [63:0] values[$]);
    int eb = eew / 8;
    longint unsigned va;
    if (fill_next + 64'(nreg * VLENB) > 64'(40 * 4096)) begin
      wait_drained();
      fill_next = 0;
    end
    va = VA_DATA + fill_next;
    fill_next += 64'(nreg * VLENB);
    for (int i = 0; i < nreg * VLENB / eb; i++)
    preload_elem(va + 64'(i * eb), eb, values[i%values.size()]);
    u_issue.issue(enc_vlr(nreg, eew, vd, X_BASE), va);
  endtask

  task automatic set_mask(input int vd, input logic [511:0] bits);
    logic [63:0] words[$];
    for (int k = 0; k < 8; k++) words.push_back(bits[64*k+:64]);
    set_group(vd, 1, 64, words);
  endtask

  function automatic logic [511:0] rnd_mask(int ones_pct = 60);
    logic [511:0] bits;
    for (int k = 0; k < 512; k++) bits[k] = rnd_pct(ones_pct);
    return bits;
  endfunction

  // One instruction alone: drained, flags and vxsat compared, then cleared
  task automatic settle(input string where);
    wait_drained();
    check_flags(where);
    clear_flags_after_drained();
  endtask

  function automatic logic [63:0] smin(int sew); /*verilator no_inline_task*/
    return 64'd1 << (sew - 1);
  endfunction

  function automatic logic [63:0] smax(int sew); /*verilator no_inline_task*/
    return (64'd1 << (sew - 1)) - 1;
  endfunction

  function automatic logic [63:0] umax(int sew); /*verilator no_inline_task*/
    return (sew == 64) ? {64{1'b1}} : (64'd1 << sew) - 1;
  endfunction

  // Operands at the edges of the range and of the rounding increment
  function automatic void edge_values(int sew, ref logic [63:0] values[$]); /*verilator no_inline_task*/
    values.delete();
    values.push_back(0);
    values.push_back(1);
    values.push_back(umax(sew));
    values.push_back(smin(sew));
    values.push_back(smax(sew));
    values.push_back(smin(sew) + 1);
    values.push_back(umax(sew) - 1);
    values.push_back(2);
    values.push_back(3);
    values.push_back(smax(sew) - 1);
    values.push_back(64'h5555_5555_5555_5555 & umax(sew));
    values.push_back(64'hAAAA_AAAA_AAAA_AAAA & umax(sew));
  endfunction

  // Every pair of edge values, vs2 in v8 and vs1 in v16, at LMUL 8
  task automatic load_pairs(input int sew, input int eew);
    logic [63:0] values[$];
    logic [63:0] a[$];
    logic [63:0] b[$];
    int n;
    edge_values(eew, values);
    n = values.size();
    for (int i = 0; i < 8 * VLENB / (eew / 8); i++) begin
      a.push_back(values[i%n]);
      b.push_back(values[(i/n)%n]);
    end
    set_group(8, 8, eew, a);
    set_group(16, 8, eew, b);
  endtask

  // Fixed point at the saturation and rounding edges, every vxrm, vxsat per instruction
  task automatic test_fixed_point();
    string names[$] = '{"vsaddu", "vsadd", "vssubu", "vssub", "vaaddu", "vaadd", "vasubu",
                        "vasub", "vsmul", "vssrl", "vssra"};
    init_registers();
    u_issue.mode = MODE_STEP;
    for (int sew = 8; sew <= 64; sew *= 2) begin
      logic [63:0] values[$];
      edge_values(sew, values);
      vsetvli(sew, 3, -1);
      load_pairs(sew, sew);
      set_mask(0, rnd_mask());
      for (int mode = 0; mode < 4; mode++) begin
        u_issue.vxrm = 2'(mode);
        foreach (names[k]) begin
          bit vm = !rnd_pct(30);
          op_vv(names[k], 24, 8, 16, vm);
          settle($sformatf("%s.vv SEW %0d vxrm %0d", names[k], sew, mode));
          op_vx(names[k], 24, 8, values[rnd_range(0, values.size() - 1)] | (rnd64() << sew), vm);
          settle($sformatf("%s.vx SEW %0d vxrm %0d", names[k], sew, mode));
          if (names[k] inside {"vsaddu", "vsadd", "vssrl", "vssra"}) begin
            op_vi(names[k], 24, 8, rnd_pct(50) ? -1 : rnd_range(0, 31), vm);
            settle($sformatf("%s.vi SEW %0d vxrm %0d", names[k], sew, mode));
          end
        end
        // the most negative value squared saturates; here only on inactive elements
        op_vv("vsmul", 24, 16, 16);
        settle($sformatf("vsmul.vv of the most negative values, SEW %0d", sew));
        set_mask(1, rnd_mask());
        dump_and_check($sformatf("fixed point SEW %0d vxrm %0d", sew, mode));
      end
      // saturation only on inactive elements raises no vxsat
      begin
        logic [511:0] bits = '0;
        for (int i = 0; i < 8 * VLEN / sew; i++)
        bits[i] = (values[i%values.size()] != smin(sew)) && (values[(i/values.size())%values.size()] != smin(sew));
        set_mask(0, bits);
        op_vv("vsmul", 24, 8, 16, 0);
        settle($sformatf("vsmul.vv with the saturating elements inactive, SEW %0d", sew));
      end
      // every shift amount of vssrl, vssra, vnclipu and vnclip
      begin
        logic [63:0] shifts[$];
        for (int i = 0; i < 2 * sew; i++) shifts.push_back(64'(i) | (rnd64() << 7 & ~umax(7)));
        set_group(16, 8, sew, shifts);
        for (int mode = 0; mode < 4; mode++) begin
          u_issue.vxrm = 2'(mode);
          op_vv("vssrl", 24, 8, 16);
          settle("vssrl.vv every shift");
          op_vv("vssra", 24, 8, 16);
          settle("vssra.vv every shift");
        end
        if (sew <= 32) begin
          vsetvli(sew, 2, -1);
          load_pairs(sew, 2 * sew);
          for (int i = 0; i < 2 * sew; i++) shifts[i] = 64'(i);
          set_group(24, 4, sew, shifts);
          for (int mode = 0; mode < 4; mode++) begin
            u_issue.vxrm = 2'(mode);
            op_vv("vnclipu", 16, 8, 24);
            settle($sformatf("vnclipu.wv every shift, SEW %0d vxrm %0d", sew, mode));
            op_vv("vnclip", 20, 8, 24, 0);
            settle($sformatf("vnclip.wv every shift, SEW %0d vxrm %0d", sew, mode));
            for (int sh = 0; sh < 32; sh += 7) begin
              op_vi("vnclip", 16, 8, sh);
              op_vx("vnclipu", 20, 8, 64'(sh + 2 * sew));
              settle($sformatf("vnclip.wi/vnclipu.wx shift %0d, SEW %0d", sh, sew));
            end
          end
        end
      end
      dump_and_check($sformatf("fixed point shifts SEW %0d", sew));
    end
    u_issue.vxrm = 0;
  endtask

  // Carry chains over an LMUL 8 group and multiply-high and divide of extreme operands
  task automatic test_int_extremes();
    init_registers();
    u_issue.mode = MODE_B2B;
    for (int sew = 8; sew <= 64; sew *= 2) begin
      logic [63:0] ones[$];
      logic [63:0] zeros[$];
      ones.push_back(umax(sew));
      zeros.push_back(0);
      vsetvli(sew, 3, -1);
      set_group(8, 8, sew, ones);
      set_group(16, 8, sew, zeros);
      set_mask(0, rnd_mask(50));
      op_vv("vadc", 24, 8, 16, 0);
      op_vv("vmadc", 1, 8, 16, 0);
      op_vi("vmadc", 2, 8, 1, 1);
      op_vv("vsbc", 24, 16, 8, 0);
      op_vv("vmsbc", 3, 16, 8, 0);
      op_vx("vmsbc", 4, 16, 1, 1);
      // the carry-out mask becomes the next carry-in
      op_vv("vmadc", 0, 8, 16, 0);
      op_vv("vadc", 24, 24, 16, 0);
      op_vi("vadc", 24, 8, 0, 0);
      wait_drained();
      dump_and_check($sformatf("carry chain SEW %0d", sew));
      load_pairs(sew, sew);
      set_mask(0, rnd_mask());
      op_vv("vmulh", 24, 8, 16);
      op_vv("vmulhu", 24, 8, 16, 0);
      op_vv("vmulhsu", 24, 8, 16);
      op_vv("vmulhsu", 24, 16, 8, 0);
      op_vv("vmul", 24, 8, 16);
      op_vx("vmulh", 24, 8, smin(sew));
      op_vx("vmulhu", 24, 8, umax(sew));
      op_vv("vdiv", 24, 8, 16);
      op_vv("vdivu", 24, 8, 16, 0);
      op_vv("vrem", 24, 8, 16);
      op_vv("vremu", 24, 8, 16);
      op_vx("vdiv", 24, 8, 0);
      op_vx("vrem", 24, 8, umax(64));
      op_vv("vmacc", 24, 16, 8);
      op_vv("vnmsub", 24, 8, 16, 0);
      wait_drained();
      dump_and_check($sformatf("multiply and divide SEW %0d", sew));
      if (sew <= 32) begin
        vsetvli(sew, 2, -1);
        op_vv("vwmul", 24, 8, 16);
        op_vv("vwmulu", 24, 12, 16, 0);
        op_vv("vwmulsu", 24, 8, 20);
        op_vx("vwmaccus", 24, 8, umax(sew));
        op_vv("vwmaccsu", 24, 8, 16);
        op_vv("vwsub.w", 24, 24, 16);
        wait_drained();
        dump_and_check($sformatf("widening multiply SEW %0d", sew));
      end
      if (sew >= 16) begin
        vsetvli(sew, 3, -1);
        op_v("vsext.vf2", 24, 12);
        if (sew >= 32) op_v("vzext.vf4", 24, 14, 0);
        if (sew == 64) op_v("vsext.vf8", 24, 15);
      end
    end
    u_issue.mode = MODE_STEP;
  endtask

  // FP special operands of one format
  function automatic void fp_specials(int sew, ref logic [63:0] values[$]); /*verilator no_inline_task*/
    int e = (sew == 16) ? 5 : (sew == 32) ? 8 : 11;
    int m = sew - 1 - e;
    logic [63:0] sign = smin(sew);
    logic [63:0] inf_bits = ((64'd1 << e) - 1) << m;
    values.delete();
    values.push_back(0);
    values.push_back(sign);
    values.push_back(inf_bits);
    values.push_back(sign | inf_bits);
    values.push_back(inf_bits | (64'd1 << (m - 1)));
    values.push_back(inf_bits | 1);
    values.push_back(sign | inf_bits | (64'd1 << (m - 2)));
    values.push_back(1);
    values.push_back(sign | ((64'd1 << m) - 1));
    values.push_back(64'd1 << m);
    values.push_back(sign | (inf_bits - 1));
    values.push_back(inf_bits - 1);
    values.push_back(64'(((1 << (e - 1)) - 1)) << m);
    values.push_back(sign | (64'(((1 << (e - 1)) - 2)) << m));
    values.push_back(64'(((1 << (e - 1)) - 1)) << m | (64'd1 << (m - 1)));
    values.push_back(64'(((1 << (e - 1)) + 1)) << m | (64'd1 << (m - 2)));
  endfunction

  // Integer limits as FP values of a format: 2^k, 2^k - ulp and their negatives
  function automatic void fp_int_limits(int sew, int int_bits, ref logic [63:0] values[$]); /*verilator no_inline_task*/
    int e = (sew == 16) ? 5 : (sew == 32) ? 8 : 11;
    int m = sew - 1 - e;
    int bias = (1 << (e - 1)) - 1;
    values.delete();
    for (int k = int_bits - 2; k <= int_bits; k++) begin
      if (k + bias >= (1 << e) - 1) continue;
      values.push_back(64'(k + bias) << m);
      values.push_back(smin(sew) | (64'(k + bias) << m));
      values.push_back((64'(k + bias) << m) - 1);
      values.push_back(smin(sew) | ((64'(k + bias) << m) - 1));
      values.push_back(smin(sew) | ((64'(k + bias) << m) + 1));
    end
    values.push_back(64'(bias - 1) << m);
    values.push_back(smin(sew) | (64'(bias - 1) << m));
    values.push_back((64'(bias) << m) | (64'd1 << (m - 1)));
    values.push_back(smin(sew) | (64'(bias + 1) << m) | (64'd1 << (m - 2)));
    values.push_back(((64'd1 << e) - 1) << m);
    values.push_back(smin(sew) | (((64'd1 << e) - 1) << m));
    values.push_back((((64'd1 << e) - 1) << m) | 1);
  endfunction

  // Conversions, estimates, divide and square root on special operands, flags per instruction
  task automatic test_fp_convert();
    string unary[$] = '{"vfcvt.xu.f", "vfcvt.x.f", "vfcvt.rtz.xu.f", "vfcvt.rtz.x.f",
                        "vfcvt.f.xu", "vfcvt.f.x", "vfsqrt", "vfrec7", "vfrsqrt7", "vfclass"};
    string wide[$] = '{"vfwcvt.xu.f", "vfwcvt.x.f", "vfwcvt.rtz.xu.f", "vfwcvt.rtz.x.f",
                       "vfwcvt.f.xu", "vfwcvt.f.x", "vfwcvt.f.f"};
    string narrow[$] = '{"vfncvt.xu.f", "vfncvt.x.f", "vfncvt.rtz.xu.f", "vfncvt.rtz.x.f",
                         "vfncvt.f.xu", "vfncvt.f.x", "vfncvt.f.f", "vfncvt.rod.f.f"};
    string compares[$] = '{"vmfeq", "vmfne", "vmflt", "vmfle"};
    init_registers();
    u_issue.mode = MODE_STEP;
    for (int sew = 16; sew <= 64; sew *= 2) begin
      logic [63:0] specials[$];
      logic [63:0] limits[$];
      logic [63:0] pairs_a[$];
      logic [63:0] pairs_b[$];
      fp_specials(sew, specials);
      fp_int_limits(sew, sew, limits);
      vsetvli(sew, 1, -1);
      set_group(8, 2, sew, specials);
      set_group(10, 2, sew, limits);
      foreach (specials[i]) foreach (specials[j]) begin
        pairs_a.push_back(specials[i]);
        pairs_b.push_back(specials[j]);
      end
      set_group(12, 4, sew, pairs_a);
      set_group(16, 4, sew, pairs_b);
      set_mask(0, rnd_mask());
      for (int rm = 0; rm < 5; rm++) begin
        u_issue.frm = 3'(rm);
        foreach (unary[k]) begin
          op_v(unary[k], 24, 8);
          settle($sformatf("%s specials SEW %0d rm %0d", unary[k], sew, rm));
          op_v(unary[k], 26, 10, rm[0]);
          settle($sformatf("%s integer limits SEW %0d rm %0d", unary[k], sew, rm));
        end
        vsetvli(sew, 2, -1);
        op_vv("vfdiv", 24, 12, 16);
        settle($sformatf("vfdiv special pairs SEW %0d rm %0d", sew, rm));
        op_vf("vfrdiv", 24, 16, specials[rm]);
        settle($sformatf("vfrdiv special pairs SEW %0d rm %0d", sew, rm));
        vsetvli(sew, 1, -1);
      end
      u_issue.frm = FRM_RNE;
      // every compare on every pair of specials, signaling NaNs included
      vsetvli(sew, 2, -1);
      foreach (compares[k]) begin
        op_vv(compares[k], 1, 12, 16);
        settle($sformatf("%s.vv special pairs SEW %0d", compares[k], sew));
        op_vf(compares[k], 2, 12, specials[5]);
        settle($sformatf("%s.vf against a signaling NaN SEW %0d", compares[k], sew));
      end
      op_vf("vmfgt", 3, 12, specials[4]);
      settle("vmfgt.vf against a quiet NaN");
      op_vf("vmfge", 3, 12, specials[0], 0);
      settle("vmfge.vf masked");
      op_vv("vfmin", 24, 12, 16);
      op_vv("vfmax", 24, 12, 16, 0);
      settle($sformatf("vfmin and vfmax special pairs SEW %0d", sew));
      // a masked divide whose inactive elements would divide by zero or be invalid
      begin
        logic [511:0] bits = '0;
        int n = specials.size();
        for (int i = 0; i < n * n; i++) begin
          bit x_zero = pairs_b[i] == 0 || pairs_b[i] == smin(sew);
          bit special = x_zero || pairs_a[i] == specials[5] || pairs_b[i] == specials[5] ||
              pairs_a[i] == specials[2] || pairs_a[i] == specials[3];
          bits[i] = !special;
        end
        set_mask(0, bits);
        op_vv("vfdiv", 24, 12, 16, 0);
        settle($sformatf("vfdiv with the special elements inactive, SEW %0d", sew));
        op_v("vfsqrt", 24, 12, 0);
        settle($sformatf("vfsqrt masked, SEW %0d", sew));
      end
      if (sew <= 32) begin
        vsetvli(sew, 1, -1);
        fp_int_limits(2 * sew, sew, limits);
        set_group(12, 4, 2 * sew, limits);
        fp_specials(2 * sew, specials);
        set_group(16, 4, 2 * sew, specials);
        fp_specials(sew, specials);
        set_group(8, 2, sew, specials);
        for (int rm = 0; rm < 5; rm++) begin
          u_issue.frm = 3'(rm);
          foreach (wide[k]) begin
            op_v(wide[k], 24, 8);
            settle($sformatf("%s SEW %0d rm %0d", wide[k], sew, rm));
          end
          foreach (narrow[k]) begin
            op_v(narrow[k], 24, 12);
            settle($sformatf("%s of integer limits SEW %0d rm %0d", narrow[k], sew, rm));
            op_v(narrow[k], 26, 16, 0);
            settle($sformatf("%s of specials SEW %0d rm %0d", narrow[k], sew, rm));
          end
        end
        u_issue.frm = FRM_RNE;
      end
      dump_and_check($sformatf("fp convert SEW %0d", sew));
    end
    // integers at SEW 8 into FP16 and FP16 into integers at SEW 8
    vsetvli(8, 0, -1);
    op_v("vfwcvt.f.x", 24, 8);
    op_v("vfwcvt.f.xu", 26, 9);
    op_v("vfncvt.x.f", 28, 10);
    op_v("vfncvt.rtz.xu.f", 29, 12);
    settle("conversions at SEW 8");
    // an frm of 5 to 7 makes a rounding instruction illegal
    vsetvli(32, 0, -1);
    u_issue.frm = 3'd5;
    op_vv("vfdiv", 24, 8, 9);
    op_v("vfcvt.x.f", 24, 8);
    op_v("vfsqrt", 24, 8);
    op_v("vfclass", 24, 8);
    op_vv("vmflt", 1, 8, 9);
    u_issue.frm = FRM_RNE;
    settle("frm 5");
    // a divide chained into a multiply-add and a store
    u_issue.mode = MODE_B2B;
    vsetvli(64, 3, -1);
    begin
      logic [63:0] dividends[$];
      logic [63:0] divisors[$];
      dividends.push_back(64'h4000_0000_0000_0000);
      dividends.push_back(64'h3FF8_0000_0000_0000);
      dividends.push_back(64'h0);
      dividends.push_back(64'hC010_0000_0000_0000);
      divisors.push_back(64'h4008_0000_0000_0000);
      divisors.push_back(64'h3FF0_0000_0000_0001);
      divisors.push_back(64'h7FF0_0000_0000_0000);
      set_group(8, 8, 64, dividends);
      set_group(16, 8, 64, divisors);
    end
    wait_drained();
    op_vv("vfdiv", 24, 8, 16);
    fma_vv(OP_FMACC, 8, 24, 16);
    vse(64, 8, VA_DATA + 64'(44 * 4096));
    wait_drained();
    check_flags("vfdiv chained into vfmacc and a store");
    clear_flags_after_drained();
    dump_and_check("vfdiv chain");
    compare_memory("vfdiv chain");
    u_issue.mode = MODE_STEP;
  endtask

  // Slides, gathers, compress, mask scans and scalar moves at their edges
  task automatic test_perm();
    int lcodes[$] = '{0, 3, 7, 1};
    init_registers();
    u_issue.mode = MODE_STEP;
    for (int sew = 8; sew <= 64; sew *= 2) begin
      foreach (lcodes[li]) begin
        int l8 = lmul_eighths(lcodes[li]);
        int vlmax = l8 * VLEN / (8 * sew);
        logic [63:0] offsets[$];
        logic [63:0] indices[$];
        if (l8 * 8 < sew) continue;
        vsetvli(sew, lcodes[li], vlmax - rnd_range(0, vlmax / 3), li[0], li[1]);
        set_mask(0, rnd_mask());
        offsets.push_back(0);
        offsets.push_back(1);
        offsets.push_back(2);
        offsets.push_back(64'(vlmax - 1));
        offsets.push_back(64'(vlmax));
        offsets.push_back(64'(vlmax + 3));
        offsets.push_back(64'h8000_0000_0000_0000);
        offsets.push_back({64{1'b1}});
        foreach (offsets[k]) begin
          op_vx("vslideup", 24, 8, offsets[k], k[0]);
          op_vx("vslidedown", 16, 8, offsets[k], !k[1]);
          op_vx("vrgather", 24, 8, offsets[k], !k[0]);
        end
        op_vi("vslideup", 24, 8, 31);
        op_vi("vslidedown", 24, 8, 1, 0);
        op_vi("vslidedown", 8, 8, 2);
        op_vi("vrgather", 24, 16, 0);
        op_vx("vslide1up", 24, 8, rnd64());
        op_vx("vslide1down", 24, 8, rnd64(), 0);
        op_vx("vslide1down", 8, 8, rnd64());
        if (sew >= 16) begin
          op_vf("vfslide1up", 24, 8, rnd_scalar(sew), 0);
          op_vf("vfslide1down", 24, 16, rnd_fp(sew));
        end
        // indices in range, repeated and out of range
        for (int i = 0; i < 8 * VLENB / (sew / 8); i++) begin
          case (rnd_range(0, 5))
            0: indices.push_back(64'(vlmax + rnd_range(0, 3)));
            1: indices.push_back(umax(sew));
            2: indices.push_back(3);
            default: indices.push_back(64'(rnd_range(0, vlmax - 1)));
          endcase
        end
        set_group(16, 8, sew, indices);
        op_vv("vrgather", 24, 8, 16);
        op_vv("vrgather", 24, 8, 16, 0);
        if (l8 * 16 / sew >= 1 && l8 * 16 / sew <= 64) begin
          set_group(16, 8, 16, indices);
          op_vv("vrgatherei16", 24, 8, 16, !li[0]);
        end
        // compress with all-zero, all-one and random masks
        set_mask(1, '0);
        set_mask(2, '1);
        set_mask(3, rnd_mask(30));
        op_vv("vcompress", 24, 8, 1);
        op_vv("vcompress", 24, 8, 2);
        op_vv("vcompress", 24, 8, 3);
        op_v("viota", 24, 3);
        op_v("viota", 24, 3, 0);
        op_v("vid", 24, 0);
        op_v("vid", 24, 0, 0);
        dump_and_check($sformatf("perm SEW %0d %s", sew, lmul_name(lcodes[li])));
      end
    end

    // scalar results, vstart and vl of zero
    vsetvli(32, 0, 13);
    set_mask(0, rnd_mask());
    set_mask(1, '0);
    set_mask(3, rnd_mask(10));
    op_v("vcpop", X_RD, 3);
    op_v("vcpop", X_RD, 3, 0);
    op_v("vfirst", X_RD, 1);
    op_v("vfirst", X_RD, 3, 0);
    op_v("vmv.x.s", X_RD, 3);
    csr_write_vstart(2);
    op_v("vcpop", X_RD, 3);
    csr_write_vstart(1);
    op_v("vfirst", X_RD, 3);
    csr_write_vstart(3);
    op_v("vmsbf", 4, 3);
    csr_write_vstart(3);
    op_vv("vcompress", 24, 8, 3);
    csr_write_vstart(5);
    op_vv("vmand", 4, 3, 0);
    csr_write_vstart(20);
    op_vx("vmv.s.x", 24, 0, rnd64());
    csr_write_vstart(2);
    op_v("vmv.x.s", X_RD, 8);
    csr_write_vstart(3);
    issue_op(enc_op("vmvnr", "vi", 24, 1, 8), "vmvnr");
    vsetvli(16, 0, 0);
    op_v("vcpop", X_RD, 3);
    op_v("vfirst", X_RD, 3);
    op_v("vmv.x.s", X_RD, 8);
    op_vf("vfmv.s.f", 24, 0, 64'hFFFF_FFFF_FFFF_3C00);
    op_v("vfmv.f.s", 1, 8);
    vsetvli(16, 0, 5);
    op_vf("vfmv.s.f", 24, 0, 64'h0000_0000_0000_3C00);
    op_vf("vfmv.s.f", 25, 0, 64'hFFFF_FFFF_FFFF_BC00);
    op_v("vfmv.f.s", 1, 25);
    vsetvli(8, 0, -1);
    op_v("vfmv.f.s", 1, 25);
    vsetvli(64, 0, 3);
    op_v("vfmv.f.s", 1, 25);
    op_vx("vmv.s.x", 26, 0, 64'h8000_0000_0000_0001);
    op_v("vmv.x.s", X_RD, 26);

    // mask scans with no set bit, and mask destinations under ta and tu
    for (int policy = 0; policy < 2; policy++) begin
      vsetvli(8, 3, 200, policy[0], policy[0]);
      op_v("vmsbf", 4, 1);
      op_v("vmsif", 5, 1, 0);
      op_v("vmsof", 6, 1);
      op_v("vfirst", X_RD, 1);
      op_v("vmsbf", 4, 3, 0);
      op_v("vmsif", 5, 3);
      op_v("vmsof", 6, 3, 0);
      op_vv("vmxnor", 7, 3, 0);
      op_vv("vmandn", 4, 0, 3);
      op_vv("vmseq", 5, 8, 16, 0);
      op_vx("vmsltu", 6, 8, 64'd100);
      vsetvli(32, 1, 7, policy[0], policy[0]);
      op_vv("vmadc", 4, 8, 10);
      op_vv("vmorn", 5, 3, 0);
      vsetvli(32, 0, -1, 0, 0);
      op_vv("vmfle", 6, 8, 16, 0);
      dump_and_check($sformatf("mask destinations, policy %0d", policy));
    end

    // whole-register moves, also under vill
    vsetvli(16, 0, 7);
    for (int n = 1; n <= 8; n *= 2) issue_op(enc_op("vmvnr", "vi", 24, n - 1, 8), "vmvnr");
    issue_op(enc_op("vmvnr", "vi", 24, 1, 9), "vmvnr");
    u_issue.issue(enc_vsetvl(X_RD, X_AVL, X_STRIDE), 64'd5, 64'h4);
    issue_op(enc_op("vmvnr", "vi", 24, 0, 8), "vmvnr");
  endtask

  // vrgather.vv at SEW 64, LMUL 8 with every index inside its own row, eight in a row
  task automatic test_vrgather_rate();
    logic [63:0] indices[$];
    longint start;
    real rate;
    init_registers();
    bus_quiet();
    u_issue.mode = MODE_B2B;
    vsetvli(64, 3, -1);
    for (int i = 0; i < 64; i++) indices.push_back(64'((i / 4) * 4 + rnd_range(0, 3)));
    set_group(16, 8, 64, indices);
    wait_drained();
    for (int k = 0; k < 8; k++) begin
      op_vv("vrgather", k[0] ? 0 : 24, 8, 16);
      if (k == 0) start = u_issue.last_accept_cycle;
    end
    wait_drained();
    rate = 512.0 / real'(longint'(cycle) - start);
    tb_info($sformatf("vrgather_rate: 8 x vrgather.vv, 512 elements in %0d cycles, %.2f elements per cycle (target 0.75)",
                      longint'(cycle) - start, rate));
    if (rate < 0.75)
      tb_error($sformatf("vrgather_rate: %.2f elements per cycle, below 0.75", rate));
  endtask

  // Random instruction of the lane units and ev_perm at the current vtype, on the register
  // groups 8, 16 and 24 (and v0 now and then)
  string int_names[$] = '{"vadd", "vsub", "vrsub", "vand", "vor", "vxor", "vsll", "vsrl", "vsra",
                          "vminu", "vmin", "vmaxu", "vmax", "vmerge", "vmv.v", "vadc", "vsbc",
                          "vmadc", "vmsbc", "vmseq", "vmsne", "vmsltu", "vmslt", "vmsleu", "vmsle",
                          "vmsgtu", "vmsgt", "vwaddu", "vwadd", "vwsubu", "vwsub", "vwaddu.w",
                          "vwadd.w", "vwsubu.w", "vwsub.w", "vnsrl", "vnsra", "vmul", "vmulh",
                          "vmulhu", "vmulhsu", "vwmul", "vwmulu", "vwmulsu", "vmacc", "vnmsac",
                          "vmadd", "vnmsub", "vwmacc", "vwmaccu", "vwmaccsu", "vwmaccus",
                          "vsaddu", "vsadd", "vssubu", "vssub", "vaaddu", "vaadd", "vasubu",
                          "vasub", "vsmul", "vssrl", "vssra", "vnclipu", "vnclip", "vdivu", "vdiv",
                          "vremu", "vrem"};
  string fp_names[$] = '{"vfsgnj", "vfsgnjn", "vfsgnjx", "vfmin", "vfmax", "vfmerge", "vfmv.v.f",
                         "vmfeq", "vmfne", "vmflt", "vmfle", "vmfgt", "vmfge", "vfdiv", "vfrdiv"};
  string unary_names[$] = '{"vzext.vf2", "vsext.vf2", "vzext.vf4", "vsext.vf4", "vzext.vf8",
                            "vsext.vf8", "vfcvt.xu.f", "vfcvt.x.f", "vfcvt.f.xu", "vfcvt.f.x",
                            "vfcvt.rtz.xu.f", "vfcvt.rtz.x.f", "vfwcvt.xu.f", "vfwcvt.x.f",
                            "vfwcvt.f.xu", "vfwcvt.f.x", "vfwcvt.f.f", "vfwcvt.rtz.xu.f",
                            "vfwcvt.rtz.x.f", "vfncvt.xu.f", "vfncvt.x.f", "vfncvt.f.xu",
                            "vfncvt.f.x", "vfncvt.f.f", "vfncvt.rod.f.f", "vfncvt.rtz.xu.f",
                            "vfncvt.rtz.x.f", "vfsqrt", "vfrsqrt7", "vfrec7", "vfclass", "viota",
                            "vid", "vmsbf", "vmsif", "vmsof", "vcpop", "vfirst", "vmv.x.s",
                            "vfmv.f.s"};
  string perm_names[$] = '{"vslideup", "vslidedown", "vslide1up", "vslide1down", "vfslide1up",
                           "vfslide1down", "vrgather", "vrgatherei16", "vcompress", "vmand",
                           "vmnand", "vmandn", "vmxor", "vmor", "vmnor", "vmorn", "vmxnor",
                           "vmv.s.x", "vfmv.s.f", "vmvnr"};

  function automatic bit listed(string name, string names[$]); /*verilator no_inline_task*/
    foreach (names[k]) if (names[k] == name) return 1;
    return 0;
  endfunction

  bit form_cache[string];

  function automatic bit has_form(string name, string form);
    string key = {name, " ", form};
    if (!form_cache.exists(key)) form_cache[key] = find_form(name, form);
    return form_cache[key];
  endfunction

  function automatic bit find_form(string name, string form); /*verilator no_inline_task*/
    for (int f3 = 0; f3 < 8; f3++) begin
      if (f3 == 7) continue;
      if ((form == "vv" && !(f3 inside {0, 1, 2})) || (form == "vx" && !(f3 inside {4, 6})) ||
          (form == "vi" && f3 != 3) || (form == "vf" && f3 != 5))
        continue;
      for (int f6 = 0; f6 < 64; f6++)
      if (ev_ref_model_pkg::opv_name(3'(f3), 6'(f6), 1, (name == "vmv.v" || name == "vfmv.v.f" ||
                                     name == "vmv.s.x" || name == "vfmv.s.f") ? 0 : 8,
                                     !(name inside {"vmerge", "vadc", "vsbc", "vfmerge"})) == name)
        return 1;
    end
    return 0;
  endfunction

  function automatic logic [63:0] rnd_x(int sew);
    case (rnd_range(0, 5))
      0: return 64'(rnd_range(0, 8));
      1: return {64{1'b1}};
      2: return smin(sew);
      3: return 64'(ev_ref_model_pkg::vl) + 64'(rnd_range(-2, 2));
      default: return rnd64();
    endcase
  endfunction

  task automatic random_unit_op();
    int groups[$];
    int pick = rnd_range(0, 99);
    string name;
    string forms[$];
    string form;
    int s = ev_ref_model_pkg::sew();
    bit vm = !rnd_pct(30);
    int vd;
    int vs1;
    int vs2;
    // roles on distinct groups, sometimes sharing
    groups.push_back(8);
    groups.push_back(16);
    groups.push_back(24);
    groups.push_back(0);
    groups.shuffle();
    vd = (groups[0] == 0 && vm && rnd_pct(50)) ? groups[1] : groups[0];
    vs2 = groups[1];
    vs1 = groups[2];
    if (rnd_pct(10)) vs2 = vd;
    if (rnd_pct(10)) vd = vd + (1 << rnd_range(0, 2));
    if (pick < 50) name = int_names[rnd_range(0, int_names.size() - 1)];
    else if (pick < 65) name = fp_names[rnd_range(0, fp_names.size() - 1)];
    else if (pick < 82) name = unary_names[rnd_range(0, unary_names.size() - 1)];
    else name = perm_names[rnd_range(0, perm_names.size() - 1)];
    if (name inside {"vmerge", "vadc", "vsbc", "vfmerge"}) vm = 0;
    if (name == "vmvnr") begin
      int n = 1 << rnd_range(0, 3);
      issue_op(enc_op("vmvnr", "vi", (vd / n) * n, n - 1, (vs2 / n) * n), "vmvnr");
      return;
    end
    if (listed(name, unary_names)) begin
      u_issue.frm = ev_ref_model_pkg::frm_open(name) ? 3'(rnd_range(0, 4)) : rnd_frm();
      op_v(name, (name inside {"vcpop", "vfirst", "vmv.x.s", "vfmv.f.s"}) ? X_RD : vd,
           (name inside {"vid"}) ? 0 : vs2, vm);
      u_issue.frm = FRM_RNE;
      return;
    end
    for (int k = 0; k < 4; k++) begin
      string f = k == 0 ? "vv" : k == 1 ? "vx" : k == 2 ? "vi" : "vf";
      if (has_form(name, f)) forms.push_back(f);
    end
    if (forms.size() == 0) begin
      tb_error($sformatf("random_unit_op: no form of %s", name));
      return;
    end
    form = forms[rnd_range(0, forms.size() - 1)];
    // these encodings exist only unmasked with vs2 = 0
    if (name inside {"vmv.v", "vfmv.v.f", "vmv.s.x", "vfmv.s.f"}) begin
      vs2 = 0;
      vm  = 1;
    end
    u_issue.frm = rnd_frm();
    u_issue.vxrm = 2'(rnd_range(0, 3));
    case (form)
      "vv": op_vv(name, vd, vs2, vs1, vm);
      "vx": op_vx(name, vd, vs2, rnd_x(s), vm);
      "vi": op_vi(name, vd, vs2, rnd_range(-16, 15), vm);
      default: op_vf(name, vd, vs2, rnd_scalar(s < 16 ? 16 : s), vm);
    endcase
    u_issue.frm = FRM_RNE;
  endtask

  // Random streams of these instructions with FMA, memory, vset and vstart
  task automatic random_units(input int count, input issue_mode_e mode, input bit noisy,
                              input int red_pct = 0);
    // +STEP_DUMPS runs the same program in step mode with a dump after every instruction, to
    // find the first wrong register write of a failing seed
    bit step_dumps = $test$plusargs("STEP_DUMPS");
    if (step_dumps) mode = MODE_STEP;
    if (noisy) bus_noisy();
    init_registers();
    u_issue.mode = mode;
    skip_unknown_start();
    vsetvli(32, 1, -1);
    for (int n = 0; n < count; n++) begin
      int p = rnd_range(0, 99);
      if (ev_ref_model_pkg::vill() && p < 70) random_vset();
      else if (p < 8) random_vset();
      else if (p < 58 - red_pct) random_unit_op();
      else if (p < 58) random_red_op();
      else if (p < 73) random_fma(0, 31, 20, 30);
      else if (p < 90) random_mem(0, 31);
      else if (p < 95) csr_write_vstart(rnd_range(0, ev_ref_model_pkg::vl));
      else random_misc();
      if (mode == MODE_STEP) begin
        wait_drained();
        check_flags($sformatf("after instruction %0d", n));
        dump_and_check($sformatf("after instruction %0d", n));
      end
    end
    u_issue.mode = MODE_STEP;
    skip_unknown_stop(red_pct != 0 ? "random reduction stream" : "random unit stream");
  endtask

  // Compares whose mask destination is still held by an older instruction: a masked
  // vfmacc at LMUL 8 holds v0, a vfdiv is the older writer of v1
  task automatic test_mask_blocked();
    init_registers();
    u_issue.mode = MODE_B2B;
    vsetvli(64, 3, -1);
    set_mask(0, rnd_mask(50));
    u_issue.issue(enc_fma_vv(OP_FMACC, 8, 16, 24, 0));
    vsetvli(64, 0, -1);
    op_vx("vmslt", 0, 4, 64'd3);
    op_vi("vmsne", 1, 5, 0);
    op_vx("vmseq", 2, 6, 64'd1);
    op_vv("vmsltu", 3, 6, 7);
    wait_drained();
    dump_and_check("compares behind a masked vfmacc that holds v0");
    vsetvli(64, 0, -1);
    op_vv("vfdiv", 1, 8, 16);
    op_vx("vmslt", 1, 4, 64'd3);
    op_vi("vmsne", 2, 5, 0);
    op_vx("vmseq", 3, 6, 64'd1);
    op_vv("vmsleu", 4, 6, 7);
    wait_drained();
    dump_and_check("compares behind a vfdiv that writes the first mask destination");
  endtask

  // Reset while divides, a gather and fixed-point work are in flight, then an instruction of
  // each new unit in the first cycle after reset
  task automatic test_reset_units();
    int waited = 0;
    longint rise;
    init_registers();
    bus_quiet();
    u_issue.mode = MODE_B2B;
    vsetvli(64, 3, -1);
    op_vv("vfdiv", 24, 8, 16);
    op_vv("vrgather", 0, 8, 16);
    op_vv("vdivu", 8, 16, 24);
    u_issue.vxrm = 2'd3;
    op_vv("vsmul", 16, 24, 8);
    repeat (12) @(negedge clk);
    while (u_issue.requests_done != u_issue.requests_posted && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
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
      u_issue.issue(enc_vsetvli(X_RD, X_AVL, vtypei(32, 0, 0, 0)), 64'd9);
      rst_n = 1;
    join
    u_issue.offer_in_reset = 0;
    if (u_issue.last_accept_cycle != rise)
      tb_error($sformatf("reset_units: instruction offered in the first cycle after reset taken %0d cycles later",
                         u_issue.last_accept_cycle - rise));
    init_registers();
    vsetvli(32, 1, -1);
    op_vv("vfdiv", 24, 8, 16);
    op_vx("vslidedown", 2, 8, 3);
    op_vv("vsadd", 12, 8, 16);
    op_v("vfcvt.x.f", 14, 10);
    op_v("vcpop", X_RD, 0);
    settle("after reset");
  endtask
