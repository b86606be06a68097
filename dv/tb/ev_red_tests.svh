// Directed and random tests of the reductions

  // Encoding by name: vd[0] from vs1[0] and the vs2 group
  function automatic logic [31:0] enc_red(string name, int vd, int vs2, int vs1, bit vm = 1); /*verilator no_inline_task*/
    for (int f3 = 0; f3 < 3; f3++) begin
      for (int f6 = 0; f6 < 64; f6++) begin
        if (ev_ref_model_pkg::red_name(3'(f3), 6'(f6)) == name)
          return {6'(f6), vm, 5'(vs2), 5'(vs1), 3'(f3), 5'(vd), OPC_OPV};
      end
    end
    return 0;
  endfunction

  task automatic red(input string name, input int vd, input int vs2, input int vs1,
                     input bit vm = 1);
    issue_op(enc_red(name, vd, vs2, vs1, vm), name);
  endtask

  string red_int_names[$] = '{"vredsum", "vredand", "vredor", "vredxor", "vredminu", "vredmin",
                              "vredmaxu", "vredmax", "vwredsumu", "vwredsum"};
  string red_fp_names[$] = '{"vfredusum", "vfredosum", "vfredmin", "vfredmax", "vfwredusum",
                             "vfwredosum"};
  string red_names_wide[$] = '{"vwredsumu", "vwredsum", "vfwredusum", "vfwredosum"};

  function automatic bit red_widening(string name); /*verilator no_inline_task*/
    return name inside {"vwredsumu", "vwredsum", "vfwredusum", "vfwredosum"};
  endfunction

  function automatic logic [63:0] fp_one(int sew); /*verilator no_inline_task*/
    return (sew == 16) ? 64'h3C00 : (sew == 32) ? 64'h3F80_0000 : 64'h3FF0_0000_0000_0000;
  endfunction

  function automatic logic [63:0] fp_qnan(int sew); /*verilator no_inline_task*/
    return (sew == 16) ? 64'h7E00 : (sew == 32) ? 64'h7FC0_0000 : 64'h7FF8_0000_0000_0000;
  endfunction

  function automatic logic [63:0] fp_snan(int sew); /*verilator no_inline_task*/
    return (sew == 16) ? 64'h7D01 : (sew == 32) ? 64'h7FA0_0001 : 64'h7FF4_0000_0000_0001;
  endfunction

  // A finite value in [1, 2) with a random mantissa, sign random
  function automatic logic [63:0] fp_near_one(int sew);
    int mbits = (sew == 16) ? 10 : (sew == 32) ? 23 : 52;
    logic [63:0] value = fp_one(sew) | (rnd64() & ((64'd1 << mbits) - 1));
    if (rnd_pct(40)) value |= 64'd1 << (sew - 1);
    return value;
  endfunction

  // Element 0 of vd in the model against a value computed outside it
  function automatic void expect_model(string where, int vd, int bytes, logic [63:0] value,
                                       logic [4:0] flags);
    bit known;
    logic [63:0] seen = ev_ref_model_pkg::get_elem(vd, 0, bytes, known);
    if (!known || seen != value || ev_ref_model_pkg::fflags != flags)
      tb_error($sformatf("model: %s gives 0x%0h flags 0x%02h, expected 0x%0h flags 0x%02h",
                         where, seen, ev_ref_model_pkg::fflags, value, flags));
  endfunction

  // vfredosum and vfwredosum with a quiet or signaling NaN in the middle, masked off, and vl 0
  task automatic test_red_osum_nan();
    init_registers();
    u_issue.mode = MODE_STEP;
    for (int sew = 16; sew <= 64; sew *= 2) begin
      for (int lcode = 0; lcode < 4; lcode += 3) begin
        int vlmax = 8 * lmul_eighths(lcode) * VLENB / sew / 8;
        int middle = vlmax / 2 + 1;
        int nreg = lmul_eighths(lcode) / 8;
        logic [63:0] quiet[$];
        logic [63:0] signaling[$];
        logic [511:0] bits = '1;
        string where = $sformatf("SEW %0d %s", sew, lmul_name(lcode));
        quiet.delete();
        signaling.delete();
        bits = '1;
        for (int i = 0; i < vlmax; i++) begin
          logic [63:0] x = fp_near_one(sew);
          quiet.push_back((i == middle) ? fp_qnan(sew) : x);
          signaling.push_back((i == middle) ? fp_snan(sew) : x);
        end
        vsetvli(sew, lcode, -1);
        set_group(8, nreg, sew, quiet);
        set_group(16, nreg, sew, signaling);
        set_group(1, 1, 64, '{fp_one(sew)});
        u_issue.frm = 3'(rnd_range(0, 4));
        red("vfredosum", 2, 8, 1);
        wait_drained();
        expect_model({"vfredosum, quiet NaN in the middle, ", where}, 2, sew / 8, fp_qnan(sew),
                     ev_ref_model_pkg::fflags & 5'h0F);
        settle({"vfredosum, quiet NaN in the middle, ", where});
        red("vfredosum", 3, 16, 1);
        wait_drained();
        if (!ev_ref_model_pkg::fflags[FLAG_NV_BIT])
          tb_error({"model: vfredosum with a signaling NaN raises no NV, ", where});
        settle({"vfredosum, signaling NaN in the middle, ", where});
        bits[middle] = 0;
        set_mask(0, bits);
        red("vfredosum", 4, 16, 1, 0);
        wait_drained();
        if (ev_ref_model_pkg::fflags[FLAG_NV_BIT])
          tb_error({"model: vfredosum raises NV for an inactive signaling NaN, ", where});
        settle({"vfredosum, signaling NaN inactive, ", where});
        // the NaN is the last active element
        vsetvli(sew, lcode, middle + 1);
        red("vfredosum", 5, 16, 1);
        settle({"vfredosum, signaling NaN last, ", where});
        // vl of 0 leaves vd and the flags alone
        vsetvli(sew, lcode, 0);
        red("vfredosum", 6, 16, 1);
        red("vfredosum", 7, 8, 1, 0);
        wait_drained();
        if (u_issue.fflags_seen != 0) tb_error({"vfredosum with vl 0 raised flags, ", where});
        settle({"vfredosum, vl 0, ", where});
        if (sew < 64) begin
          vsetvli(sew, lcode, -1);
          set_group(1, 1, 64, '{fp_one(2 * sew)});
          red("vfwredosum", 2, 8, 1);
          settle({"vfwredosum, quiet NaN in the middle, ", where});
          red("vfwredosum", 3, 16, 1);
          settle({"vfwredosum, signaling NaN in the middle, ", where});
          vsetvli(sew, lcode, 0);
          red("vfwredosum", 4, 16, 1);
          settle({"vfwredosum, vl 0, ", where});
        end
        dump_and_check({"osum NaN ", where});
      end
    end
    u_issue.frm = FRM_RNE;
  endtask

  // vfredusum with cancellation under every rounding mode. The typed-in results were computed
  // outside the testbench with SoftFloat, in the association order of the specification, and
  // each one differs from the sum in element order.
  logic [31:0] cancel32[16] = '{32'h4B80_0000, 32'hCB80_0000, 32'h3FC0_0000, 32'h3580_0000,
                                32'h4B00_0001, 32'hBF80_0000, 32'h4049_0FDB, 32'hC049_0FDB,
                                32'h3F80_0000, 32'h3F40_0000, 32'hBFC0_0000, 32'hC040_0000,
                                32'hCB00_0000, 32'h3F00_0001, 32'h33D6_BF95, 32'h3E80_0000};
  logic [31:0] cancel32_sum[5] = '{32'hC00F_FFFC, 32'hC00F_FFFB, 32'hC04F_FFFC, 32'hBE7F_FFAC,
                                   32'hBE7F_FFBC};
  logic [31:0] cancel32_masked_sum[5] = '{32'h4AFF_FFFC, 32'h4AFF_FFFE, 32'h4AFF_FFFC,
                                          32'h4B00_0005, 32'h4B00_0000};
  logic [15:0] rows16_sum[5] = '{16'h4050, 16'h4090, 16'h3F80, 16'h4180, 16'h4088};
  logic [63:0] rows64_sum[5] = '{64'hC137_CD35_7D3B_E08F, 64'hC137_CD35_7D3B_E08D,
                                 64'hC137_CD35_7D3B_E094, 64'hC137_CD35_7D3B_E08C,
                                 64'hC137_CD35_7D3B_E090};
  logic [31:0] wide32[16] = '{32'h7100_0000, 32'hF100_0000, 32'h3F80_0001, 32'h5D00_0000,
                              32'hDD00_0000, 32'h3F80_0000, 32'h0000_0003, 32'h3FA0_0000,
                              32'h3F80_0000, 32'h4040_0000, 32'hBF80_0001, 32'h3F80_0000,
                              32'h3E00_0000, 32'h8000_0001, 32'h7F7F_FFFF, 32'hFF7F_FFFF};
  logic [63:0] wide32_sum[5] = '{64'h3FF0_0000_0000_0000, 64'h44A0_0000_0080_0000,
                                 64'h3FF0_0000_0000_0000, 64'h44B0_0000_00C0_0002,
                                 64'h3FF0_0000_0000_0000};

  function automatic logic [63:0] rows16_elem(int i); /*verilator no_inline_task*/
    return 64'((((i >> 1) & 1) << 15) | ((15 + (i * 5) % 11 - 5) << 10) | ((i * 37) & 'h3FF));
  endfunction

  function automatic logic [63:0] rows64_elem(int i); /*verilator no_inline_task*/
    return (64'(i & 1) << 63) | (64'(1023 + (i * 7) % 40 - 20) << 52) |
        ((64'(i) * 64'h9_E377_9B97_F4A7) & ((64'd1 << 52) - 1));
  endfunction

  // Pairs of values that almost cancel, spread over the group
  function automatic void cancel_values(int sew, int count, ref logic [63:0] values[$]);
    values.delete();
    for (int i = 0; i < count; i++) begin
      logic [63:0] x = rnd_pct(80) ? fp_near_one(sew) : rnd_fp(sew);
      int mbits = (sew == 16) ? 10 : (sew == 32) ? 23 : 52;
      if (rnd_pct(70)) x += 64'(rnd_range(0, 6)) << mbits;
      values.push_back(x);
    end
    for (int i = 0; i < count; i++) begin
      int j = rnd_range(0, count - 1);
      if (rnd_pct(60)) values[j] = (values[i] ^ (64'd1 << (sew - 1))) + 64'(rnd_range(-2, 2));
    end
  endfunction

  task automatic test_red_usum_cancel();
    logic [63:0] values[$];
    logic [511:0] bits = '0;
    init_registers();
    u_issue.mode = MODE_STEP;

    // typed-in results
    vsetvli(32, 0, -1);
    foreach (cancel32[i]) values.push_back(64'(cancel32[i]));
    set_group(8, 1, 32, values);
    values.delete();
    foreach (wide32[i]) values.push_back(64'(wide32[i]));
    set_group(9, 1, 32, values);
    set_group(1, 1, 64, '{64'hBF80_0000});
    set_group(2, 1, 64, '{64'h3FF0_0000_0000_0000});
    foreach (bits[i]) bits[i] = i inside {0, 3, 5, 8, 9, 12, 14};
    set_mask(0, bits);
    for (int rm = 0; rm < 5; rm++) begin
      u_issue.frm = 3'(rm);
      vsetvli(32, 0, -1);
      red("vfredusum", 16 + rm, 8, 1);
      wait_drained();
      expect_model($sformatf("vfredusum SEW 32 m1, rm %0d", rm), 16 + rm, 4, 64'(cancel32_sum[rm]),
                   5'h01);
      settle($sformatf("vfredusum SEW 32 m1, rm %0d", rm));
      red("vfredusum", 21 + rm, 8, 1, 0);
      wait_drained();
      expect_model($sformatf("masked vfredusum SEW 32 m1, rm %0d", rm), 21 + rm, 4,
                   64'(cancel32_masked_sum[rm]), 5'h01);
      settle($sformatf("masked vfredusum SEW 32 m1, rm %0d", rm));
      red("vfwredusum", 26, 9, 2);
      wait_drained();
      expect_model($sformatf("vfwredusum SEW 32 m1, rm %0d", rm), 26, 8, wide32_sum[rm], 5'h01);
      settle($sformatf("vfwredusum SEW 32 m1, rm %0d", rm));
      dump_and_check($sformatf("usum typed-in, rm %0d", rm));
    end
    values.delete();
    for (int i = 0; i < 64; i++) values.push_back(rows16_elem(i));
    set_group(8, 2, 16, values);
    values.delete();
    for (int i = 0; i < 64; i++) values.push_back(rows64_elem(i));
    set_group(16, 8, 64, values);
    set_group(5, 1, 64, '{64'h3C00});
    for (int rm = 0; rm < 5; rm++) begin
      u_issue.frm = 3'(rm);
      vsetvli(16, 1, -1);
      red("vfredusum", 3, 8, 5);
      wait_drained();
      expect_model($sformatf("vfredusum SEW 16 m2, rm %0d", rm), 3, 2, 64'(rows16_sum[rm]), 5'h01);
      settle($sformatf("vfredusum SEW 16 m2, rm %0d", rm));
      vsetvli(64, 3, -1);
      red("vfredusum", 4, 16, 2);
      wait_drained();
      expect_model($sformatf("vfredusum SEW 64 m8, rm %0d", rm), 4, 8, rows64_sum[rm], 5'h01);
      settle($sformatf("vfredusum SEW 64 m8, rm %0d", rm));
    end

    // random cancellation at every SEW and LMUL, masked and unmasked
    for (int sew = 16; sew <= 64; sew *= 2) begin
      for (int lcode = 0; lcode < 8; lcode++) begin
        int l8 = lmul_eighths(lcode);
        int nreg = (l8 < 8) ? 1 : l8 / 8;
        if (l8 == 0 || sew * 8 > l8 * 64) continue;
        vsetvli(sew, lcode, -1);
        cancel_values(sew, nreg * VLENB * 8 / sew, values);
        set_group(8, nreg, sew, values);
        cancel_values(sew, 1, values);
        set_group(1, 1, 64, values);
        set_mask(0, rnd_mask(70));
        for (int rm = 0; rm < 5; rm++) begin
          u_issue.frm = 3'(rm);
          if (rnd_pct(30)) vsetvli(sew, lcode, rnd_range(1, 8 * l8 * VLENB / sew / 8));
          red("vfredusum", 2, 8, 1);
          settle($sformatf("vfredusum SEW %0d %s rm %0d", sew, lmul_name(lcode), rm));
          red("vfredusum", 3, 8, 1, 0);
          settle($sformatf("masked vfredusum SEW %0d %s rm %0d", sew, lmul_name(lcode), rm));
          if (sew < 64) begin
            red("vfwredusum", 4, 8, 1, rnd_pct(50));
            settle($sformatf("vfwredusum SEW %0d %s rm %0d", sew, lmul_name(lcode), rm));
          end
          vsetvli(sew, lcode, -1);
        end
        dump_and_check($sformatf("usum cancel SEW %0d %s", sew, lmul_name(lcode)));
      end
    end
    u_issue.frm = FRM_RNE;
  endtask

  // Widening sums at the limits of FP16 and FP32: the largest and smallest numbers, subnormals,
  // infinities and NaNs, with a scalar at the limit of the wide format
  task automatic test_red_widen_limits();
    logic [63:0] limits16[$] = '{64'h7BFF, 64'hFBFF, 64'h0001, 64'h03FF, 64'h0400, 64'h8001,
                                 64'h7BFE, 64'h3C00, 64'h0000, 64'h8000};
    logic [63:0] limits32[$] = '{64'h7F7F_FFFF, 64'hFF7F_FFFF, 64'h0000_0001, 64'h007F_FFFF,
                                 64'h0080_0000, 64'h8000_0001, 64'h7F7F_FFFE, 64'h3F80_0000,
                                 64'h0000_0000, 64'h8000_0000};
    logic [63:0] scalars32[$] = '{64'h7F7F_FFFF, 64'hFF7F_FFFF, 64'h0000_0001, 64'h0, 64'h7F80_0000};
    logic [63:0] scalars64[$] = '{64'h7FEF_FFFF_FFFF_FFFF, 64'hFFEF_FFFF_FFFF_FFFF, 64'h1, 64'h0,
                                  64'hFFF0_0000_0000_0000};
    init_registers();
    u_issue.mode = MODE_STEP;
    for (int sew = 16; sew <= 32; sew *= 2) begin
      logic [63:0] values[$];
      for (int round = 0; round < 4; round++) begin
        values.delete();
        for (int i = 0; i < 8 * VLENB / (sew / 8); i++) begin
          logic [63:0] x = (sew == 16) ? limits16[rnd_range(0, limits16.size() - 1)] :
              limits32[rnd_range(0, limits32.size() - 1)];
          // one group of the largest values of one sign, the others mixed
          if (round == 0) x = (sew == 16) ? 64'h7BFF : 64'h7F7F_FFFF;
          values.push_back(x);
        end
        // infinities of both signs, then a signaling NaN
        if (round == 2) begin
          values[17] = (sew == 16) ? 64'h7C00 : 64'h7F80_0000;
          values[70] = (sew == 16) ? 64'hFC00 : 64'hFF80_0000;
        end
        if (round == 3) values[33] = fp_snan(sew);
        set_group(8, 8, sew, values);
        foreach (scalars32[k]) begin
          logic [63:0] scalar[$];
          scalar.delete();
          scalar.push_back((sew == 16) ? scalars32[k] : scalars64[k]);
          set_group(1, 1, 64, scalar);
          set_mask(0, rnd_mask(80));
          for (int rm = 0; rm < 5; rm++) begin
            string where = $sformatf("SEW %0d round %0d scalar %0d rm %0d", sew, round, k, rm);
            u_issue.frm = 3'(rm);
            vsetvli(sew, 0, -1);
            red("vfwredusum", 2, 8, 1);
            settle({"vfwredusum m1 ", where});
            red("vfwredosum", 3, 8, 1, 0);
            settle({"masked vfwredosum m1 ", where});
            vsetvli(sew, 2, rnd_range(1, 4 * VLENB / (sew / 8)));
            red("vfwredusum", 4, 8, 1, 0);
            settle({"masked vfwredusum m4 ", where});
            red("vfwredosum", 5, 8, 1);
            settle({"vfwredosum m4 ", where});
          end
          dump_and_check($sformatf("widening limits SEW %0d round %0d scalar %0d", sew, round,
                                   k));
        end
      end
      // LMUL 8 reads a vs2 group of eight registers into one wide element
      vsetvli(sew, 3, -1);
      u_issue.frm = FRM_RUP;
      red("vfwredusum", 2, 8, 1);
      settle($sformatf("vfwredusum at LMUL 8, SEW %0d", sew));
      red("vfwredosum", 3, 8, 1, 0);
      settle($sformatf("vfwredosum at LMUL 8, SEW %0d", sew));
      dump_and_check($sformatf("widening at LMUL 8, SEW %0d", sew));
    end
    u_issue.frm = FRM_RNE;
  endtask

  // Integer sums that wrap, at SEW and at 2*SEW, and the extremes of min and max
  task automatic test_red_int_wrap();
    init_registers();
    u_issue.mode = MODE_STEP;
    for (int sew = 8; sew <= 64; sew *= 2) begin
      logic [63:0] edges[$];
      logic [63:0] all_ones[$];
      all_ones.delete();
      all_ones.push_back(umax(sew));
      edge_values(sew, edges);
      vsetvli(sew, 3, -1);
      set_group(8, 8, sew, all_ones);
      set_group(16, 8, sew, edges);
      set_group(1, 1, 64, '{64'd5});
      set_group(2, 1, 64, '{64'h7FFF_FFFF_FFFF_FFFF >> (64 - 2 * sew)});
      set_mask(0, rnd_mask(50));
      // every element all ones: the sum wraps to vs1 minus the element count
      red("vredsum", 3, 8, 1);
      wait_drained();
      expect_model($sformatf("vredsum of all ones, SEW %0d", sew), 3, sew / 8,
                   (64'd5 - 64'(8 * VLENB * 8 / sew)) & umax(sew), 0);
      settle($sformatf("vredsum of all ones, SEW %0d", sew));
      if (sew < 64) begin
        red("vwredsumu", 4, 8, 2);
        wait_drained();
        expect_model($sformatf("vwredsumu of all ones, SEW %0d", sew), 4, sew / 4,
                     (smax(2 * sew) + 64'(8 * VLENB * 8 / sew) * umax(sew)) & umax(2 * sew), 0);
        settle($sformatf("vwredsumu of all ones, SEW %0d", sew));
        red("vwredsum", 5, 8, 2);
        wait_drained();
        expect_model($sformatf("vwredsum of all ones, SEW %0d", sew), 5, sew / 4,
                     (smax(2 * sew) - 64'(8 * VLENB * 8 / sew)) & umax(2 * sew), 0);
        settle($sformatf("vwredsum of all ones, SEW %0d", sew));
      end
      foreach (red_int_names[k]) begin
        string name = red_int_names[k];
        if (red_widening(name) && sew == 64) continue;
        red(name, 6 + k % 2, 16, 2);
        red(name, 24 + k % 4, 16, 1, 0);
        settle($sformatf("%s on edge values, SEW %0d", name, sew));
      end
      // one register and a fractional group
      vsetvli(sew, 0, rnd_range(1, VLENB * 8 / sew));
      foreach (red_int_names[k]) begin
        if (red_widening(red_int_names[k]) && sew == 64) continue;
        red(red_int_names[k], 6, 8, 2, rnd_pct(50));
        red(red_int_names[k], 7, 16, 1, rnd_pct(50));
      end
      if (sew < 64) begin
        vsetvli(sew, 7, -1);
        foreach (red_int_names[k]) begin
          if (red_widening(red_int_names[k]) && sew == 64) continue;
          red(red_int_names[k], 28, 16, 2, rnd_pct(50));
        end
      end
      settle($sformatf("reductions of one register, SEW %0d", sew));
      dump_and_check($sformatf("integer reductions SEW %0d", sew));
    end
  endtask

  // No active element: vd[0] is vs1[0] unchanged, a signaling NaN included, and no flag rises
  task automatic test_red_masked_none();
    init_registers();
    u_issue.mode = MODE_STEP;
    for (int sew = 8; sew <= 64; sew *= 2) begin
      for (int variant = 0; variant < 2; variant++) begin
        int lcode = variant ? 0 : 3;
        int vlmax = 8 * lmul_eighths(lcode) * VLENB / sew / 8;
        int length = variant ? rnd_range(1, vlmax - 1) : vlmax;
        logic [511:0] bits = '0;
        // the mask bits at and above vl are set, so only vl keeps those elements out
        for (int i = length; i < 512; i++) bits[i] = 1;
        set_mask(0, bits);
        set_group(1, 1, 64, '{(sew == 64) ? 64'h7FF4_0000_0000_0001 : {32'h7F80_0001, 32'h7F81_7D01}});
        vsetvli(sew, lcode, length);
        foreach (red_int_names[k]) begin
          if (red_widening(red_int_names[k]) && sew == 64) continue;
          red(red_int_names[k], 2 + k, 8, 1, 0);
        end
        if (sew > 8) begin
          foreach (red_fp_names[k]) begin
            if (red_widening(red_fp_names[k]) && sew == 64) continue;
            u_issue.frm = 3'(rnd_range(0, 4));
            red(red_fp_names[k], 16 + k, 8, 1, 0);
          end
        end
        wait_drained();
        if (u_issue.fflags_seen != 0)
          tb_error($sformatf("masked reductions without an active element raised 0x%02h, SEW %0d",
                             u_issue.fflags_seen, sew));
        settle($sformatf("masked reductions without an active element, SEW %0d %s", sew,
                         lmul_name(lcode)));
        dump_and_check($sformatf("no active element, SEW %0d %s", sew, lmul_name(lcode)));
      end
    end
    u_issue.frm = FRM_RNE;
  endtask

  // A reduction chained behind a vfmacc and ahead of a store, back to back
  task automatic test_red_chain();
    init_registers();
    for (int i = 0; i < 4096; i += 2) preload_elem(VA_DATA + 64'h8000 + 64'(i), 2, rnd_fp(16));
    for (int round = 0; round < 12; round++) begin
      int sew = 16 << (round % 3);
      int lcode = rnd_range(0, 3);
      string name = red_fp_names[rnd_range(0, 3)];
      longint unsigned va = VA_DATA + 64'(round * 256);
      u_issue.mode = MODE_B2B;
      u_issue.frm = 3'(rnd_range(0, 4));
      vsetvli(sew, lcode, -1);
      vle(sew, 8, VA_DATA + 64'h8000 + 64'(round * 64));
      fma_vv(OP_FMACC, 8, 16, 24);
      red(name, 1, 8, 2, rnd_pct(70));
      // the result feeds a store and an FMA of its own
      u_issue.issue(enc_vsr(1, 1, X_BASE), va);
      if (lcode == 0) fma_vv(OP_FMACC, 8, 1, 16);
      if (sew < 64) begin
        red(rnd_pct(50) ? "vfwredosum" : "vfwredusum", 3, 8, 2);
        vsetvli(2 * sew, 0, 1);
        vse(2 * sew, 3, va + 64'h80);
      end
      red("vredsum", 4, 16, 1);
      u_issue.issue(enc_vsr(1, 4, X_BASE), va + 64'hC0);
      if (round % 4 == 3) begin
        wait_drained();
        check_flags($sformatf("chain round %0d", round));
        dump_and_check($sformatf("chain round %0d", round));
      end
    end
    u_issue.mode = MODE_STEP;
    u_issue.frm = FRM_RNE;
  endtask

  // Flags of reductions reach the core through the retirement update, once drained
  task automatic test_red_flags();
    logic [63:0] big[$] = '{64'h7F7F_FFFF};
    logic [63:0] mixed[$];
    init_registers();
    u_issue.mode = MODE_STEP;
    vsetvli(32, 1, -1);
    set_group(8, 2, 32, big);
    set_group(1, 1, 64, '{64'h3F80_0000});
    // overflow and inexact from a sum of the largest numbers
    for (int k = 0; k < 2; k++) begin
      red(k ? "vfredosum" : "vfredusum", 2 + k, 8, 1);
      wait_drained();
      if (ev_ref_model_pkg::fflags != 5'h05)
        tb_error($sformatf("model: sum of the largest FP32 numbers gives flags 0x%02h", ev_ref_model_pkg::fflags));
      if (u_issue.fflags_seen != 5'h05)
        tb_error($sformatf("flags: %s of the largest FP32 numbers reached the core as 0x%02h, expected OF and NX",
                           k ? "vfredosum" : "vfredusum", u_issue.fflags_seen));
      settle("overflowing sum");
    end
    // invalid from infinities of both signs and from a signaling NaN, in every FP reduction
    for (int i = 0; i < 32; i++)
    mixed.push_back((i == 7) ? 64'h7F80_0000 : (i == 20) ? 64'hFF80_0000 : (i == 25) ?
                    64'h7FA0_0000 : 64'h3F80_0000);
    set_group(16, 2, 32, mixed);
    foreach (red_fp_names[k]) begin
      red(red_fp_names[k], 4, 16, 1);
      wait_drained();
      if (!u_issue.fflags_seen[FLAG_NV_BIT])
        tb_error($sformatf("flags: %s with a signaling NaN did not raise NV", red_fp_names[k]));
      settle($sformatf("%s with infinities and a signaling NaN", red_fp_names[k]));
    end
    // the same elements inactive: nothing at all. The widening forms read vs1[0] at
    // 64 bits, so the scalar is FP64 1.0, whose low half is FP32 +0.0
    set_group(1, 1, 64, '{64'h3FF0_0000_0000_0000});
    set_mask(0, ~((512'd1 << 7) | (512'd1 << 20) | (512'd1 << 25)));
    foreach (red_fp_names[k]) begin
      red(red_fp_names[k], 5, 16, 1, 0);
      wait_drained();
      if (u_issue.fflags_seen != 0)
        tb_error($sformatf("flags: %s raised 0x%02h from inactive elements", red_fp_names[k],
                           u_issue.fflags_seen));
      settle($sformatf("%s with the special elements inactive", red_fp_names[k]));
    end
    // back to back: the flags of many reductions collect into one update per instruction
    u_issue.mode = MODE_B2B;
    for (int k = 0; k < 24; k++) begin
      u_issue.frm = 3'(rnd_range(0, 4));
      red(red_fp_names[rnd_range(0, red_fp_names.size() - 1)], rnd_range(1, 7),
          rnd_pct(50) ? 8 : 16, rnd_pct(50) ? 1 : 8, rnd_pct(50));
    end
    wait_drained();
    check_flags("reductions back to back");
    u_issue.mode = MODE_STEP;
    u_issue.frm = FRM_RNE;
    dump_and_check("reduction flags");
  endtask

  // Encodings the unit must answer illegal
  task automatic test_red_illegal();
    init_registers();
    u_issue.mode = MODE_STEP;
    vsetvli(32, 1, -1);
    csr_write_vstart(3);
    red("vredsum", 2, 8, 1);
    csr_write_vstart(1);
    red("vfredosum", 2, 8, 1);
    csr_write_vstart(0);
    foreach (red_fp_names[k]) begin
      u_issue.frm = 3'(rnd_range(5, 7));
      red(red_fp_names[k], 2, 8, 1);
    end
    u_issue.frm = FRM_RNE;
    red("vfredusum", 2, 9, 1);
    red("vredsum", 2, 9, 1);
    red("vwredsum", 2, 11, 1);
    vsetvli(8, 0, -1);
    foreach (red_fp_names[k]) red(red_fp_names[k], 2, 8, 1);
    vsetvli(64, 2, -1);
    foreach (red_names_wide[k]) red(red_names_wide[k], 2, 8, 1);
    red("vredsum", 2, 10, 1);
    // a vtype with vill set
    u_issue.issue(enc_vsetvl(X_RD, X_AVL, X_STRIDE), 64'd8, 64'h8000_0000_0000_0000);
    red("vredsum", 2, 8, 1);
    red("vfredusum", 2, 8, 1);
    // legal neighbours: vd and vs1 anywhere, overlapping vs2 and v0
    vsetvli(16, 2, -1);
    red("vfredosum", 0, 8, 0, 0);
    red("vredmax", 9, 8, 11, 0);
    red("vwredsum", 8, 8, 8);
    settle("reductions beside the illegal ones");
    dump_and_check("illegal reductions");
  endtask

  // One random reduction at the current vtype; a few are illegal (vs2 not aligned, FP at SEW 8,
  // widening at SEW 64, invalid frm)
  task automatic random_red_op();
    int l8 = ev_ref_model_pkg::lmul8();
    string name = rnd_pct(55) ? red_fp_names[rnd_range(0, red_fp_names.size() - 1)] :
        red_int_names[rnd_range(0, red_int_names.size() - 1)];
    int vs2 = rnd_pct(8) ? rnd_range(0, 31) : rnd_group(ev_ref_model_pkg::vill() ? 8 : l8);
    u_issue.frm = rnd_frm();
    red(name, rnd_range(0, 31), vs2, rnd_range(0, 31), !rnd_pct(35));
    u_issue.frm = FRM_RNE;
  endtask
