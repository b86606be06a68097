// Compares the reference model's legality answers with a second reading of RVV 1.0 and the
// interface specification, over every memory form and a set of arithmetic forms
module ev_model_legality;
  import ev_tb_pkg::*;
  import ev_ref_mem_pkg::*;
  import ev_ref_model_pkg::*;

  int differences = 0;
  int tried = 0;
  int legal_count = 0;

  // register numbers tried in every field
  int numbers[19] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 12, 14, 15, 16, 24, 28, 30, 31};

  function automatic int group_regs(int emul8);
    return (emul8 < 8) ? 1 : emul8 / 8;
  endfunction

  function automatic bit overlaps(int a, int a_regs, int b, int b_regs);
    return (a < b + b_regs) && (b < a + a_regs);
  endfunction

  function automatic bit aligned(int number, int emul8);
    return emul8 >= 1 && emul8 <= 64 && number % group_regs(emul8) == 0;
  endfunction

  // A destination over a source of another EEW: a narrower destination only at the lowest
  // register of the source, a wider one only over its own highest part and with a source EMUL
  // of at least 1
  function automatic bit overlap_allowed(int vd, int dst_eew, int dst_emul8, int vs, int src_eew,
                                         int src_emul8);
    if (!overlaps(vd, group_regs(dst_emul8), vs, group_regs(src_emul8))) return 1;
    if (dst_eew == src_eew) return 1;
    if (dst_eew < src_eew) return vd == vs;
    return src_emul8 >= 8 && vs + group_regs(src_emul8) == vd + group_regs(dst_emul8);
  endfunction

  function automatic bit fp_width(int eew);
    return eew == 16 || eew == 32 || eew == 64;
  endfunction

  // Forms tried; a fixed vs1 is the selector of a unary form or a scalar register
  typedef struct {
    string name;
    logic [5:0] funct6;
    logic [2:0] funct3;
    int vs1;
  } form_t;
  form_t forms[$];

  function automatic void add(string name, logic [5:0] funct6, logic [2:0] funct3,
                              int vs1 = -1);
    form_t f;
    f.name = name;
    f.funct6 = funct6;
    f.funct3 = funct3;
    f.vs1 = vs1;
    forms.push_back(f);
  endfunction

  // Legality by RVV 1.0 and the interface specification, with vill clear, vstart 0 and a valid
  // frm
  function automatic bit expect_opv(string name, int sew, int lmul8, bit vm, int vd, int vs1,
                                    int vs2);
    bit masked = !vm;
    int wide = 2 * sew;
    int wide_emul8 = 2 * lmul8;
    case (name)
      "vadd.vv", "vfadd.vv": begin
        if (name == "vfadd.vv" && !fp_width(sew)) return 0;
        if (!aligned(vd, lmul8) || !aligned(vs1, lmul8) || !aligned(vs2, lmul8)) return 0;
        if (masked && vd == 0) return 0;
        return 1;
      end
      "vwadd.vv", "vfwmacc.vv", "vwmacc.vv": begin
        if (sew == 64 || lmul8 == 64) return 0;
        if (name == "vfwmacc.vv" && !(fp_width(sew) && fp_width(wide))) return 0;
        if (!aligned(vd, wide_emul8) || !aligned(vs1, lmul8) || !aligned(vs2, lmul8)) return 0;
        if (!overlap_allowed(vd, wide, wide_emul8, vs1, sew, lmul8)) return 0;
        if (!overlap_allowed(vd, wide, wide_emul8, vs2, sew, lmul8)) return 0;
        if (masked && vd == 0) return 0;
        return 1;
      end
      "vwadd.wv", "vfwadd.wv": begin
        if (sew == 64 || lmul8 == 64) return 0;
        if (name == "vfwadd.wv" && !(fp_width(sew) && fp_width(wide))) return 0;
        if (!aligned(vd, wide_emul8) || !aligned(vs1, lmul8) || !aligned(vs2, wide_emul8)) return 0;
        if (!overlap_allowed(vd, wide, wide_emul8, vs1, sew, lmul8)) return 0;
        if (masked && vd == 0) return 0;
        return 1;
      end
      "vnsrl.wv": begin
        if (sew == 64 || lmul8 == 64) return 0;
        if (!aligned(vd, lmul8) || !aligned(vs1, lmul8) || !aligned(vs2, wide_emul8)) return 0;
        if (!overlap_allowed(vd, sew, lmul8, vs2, wide, wide_emul8)) return 0;
        if (masked && vd == 0) return 0;
        return 1;
      end
      "vnclip.wi": begin
        if (sew == 64 || lmul8 == 64) return 0;
        if (!aligned(vd, lmul8) || !aligned(vs2, wide_emul8)) return 0;
        if (!overlap_allowed(vd, sew, lmul8, vs2, wide, wide_emul8)) return 0;
        if (masked && vd == 0) return 0;
        return 1;
      end
      "vmseq.vv", "vmfeq.vv", "vmadc.vvm": begin
        if (name == "vmfeq.vv" && !fp_width(sew)) return 0;
        if (!aligned(vs1, lmul8) || !aligned(vs2, lmul8)) return 0;
        if (!overlap_allowed(vd, 1, 1, vs1, sew, lmul8)) return 0;
        if (!overlap_allowed(vd, 1, 1, vs2, sew, lmul8)) return 0;
        return 1;
      end
      "vzext.vf2", "vzext.vf4", "vsext.vf8": begin
        int factor = (name == "vzext.vf2") ? 2 : (name == "vzext.vf4") ? 4 : 8;
        int narrow = sew / factor;
        int narrow_emul8 = lmul8 / factor;
        if (narrow < 8 || narrow_emul8 < 1) return 0;
        if (!aligned(vd, lmul8) || !aligned(vs2, narrow_emul8)) return 0;
        if (!overlap_allowed(vd, sew, lmul8, vs2, narrow, narrow_emul8)) return 0;
        if (masked && vd == 0) return 0;
        return 1;
      end
      "vslideup.vx", "vslide1up.vx": begin
        if (!aligned(vd, lmul8) || !aligned(vs2, lmul8)) return 0;
        if (overlaps(vd, group_regs(lmul8), vs2, group_regs(lmul8))) return 0;
        if (masked && vd == 0) return 0;
        return 1;
      end
      "vslidedown.vx": begin
        if (!aligned(vd, lmul8) || !aligned(vs2, lmul8)) return 0;
        if (masked && vd == 0) return 0;
        return 1;
      end
      "vrgather.vv": begin
        if (!aligned(vd, lmul8) || !aligned(vs1, lmul8) || !aligned(vs2, lmul8)) return 0;
        if (overlaps(vd, group_regs(lmul8), vs2, group_regs(lmul8))) return 0;
        if (overlaps(vd, group_regs(lmul8), vs1, group_regs(lmul8))) return 0;
        if (masked && vd == 0) return 0;
        return 1;
      end
      "vrgatherei16.vv": begin
        int index_emul8 = 16 * lmul8 / sew;
        if (index_emul8 < 1 || index_emul8 > 64) return 0;
        if (!aligned(vd, lmul8) || !aligned(vs1, index_emul8) || !aligned(vs2, lmul8)) return 0;
        if (overlaps(vd, group_regs(lmul8), vs2, group_regs(lmul8))) return 0;
        if (overlaps(vd, group_regs(lmul8), vs1, group_regs(index_emul8))) return 0;
        if (masked && vd == 0) return 0;
        return 1;
      end
      "vcompress.vm": begin
        if (masked) return 0;
        if (!aligned(vd, lmul8) || !aligned(vs2, lmul8)) return 0;
        if (overlaps(vd, group_regs(lmul8), vs2, group_regs(lmul8))) return 0;
        if (overlaps(vd, group_regs(lmul8), vs1, 1)) return 0;
        return 1;
      end
      "viota.m": begin
        if (!aligned(vd, lmul8)) return 0;
        if (overlaps(vd, group_regs(lmul8), vs2, 1)) return 0;
        if (masked && vd == 0) return 0;
        return 1;
      end
      "vid.v": begin
        if (vs2 != 0) return 0;
        if (!aligned(vd, lmul8)) return 0;
        if (masked && vd == 0) return 0;
        return 1;
      end
      "vmsbf.m": begin
        if (vd == vs2) return 0;
        if (masked && vd == 0) return 0;
        return 1;
      end
      "vmv.s.x": return vs2 == 0 && vm;
      "vmv.x.s": return vm;
      "vmerge.vvm": begin
        if (vm && vs2 != 0) return 0;
        if (!aligned(vd, lmul8) || !aligned(vs1, lmul8) || (!vm && !aligned(vs2, lmul8))) return 0;
        if (!vm && vd == 0) return 0;
        return 1;
      end
      "vadc.vvm": begin
        if (vm) return 0;
        if (!aligned(vd, lmul8) || !aligned(vs1, lmul8) || !aligned(vs2, lmul8)) return 0;
        if (vd == 0) return 0;
        return 1;
      end
      "vfwcvt.f.f.v", "vfwcvt.f.x.v", "vfwcvt.x.f.v": begin
        bit src_fp = name != "vfwcvt.f.x.v";
        bit dst_fp = name != "vfwcvt.x.f.v";
        if (sew == 64 || lmul8 == 64) return 0;
        if (src_fp && !fp_width(sew)) return 0;
        if (dst_fp && !fp_width(wide)) return 0;
        if (!aligned(vd, wide_emul8) || !aligned(vs2, lmul8)) return 0;
        if (!overlap_allowed(vd, wide, wide_emul8, vs2, sew, lmul8)) return 0;
        if (masked && vd == 0) return 0;
        return 1;
      end
      "vfncvt.f.f.w", "vfncvt.x.f.w", "vfncvt.f.x.w": begin
        bit src_fp = name != "vfncvt.f.x.w";
        bit dst_fp = name != "vfncvt.x.f.w";
        if (sew == 64 || lmul8 == 64) return 0;
        if (src_fp && !fp_width(wide)) return 0;
        if (dst_fp && !fp_width(sew)) return 0;
        if (!aligned(vd, lmul8) || !aligned(vs2, wide_emul8)) return 0;
        if (!overlap_allowed(vd, sew, lmul8, vs2, wide, wide_emul8)) return 0;
        if (masked && vd == 0) return 0;
        return 1;
      end
      "vredsum.vs": return aligned(vs2, lmul8);
      "vwredsum.vs": return sew != 64 && aligned(vs2, lmul8);
      "vfredosum.vs": return fp_width(sew) && aligned(vs2, lmul8);
      "vmv2r.v": return vm && vd % 2 == 0 && vs2 % 2 == 0;
      "vcpop.m": return 1;
      "vmand.mm": return vm;
      default: begin
        $display("no rule for %s", name);
        return 0;
      end
    endcase
  endfunction

  // Loads and stores, with vill clear
  function automatic bit expect_mem(bit store, int width, bit mew, int mop, int nf, bit vm,
                                    int vd, int field, int sew, int lmul8);
    int eew;
    int fields = nf + 1;
    case (width)
      0: eew = 8;
      5: eew = 16;
      6: eew = 32;
      7: eew = 64;
      default: return 0;
    endcase
    if (mew) return 0;
    if (mop == 0 && field == 5'b01000) begin
      if (!(fields inside {1, 2, 4, 8}) || !vm) return 0;
      if (store && eew != 8) return 0;
      return vd % fields == 0;
    end
    if (mop == 0 && field == 5'b01011) return nf == 0 && vm && eew == 8;
    if (mop == 0 && !(field == 0 || (field == 5'b10000 && !store))) return 0;
    if (mop == 0 || mop == 2) begin
      int emul8 = eew * lmul8 / sew;
      if (emul8 < 1 || emul8 > 64) return 0;
      if (fields * group_regs(emul8) > 8 || vd + fields * group_regs(emul8) > 32) return 0;
      if (vd % group_regs(emul8) != 0) return 0;
      if (!store && !vm && vd == 0) return 0;
      return 1;
    end
    begin
      int index_emul8 = eew * lmul8 / sew;
      if (index_emul8 < 1 || index_emul8 > 64) return 0;
      if (field % group_regs(index_emul8) != 0) return 0;
      if (fields * group_regs(lmul8) > 8 || vd + fields * group_regs(lmul8) > 32) return 0;
      if (vd % group_regs(lmul8) != 0) return 0;
      if (!store && !vm && vd == 0) return 0;
      if (!store && fields > 1 &&
          overlaps(vd, fields * group_regs(lmul8), field, group_regs(index_emul8)))
        return 0;
      if (!store && fields == 1 &&
          !overlap_allowed(vd, sew, lmul8, field, eew, index_emul8))
        return 0;
      return 1;
    end
  endfunction

  // vl 1, so that a legal access moves one element
  function automatic void set_vtype(int sew, int lmul_code);
    resp_t r = execute(enc_vsetvli(13, 10, vtypei(sew, lmul_code, 0, 0)), 1, 0, 0, 0);
  endfunction

  function automatic void check(string what, logic [31:0] insn, bit legal, logic [63:0] rs1,
                                int sew, int lmul_code);
    resp_t r;
    logic [63:0] saved_vtype = vtype;
    int unsigned saved_vl = vl;
    r = execute(insn, rs1, 64'd8, 0, 0);
    tried++;
    if (legal) legal_count++;
    if ((r.kind != RESP_ILLEGAL) != legal) begin
      differences++;
      if (differences <= 60)
        $display("%s 0x%08h at SEW %0d LMUL %s: the model answers %s, the specification %s",
                 what, insn, sew, lmul_name(lmul_code), resp_str(r),
                 string'(legal ? "legal" : "reserved"));
    end
    vstart = 0;
    vtype = saved_vtype;
    vl = saved_vl;
  endfunction

  function automatic void add_forms();
    add("vadd.vv", 6'b000000, 3'b000);
    add("vfadd.vv", 6'b000000, 3'b001);
    add("vwadd.vv", 6'b110001, 3'b010);
    add("vwmacc.vv", 6'b111101, 3'b010);
    add("vfwmacc.vv", 6'b111100, 3'b001);
    add("vwadd.wv", 6'b110101, 3'b010);
    add("vfwadd.wv", 6'b110100, 3'b001);
    add("vnsrl.wv", 6'b101100, 3'b000);
    add("vnclip.wi", 6'b101111, 3'b011, 3);
    add("vmseq.vv", 6'b011000, 3'b000);
    add("vmfeq.vv", 6'b011000, 3'b001);
    add("vmadc.vvm", 6'b010001, 3'b000);
    add("vzext.vf2", 6'b010010, 3'b010, 6);
    add("vzext.vf4", 6'b010010, 3'b010, 4);
    add("vsext.vf8", 6'b010010, 3'b010, 3);
    add("vslideup.vx", 6'b001110, 3'b100, 10);
    add("vslide1up.vx", 6'b001110, 3'b110, 10);
    add("vslidedown.vx", 6'b001111, 3'b100, 10);
    add("vrgather.vv", 6'b001100, 3'b000);
    add("vrgatherei16.vv", 6'b001110, 3'b000);
    add("vcompress.vm", 6'b010111, 3'b010);
    add("viota.m", 6'b010100, 3'b010, 16);
    add("vid.v", 6'b010100, 3'b010, 17);
    add("vmsbf.m", 6'b010100, 3'b010, 1);
    add("vmv.s.x", 6'b010000, 3'b110, 10);
    add("vmv.x.s", 6'b010000, 3'b010, 0);
    add("vmerge.vvm", 6'b010111, 3'b000);
    add("vadc.vvm", 6'b010000, 3'b000);
    add("vfwcvt.f.f.v", 6'b010010, 3'b001, 12);
    add("vfwcvt.f.x.v", 6'b010010, 3'b001, 11);
    add("vfwcvt.x.f.v", 6'b010010, 3'b001, 9);
    add("vfncvt.f.f.w", 6'b010010, 3'b001, 20);
    add("vfncvt.x.f.w", 6'b010010, 3'b001, 17);
    add("vfncvt.f.x.w", 6'b010010, 3'b001, 19);
    add("vredsum.vs", 6'b000000, 3'b010);
    add("vwredsum.vs", 6'b110001, 3'b000);
    add("vfredosum.vs", 6'b000011, 3'b001);
    add("vmv2r.v", 6'b100111, 3'b011, 1);
    add("vcpop.m", 6'b010000, 3'b010, 16);
    add("vmand.mm", 6'b011001, 3'b010);
  endfunction

  // Every form with vd, vs1 and vs2 from the register numbers and both vm
  task automatic sweep_opv(input int sew, input int lmul_code);
    int lmul8 = lmul_eighths(lmul_code);
    foreach (forms[k]) begin
      for (int vm = 0; vm < 2; vm++) begin
        foreach (numbers[a]) begin
          foreach (numbers[b]) begin
            foreach (numbers[c]) begin
              int vd = numbers[a];
              int vs1 = (forms[k].vs1 >= 0) ? forms[k].vs1 : numbers[b];
              int vs2 = numbers[c];
              logic [31:0] insn;
              if (forms[k].vs1 >= 0 && b > 0) continue;
              insn = {forms[k].funct6, 1'(vm), 5'(vs2), 5'(vs1), forms[k].funct3, 5'(vd), OPC_OPV};
              check(forms[k].name, insn, expect_opv(forms[k].name, sew, lmul8, vm, vd, vs1, vs2),
                    2, sew, lmul_code);
            end
          end
        end
      end
    end
  endtask

  // Every load and store encoding: width, mew, mop, nf, vm, vd from the register numbers and
  // every vs2 or lumop value
  task automatic sweep_mem(input int sew, input int lmul_code);
    int lmul8 = lmul_eighths(lmul_code);
    for (int store = 0; store < 2; store++) begin
      for (int width = 0; width < 8; width++) begin
        for (int mew = 0; mew < 2; mew++) begin
          for (int mop = 0; mop < 4; mop++) begin
            for (int nf = 0; nf < 8; nf++) begin
              for (int vm = 0; vm < 2; vm++) begin
                foreach (numbers[a]) begin
                  for (int field = 0; field < 32; field++) begin
                    int vd = numbers[a];
                    logic [31:0] insn = {3'(nf), 1'(mew), 2'(mop), 1'(vm), 5'(field), 5'd11,
                                         3'(width), 5'(vd), store ? OPC_STOREFP : OPC_LOADFP};
                    check("memory access", insn,
                          expect_mem(store, width, mew, mop, nf, vm, vd, field, sew, lmul8),
                          64'h4000_0100, sew, lmul_code);
                  end
                end
              end
            end
          end
        end
      end
    end
  endtask

  initial begin
    int lmul_codes[7] = '{5, 6, 7, 0, 1, 2, 3};
    reset_state();
    for (int p = 0; p < 64; p++)
    map_4k(64'h4000_0000 + 64'(p * 4096), 64'h20_0000_0000 + 64'(p * 4096));
    add_forms();
    for (int s = 0; s < 4; s++) begin
      for (int l = 0; l < 7; l++) begin
        if (lmul_eighths(lmul_codes[l]) * 8 < (8 << s)) continue;
        set_vtype(8 << s, lmul_codes[l]);
        sweep_opv(8 << s, lmul_codes[l]);
        sweep_mem(8 << s, lmul_codes[l]);
      end
    end
    $display("%0d encodings, %0d of them legal, %0d answered otherwise by the model", tried,
             legal_count, differences);
    if (differences == 0 && tried > 0) $display("PASS model_legality");
    else $display("FAIL model_legality");
    $finish;
  end

endmodule
