// Decode and legality of the instructions of ev_ialu, ev_cvt and ev_fdiv. It sorts
// the OP-V encoding into its unit and operation, checks SEW, EMUL, register-group
// alignment and the overlap rules, builds the replicated scalar and the scoreboard
// registration. Encodings of other units leave known low.
module ev_seq_dec_lane
  import ev_pkg::*;
  import ev_seq_pkg::*;
(
    input  logic      [    31:0] insn_i,
    input  logic      [XLEN-1:0] rs1_i,
    input  logic      [     2:0] frm_i,
    // sew_hi is never set, because a reserved SEW sets vill instead
    /* verilator lint_off UNUSEDSIGNAL */
    input  vtype_t               vtype_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output lane_dec_t            dec_o
);

  localparam logic [2:0] RM_FIRST_INVALID = 3'd5;

  // Scalar value replicated over every slot at SEW, or in the low half of every
  // slot at 2*SEW for the widening forms
  function automatic logic [XLEN-1:0] replicate(logic [XLEN-1:0] value, logic [1:0] sew,
                                                logic widen);
    logic [XLEN-1:0] word;
    int unsigned slot_w;
    int unsigned val_w;
    int unsigned pos;
    word   = '0;
    val_w  = 8 << sew;
    slot_w = widen ? 2 * val_w : val_w;
    for (int unsigned b = 0; b < XLEN; b++) begin
      // slot widths are powers of two
      pos = b & (slot_w - 1);
      if (pos < val_w) word[b] = value[pos];
    end
    return word;
  endfunction

  // Fields
  logic [6:0] opcode;
  logic [REG_IDX_W-1:0] vd;
  logic [REG_IDX_W-1:0] vs1;
  logic [REG_IDX_W-1:0] vs2;
  logic [2:0] funct3;
  logic [5:0] funct6;
  logic vm;

  assign opcode = insn_i[6:0];
  assign vd = insn_i[11:7];
  assign funct3 = insn_i[14:12];
  assign vs1 = insn_i[19:15];
  assign vs2 = insn_i[24:20];
  assign vm = insn_i[25];
  assign funct6 = insn_i[31:26];

  logic opi;
  logic opm;
  logic opf;
  logic form_v;
  logic form_x;
  logic form_i;
  logic form_f;

  assign opi = funct3 == F3_OPIVV || funct3 == F3_OPIVX || funct3 == F3_OPIVI;
  assign opm = funct3 == F3_OPMVV || funct3 == F3_OPMVX;
  assign opf = funct3 == F3_OPFVV || funct3 == F3_OPFVF;
  assign form_v = funct3 == F3_OPIVV || funct3 == F3_OPMVV || funct3 == F3_OPFVV;
  assign form_x = funct3 == F3_OPIVX || funct3 == F3_OPMVX;
  assign form_i = funct3 == F3_OPIVI;
  assign form_f = funct3 == F3_OPFVF;

  // Operation table. forms lists the allowed forms as {V, X, I} or {V, F}.
  logic known;
  unit_e unit;
  logic [UOP_OP_W-1:0] op;
  logic [2:0] forms;
  logic widen;
  logic vs2_wide;
  logic narrow;
  logic [1:0] ext;
  logic uimm;
  logic no_vs1;
  logic no_vs2;
  logic reads_vd;
  logic mask_dst;
  logic need_v0;
  logic fp;
  logic [3:0] sew_ok;

  always_comb begin
    known = 1'b1;
    unit = UNIT_IALU;
    op = '0;
    forms = 3'b110;
    widen = 1'b0;
    vs2_wide = 1'b0;
    narrow = 1'b0;
    ext = 2'd0;
    uimm = 1'b0;
    no_vs1 = 1'b0;
    no_vs2 = 1'b0;
    reads_vd = 1'b0;
    mask_dst = 1'b0;
    need_v0 = 1'b0;
    fp = 1'b0;
    sew_ok = 4'b1111;

    if (opcode != OPC_OP_V) begin
      known = 1'b0;
    end else if (opi) begin
      unique case (funct6)
        6'b000000: {op, forms} = {IALU_ADD, 3'b111};
        6'b000010: op = IALU_SUB;
        6'b000011: {op, forms} = {IALU_RSUB, 3'b011};
        6'b000100: op = IALU_MINU;
        6'b000101: op = IALU_MIN;
        6'b000110: op = IALU_MAXU;
        6'b000111: op = IALU_MAX;
        6'b001001: {op, forms} = {IALU_AND, 3'b111};
        6'b001010: {op, forms} = {IALU_OR, 3'b111};
        6'b001011: {op, forms} = {IALU_XOR, 3'b111};
        6'b010000: {op, forms, need_v0} = {IALU_ADC, 3'b111, 1'b1};
        6'b010001: {op, forms, mask_dst} = {IALU_MADC, 3'b111, 1'b1};
        6'b010010: {op, need_v0} = {IALU_SBC, 1'b1};
        6'b010011: {op, mask_dst} = {IALU_MSBC, 1'b1};
        6'b010111: begin
          op = vm ? IALU_MV : IALU_MERGE;
          forms = 3'b111;
          no_vs2 = vm;
        end
        6'b011000: {op, forms, mask_dst} = {IALU_MSEQ, 3'b111, 1'b1};
        6'b011001: {op, forms, mask_dst} = {IALU_MSNE, 3'b111, 1'b1};
        6'b011010: {op, mask_dst} = {IALU_MSLTU, 1'b1};
        6'b011011: {op, mask_dst} = {IALU_MSLT, 1'b1};
        6'b011100: {op, forms, mask_dst} = {IALU_MSLEU, 3'b111, 1'b1};
        6'b011101: {op, forms, mask_dst} = {IALU_MSLE, 3'b111, 1'b1};
        6'b011110: {op, forms, mask_dst} = {IALU_MSGTU, 3'b011, 1'b1};
        6'b011111: {op, forms, mask_dst} = {IALU_MSGT, 3'b011, 1'b1};
        6'b100000: {op, forms} = {IALU_SADDU, 3'b111};
        6'b100001: {op, forms} = {IALU_SADD, 3'b111};
        6'b100010: op = IALU_SSUBU;
        6'b100011: op = IALU_SSUB;
        6'b100101: {op, forms, uimm} = {IALU_SLL, 3'b111, 1'b1};
        // the .vi encoding is vmv<nr>r.v
        6'b100111: begin
          op = IALU_SMUL;
          if (form_i) known = 1'b0;
        end
        6'b101000: {op, forms, uimm} = {IALU_SRL, 3'b111, 1'b1};
        6'b101001: {op, forms, uimm} = {IALU_SRA, 3'b111, 1'b1};
        6'b101010: {op, forms, uimm} = {IALU_SSRL, 3'b111, 1'b1};
        6'b101011: {op, forms, uimm} = {IALU_SSRA, 3'b111, 1'b1};
        6'b101100: {op, forms, uimm, narrow} = {IALU_NSRL, 3'b111, 1'b1, 1'b1};
        6'b101101: {op, forms, uimm, narrow} = {IALU_NSRA, 3'b111, 1'b1, 1'b1};
        6'b101110: {op, forms, uimm, narrow} = {IALU_NCLIPU, 3'b111, 1'b1, 1'b1};
        6'b101111: {op, forms, uimm, narrow} = {IALU_NCLIP, 3'b111, 1'b1, 1'b1};
        default:   known = 1'b0;
      endcase
    end else if (opm) begin
      unique case (funct6)
        6'b001000: op = IALU_AADDU;
        6'b001001: op = IALU_AADD;
        6'b001010: op = IALU_ASUBU;
        6'b001011: op = IALU_ASUB;
        6'b010010: begin
          forms  = 3'b100;
          no_vs1 = 1'b1;
          unique case (vs1)
            5'b00010: {op, ext} = {IALU_ZEXT, 2'd3};
            5'b00011: {op, ext} = {IALU_SEXT, 2'd3};
            5'b00100: {op, ext} = {IALU_ZEXT, 2'd2};
            5'b00101: {op, ext} = {IALU_SEXT, 2'd2};
            5'b00110: {op, ext} = {IALU_ZEXT, 2'd1};
            5'b00111: {op, ext} = {IALU_SEXT, 2'd1};
            default:  known = 1'b0;
          endcase
        end
        6'b100000: {unit, op} = {UNIT_FDIV, UOP_OP_W'(FDIV_DIVU)};
        6'b100001: {unit, op} = {UNIT_FDIV, UOP_OP_W'(FDIV_DIVS)};
        6'b100010: {unit, op} = {UNIT_FDIV, UOP_OP_W'(FDIV_REMU)};
        6'b100011: {unit, op} = {UNIT_FDIV, UOP_OP_W'(FDIV_REMS)};
        6'b100100: op = IALU_MULHU;
        6'b100101: op = IALU_MUL;
        6'b100110: op = IALU_MULHSU;
        6'b100111: op = IALU_MULH;
        6'b101001: {op, reads_vd} = {IALU_MADD, 1'b1};
        6'b101011: {op, reads_vd} = {IALU_NMSUB, 1'b1};
        6'b101101: {op, reads_vd} = {IALU_MACC, 1'b1};
        6'b101111: {op, reads_vd} = {IALU_NMSAC, 1'b1};
        6'b110000: {op, widen} = {IALU_WADDU, 1'b1};
        6'b110001: {op, widen} = {IALU_WADD, 1'b1};
        6'b110010: {op, widen} = {IALU_WSUBU, 1'b1};
        6'b110011: {op, widen} = {IALU_WSUB, 1'b1};
        6'b110100: {op, widen, vs2_wide} = {IALU_WADDU, 1'b1, 1'b1};
        6'b110101: {op, widen, vs2_wide} = {IALU_WADD, 1'b1, 1'b1};
        6'b110110: {op, widen, vs2_wide} = {IALU_WSUBU, 1'b1, 1'b1};
        6'b110111: {op, widen, vs2_wide} = {IALU_WSUB, 1'b1, 1'b1};
        6'b111000: {op, widen} = {IALU_WMULU, 1'b1};
        6'b111010: {op, widen} = {IALU_WMULSU, 1'b1};
        6'b111011: {op, widen} = {IALU_WMUL, 1'b1};
        6'b111100: {op, widen, reads_vd} = {IALU_WMACCU, 1'b1, 1'b1};
        6'b111101: {op, widen, reads_vd} = {IALU_WMACC, 1'b1, 1'b1};
        6'b111110: {op, widen, reads_vd, forms} = {IALU_WMACCUS, 1'b1, 1'b1, 3'b010};
        6'b111111: {op, widen, reads_vd} = {IALU_WMACCSU, 1'b1, 1'b1};
        default:   known = 1'b0;
      endcase
    end else if (opf) begin
      fp = 1'b1;
      unit = UNIT_CVT;
      sew_ok = 4'b1110;
      unique case (funct6)
        6'b000100: op = CVT_MIN;
        6'b000110: op = CVT_MAX;
        6'b001000: op = CVT_SGNJ;
        6'b001001: op = CVT_SGNJN;
        6'b001010: op = CVT_SGNJX;
        6'b010010: begin
          forms  = 3'b100;
          no_vs1 = 1'b1;
          unique case (vs1[2:0])
            3'b000:  op = CVT_XU_F;
            3'b001:  op = CVT_X_F;
            3'b010:  op = CVT_F_XU;
            3'b011:  op = CVT_F_X;
            3'b100:  op = CVT_F_F;
            3'b101:  op = CVT_ROD_F_F;
            3'b110:  op = CVT_RTZ_XU_F;
            default: op = CVT_RTZ_X_F;
          endcase
          unique case (vs1[4:3])
            // single width: no f.f or rod
            2'b00:   if (vs1[2:1] == 2'b10) known = 1'b0;
            // widening: integer sources may be 8 bits wide
            2'b01: begin
              widen = 1'b1;
              if (vs1[2:0] == 3'b101) known = 1'b0;
              sew_ok = (vs1[2:1] == 2'b01) ? 4'b0111 : 4'b0110;
            end
            // narrowing: integer destinations may be 8 bits wide
            2'b10: begin
              narrow = 1'b1;
              sew_ok = (vs1[2:1] == 2'b00 || vs1[2:1] == 2'b11) ? 4'b0111 : 4'b0110;
            end
            default: known = 1'b0;
          endcase
        end
        6'b010011: begin
          forms  = 3'b100;
          no_vs1 = 1'b1;
          unique case (vs1)
            5'b00000: {unit, op} = {UNIT_FDIV, UOP_OP_W'(FDIV_SQRT)};
            5'b00100: {unit, op} = {UNIT_FDIV, UOP_OP_W'(FDIV_RSQRT7)};
            5'b00101: {unit, op} = {UNIT_FDIV, UOP_OP_W'(FDIV_REC7)};
            5'b10000: op = CVT_CLASS;
            default:  known = 1'b0;
          endcase
        end
        6'b010111: begin
          op = vm ? CVT_MV : CVT_MERGE;
          forms = 3'b010;
          no_vs2 = vm;
        end
        6'b011000: {op, mask_dst} = {CVT_MFEQ, 1'b1};
        6'b011001: {op, mask_dst} = {CVT_MFLE, 1'b1};
        6'b011011: {op, mask_dst} = {CVT_MFLT, 1'b1};
        6'b011100: {op, mask_dst} = {CVT_MFNE, 1'b1};
        6'b011101: {op, mask_dst, forms} = {CVT_MFGT, 1'b1, 3'b010};
        6'b011111: {op, mask_dst, forms} = {CVT_MFGE, 1'b1, 3'b010};
        6'b100000: {unit, op} = {UNIT_FDIV, UOP_OP_W'(FDIV_DIV)};
        6'b100001: {unit, op, forms} = {UNIT_FDIV, UOP_OP_W'(FDIV_RDIV), 3'b010};
        default:   known = 1'b0;
      endcase
    end else begin
      known = 1'b0;
    end

    // Forms: {V, X, I} for integer, {V, F} in the upper two bits for FP
    if (form_v && !forms[2]) known = 1'b0;
    if ((form_x || form_f) && !forms[1]) known = 1'b0;
    if (form_i && !forms[0]) known = 1'b0;
  end

  // Register groups
  logic signed [3:0] lmul_l;
  logic signed [3:0] src_l;
  logic [3:0] lmul_regs;
  logic [3:0] wide_regs;
  logic [3:0] dst_regs;
  logic [3:0] vs2_regs;
  logic [3:0] src_regs;
  logic use_scalar;
  logic reads_vs1;
  logic reads_vs2;

  assign lmul_l = lmul_log(vtype_i.vlmul);
  assign src_l = lmul_l - 4'(signed'({2'b00, ext}));
  assign lmul_regs = group_regs(lmul_l);
  assign wide_regs = group_regs(lmul_l + 4'sd1);
  assign src_regs = group_regs(src_l);
  assign dst_regs = mask_dst ? 4'd1 : widen ? wide_regs : lmul_regs;
  assign use_scalar = !form_v;
  assign reads_vs1 = form_v && !no_vs1;
  assign reads_vs2 = !no_vs2;

  always_comb begin
    if (narrow || vs2_wide) vs2_regs = wide_regs;
    else if (ext != 2'd0) vs2_regs = src_regs;
    else vs2_regs = lmul_regs;
  end

  // Legality
  logic legal;
  logic [1:0] sew;

  assign sew = vtype_i.vsew[1:0];

  always_comb begin
    legal = known && !vtype_i.vill && sew_ok[sew];
    // RVV 1.0 reserves every vector FP instruction under an invalid frm
    if (fp && frm_i >= RM_FIRST_INVALID) legal = 1'b0;

    // widening and narrowing need 2*SEW <= ELEN and 2*LMUL <= 8
    if ((widen || narrow) && !fp && sew == 2'd3) legal = 1'b0;
    if ((widen || narrow) && vtype_i.vlmul == LMUL_8) legal = 1'b0;

    // extension needs SEW/F >= 8 and LMUL/F >= 1/8
    if (ext != 2'd0 && ({1'b0, sew} < {1'b0, ext})) legal = 1'b0;
    if (ext != 2'd0 && src_l < -4'sd3) legal = 1'b0;

    // alignment of every group to its EMUL
    if (!aligned(vd, dst_regs)) legal = 1'b0;
    if (reads_vs2 && !aligned(vs2, vs2_regs)) legal = 1'b0;
    if (reads_vs1 && !aligned(vs1, lmul_regs)) legal = 1'b0;

    // v0: carry ops must use it, merges select with it, and only a mask result
    // may overwrite it under a mask
    if (need_v0 && vm) legal = 1'b0;
    if (!vm && vd == '0 && !mask_dst) legal = 1'b0;
    if (no_vs2 && vs2 != '0) legal = 1'b0;

    // overlap of a destination with sources of another EEW
    if (widen && !vs2_wide && reads_vs2 && !narrow_overlap_ok(
            vs2, lmul_regs, vd, wide_regs, lmul_l < 0
        )) begin
      legal = 1'b0;
    end
    if (widen && reads_vs1 && !narrow_overlap_ok(vs1, lmul_regs, vd, wide_regs, lmul_l < 0)) begin
      legal = 1'b0;
    end
    if (ext != 2'd0 && !narrow_overlap_ok(vs2, src_regs, vd, lmul_regs, src_l < 0)) legal = 1'b0;
    if (narrow && !low_overlap_ok(vs2, wide_regs, vd, lmul_regs)) legal = 1'b0;
    if (mask_dst && reads_vs2 && !low_overlap_ok(vs2, lmul_regs, vd, 4'd1)) legal = 1'b0;
    if (mask_dst && reads_vs1 && !low_overlap_ok(vs1, lmul_regs, vd, 4'd1)) legal = 1'b0;
  end

  // Scalar operand: x[rs1], the immediate, or f[rs1] NaN-boxed at SEW
  logic [XLEN-1:0] scalar_raw;
  logic [XLEN-1:0] scalar;

  always_comb begin
    logic [15:0] f16;
    logic [31:0] f32;
    f16 = (rs1_i[XLEN-1:16] == '1) ? rs1_i[15:0] : 16'h7e00;
    f32 = (rs1_i[XLEN-1:32] == '1) ? rs1_i[31:0] : 32'h7fc0_0000;
    if (form_f) begin
      unique case (sew)
        2'd1: scalar_raw = XLEN'(f16);
        2'd2: scalar_raw = XLEN'(f32);
        default: scalar_raw = rs1_i;
      endcase
    end else if (form_i) begin
      scalar_raw = uimm ? XLEN'(vs1) : XLEN'(signed'(vs1));
    end else begin
      scalar_raw = rs1_i;
    end
    scalar = replicate(scalar_raw, sew, widen);
  end

  // Scoreboard registration
  sb_entry_t sb;

  always_comb begin
    sb = '0;
    sb.dst = opnd(vd, dst_regs, RATE_SAME);
    if (reads_vs1) begin
      sb.src[SRC_VS1] = opnd(vs1, lmul_regs, widen ? RATE_HALF : RATE_SAME);
      if (widen) sb.src[SRC_VS1].rows = ROW_LIM_W'(dst_regs);
    end
    if (reads_vs2) begin
      // At fractional LMUL both steps read the one wide register, so it is held at half
      // rate until the second step has read it
      if (narrow && lmul_l < 0) begin
        sb.src[SRC_VS2] = opnd(vs2, wide_regs, RATE_HALF);
      end else if (narrow) begin
        sb.src[SRC_VS2] = opnd(vs2, wide_regs, RATE_DOUBLE);
      end else if (widen && !vs2_wide) begin
        sb.src[SRC_VS2] = opnd(vs2, lmul_regs, RATE_HALF);
        sb.src[SRC_VS2].rows = ROW_LIM_W'(dst_regs);
      end else if (ext == 2'd1) begin
        sb.src[SRC_VS2] = opnd(vs2, src_regs, RATE_HALF);
        sb.src[SRC_VS2].rows = ROW_LIM_W'(lmul_regs);
      end else if (ext != 2'd0) begin
        // a quarter or an eighth of a row per step has no rate, so the rows stay
        // claimed until the instruction is freed
        sb.src[SRC_VS2] = opnd(vs2, src_regs, RATE_WHOLE);
      end else begin
        sb.src[SRC_VS2] = opnd(vs2, vs2_regs, RATE_SAME);
      end
    end
    if (reads_vd) sb.src[SRC_VD] = opnd(vd, dst_regs, RATE_SAME);
    if (!vm) sb.src[SRC_V0] = opnd('0, 4'd1, RATE_WHOLE);
    sb.steps = STEP_CNT_W'(mask_dst ? lmul_regs : dst_regs) << 1;
  end

  always_comb begin
    dec_o = '0;
    dec_o.known = known;
    dec_o.legal = legal;
    dec_o.unit = unit;
    dec_o.op = op;
    dec_o.widen = widen;
    dec_o.vs2_wide = vs2_wide;
    dec_o.narrow = narrow;
    dec_o.ext = ext;
    dec_o.reads_vs1 = reads_vs1;
    dec_o.reads_vs2 = reads_vs2;
    dec_o.reads_vd = reads_vd;
    dec_o.mask_dst = mask_dst;
    dec_o.use_scalar = use_scalar;
    dec_o.scalar = scalar;
    dec_o.sb = sb;
  end

endmodule
