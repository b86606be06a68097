// Decode sweep at the top level: legal and illegal encodings of every group, every answer
// predicted by the reference model

  function automatic int decode_reg();
    case (rnd_range(0, 5))
      0: return 8 * rnd_range(0, 3);
      1: return 4 * rnd_range(0, 7);
      2: return 2 * rnd_range(0, 15);
      3: return 0;
      default: return rnd_range(0, 31);
    endcase
  endfunction

  // OP-V arithmetic, permutation, mask and reduction encodings, the unary groups by vs1
  function automatic logic [31:0] decode_opv(output logic [63:0] rs1);
    logic [2:0] funct3 = 3'(rnd_range(0, 6));
    logic [5:0] funct6 = 6'(rnd_range(0, 63));
    bit vm = !rnd_pct(30);
    int vd = decode_reg();
    int vs2 = decode_reg();
    int vs1 = decode_reg();
    if ((funct3 == 3'b010 || funct3 == 3'b001) && rnd_pct(50)) begin
      case (rnd_range(0, 3))
        0: funct6 = 6'b010010;
        1: funct6 = 6'b010011;
        2: funct6 = 6'b010000;
        default: funct6 = 6'b010100;
      endcase
    end
    if (funct3 == 3'b011 && rnd_pct(15)) begin
      funct6 = 6'b100111;
      vs1 = rnd_pct(75) ? (1 << rnd_range(0, 3)) - 1 : rnd_range(0, 31);
    end
    if (funct6 == 6'b010010 && funct3 == 3'b001 && rnd_pct(75)) vs1 = rnd_range(0, 23);
    if (funct6 == 6'b010010 && funct3 == 3'b010 && rnd_pct(75)) vs1 = rnd_range(2, 7);
    if (funct6 == 6'b010011 && rnd_pct(75))
      vs1 = rnd_pct(50) ? 0 : rnd_pct(50) ? rnd_range(4, 5) : 16;
    if ((funct6 == 6'b010000 || funct6 == 6'b010100) && rnd_pct(75))
      vs1 = rnd_pct(33) ? rnd_range(0, 3) : rnd_range(16, 17);
    if ((funct6 inside {6'b010000, 6'b010100, 6'b010111}) && rnd_pct(50)) vs2 = 0;
    case (rnd_range(0, 3))
      0: rs1 = rnd64();
      1: rs1 = 64'hffff_ffff_ffff_0000 | 64'(rnd_range(0, 65535));
      2: rs1 = 64'hffff_ffff_0000_0000 | (rnd64() & 64'hffff_ffff);
      default: rs1 = 64'(rnd_range(0, 79));
    endcase
    return {funct6, vm, 5'(vs2), 5'(vs1), funct3, 5'(vd), OPC_OPV};
  endfunction

  // Loads and stores of every mop and lumop with reserved widths, mew and nf values; the base
  // lies in the data pages
  function automatic logic [31:0] decode_mem(output logic [63:0] rs2);
    bit store = rnd_pct(33);
    int nf = rnd_pct(50) ? 0 : rnd_range(0, 7);
    int mop = rnd_range(0, 3);
    bit mew = rnd_pct(6);
    bit vm = !rnd_pct(30);
    int lumop = 0;
    int width;
    int vd = decode_reg();
    int vs2 = decode_reg();
    case (rnd_range(0, 4))
      0: width = 0;
      1: width = 5;
      2: width = 6;
      3: width = 7;
      default: width = rnd_range(0, 7);
    endcase
    if (mop == 0) begin
      case (rnd_range(0, 5))
        0: lumop = 5'b01000;
        1: lumop = 5'b01011;
        2: lumop = 5'b10000;
        3: lumop = rnd_range(0, 31);
        default: lumop = 0;
      endcase
      if (lumop == 5'b01000 && rnd_pct(75)) nf = (1 << rnd_range(0, 3)) - 1;
      vs2 = lumop;
    end
    rs2 = 64'(rnd_range(0, 48));
    return {3'(nf), mew, 2'(mop), vm, 5'(vs2), 5'(X_BASE), 3'(width), 5'(vd),
            store ? OPC_STOREFP : OPC_LOADFP};
  endfunction

  // CSR instructions on the vector CSRs and a few others, every funct3
  function automatic logic [31:0] decode_system(output logic [63:0] rs1);
    logic [11:0] numbers[8] = '{CSR_VSTART, CSR_VL, CSR_VTYPE, CSR_VLENB, 12'h009, 12'h00A,
                                12'h001, 12'h300};
    rs1 = 64'(rnd_range(0, 40));
    return {numbers[rnd_range(0, 7)], 5'(rnd_pct(50) ? 0 : rnd_range(1, 31)), 3'(rnd_range(0, 7)),
            5'(rnd_range(0, 31)), OPC_SYSTEM};
  endfunction

  // vset* in all three forms, reserved vtype fields and the reserved OPCFG encodings
  function automatic logic [31:0] decode_vset(output logic [63:0] rs1, output logic [63:0] rs2);
    logic [10:0] zimm = {3'b000, 8'(rnd_range(0, 255))};
    int rd = rnd_pct(25) ? 0 : rnd_range(1, 31);
    int rs = rnd_pct(25) ? 0 : rnd_range(1, 31);
    if (rnd_pct(75)) zimm[5] = 1'b0;
    if (rnd_pct(6)) zimm[10:8] = 3'(rnd_range(1, 7));
    rs1 = rnd_pct(12) ? rnd64() : 64'(rnd_range(0, 599));
    rs2 = 64'(zimm[7:0]);
    if (rnd_pct(6)) rs2[rnd_range(8, 63)] = 1'b1;
    case (rnd_range(0, 3))
      0: return {2'b11, zimm[9:0], 5'(rs), F3_OPCFG, 5'(rd), OPC_OPV};
      1: return {7'b1000000, 5'(X_STRIDE), 5'(rs), F3_OPCFG, 5'(rd), OPC_OPV};
      2: return {1'b1, 6'(rnd_range(0, 63)), 5'(X_STRIDE), 5'(rs), F3_OPCFG, 5'(rd), OPC_OPV};
      default: return {1'b0, zimm, 5'(rs), F3_OPCFG, 5'(rd), OPC_OPV};
    endcase
  endfunction

  // An encoding whose answer RVV 1.0 fixes. The issue model compares the design with the model
  // as for every instruction, and here the model is held to the specification as well.
  task automatic decode_pinned(input string where, input logic [31:0] insn,
                               input logic [63:0] rs1, input bit legal);
    u_issue.issue(insn, rs1);
    if ((u_issue.last_expected.kind != RESP_ILLEGAL) != legal)
      tb_error($sformatf("%s: 0x%08h the model answers %s, RVV 1.0 makes it %s", where, insn,
                         resp_str(u_issue.last_expected), string'(legal ? "legal" : "reserved")));
  endtask

  function automatic logic [31:0] decode_op(logic [5:0] funct6, logic [2:0] funct3, int vd,
                                            int vs1, int vs2, bit vm = 1);
    return {funct6, vm, 5'(vs2), 5'(vs1), funct3, 5'(vd), OPC_OPV};
  endfunction

  // Reserved encodings and their legal neighbours, one rule each
  task automatic decode_pinned_forms();
    vsetvli(16, 0, -1);
    decode_pinned("masked vcompress", decode_op(6'b010111, 3'b010, 16, 24, 8, 0), 0, 0);
    decode_pinned("vs2r.v with width e16", enc_mem(1, 1, 0, 1, 5'b01000, X_BASE, 16, 8),
                  VA_DATA, 0);
    decode_pinned("vs2r.v", enc_mem(1, 1, 0, 1, 5'b01000, X_BASE, 8, 8), VA_DATA, 1);
    decode_pinned("vl3re8.v", enc_mem(0, 2, 0, 1, 5'b01000, X_BASE, 8, 8), VA_DATA, 0);
    decode_pinned("vlm.v with width e16", enc_mem(0, 0, 0, 1, 5'b01011, X_BASE, 16, 8),
                  VA_DATA, 0);
    decode_pinned("vluxei8 with mew 1", enc_mem(0, 0, 1, 1, 16, X_BASE, 8, 8) | (32'd1 << 28),
                  VA_DATA, 0);
    decode_pinned("vrgather.vv with vd on vs1", decode_op(6'b001100, 3'b000, 8, 8, 16), 0, 0);
    decode_pinned("vslideup.vx with vd on vs2", decode_op(6'b001110, 3'b100, 8, X_AVL, 8), 2, 0);
    decode_pinned("vslidedown.vx with vd on vs2", decode_op(6'b001111, 3'b100, 8, X_AVL, 8), 2,
                  1);
    decode_pinned("vmsbf.m with vd on vs2", decode_op(6'b010100, 3'b010, 8, 1, 8), 0, 0);
    decode_pinned("vmsbf.m", decode_op(6'b010100, 3'b010, 9, 1, 8), 0, 1);
    decode_pinned("vid.v with vs2 v8", decode_op(6'b010100, 3'b010, 8, 17, 8), 0, 0);
    decode_pinned("masked vmv.x.s", decode_op(6'b010000, 3'b010, X_RD, 0, 8, 0), 0, 0);
    decode_pinned("vnsrl.wi with vd the lowest register of vs2",
                  decode_op(6'b101100, 3'b011, 8, 3, 8), 0, 1);
    decode_pinned("vnsrl.wi with vd the highest register of vs2",
                  decode_op(6'b101100, 3'b011, 9, 3, 8), 0, 0);
    decode_pinned("vwadd.vv with vs2 the highest register of vd",
                  decode_op(6'b110001, 3'b010, 8, 20, 9), 0, 1);
    decode_pinned("vwadd.vv with vs2 the lowest register of vd",
                  decode_op(6'b110001, 3'b010, 8, 20, 8), 0, 0);
    decode_pinned("vloxseg2ei16 with the data over the index",
                  enc_mem(0, 1, 3, 1, 9, X_BASE, 16, 8), VA_DATA, 0);

    // a fractional LMUL: a widening destination may not overlap its source at all
    vsetvli(16, 7, -1);
    decode_pinned("vwadd.vv at LMUL 1/2 with vs2 on vd", decode_op(6'b110001, 3'b010, 8, 20, 8),
                  0, 0);

    vsetvli(8, 0, -1);
    decode_pinned("vfwcvt.f.x.v at SEW 8", decode_op(6'b010010, 3'b001, 16, 11, 8), 0, 1);
    decode_pinned("vfwcvt.f.f.v at SEW 8", decode_op(6'b010010, 3'b001, 16, 12, 8), 0, 0);
    vsetvli(8, 3, -1);
    decode_pinned("vrgatherei16.vv at SEW 8 and LMUL 8", decode_op(6'b001110, 3'b000, 24, 16, 8),
                  0, 0);
    vsetvli(8, 1, -1);
    decode_pinned("vluxei64 at SEW 8 and LMUL 2", enc_mem(0, 0, 1, 1, 16, X_BASE, 64, 8),
                  VA_DATA, 0);
  endtask

  // +STEP_DUMPS dumps the registers after every instruction of the random part, to find the
  // first wrong register write of a failing seed
  task automatic test_decode_sweep();
    int count = 400;
    bit step_dumps = $test$plusargs("STEP_DUMPS");
    void'($value$plusargs("DECODE_COUNT=%d", count));
    init_registers();
    u_issue.mode = MODE_STEP;
    skip_unknown_start();
    for (int i = 0; i < count; i++) begin
      logic [31:0] insn;
      logic [63:0] rs1 = 0;
      logic [63:0] rs2 = 0;
      int pick = rnd_range(0, 99);
      u_issue.frm = rnd_pct(12) ? 3'(rnd_range(5, 7)) : 3'(rnd_range(0, 4));
      u_issue.vxrm = 2'(rnd_range(0, 3));
      if (i % 12 == 0) begin
        vsetvli(8 << rnd_range(0, 3), rnd_range(0, 7), rnd_pct(30) ? rnd_range(0, 40) : -1,
                rnd_pct(50), rnd_pct(50));
        continue;
      end
      if (i % 12 == 6 && rnd_pct(50)) begin
        csr_write_vstart(rnd_range(1, int'(ev_ref_model_pkg::vl) + 3));
        continue;
      end
      if (pick < 60) insn = decode_opv(rs1);
      else if (pick < 82) begin
        insn = decode_mem(rs2);
        rs1  = VA_DATA + 64'(rnd_range(0, 63) * 64);
      end else if (pick < 90) insn = decode_vset(rs1, rs2);
      else if (pick < 96) insn = decode_system(rs1);
      else begin
        insn = 32'(rnd64());
        if (rnd_pct(50)) insn[6:0] = 7'(rnd_range(0, 127));
      end
      u_issue.issue(insn, rs1, rs2);
      if (step_dumps)
        dump_and_check($sformatf("decode sweep after #%0d 0x%08h", u_issue.accepted - 1, insn));
      if (i % 100 == 99) settle($sformatf("decode sweep, instruction %0d", i));
    end
    u_issue.frm = FRM_RNE;
    settle("decode sweep");
    skip_unknown_stop("decode sweep");

    tb_info($sformatf("decode sweep: %0d answers compared with the model, %0d of them illegal",
                      u_issue.responses, u_issue.illegal_expected));

    // forms that the random draw rarely reaches
    for (int nf = 2; nf <= 8; nf++) begin
      vsetvli(8, 0, -1);
      decode_pinned($sformatf("vsseg%0d with sumop 10000", nf),
                    enc_mem(1, nf - 1, 0, 1, 5'b10000, X_BASE, 8, 8), VA_DATA, 0);
    end
    for (int lcode = 1; lcode <= 3; lcode++) begin
      int regs = 1 << lcode;
      vsetvli(16, lcode, -1);
      decode_pinned($sformatf("vcompress at %s with vs2 v%0d", lmul_name(lcode), 8 + regs / 2),
                    {6'b010111, 1'b1, 5'(8 + regs / 2), 5'd24, 3'b010, 5'd0, OPC_OPV}, 0, 0);
      decode_pinned($sformatf("vcompress at %s with vs2 v8", lmul_name(lcode)),
                    {6'b010111, 1'b1, 5'd8, 5'd24, 3'b010, 5'd0, OPC_OPV}, 0, 1);
    end
    decode_pinned_forms();
    settle("decode sweep, reserved forms");
    dump_and_check("decode sweep");
  endtask
