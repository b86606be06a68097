// Register groups at the top of the file: narrowing, widening, mask, extension, vd-source and
// index forms at every SEW and LMUL, each with a group ending at v31. Every registered range and
// every row a micro-op reads must lie inside the group of its operand.

  localparam int NO_GROUP = -99;

  int group_case_count = 0;

  function automatic int top_reg(int emul_log);
    return 32 - group(emul_log);
  endfunction

  function automatic bit row_in_group(int row, int vreg, int emul_log);
    return row >= 2 * vreg && row < 2 * (vreg + group(emul_log));
  endfunction

  function automatic bit opnd_in_group(sb_opnd_t opnd, int vreg, int emul_log);
    if (!opnd.valid) return 1;
    if (emul_log == NO_GROUP) return 0;
    return int'(opnd.base) == 2 * vreg && opnd.rows != 0 &&
        int'(opnd.rows) <= 2 * group(emul_log);
  endfunction

  // Registration and micro-ops of the instruction just accepted. A source whose log EMUL is
  // NO_GROUP is not read.
  task automatic check_groups(string name, int vd, int vd_log, int vs1, int vs1_log, int vs2,
                              int vs2_log, bit mask_dst, bit narrow, bit lane);
    sb_entry_t reg_entry;
    drain();
    if (alloc_entry_log.size() != 1) begin
      fail($sformatf("%s: %0d registrations", name, alloc_entry_log.size()));
      alloc_entry_log.delete();
      uop_log.delete();
      return;
    end
    reg_entry = alloc_entry_log.pop_front();
    if (!opnd_in_group(reg_entry.dst, vd, vd_log) ||
        !opnd_in_group(reg_entry.src[SRC_VS1], vs1, vs1_log) ||
        !opnd_in_group(reg_entry.src[SRC_VS2], vs2, vs2_log) ||
        !opnd_in_group(reg_entry.src[SRC_VD], vd, vd_log) ||
        !opnd_in_group(reg_entry.src[SRC_V0], 0, 0))
      fail($sformatf("%s: registration outside the groups (vd v%0d vs1 v%0d vs2 v%0d): %p", name,
                     vd, vs1, vs2, reg_entry));
    if (lane && uop_log.size() == 0) fail($sformatf("%s: no micro-op", name));
    foreach (uop_log[i]) begin
      lane_uop_t u = uop_log[i];
      int pair = int'(u.vs2_row) + (narrow ? 1 : 0);
      if ((vs1_log != NO_GROUP && !u.use_scalar && !row_in_group(int'(u.vs1_row), vs1, vs1_log)) ||
          (vs2_log != NO_GROUP && (!row_in_group(int'(u.vs2_row), vs2, vs2_log) ||
                                   !row_in_group(pair, vs2, vs2_log))) ||
          !row_in_group(int'(u.vd_row), vd, vd_log) ||
          (mask_dst && !row_in_group(int'(u.vd_row) + 1, vd, vd_log)))
        fail($sformatf("%s: step %0d reads outside its groups: vd row %0d vs1 row %0d vs2 row %0d",
                       name, u.step, u.vd_row, u.vs1_row, u.vs2_row));
    end
    uop_log.delete();
    group_case_count++;
  endtask

  task automatic group_lane(string name, logic [31:0] insn, int vd, int vd_log, int vs1,
                            int vs1_log, int vs2, int vs2_log, bit mask_dst = 0,
                            bit narrow = 0);
    expect_accept(name, insn, 64'd5);
    check_groups(name, vd, vd_log, vs1, vs1_log, vs2, vs2_log, mask_dst, narrow, 1);
  endtask

  // vnsrl.wi at e16 mf2 with vs2 = v31: both steps read rows 62 and 63, which stay held at
  // half rate until the second step
  task automatic narrow_top_case();
    lane_uop_t u;
    sb_entry_t reg_entry;
    drain();
    uop_log.delete();
    alloc_entry_log.delete();
    set_vtype(vt(1, 7), 1000, 16);
    expect_accept("vnsrl.wi v1, v31 e16 mf2", opv(6'b101100, F3_OPIVI, 1, 1, 31, 3));
    drain();
    if (uop_log.size() != 2 || alloc_entry_log.size() != 1) begin
      fail($sformatf("vnsrl.wi v1, v31 e16 mf2: %0d micro-ops, %0d registrations", uop_log.size(),
                     alloc_entry_log.size()));
    end else begin
      reg_entry = alloc_entry_log.pop_front();
      if (reg_entry.src[SRC_VS2] != '{valid: 1, base: 62, rows: 2, rate: RATE_HALF} ||
          reg_entry.dst != '{valid: 1, base: 2, rows: 2, rate: RATE_SAME} || reg_entry.steps != 2)
        fail($sformatf("vnsrl.wi v1, v31 e16 mf2 registration %p", reg_entry));
      foreach (uop_log[i]) begin
        u = uop_log[i];
        if (int'(u.vs2_row) != 62 || int'(u.vd_row) != 2 + i || !u.narrow)
          fail($sformatf("vnsrl.wi v1, v31 e16 mf2 step %0d: vd row %0d vs2 row %0d", i,
                         u.vd_row, u.vs2_row));
      end
    end
    uop_log.delete();
    alloc_entry_log.delete();
  endtask

  task automatic run_group_cases();
    localparam logic [2:0] IVV = F3_OPIVV;
    localparam logic [2:0] IVX = F3_OPIVX;
    localparam logic [2:0] IVI = F3_OPIVI;
    localparam logic [2:0] MVV = F3_OPMVV;
    localparam logic [2:0] FVV = F3_OPFVV;
    logic [2:0] widths[4] = '{W8, W16, W32, W64};
    int lmul_encs[7] = '{5, 6, 7, 0, 1, 2, 3};
    narrow_top_case();
    foreach (lmul_encs[k]) begin
      for (int sew = 0; sew < 4; sew++) begin
        int l = lmul_log2(lmul_encs[k]);
        int w = l + 1;
        string at;
        if (!ref_vtype_ok(64'(vt(sew, lmul_encs[k])))) continue;
        at = $sformatf(" e%0d lmul 2^%0d", 8 << sew, l);
        set_vtype(vt(sew, lmul_encs[k]), 1000, ref_vlmax(sew, lmul_encs[k]));
        alloc_entry_log.delete();

        // Narrowing: the wide vs2 group at the top, then vd at the top
        if (sew < 3 && l < 3) begin
          group_lane({"vnsrl.wv vs2 top", at}, opv(6'b101100, IVV, 1, 8, top_reg(w), top_reg(l)),
                     8, l, top_reg(l), l, top_reg(w), w, 0, 1);
          group_lane({"vnsrl.wi vd top", at}, opv(6'b101100, IVI, 1, top_reg(l), 8, 3),
                     top_reg(l), l, 0, NO_GROUP, 8, w, 0, 1);
          group_lane({"vnclip.wx masked vs2 top", at}, opv(6'b101111, IVX, 0, 8, top_reg(w), 1),
                     8, l, 0, NO_GROUP, top_reg(w), w, 0, 1);
          group_lane({"vfncvt.xu.f.w vs2 top", at},
                     opv(6'b010010, FVV, 1, 8, top_reg(w), 5'b10000), 8, l, 0, NO_GROUP,
                     top_reg(w), w, 0, 1);
          if (sew != 0)
            group_lane({"vfncvt.f.f.w vs2 top", at},
                       opv(6'b010010, FVV, 1, 8, top_reg(w), 5'b10100), 8, l, 0, NO_GROUP,
                       top_reg(w), w, 0, 1);
        end

        // Widening: the wide destination at the top, then the narrow sources
        if (sew < 3 && l < 3) begin
          group_lane({"vwadd.vv vd top", at}, opv(6'b110001, MVV, 1, top_reg(w), 8, 8),
                     top_reg(w), w, 8, l, 8, l);
          group_lane({"vwadd.vv sources top", at},
                     opv(6'b110001, MVV, 1, 8, top_reg(l), top_reg(l)), 8, w, top_reg(l), l,
                     top_reg(l), l);
          group_lane({"vwadd.wv vs2 top", at},
                     opv(6'b110101, MVV, 1, 8, top_reg(w), top_reg(l)), 8, w, top_reg(l), l,
                     top_reg(w), w);
          group_lane({"vwmacc.vv masked vd top", at}, opv(6'b111101, MVV, 0, top_reg(w), 8, 8),
                     top_reg(w), w, 8, l, 8, l);
          if (sew != 0) begin
            group_lane({"vfwadd.vv vd top", at}, opf(6'b110000, 0, 1, top_reg(w), 8, 8),
                       top_reg(w), w, 8, l, 8, l);
            group_lane({"vfwadd.wv vs2 top", at}, opf(6'b110100, 0, 1, 8, top_reg(w), top_reg(l)),
                       8, w, top_reg(l), l, top_reg(w), w);
            group_lane({"vfwmacc.vv vd top", at}, opf(6'b111100, 0, 1, top_reg(w), 8, 8),
                       top_reg(w), w, 8, l, 8, l);
            group_lane({"vfwcvt.f.f.v vs2 top", at},
                       opv(6'b010010, FVV, 1, 8, top_reg(l), 5'b01100), 8, w, 0, NO_GROUP,
                       top_reg(l), l);
          end
        end

        // Mask results and v0 as data
        group_lane({"vmseq.vv sources top", at},
                   opv(6'b011000, IVV, 1, 1, top_reg(l), top_reg(l)), 1, 0, top_reg(l), l,
                   top_reg(l), l, 1);
        group_lane({"vmsne.vi vd top", at}, opv(6'b011001, IVI, 1, 31, 8, 5), 31, 0, 0,
                   NO_GROUP, 8, l, 1);
        group_lane({"vmadc.vvm sources top", at},
                   opv(6'b010001, IVV, 0, 1, top_reg(l), top_reg(l)), 1, 0, top_reg(l), l,
                   top_reg(l), l, 1);
        group_lane({"vadc.vvm all top", at},
                   opv(6'b010000, IVV, 0, top_reg(l), top_reg(l), top_reg(l)), top_reg(l), l,
                   top_reg(l), l, top_reg(l), l);
        if (sew != 0)
          group_lane({"vmfeq.vv sources top", at},
                     opv(6'b011000, FVV, 1, 1, top_reg(l), top_reg(l)), 1, 0, top_reg(l), l,
                     top_reg(l), l, 1);

        // Extensions by 2, 4 and 8
        for (int ext = 1; ext <= 3; ext++) begin
          logic [4:0] zext_code = 5'(8 - 2 * ext);
          if (sew < ext || l - ext < -3) continue;
          group_lane($sformatf("vzext.vf%0d vs2 top%s", 1 << ext, at),
                     opv(6'b010010, MVV, 1, 8, top_reg(l - ext), zext_code), 8, l, 0, NO_GROUP,
                     top_reg(l - ext), l - ext);
          group_lane($sformatf("vsext.vf%0d vd top%s", 1 << ext, at),
                     opv(6'b010010, MVV, 1, top_reg(l), 8, zext_code + 5'd1), top_reg(l), l, 0,
                     NO_GROUP, 8, l - ext);
        end

        // vd read as a source
        group_lane({"vmacc.vv all top", at},
                   opv(6'b101101, MVV, 1, top_reg(l), top_reg(l), top_reg(l)), top_reg(l), l,
                   top_reg(l), l, top_reg(l), l);
        group_lane({"vadd.vv masked all top", at},
                   opv(6'b000000, IVV, 0, top_reg(l), top_reg(l), top_reg(l)), top_reg(l), l,
                   top_reg(l), l, top_reg(l), l);
        if (sew != 0)
          group_lane({"vfmacc.vv all top", at},
                     opf(6'b101100, 0, 1, top_reg(l), top_reg(l), top_reg(l)), top_reg(l), l,
                     top_reg(l), l, top_reg(l), l);

        // Index groups of the indexed accesses and of vrgatherei16
        for (int eew = 0; eew < 4; eew++) begin
          int il = l + eew - sew;
          if (il < -3 || il > 3) continue;
          mem_case($sformatf("vluxei%0d index top%s", 8 << eew, at),
                   vmem(0, 0, 1, 1, top_reg(il), widths[eew], 8), 0, MEM_IDX_UNO,
                   ref_vlmax(sew, lmul_encs[k]));
          check_groups($sformatf("vluxei%0d index top%s", 8 << eew, at), 8, l, 0, NO_GROUP,
                       top_reg(il), il, 0, 0, 0);
          mem_case($sformatf("vsoxei%0d index top%s", 8 << eew, at),
                   vmem(1, 0, 3, 1, top_reg(il), widths[eew], 8), 0, MEM_IDX_ORD,
                   ref_vlmax(sew, lmul_encs[k]));
          check_groups($sformatf("vsoxei%0d index top%s", 8 << eew, at), 8, l, 0, NO_GROUP,
                       top_reg(il), il, 0, 0, 0);
          mem_case($sformatf("vloxei%0d data top%s", 8 << eew, at),
                   vmem(0, 0, 3, 1, 8, widths[eew], top_reg(l)), 0, MEM_IDX_ORD,
                   ref_vlmax(sew, lmul_encs[k]));
          check_groups($sformatf("vloxei%0d data top%s", 8 << eew, at), top_reg(l), l, 0,
                       NO_GROUP, 8, il, 0, 0, 0);
        end
        if (l + 1 - sew >= -3 && l + 1 - sew <= 3) begin
          expect_accept({"vrgatherei16.vv index top", at},
                        opv(6'b001110, IVV, 1, 8, top_reg(l), top_reg(l + 1 - sew)));
          check_groups({"vrgatherei16.vv index top", at}, 8, l, top_reg(l + 1 - sew),
                       l + 1 - sew, top_reg(l), l, 0, 0, 0);
        end
      end
    end
    ld_log.delete();
    st_log.delete();
    perm_log.delete();
    $display("register groups at the top: %0d cases", group_case_count);
  endtask
