// Instruction decode and legality at entry. It classifies the issued word as
// vset*, vector CSR access or vector instruction against the vtype, vl and vstart
// in force, computes what entry writes back, and fills the queue record with
// its scoreboard registration. Anything not recognized or not built is illegal.
module ev_seq_dec
  import ev_pkg::*;
  import ev_seq_pkg::*;
(
    input  logic     [        31:0] insn_i,
    input  logic     [    XLEN-1:0] rs1_i,
    input  logic     [    XLEN-1:0] rs2_i,
    input  logic     [         2:0] frm_i,
    input  logic     [         1:0] vxrm_i,
    // sew_hi is never set, because a reserved SEW sets vill instead
    /* verilator lint_off UNUSEDSIGNAL */
    input  vtype_t                  vtype_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [    VL_W-1:0] vl_i,
    input  logic     [VSTART_W-1:0] vstart_i,
    output seq_dec_t                dec_o
);

  localparam logic [2:0] RM_FIRST_INVALID = 3'd5;

  function automatic logic [VL_W-1:0] vlmax(logic [1:0] sew, vlmul_e lmul);
    logic [VL_W-1:0] per_reg;
    logic [VL_W-1:0] elems;
    per_reg = VL_W'(VLENB) >> sew;
    if (lmul[2]) elems = per_reg >> (3'd0 - lmul);
    else elems = per_reg << lmul[1:0];
    return elems;
  endfunction

  // SEW and LMUL that the unit supports
  function automatic logic vtype_supported(vsew_e sew, vlmul_e lmul);
    logic ok;
    ok = !sew[2] && (lmul != LMUL_RSVD);
    if (lmul[2] && ({1'b0, sew[1:0]} + (3'd0 - lmul) > 3'd3)) ok = 1'b0;
    return ok;
  endfunction

  // Fields
  logic [6:0] opcode;
  logic [REG_IDX_W-1:0] vd;
  logic [REG_IDX_W-1:0] rs1_field;
  logic [REG_IDX_W-1:0] rs2_field;
  logic [2:0] funct3;
  logic [5:0] funct6;
  logic vm;
  logic [2:0] nf;

  assign opcode = insn_i[6:0];
  assign vd = insn_i[11:7];
  assign funct3 = insn_i[14:12];
  assign rs1_field = insn_i[19:15];
  assign rs2_field = insn_i[24:20];
  assign vm = insn_i[25];
  assign funct6 = insn_i[31:26];
  assign nf = insn_i[31:29];

  logic signed [3:0] lmul_l;
  logic [3:0] lmul_regs;
  logic [3:0] wide_regs;
  logic masked;

  assign lmul_l = lmul_log(vtype_i.vlmul);
  assign lmul_regs = group_regs(lmul_l);
  assign wide_regs = group_regs(lmul_l + 4'sd1);
  assign masked = !vm;

  // vset*
  logic is_vsetvli;
  logic is_vsetivli;
  logic is_vsetvl;
  logic [XLEN-1:0] new_vtype_raw;
  vtype_t new_vtype;
  logic [XLEN-1:0] avl;
  logic [VL_W-1:0] new_vlmax;
  logic [VL_W-1:0] new_vl;
  logic new_vill;

  assign is_vsetvli  = !insn_i[31];
  assign is_vsetivli = insn_i[31:30] == 2'b11;
  assign is_vsetvl   = insn_i[31:25] == 7'b1000000;

  always_comb begin
    if (is_vsetvl) new_vtype_raw = rs2_i;
    else if (is_vsetivli) new_vtype_raw = XLEN'(insn_i[29:20]);
    else new_vtype_raw = XLEN'(insn_i[30:20]);

    avl = is_vsetivli ? XLEN'(rs1_field) : rs1_i;
    new_vlmax = vlmax(new_vtype_raw[4:3], vlmul_e'(new_vtype_raw[2:0]));
    new_vill = (new_vtype_raw[XLEN-1:8] != '0) ||
        !vtype_supported(vsew_e'(new_vtype_raw[5:3]), vlmul_e'(new_vtype_raw[2:0]));

    // rs1 = x0 and rd = x0 keeps vl only while VLMAX stays the same
    new_vl = '0;
    if (!is_vsetivli && rs1_field == '0 && vd == '0) begin
      if (vtype_i.vill || vlmax(vtype_i.vsew[1:0], vtype_i.vlmul) != new_vlmax) new_vill = 1'b1;
      new_vl = vl_i;
    end else if (!is_vsetivli && rs1_field == '0) begin
      new_vl = new_vlmax;
    end else if (avl[XLEN-1:VL_W] != '0 || avl[VL_W-1:0] > new_vlmax) begin
      new_vl = new_vlmax;
    end else begin
      new_vl = avl[VL_W-1:0];
    end

    new_vtype = VTYPE_RESET;
    if (!new_vill) begin
      new_vtype.vill  = 1'b0;
      new_vtype.vma   = new_vtype_raw[7];
      new_vtype.vta   = new_vtype_raw[6];
      new_vtype.vsew  = vsew_e'(new_vtype_raw[5:3]);
      new_vtype.vlmul = vlmul_e'(new_vtype_raw[2:0]);
    end else begin
      new_vl = '0;
    end
  end

  // CSR accesses
  logic csr_imm;
  logic csr_writes;
  logic [VSTART_W-1:0] csr_src;
  logic [XLEN-1:0] csr_old;
  logic [VSTART_W-1:0] csr_new;
  logic csr_known;
  logic csr_read_only;

  assign csr_imm = funct3[2];
  assign csr_src = csr_imm ? VSTART_W'(rs1_field) : rs1_i[VSTART_W-1:0];
  assign csr_writes = (funct3[1:0] == 2'b01) || (rs1_field != '0);

  always_comb begin
    csr_known = 1'b1;
    csr_read_only = 1'b1;
    csr_old = '0;
    unique case (insn_i[31:20])
      CSR_VSTART: begin
        csr_old = XLEN'(vstart_i);
        csr_read_only = 1'b0;
      end
      CSR_VL: csr_old = XLEN'(vl_i);
      CSR_VTYPE: begin
        csr_old[XLEN-1] = vtype_i.vill;
        csr_old[7] = vtype_i.vma;
        csr_old[6] = vtype_i.vta;
        csr_old[5:3] = vtype_i.vsew;
        csr_old[2:0] = vtype_i.vlmul;
      end
      CSR_VLENB: csr_old = XLEN'(VLENB);
      default: csr_known = 1'b0;
    endcase

    unique case (funct3[1:0])
      2'b01:   csr_new = csr_src;
      2'b10:   csr_new = vstart_i | csr_src;
      default: csr_new = vstart_i & ~csr_src;
    endcase
  end

  // FMA class
  logic fma_known;
  logic fma_vf_only;
  logic [UOP_OP_W-1:0] fma_op;
  logic fma_widen;
  logic fma_vs2_wide;
  logic fma_reads_vd;

  always_comb begin
    fma_known = 1'b1;
    fma_vf_only = 1'b0;
    fma_op = FMA_ADD;
    fma_widen = 1'b0;
    fma_vs2_wide = 1'b0;
    fma_reads_vd = 1'b0;
    unique case (funct6)
      6'b000000: fma_op = FMA_ADD;
      6'b000010: fma_op = FMA_SUB;
      6'b100111: begin
        fma_op = FMA_RSUB;
        fma_vf_only = 1'b1;
      end
      6'b100100: fma_op = FMA_MUL;
      6'b101000: fma_op = FMA_MADD;
      6'b101001: fma_op = FMA_NMADD;
      6'b101010: fma_op = FMA_MSUB;
      6'b101011: fma_op = FMA_NMSUB;
      6'b101100: fma_op = FMA_MACC;
      6'b101101: fma_op = FMA_NMACC;
      6'b101110: fma_op = FMA_MSAC;
      6'b101111: fma_op = FMA_NMSAC;
      6'b110000: begin
        fma_op = FMA_ADD;
        fma_widen = 1'b1;
      end
      6'b110010: begin
        fma_op = FMA_SUB;
        fma_widen = 1'b1;
      end
      6'b110100: begin
        fma_op = FMA_ADD;
        fma_widen = 1'b1;
        fma_vs2_wide = 1'b1;
      end
      6'b110110: begin
        fma_op = FMA_SUB;
        fma_widen = 1'b1;
        fma_vs2_wide = 1'b1;
      end
      6'b111000: begin
        fma_op = FMA_MUL;
        fma_widen = 1'b1;
      end
      6'b111100: begin
        fma_op = FMA_MACC;
        fma_widen = 1'b1;
      end
      6'b111101: begin
        fma_op = FMA_NMACC;
        fma_widen = 1'b1;
      end
      6'b111110: begin
        fma_op = FMA_MSAC;
        fma_widen = 1'b1;
      end
      6'b111111: begin
        fma_op = FMA_NMSAC;
        fma_widen = 1'b1;
      end
      default:   fma_known = 1'b0;
    endcase
    fma_reads_vd = fma_known && (funct6[5:3] == 3'b101 || funct6[5:2] == 4'b1111);
  end

  // .vf scalar: NaN-box check, then one copy per element slot
  logic [XLEN-1:0] fma_scalar;

  always_comb begin
    logic [15:0] f16;
    logic [31:0] f32;
    f16 = (rs1_i[XLEN-1:16] == '1) ? rs1_i[15:0] : 16'h7e00;
    f32 = (rs1_i[XLEN-1:32] == '1) ? rs1_i[31:0] : 32'h7fc0_0000;
    unique case ({
      fma_widen, vtype_i.vsew
    })
      {1'b0, SEW_16} : fma_scalar = {4{f16}};
      {1'b0, SEW_32} : fma_scalar = {2{f32}};
      {1'b1, SEW_16} : fma_scalar = {2{16'h0000, f16}};
      {1'b1, SEW_32} : fma_scalar = {32'h0000_0000, f32};
      default: fma_scalar = rs1_i;
    endcase
  end

  logic fma_legal;
  logic [3:0] fma_dst_regs;
  logic [3:0] fma_vs2_regs;

  assign fma_dst_regs = fma_widen ? wide_regs : lmul_regs;
  assign fma_vs2_regs = fma_vs2_wide ? wide_regs : lmul_regs;

  always_comb begin
    fma_legal = fma_known && !vtype_i.vill && (funct3 == F3_OPFVF || !fma_vf_only);
    if (vtype_i.vsew == SEW_8 || (fma_widen && vtype_i.vsew == SEW_64)) fma_legal = 1'b0;
    if (fma_widen && vtype_i.vlmul == LMUL_8) fma_legal = 1'b0;
    if (frm_i >= RM_FIRST_INVALID) fma_legal = 1'b0;
    if (!aligned(vd, fma_dst_regs) || !aligned(rs2_field, fma_vs2_regs)) fma_legal = 1'b0;
    if (funct3 == F3_OPFVV && !aligned(rs1_field, lmul_regs)) fma_legal = 1'b0;
    if (masked && vd == '0) fma_legal = 1'b0;
    if (fma_widen && !fma_vs2_wide && !narrow_overlap_ok(
            rs2_field, lmul_regs, vd, wide_regs, lmul_l < 0
        )) begin
      fma_legal = 1'b0;
    end
    if (fma_widen && funct3 == F3_OPFVV && !narrow_overlap_ok(
            rs1_field, lmul_regs, vd, wide_regs, lmul_l < 0
        )) begin
      fma_legal = 1'b0;
    end
  end

  // Loads and stores
  logic mem_store;
  logic mem_legal;
  mem_mode_e mem_mode;
  vsew_e mem_eew;
  logic [VL_W-1:0] mem_evl;
  vsew_e mem_sew;
  vlmul_e mem_vlmul;
  sb_entry_t mem_sb;

  ev_seq_dec_mem u_dec_mem (
      .insn_i (insn_i),
      .vtype_i(vtype_i),
      .vl_i   (vl_i),
      .store_o(mem_store),
      .legal_o(mem_legal),
      .mode_o (mem_mode),
      .eew_o  (mem_eew),
      .evl_o  (mem_evl),
      .sew_o  (mem_sew),
      .vlmul_o(mem_vlmul),
      .sb_o   (mem_sb)
  );

  // Scoreboard registration
  sb_entry_t fma_sb;

  always_comb begin
    fma_sb = '0;
    fma_sb.dst = opnd(vd, fma_dst_regs, RATE_SAME);
    if (funct3 == F3_OPFVV)
      fma_sb.src[SRC_VS1] = opnd(rs1_field, lmul_regs, fma_widen ? RATE_HALF : RATE_SAME);
    fma_sb.src[SRC_VS2] =
        opnd(rs2_field, fma_vs2_regs, (fma_widen && !fma_vs2_wide) ? RATE_HALF : RATE_SAME);
    if (fma_widen) begin
      if (funct3 == F3_OPFVV) fma_sb.src[SRC_VS1].rows = ROW_LIM_W'(fma_dst_regs);
      if (!fma_vs2_wide) fma_sb.src[SRC_VS2].rows = ROW_LIM_W'(fma_dst_regs);
    end
    if (fma_reads_vd) fma_sb.src[SRC_VD] = opnd(vd, fma_dst_regs, RATE_SAME);
    if (masked) fma_sb.src[SRC_V0] = opnd('0, 4'd1, RATE_WHOLE);
    fma_sb.steps = STEP_CNT_W'(fma_dst_regs) << 1;
  end

  // Integer, conversion and divide instructions
  lane_dec_t lane_dec;

  ev_seq_dec_lane u_dec_lane (
      .insn_i (insn_i),
      .rs1_i  (rs1_i),
      .frm_i  (frm_i),
      .vtype_i(vtype_i),
      .dec_o  (lane_dec)
  );

  // Permutation, mask and scalar-move instructions
  logic perm_known;
  logic perm_legal;
  perm_op_e perm_op;
  vlmul_e perm_vlmul;
  logic [VL_W-1:0] perm_vl;
  logic [XLEN-1:0] perm_scalar;
  logic perm_wr_v0;
  sb_entry_t perm_sb;

  ev_seq_dec_perm u_dec_perm (
      .insn_i  (insn_i),
      .rs1_i   (rs1_i),
      .frm_i   (frm_i),
      .vtype_i (vtype_i),
      .vl_i    (vl_i),
      .vstart_i(vstart_i),
      .known_o (perm_known),
      .legal_o (perm_legal),
      .op_o    (perm_op),
      .vlmul_o (perm_vlmul),
      .vl_o    (perm_vl),
      .scalar_o(perm_scalar),
      .wr_v0_o (perm_wr_v0),
      .sb_o    (perm_sb)
  );

  // Reductions
  logic red_known;
  logic red_legal;
  red_op_e red_op;
  logic red_widen;
  sb_entry_t red_sb;

  ev_seq_dec_red u_dec_red (
      .insn_i  (insn_i),
      .frm_i   (frm_i),
      .vtype_i (vtype_i),
      .vstart_i(vstart_i),
      .known_o (red_known),
      .legal_o (red_legal),
      .op_o    (red_op),
      .widen_o (red_widen),
      .sb_o    (red_sb)
  );

  // Result
  logic is_fma;
  logic is_mem;

  assign is_fma = opcode == OPC_OP_V && (funct3 == F3_OPFVV || funct3 == F3_OPFVF) && fma_known;
  assign is_mem = opcode == OPC_LOAD_FP || opcode == OPC_STORE_FP;

  always_comb begin
    seq_instr_t instr;

    instr = '0;
    instr.sew = vtype_i.vsew;
    instr.vlmul = vtype_i.vlmul;
    instr.vm = vm;
    instr.vd = vd;
    instr.vs1 = rs1_field;
    instr.vs2 = rs2_field;
    instr.vl = vl_i;
    instr.vstart = vstart_i;
    instr.frm = frm_i;
    instr.vxrm = vxrm_i;
    instr.opnd_a = rs1_i;
    instr.opnd_b = rs2_i;
    instr.eew = mem_eew;
    instr.mode = mem_mode;
    instr.mem_sew = mem_sew;
    instr.mem_vlmul = mem_vlmul;

    dec_o = '0;
    dec_o.kind = DEC_ILLEGAL;
    dec_o.vtype = new_vtype;
    dec_o.vl = new_vl;

    if (opcode == OPC_OP_V && funct3 == F3_OPCFG) begin
      if (is_vsetvli || is_vsetivli || is_vsetvl) begin
        dec_o.kind = DEC_VSET;
        dec_o.value = XLEN'(new_vl);
        dec_o.vtype_we = 1'b1;
        dec_o.vstart_we = 1'b1;
      end
    end else if (opcode == OPC_SYSTEM && funct3[1:0] != 2'b00) begin
      if (csr_known && !(csr_read_only && csr_writes)) begin
        dec_o.kind = DEC_CSR;
        dec_o.value = csr_old;
        dec_o.vstart_we = !csr_read_only && csr_writes;
        dec_o.vstart = csr_new;
      end
    end else if (red_known) begin
      instr.unit = UNIT_RED;
      instr.op = red_op;
      instr.widen = red_widen;
      instr.sb = red_sb;
      instr.wr_v0 = vd == '0;
      if (red_legal) begin
        dec_o.kind = DEC_VEC;
        dec_o.vstart_we = 1'b1;
      end
    end else if (perm_known) begin
      instr.unit = UNIT_PERM;
      instr.op = perm_op;
      instr.vlmul = perm_vlmul;
      instr.vl = perm_vl;
      instr.opnd_a = perm_scalar;
      instr.sb = perm_sb;
      instr.wr_v0 = perm_wr_v0;
      if (perm_legal) begin
        dec_o.kind = DEC_VEC;
        dec_o.vstart_we = 1'b1;
      end
    end else if (is_fma) begin
      instr.unit = UNIT_FMA;
      instr.op = fma_op;
      instr.widen = fma_widen;
      instr.vs2_wide = fma_vs2_wide;
      instr.reads_vs1 = funct3 == F3_OPFVV;
      instr.reads_vs2 = 1'b1;
      instr.reads_vd = fma_reads_vd;
      instr.use_scalar = funct3 == F3_OPFVF;
      instr.opnd_a = fma_scalar;
      instr.sb = fma_sb;
      instr.wr_v0 = vd == '0;
      if (fma_legal) begin
        dec_o.kind = DEC_VEC;
        dec_o.vstart_we = 1'b1;
      end
    end else if (lane_dec.known) begin
      instr.unit = lane_dec.unit;
      instr.op = lane_dec.op;
      instr.widen = lane_dec.widen;
      instr.vs2_wide = lane_dec.vs2_wide;
      instr.narrow = lane_dec.narrow;
      instr.ext = lane_dec.ext;
      instr.reads_vs1 = lane_dec.reads_vs1;
      instr.reads_vs2 = lane_dec.reads_vs2;
      instr.reads_vd = lane_dec.reads_vd;
      instr.mask_dst = lane_dec.mask_dst;
      instr.use_scalar = lane_dec.use_scalar;
      instr.opnd_a = lane_dec.scalar;
      instr.sb = lane_dec.sb;
      instr.wr_v0 = vd == '0;
      if (lane_dec.legal) begin
        dec_o.kind = DEC_VEC;
        dec_o.vstart_we = 1'b1;
      end
    end else if (is_mem) begin
      instr.unit = mem_store ? UNIT_STORE : UNIT_LOAD;
      instr.store = mem_store;
      instr.nf = nf;
      instr.vl = mem_evl;
      instr.sb = mem_sb;
      instr.wr_v0 = !mem_store && vd == '0;
      if (mem_legal) begin
        dec_o.kind = DEC_VEC;
        dec_o.mem = 1'b1;
        dec_o.vstart_we = 1'b1;
      end
    end

    dec_o.instr = instr;
  end

endmodule
