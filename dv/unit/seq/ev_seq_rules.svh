// Directed legality cases of the ev_seq testbench, one rule of RVV 1.0 or of the interface
// specification each

  typedef enum int {
    RULE_ACCEPT,
    RULE_VALUE,
    RULE_ILLEGAL,
    RULE_MEM
  } rule_kind_e;

  int rule_count = 0;

  task automatic rule(string name, logic [31:0] insn, rule_kind_e kind,
                      logic [XLEN-1:0] rs1 = '0, logic [XLEN-1:0] rs2 = '0,
                      logic [2:0] frm = 3'd0);
    resp_entry_t r;
    int checks = chk_log.size();
    int n = 0;
    rule_count++;
    ans_kind  = RESP_NOFAULT;
    ans_delay = 2;
    issue(insn, rs1, rs2, frm);
    get_resp(r);
    case (kind)
      RULE_ILLEGAL: begin
        if (r.kind != RESP_ILLEGAL || r.mem)
          fail($sformatf("%s: %s (mem %0d), expected illegal", name, r.kind.name(), r.mem));
        repeat (2) @(posedge clk);
        if (issue_ready) fail($sformatf("%s: entry open before the trap was taken", name));
        if (r.kind == RESP_ILLEGAL) take_trap();
      end
      RULE_MEM: begin
        if (!r.mem || r.kind != RESP_NOFAULT)
          fail($sformatf("%s: %s (mem %0d), expected a memory record", name, r.kind.name(),
                         r.mem));
        while (chk_log.size() == checks && n < 200) begin
          @(posedge clk);
          n++;
        end
        if (chk_log.size() == checks) fail($sformatf("%s: no page check", name));
      end
      RULE_VALUE: begin
        if (r.kind != RESP_VALUE || !r.val_pend || r.mem)
          fail($sformatf("%s: %s (pending %0d), expected a value from ev_perm", name,
                         r.kind.name(), r.val_pend));
      end
      default: begin
        if (r.kind != RESP_ACCEPT || r.mem)
          fail($sformatf("%s: %s (mem %0d), expected accept", name, r.kind.name(), r.mem));
      end
    endcase
    if (r.kind == RESP_ILLEGAL && kind != RULE_ILLEGAL) take_trap();
    drain();
    uop_log.delete();
    perm_log.delete();
    red_log.delete();
    ld_log.delete();
    st_log.delete();
  endtask

  task automatic rule_vtype(logic [10:0] zimm, logic [XLEN-1:0] avl, logic [XLEN-1:0] vl);
    set_vtype(zimm, avl, vl);
  endtask

  task automatic rule_vstart(int value);
    issue(csr(1, CSR_VSTART, 2, 0), XLEN'(value));
    get_resp(e);
  endtask

  // Load or store with its vs2 field given apart (the index register or the lumop)
  function automatic logic [31:0] vmem2(bit store, int nf, int mop, bit vm, int vs2,
                                        logic [2:0] width, int vd);
    return vmem(store, nf, mop, vm, vs2, width, vd);
  endfunction

  task automatic run_rule_cases();
    localparam logic [2:0] IVV = F3_OPIVV;
    localparam logic [2:0] IVX = F3_OPIVX;
    localparam logic [2:0] IVI = F3_OPIVI;
    localparam logic [2:0] MVV = F3_OPMVV;
    localparam logic [2:0] MVX = F3_OPMVX;
    localparam logic [2:0] FVV = F3_OPFVV;
    localparam logic [2:0] FVF = F3_OPFVF;
    drain();
    uop_log.delete();
    perm_log.delete();
    red_log.delete();

    // Gathers: vrgatherei16 reads vs1 at EMUL = 16/SEW * LMUL, which must not exceed 8
    rule_vtype(vt(0, 3), 1000, 512);
    rule("vrgatherei16 e8 m8, index EMUL 16", opv(6'b001110, IVV, 1, 8, 16, 24), RULE_ILLEGAL);
    rule("vrgather.vv e8 m8", opv(6'b001100, IVV, 1, 8, 16, 24), RULE_ACCEPT);
    rule("vrgather.vx e8 m8 vd over vs2", opv(6'b001100, IVX, 1, 8, 8, 1), RULE_ILLEGAL, 5);
    rule_vtype(vt(0, 2), 1000, 256);
    rule("vrgatherei16 e8 m4, index EMUL 8", opv(6'b001110, IVV, 1, 8, 16, 24), RULE_ACCEPT);
    rule("vrgatherei16 e8 m4, index group odd", opv(6'b001110, IVV, 1, 8, 16, 20), RULE_ILLEGAL);
    rule("vrgatherei16 e8 m4, vd over the index group", opv(6'b001110, IVV, 1, 24, 16, 24),
         RULE_ILLEGAL);
    rule("vrgather.vi e8 m4", opv(6'b001100, IVI, 1, 8, 16, 3), RULE_ACCEPT);
    rule("vslideup.vx vd over vs2", opv(6'b001110, IVX, 1, 16, 16, 1), RULE_ILLEGAL, 2);
    rule("vslidedown.vx vd over vs2", opv(6'b001111, IVX, 1, 16, 16, 1), RULE_ACCEPT, 2);
    rule("vslidedown.vi vs2 odd", opv(6'b001111, IVI, 1, 16, 18, 1), RULE_ILLEGAL);
    rule("vslide1up.vx vd over vs2", opv(6'b001110, MVX, 1, 16, 16, 1), RULE_ILLEGAL, 2);
    rule("vslide1down.vx vd over vs2", opv(6'b001111, MVX, 1, 16, 16, 1), RULE_ACCEPT, 2);

    // vcompress: unmasked only, vd off vs2 and the mask source, and vstart zero
    rule_vtype(vt(2, 1), 20, 20);
    rule("vcompress.vm", opv(6'b010111, MVV, 1, 2, 4, 0), RULE_ACCEPT);
    rule("vcompress.vm vs2 odd", opv(6'b010111, MVV, 1, 2, 5, 0), RULE_ILLEGAL);
    rule("vcompress.vm masked", opv(6'b010111, MVV, 0, 2, 4, 0), RULE_ILLEGAL);
    rule("vcompress.vm vd over vs1", opv(6'b010111, MVV, 1, 2, 4, 3), RULE_ILLEGAL);
    rule("vcompress.vm vd over vs2", opv(6'b010111, MVV, 1, 4, 4, 0), RULE_ILLEGAL);
    rule_vstart(3);
    rule("vcompress.vm vstart 3", opv(6'b010111, MVV, 1, 2, 4, 0), RULE_ILLEGAL);
    read_csr("vstart kept by an illegal vcompress", CSR_VSTART, 3);

    // Mask instructions that RVV 1.0 reserves for a nonzero vstart
    rule("vcpop.m vstart 3", opv(6'b010000, MVV, 1, 1, 8, 5'b10000), RULE_ILLEGAL);
    rule("vfirst.m vstart 3", opv(6'b010000, MVV, 1, 1, 8, 5'b10001), RULE_ILLEGAL);
    rule("vmsbf.m vstart 3", opv(6'b010100, MVV, 1, 1, 8, 5'b00001), RULE_ILLEGAL);
    rule("vmsif.m vstart 3", opv(6'b010100, MVV, 1, 1, 8, 5'b00011), RULE_ILLEGAL);
    rule("vmsof.m vstart 3", opv(6'b010100, MVV, 1, 1, 8, 5'b00010), RULE_ILLEGAL);
    rule("viota.m vstart 3", opv(6'b010100, MVV, 1, 2, 8, 5'b10000), RULE_ILLEGAL);
    rule("vredsum.vs vstart 3", opv(6'b000000, MVV, 1, 1, 8, 9), RULE_ILLEGAL);
    rule("vfredosum.vs vstart 3", opv(6'b000011, FVV, 1, 1, 8, 9), RULE_ILLEGAL);
    // the same with a legal vstart of 3
    rule("vmv.x.s vstart 3", opv(6'b010000, MVV, 1, 1, 8, 5'b00000), RULE_VALUE);
    rule_vstart(3);
    rule("vadd.vv vstart 3", opv(6'b000000, IVV, 1, 2, 4, 6), RULE_ACCEPT);
    read_csr("vstart cleared by an accepted instruction", CSR_VSTART, 0);
    rule_vstart(3);
    rule("vle32 vstart 3", vmem(0, 0, 0, 1, 0, W32, 4), RULE_MEM, 64'h1000);
    if (chk_log[chk_log.size()-1].vstart != 3) fail("vle32 vstart 3: vstart not in the check");
    rule_vstart(3);
    rule("vmv.s.x vstart 3", opv(6'b010000, MVX, 1, 1, 0, 1), RULE_ACCEPT, 7);
    rule_vstart(3);
    rule("vmand.mm vstart 3", opv(6'b011001, MVV, 1, 1, 8, 9), RULE_ACCEPT);

    // Mask results and mask sources
    rule("vcpop.m masked", opv(6'b010000, MVV, 0, 1, 8, 5'b10000), RULE_VALUE);
    rule("vfirst.m", opv(6'b010000, MVV, 1, 1, 8, 5'b10001), RULE_VALUE);
    rule("vmv.x.s masked", opv(6'b010000, MVV, 0, 1, 8, 5'b00000), RULE_ILLEGAL);
    rule("VWXUNARY0 vs1 2", opv(6'b010000, MVV, 1, 1, 8, 5'b00010), RULE_ILLEGAL);
    rule("vmsbf.m", opv(6'b010100, MVV, 1, 1, 8, 5'b00001), RULE_ACCEPT);
    rule("vmsbf.m vd = vs2", opv(6'b010100, MVV, 1, 8, 8, 5'b00001), RULE_ILLEGAL);
    rule("vmsif.m masked into v0", opv(6'b010100, MVV, 0, 0, 8, 5'b00011), RULE_ILLEGAL);
    rule("vmsof.m masked", opv(6'b010100, MVV, 0, 1, 8, 5'b00010), RULE_ACCEPT);
    rule("viota.m", opv(6'b010100, MVV, 1, 2, 8, 5'b10000), RULE_ACCEPT);
    rule("viota.m vd over vs2", opv(6'b010100, MVV, 1, 2, 3, 5'b10000), RULE_ILLEGAL);
    rule("viota.m masked into v0", opv(6'b010100, MVV, 0, 0, 8, 5'b10000), RULE_ILLEGAL);
    rule("viota.m vd odd", opv(6'b010100, MVV, 1, 3, 8, 5'b10000), RULE_ILLEGAL);
    rule("vid.v", opv(6'b010100, MVV, 0, 2, 0, 5'b10001), RULE_ACCEPT);
    rule("vid.v vs2 not 0", opv(6'b010100, MVV, 1, 2, 4, 5'b10001), RULE_ILLEGAL);
    rule("VMUNARY0 vs1 4", opv(6'b010100, MVV, 1, 2, 8, 5'b00100), RULE_ILLEGAL);
    rule("vmand.mm masked", opv(6'b011001, MVV, 0, 1, 8, 9), RULE_ILLEGAL);
    rule("vmxnor.mm into v0", opv(6'b011111, MVV, 1, 0, 8, 9), RULE_ACCEPT);
    rule("vmsne.vi into vs2's lowest register", opv(6'b011001, IVI, 1, 4, 4, 1), RULE_ACCEPT);
    rule("vmsle.vv into vs1's upper register", opv(6'b011101, IVV, 1, 5, 8, 4), RULE_ILLEGAL);
    rule("vmsltu.vx masked into v0", opv(6'b011010, IVX, 0, 0, 4, 1), RULE_ACCEPT, 9);
    rule("vmsbc.vvm carry into v0", opv(6'b010011, IVV, 0, 0, 4, 6), RULE_ACCEPT);
    rule("vsbc.vvm", opv(6'b010010, IVV, 0, 2, 4, 6), RULE_ACCEPT);
    rule("vsbc.vvm into v0", opv(6'b010010, IVV, 0, 0, 4, 6), RULE_ILLEGAL);
    rule("vsbc.vi reserved", opv(6'b010010, IVI, 0, 2, 4, 6), RULE_ILLEGAL);
    rule("vmerge.vim", opv(6'b010111, IVI, 0, 2, 4, 5'b10000), RULE_ACCEPT);
    rule("vmerge.vxm into v0", opv(6'b010111, IVX, 0, 0, 4, 1), RULE_ILLEGAL, 1);
    rule("vmv.v.i", opv(6'b010111, IVI, 1, 2, 0, 5'b01111), RULE_ACCEPT);
    rule("vfmv.v.f vs2 not 0", opv(6'b010111, FVF, 1, 2, 4, 1), RULE_ILLEGAL,
         64'hffff_ffff_3f80_0000);
    rule("vfmv.s.f", opv(6'b010000, FVF, 1, 3, 0, 1), RULE_ACCEPT, 64'hffff_ffff_3f80_0000);
    rule("vfmv.s.f masked", opv(6'b010000, FVF, 0, 3, 0, 1), RULE_ILLEGAL,
         64'hffff_ffff_3f80_0000);
    rule("vfmv.f.s", opv(6'b010000, FVV, 1, 3, 8, 0), RULE_VALUE);
    rule("vfmv.f.s frm 6", opv(6'b010000, FVV, 1, 3, 8, 0), RULE_ILLEGAL, 0, 0, 3'd6);
    rule("vmv.s.x vs2 not 0", opv(6'b010000, MVX, 1, 1, 2, 1), RULE_ILLEGAL, 7);

    // Whole-register moves: nr of 1, 2, 4 or 8, groups aligned to nr, unmasked
    rule("vmv1r.v", opv(6'b100111, IVI, 1, 3, 5, 0), RULE_ACCEPT);
    rule("vmv2r.v", opv(6'b100111, IVI, 1, 2, 6, 1), RULE_ACCEPT);
    rule("vmv4r.v", opv(6'b100111, IVI, 1, 4, 12, 3), RULE_ACCEPT);
    rule("vmv8r.v", opv(6'b100111, IVI, 1, 8, 8, 7), RULE_ACCEPT);
    rule("vmv3r.v reserved", opv(6'b100111, IVI, 1, 3, 6, 2), RULE_ILLEGAL);
    rule("vmv2r.v vs2 odd", opv(6'b100111, IVI, 1, 2, 5, 1), RULE_ILLEGAL);
    rule("vmv4r.v vd not aligned", opv(6'b100111, IVI, 1, 2, 8, 3), RULE_ILLEGAL);
    rule("vmv1r.v masked", opv(6'b100111, IVI, 0, 3, 5, 0), RULE_ILLEGAL);
    rule("vmv1r.v nr field 16", opv(6'b100111, IVI, 1, 3, 5, 16), RULE_ILLEGAL);
    rule("vsmul.vv", opv(6'b100111, IVV, 1, 2, 4, 6), RULE_ACCEPT);
    rule("vsmul.vx", opv(6'b100111, IVX, 1, 2, 4, 1), RULE_ACCEPT, 3);

    // Widening and narrowing: a wider destination may overlap only the highest part of a
    // source of EMUL at least 1, a narrower one only the lowest part
    rule_vtype(vt(1, 0), 32, 32);
    rule("vwadd.vv vs2 in the upper half", opv(6'b110001, MVV, 1, 2, 3, 6), RULE_ACCEPT);
    rule("vwadd.vv vs2 in the lower half", opv(6'b110001, MVV, 1, 2, 2, 6), RULE_ILLEGAL);
    rule("vwmulu.vv vs1 in the upper half", opv(6'b111000, MVV, 1, 2, 6, 3), RULE_ACCEPT);
    rule("vwmulu.vv vs1 in the lower half", opv(6'b111000, MVV, 1, 2, 6, 2), RULE_ILLEGAL);
    rule("vwmaccu.vx vd odd", opv(6'b111100, MVX, 1, 3, 6, 1), RULE_ILLEGAL, 2);
    rule("vwaddu.wv vs2 = vd", opv(6'b110100, MVV, 1, 2, 2, 6), RULE_ACCEPT);
    rule("vwsub.wx vs2 odd", opv(6'b110111, MVX, 1, 2, 3, 1), RULE_ILLEGAL, 2);
    rule("vnsra.wv vd = vs2", opv(6'b101101, IVV, 1, 4, 4, 6), RULE_ACCEPT);
    rule("vnclip.wx vd in the upper half", opv(6'b101111, IVX, 1, 5, 4, 1), RULE_ILLEGAL, 2);
    rule("vnclipu.wi vs2 odd", opv(6'b101110, IVI, 1, 2, 5, 1), RULE_ILLEGAL);
    rule("vfwcvt.f.f.v vs2 in the upper half", opv(6'b010010, FVV, 1, 2, 3, 5'b01100),
         RULE_ACCEPT);
    rule("vfwcvt.f.f.v vs2 in the lower half", opv(6'b010010, FVV, 1, 2, 2, 5'b01100),
         RULE_ILLEGAL);
    rule("vfncvt.f.f.w vd = vs2", opv(6'b010010, FVV, 1, 2, 2, 5'b10100), RULE_ACCEPT);
    rule("vfncvt.f.f.w vd in the upper half", opv(6'b010010, FVV, 1, 3, 2, 5'b10100),
         RULE_ILLEGAL);
    rule("vfwadd.vf vs2 in the lower half", opv(6'b110000, FVF, 1, 2, 2, 1), RULE_ILLEGAL,
         64'hffff_ffff_ffff_3c00);
    rule_vtype(vt(1, 7), 16, 16);
    rule("vwadd.vv mf2 vs2 in the upper half", opv(6'b110001, MVV, 1, 2, 2, 6), RULE_ILLEGAL);
    rule("vwadd.vv mf2 apart", opv(6'b110001, MVV, 1, 2, 3, 6), RULE_ACCEPT);
    rule("vnsrl.wi mf2 vd = vs2", opv(6'b101100, IVI, 1, 4, 4, 1), RULE_ACCEPT);
    rule("vzext.vf2 e16 mf2", opv(6'b010010, MVV, 1, 2, 4, 5'b00110), RULE_ACCEPT);
    rule("vzext.vf2 e16 mf2 vd = vs2", opv(6'b010010, MVV, 1, 2, 2, 5'b00110), RULE_ILLEGAL);
    rule_vtype(vt(1, 6), 8, 8);
    rule("vzext.vf2 e16 mf4, source LMUL 1/8", opv(6'b010010, MVV, 1, 2, 4, 5'b00110),
         RULE_ACCEPT);
    rule("vsext.vf4 e16 mf4, source SEW 4", opv(6'b010010, MVV, 1, 2, 4, 5'b00101),
         RULE_ILLEGAL);
    rule_vtype(vt(0, 0), 64, 64);
    rule("vsext.vf2 e8", opv(6'b010010, MVV, 1, 2, 4, 5'b00111), RULE_ILLEGAL);
    rule("vwmul.vv e8", opv(6'b111011, MVV, 1, 2, 4, 6), RULE_ACCEPT);
    rule("vfwcvt.f.xu.v e8", opv(6'b010010, FVV, 1, 2, 4, 5'b01010), RULE_ACCEPT);
    rule("vfwcvt.f.x.v e8", opv(6'b010010, FVV, 1, 2, 4, 5'b01011), RULE_ACCEPT);
    rule("vfwcvt.xu.f.v e8", opv(6'b010010, FVV, 1, 2, 4, 5'b01000), RULE_ILLEGAL);
    rule("vfwcvt.f.f.v e8", opv(6'b010010, FVV, 1, 2, 4, 5'b01100), RULE_ILLEGAL);
    rule("vfncvt.xu.f.w e8", opv(6'b010010, FVV, 1, 4, 2, 5'b10000), RULE_ACCEPT);
    rule("vfncvt.rtz.x.f.w e8", opv(6'b010010, FVV, 1, 4, 2, 5'b10111), RULE_ACCEPT);
    rule("vfncvt.f.xu.w e8", opv(6'b010010, FVV, 1, 4, 2, 5'b10010), RULE_ILLEGAL);
    rule("vfncvt.rod.f.f.w e8", opv(6'b010010, FVV, 1, 4, 2, 5'b10101), RULE_ILLEGAL);
    rule("vfcvt.f.x.v e8", opv(6'b010010, FVV, 1, 4, 2, 5'b00011), RULE_ILLEGAL);
    rule("vfclass.v e8", opv(6'b010011, FVV, 1, 4, 2, 5'b10000), RULE_ILLEGAL);
    rule_vtype(vt(2, 0), 16, 16);
    rule("vfwcvt.f.f.v e32", opv(6'b010010, FVV, 1, 2, 4, 5'b01100), RULE_ACCEPT);
    rule("vfwcvt.rod reserved", opv(6'b010010, FVV, 1, 2, 4, 5'b01101), RULE_ILLEGAL);
    rule("vfcvt.f.f reserved", opv(6'b010010, FVV, 1, 2, 4, 5'b00100), RULE_ILLEGAL);
    rule("vfncvt.rod.f.f.w e32", opv(6'b010010, FVV, 1, 2, 4, 5'b10101), RULE_ACCEPT);
    rule("vfrec7.v", opv(6'b010011, FVV, 1, 2, 4, 5'b00101), RULE_ACCEPT);
    rule("vfrsqrt7.v", opv(6'b010011, FVV, 1, 2, 4, 5'b00100), RULE_ACCEPT);
    rule("vfclass.v", opv(6'b010011, FVV, 1, 2, 4, 5'b10000), RULE_ACCEPT);
    rule("VFUNARY1 vs1 1", opv(6'b010011, FVV, 1, 2, 4, 5'b00001), RULE_ILLEGAL);
    rule("vfrec7.v frm 5", opv(6'b010011, FVV, 1, 2, 4, 5'b00101), RULE_ILLEGAL, 0, 0, 3'd5);
    rule_vtype(vt(3, 0), 8, 8);
    rule("vfwcvt.f.f.v e64", opv(6'b010010, FVV, 1, 2, 4, 5'b01100), RULE_ILLEGAL);
    rule("vfncvt.f.f.w e64", opv(6'b010010, FVV, 1, 2, 4, 5'b10100), RULE_ILLEGAL);
    rule("vwaddu.vv e64", opv(6'b110000, MVV, 1, 2, 4, 6), RULE_ILLEGAL);
    rule("vnsrl.wv e64", opv(6'b101100, IVV, 1, 2, 4, 6), RULE_ILLEGAL);
    rule("vzext.vf8 e64", opv(6'b010010, MVV, 1, 2, 4, 5'b00010), RULE_ACCEPT);

    // Reductions: vs2 aligned to LMUL, widening ones below SEW 64, FP ones above SEW 8
    rule_vtype(vt(3, 1), 16, 16);
    rule("vwredsum.vs e64", opv(6'b110001, IVV, 1, 1, 4, 2), RULE_ILLEGAL);
    rule("vfwredosum.vs e64", opv(6'b110011, FVV, 1, 1, 4, 2), RULE_ILLEGAL);
    rule("vredmax.vs vs2 odd", opv(6'b000111, MVV, 1, 1, 5, 2), RULE_ILLEGAL);
    rule("vredxor.vs vd and vs1 over vs2", opv(6'b000011, MVV, 0, 4, 4, 5), RULE_ACCEPT);
    rule("vfredmin.vs frm 5", opv(6'b000101, FVV, 1, 1, 4, 2), RULE_ILLEGAL, 0, 0, 3'd5);
    rule("vfredmax.vs masked into v0", opv(6'b000111, FVV, 0, 0, 4, 2), RULE_ACCEPT);
    rule_vtype(vt(0, 3), 100, 100);
    rule("vfredusum.vs e8", opv(6'b000001, FVV, 1, 1, 8, 2), RULE_ILLEGAL);
    rule("vfwredusum.vs e8", opv(6'b110001, FVV, 1, 1, 8, 2), RULE_ILLEGAL);
    rule("vwredsumu.vs e8 m8", opv(6'b110000, IVV, 1, 1, 8, 2), RULE_ACCEPT);
    rule("vredminu.vs e8 m8", opv(6'b000100, MVV, 1, 1, 8, 2), RULE_ACCEPT);
    rule("vredmin.vs e8 m8", opv(6'b000101, MVV, 1, 1, 8, 2), RULE_ACCEPT);
    rule_vtype(vt(1, 3), 100, 100);
    rule("vfwredosum.vs e16 m8", opv(6'b110011, FVV, 1, 1, 8, 2), RULE_ACCEPT);
    rule("vfwredusum.vs e16 m8", opv(6'b110001, FVV, 1, 1, 8, 2), RULE_ACCEPT);
    rule("vfredosum.vs e16 m8 vs2 at v4", opv(6'b000011, FVV, 1, 1, 4, 2), RULE_ILLEGAL);

    // Segment accesses: nf * EMUL at most eight registers, never past v31
    rule_vtype(vt(2, 0), 16, 16);
    rule("vlseg8e32 at v24", vmem(0, 7, 0, 1, 0, W32, 24), RULE_MEM, 64'h1000);
    rule("vlseg8e32 at v25", vmem(0, 7, 0, 1, 0, W32, 25), RULE_ILLEGAL, 64'h1000);
    rule("vsseg8e64 EMUL 2", vmem(1, 7, 0, 1, 0, W64, 0), RULE_ILLEGAL, 64'h1000);
    rule("vsseg4e64 EMUL 2", vmem(1, 3, 0, 1, 0, W64, 0), RULE_MEM, 64'h1000);
    rule("vlseg3e16ff", vmem(0, 2, 0, 1, 5'b10000, W16, 3), RULE_MEM, 64'h1000);
    rule("vsseg3e16 with sumop 10000", vmem(1, 2, 0, 1, 5'b10000, W16, 3), RULE_ILLEGAL,
         64'h1000);
    rule("vse16 with sumop 10000", vmem(1, 0, 0, 1, 5'b10000, W16, 3), RULE_ILLEGAL, 64'h1000);
    rule("vlsseg2e8 masked into v0", vmem(0, 1, 2, 0, 0, W8, 0), RULE_ILLEGAL, 64'h1000, 3);
    rule("vssseg2e8 masked from v0", vmem(1, 1, 2, 0, 0, W8, 0), RULE_MEM, 64'h1000, 3);
    rule_vtype(vt(2, 1), 32, 32);
    rule("vlseg5e32 at m2", vmem(0, 4, 0, 1, 0, W32, 2), RULE_ILLEGAL, 64'h1000);
    rule("vlseg4e32 at m2", vmem(0, 3, 0, 1, 0, W32, 8), RULE_MEM, 64'h1000);
    rule("vlseg4e32 at m2 vd odd", vmem(0, 3, 0, 1, 0, W32, 9), RULE_ILLEGAL, 64'h1000);
    rule("vle8 at m2, EMUL 1/2", vmem(0, 0, 0, 1, 0, W8, 9), RULE_MEM, 64'h1000);

    // Indexed accesses: index EMUL, data groups and the overlap of data and index
    rule("vluxei16 wide data over the index group's top", vmem2(0, 0, 1, 1, 5, W16, 4),
         RULE_MEM, 64'h1000);
    rule("vluxei16 wide data over the index group", vmem2(0, 0, 1, 1, 4, W16, 4),
         RULE_ILLEGAL, 64'h1000);
    rule("vloxei64 narrow data at the index group's bottom", vmem2(0, 0, 3, 1, 8, W64, 8),
         RULE_MEM, 64'h1000);
    rule("vloxei64 narrow data in the index group", vmem2(0, 0, 3, 1, 8, W64, 10),
         RULE_ILLEGAL, 64'h1000);
    rule("vloxei64 index group odd", vmem2(0, 0, 3, 1, 6, W64, 12), RULE_ILLEGAL, 64'h1000);
    rule("vsuxei64 index over the data", vmem2(1, 0, 1, 1, 8, W64, 10), RULE_MEM, 64'h1000);
    rule("vsoxei8 masked from v0", vmem2(1, 0, 3, 0, 8, W8, 0), RULE_MEM, 64'h1000);
    rule("vluxei32 masked into v0", vmem2(0, 0, 1, 0, 8, W32, 0), RULE_ILLEGAL, 64'h1000);
    rule("vluxseg2ei32 over the index", vmem2(0, 1, 1, 1, 4, W32, 4), RULE_ILLEGAL, 64'h1000);
    rule("vluxseg4ei8 e32 m2", vmem2(0, 3, 1, 1, 1, W8, 8), RULE_MEM, 64'h1000);
    rule("vluxseg5ei8 e32 m2", vmem2(0, 4, 1, 1, 1, W8, 8), RULE_ILLEGAL, 64'h1000);
    rule_vtype(vt(0, 3), 512, 512);
    rule("vluxei16 e8 m8, index EMUL 16", vmem2(0, 0, 1, 1, 0, W16, 8), RULE_ILLEGAL, 64'h1000);
    rule_vtype(vt(3, 0), 4, 4);
    rule("vluxei8 e64 m1, index EMUL 1/8", vmem2(0, 0, 1, 1, 0, W8, 8), RULE_MEM, 64'h1000);
    $display("rule cases: %0d", rule_count);
  endtask
