// Directed tests of the conversions and compares not covered by fp_convert

  // vfncvt.rod.f.f with typed-in results. They were computed outside the testbench from the
  // exact value, by truncation with the last bit set when inexact (round to odd). Every frm
  // gives the same result.
  logic [63:0] rod64[12] = '{64'h3FF0_0000_0000_0000, 64'h3FF0_0000_1000_0000,
                             64'h3FF0_0000_2000_0001, 64'h3FF0_0000_3000_0001,
                             64'hBFF0_0000_1FFF_FFFF, 64'h47EF_FFFF_F000_0000,
                             64'h47EF_FFFF_FFFF_FFFF, 64'hC7F0_0000_0000_0000,
                             64'h3690_0000_0000_0001, 64'h36A0_0000_0000_0001,
                             64'h380F_FFFF_E000_0001, 64'h0000_0000_0000_0001};
  logic [31:0] rod64_result[12] = '{32'h3F80_0000, 32'h3F80_0001, 32'h3F80_0001, 32'h3F80_0001,
                                    32'hBF80_0001, 32'h7F7F_FFFF, 32'h7F7F_FFFF, 32'hFF7F_FFFF,
                                    32'h0000_0001, 32'h0000_0001, 32'h007F_FFFF, 32'h0000_0001};
  logic [4:0] rod64_flags[12] = '{5'h00, 5'h01, 5'h01, 5'h01, 5'h01, 5'h01, 5'h01, 5'h05, 5'h03,
                                  5'h03, 5'h03, 5'h03};
  logic [31:0] rod32[12] = '{32'h3F80_0000, 32'h3F80_1000, 32'h3F80_2001, 32'hBF80_3FFF,
                             32'h477F_F000, 32'h477F_FFFF, 32'h4780_0000, 32'h3380_0001,
                             32'h3880_0001, 32'h387F_FFFF, 32'h0000_0001, 32'h3F7F_FFFF};
  logic [15:0] rod32_result[12] = '{16'h3C00, 16'h3C01, 16'h3C01, 16'hBC01, 16'h7BFF, 16'h7BFF,
                                    16'h7BFF, 16'h0001, 16'h0401, 16'h03FF, 16'h0001, 16'h3BFF};
  logic [4:0] rod32_flags[12] = '{5'h00, 5'h01, 5'h01, 5'h01, 5'h01, 5'h01, 5'h05, 5'h03, 5'h01,
                                  5'h03, 5'h03, 5'h01};

  task automatic test_fp_rod();
    logic [63:0] values[$];
    init_registers();
    u_issue.mode = MODE_STEP;
    for (int narrow = 16; narrow <= 32; narrow *= 2) begin
      values.delete();
      for (int i = 0; i < 12; i++) values.push_back((narrow == 32) ? rod64[i] : 64'(rod32[i]));
      set_group(8, 2, 2 * narrow, values);
      for (int rm = 0; rm < 5; rm++) begin
        logic [4:0] flags = 0;
        u_issue.frm = 3'(rm);
        vsetvli(narrow, 0, 12);
        op_v("vfncvt.rod.f.f", 2, 8);
        wait_drained();
        for (int i = 0; i < 12; i++) begin
          bit known;
          logic [63:0] seen = ev_ref_model_pkg::get_elem(2, i, narrow / 8, known);
          logic [63:0] expected = (narrow == 32) ? 64'(rod64_result[i]) : 64'(rod32_result[i]);
          flags |= (narrow == 32) ? rod64_flags[i] : rod32_flags[i];
          if (!known || seen != expected)
            tb_error($sformatf("model: vfncvt.rod.f.f of 0x%0h gives 0x%0h, expected 0x%0h",
                               values[i], seen, expected));
        end
        if (ev_ref_model_pkg::fflags != flags)
          tb_error($sformatf("model: vfncvt.rod.f.f to FP%0d flags 0x%02h, expected 0x%02h",
                             narrow, ev_ref_model_pkg::fflags, flags));
        settle($sformatf("vfncvt.rod.f.f to FP%0d rm %0d", narrow, rm));
        // the overflowing and underflowing elements inactive
        set_mask(0, (narrow == 32) ? 512'h07F : 512'h93F);
        op_v("vfncvt.rod.f.f", 3, 8, 0);
        settle($sformatf("masked vfncvt.rod.f.f to FP%0d rm %0d", narrow, rm));
      end
      dump_and_check($sformatf("round to odd to FP%0d", narrow));
    end
    u_issue.frm = FRM_RNE;
  endtask

  // vmfgt.vf and vmfge.vf signal on every NaN scalar; vmfeq.vf and vmfne.vf only on a
  // signaling one
  task automatic test_fp_compare_snan();
    string ordered[$] = '{"vmfgt", "vmfge", "vmflt", "vmfle"};
    string equal[$] = '{"vmfeq", "vmfne"};
    init_registers();
    u_issue.mode = MODE_STEP;
    for (int sew = 16; sew <= 64; sew *= 2) begin
      logic [63:0] box = (sew == 64) ? 64'd0 : ~((64'd1 << sew) - 1);
      logic [63:0] numbers[$];
      numbers.delete();
      for (int i = 0; i < 8; i++) numbers.push_back(fp_near_one(sew));
      vsetvli(sew, 0, -1);
      set_group(8, 1, sew, numbers);
      foreach (ordered[k]) begin
        op_vf(ordered[k], 1, 8, box | fp_snan(sew));
        wait_drained();
        if (ev_ref_model_pkg::fflags != 5'h10)
          tb_error($sformatf("model: %s.vf with a signaling NaN gives flags 0x%02h", ordered[k],
                             ev_ref_model_pkg::fflags));
        settle($sformatf("%s.vf with a signaling NaN, SEW %0d", ordered[k], sew));
        op_vf(ordered[k], 2, 8, box | fp_qnan(sew));
        wait_drained();
        if (ev_ref_model_pkg::fflags != 5'h10)
          tb_error($sformatf("model: %s.vf with a quiet NaN gives flags 0x%02h", ordered[k],
                             ev_ref_model_pkg::fflags));
        settle($sformatf("%s.vf with a quiet NaN, SEW %0d", ordered[k], sew));
      end
      foreach (equal[k]) begin
        op_vf(equal[k], 3, 8, box | fp_snan(sew));
        wait_drained();
        if (ev_ref_model_pkg::fflags != 5'h10)
          tb_error($sformatf("model: %s.vf with a signaling NaN gives flags 0x%02h", equal[k],
                             ev_ref_model_pkg::fflags));
        settle($sformatf("%s.vf with a signaling NaN, SEW %0d", equal[k], sew));
        op_vf(equal[k], 4, 8, box | fp_qnan(sew));
        wait_drained();
        if (ev_ref_model_pkg::fflags != 5'h00)
          tb_error($sformatf("model: %s.vf with a quiet NaN gives flags 0x%02h", equal[k],
                             ev_ref_model_pkg::fflags));
        settle($sformatf("%s.vf with a quiet NaN, SEW %0d", equal[k], sew));
      end
      dump_and_check($sformatf("compares with NaN scalars, SEW %0d", sew));
    end
  endtask
