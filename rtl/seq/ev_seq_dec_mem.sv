// Decode and legality of the vector loads and stores, with their scoreboard
// registration. It finds the access mode, EEW and EMUL of the data and of an
// index, the effective length (a mask or whole-register access has its own),
// and checks alignment, the segment bounds and the overlap of data and index.
module ev_seq_dec_mem
  import ev_pkg::*;
  import ev_seq_pkg::*;
(
    // rs1 holds the base address register, which the core reads
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [    31:0] insn_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // sew_hi is never set, because a reserved SEW sets vill instead
    /* verilator lint_off UNUSEDSIGNAL */
    input  vtype_t               vtype_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [VL_W-1:0] vl_i,
    output logic                 store_o,
    output logic                 legal_o,
    output mem_mode_e            mode_o,
    output vsew_e                eew_o,
    output logic      [VL_W-1:0] evl_o,
    output vsew_e                sew_o,
    output vlmul_e               vlmul_o,
    output sb_entry_t            sb_o
);

  localparam logic [2:0] WIDTH_E8 = 3'b000;
  localparam logic [2:0] WIDTH_E16 = 3'b101;
  localparam logic [2:0] WIDTH_E32 = 3'b110;
  localparam logic [2:0] WIDTH_E64 = 3'b111;

  localparam logic [4:0] LUMOP_UNIT = 5'b00000;
  localparam logic [4:0] LUMOP_WHOLE = 5'b01000;
  localparam logic [4:0] LUMOP_MASK = 5'b01011;
  localparam logic [4:0] LUMOP_FOF = 5'b10000;

  localparam logic [1:0] MOP_UNIT = 2'b00;
  localparam logic [1:0] MOP_STRIDED = 2'b10;
  localparam logic [1:0] MOP_IDX_UNO = 2'b01;
  localparam logic [1:0] MOP_IDX_ORD = 2'b11;

  // Fields
  logic [6:0] opcode;
  logic [REG_IDX_W-1:0] vd;
  logic [REG_IDX_W-1:0] rs2_field;
  logic [2:0] funct3;
  logic vm;
  logic [2:0] nf;
  logic mew;
  logic [1:0] mop;

  assign opcode = insn_i[6:0];
  assign vd = insn_i[11:7];
  assign funct3 = insn_i[14:12];
  assign rs2_field = insn_i[24:20];
  assign vm = insn_i[25];
  assign nf = insn_i[31:29];
  assign mew = insn_i[28];
  assign mop = insn_i[27:26];

  logic signed [3:0] lmul_l;
  logic [3:0] lmul_regs;
  logic masked;

  assign lmul_l = lmul_log(vtype_i.vlmul);
  assign lmul_regs = group_regs(lmul_l);
  assign masked = !vm;

  // Mode, EMUL and legality
  logic store;
  logic width_ok;
  vsew_e eew;
  logic legal;
  mem_mode_e mode;
  logic signed [3:0] emul_l;
  logic [3:0] regs;
  logic [VL_W-1:0] evl;
  vsew_e sew;
  vlmul_e vlmul;
  logic [3:0] fields;
  logic [6:0] group;
  logic indexed;
  logic [3:0] idx_regs;
  logic idx_overlap;

  assign store = opcode == OPC_STORE_FP;
  assign emul_l = 4'(signed'({2'b00, eew[1:0]})) - 4'(signed'({2'b00, vtype_i.vsew[1:0]})) + lmul_l;

  always_comb begin
    width_ok = 1'b1;
    unique case (funct3)
      WIDTH_E8:  eew = SEW_8;
      WIDTH_E16: eew = SEW_16;
      WIDTH_E32: eew = SEW_32;
      WIDTH_E64: eew = SEW_64;
      default: begin
        eew = SEW_8;
        width_ok = 1'b0;
      end
    endcase

    // element accesses at EMUL = EEW / SEW * LMUL
    legal = width_ok && !mew && !vtype_i.vill;
    mode  = MEM_UNIT;
    regs  = group_regs(emul_l);
    evl   = vl_i;
    sew   = vtype_i.vsew;
    vlmul = vtype_i.vlmul;
    if (emul_l < -4'sd3 || emul_l > 4'sd3) legal = 1'b0;

    unique case (mop)
      MOP_UNIT: begin
        unique case (rs2_field)
          LUMOP_UNIT: mode = MEM_UNIT;
          LUMOP_FOF: begin
            mode = MEM_FOF;
            if (store) legal = 1'b0;
          end
          LUMOP_MASK: begin
            mode  = MEM_MASK;
            regs  = 4'd1;
            evl   = (vl_i + VL_W'(7)) >> 3;
            sew   = SEW_8;
            vlmul = LMUL_1;
            legal = width_ok && !mew && !vtype_i.vill && (nf == '0) && vm && (funct3 == WIDTH_E8);
          end
          // whole registers ignore vtype and vl
          LUMOP_WHOLE: begin
            mode = MEM_WHOLE;
            regs = 4'(nf) + 4'd1;
            evl = VL_W'(regs) << (3'd6 - {1'b0, eew[1:0]});
            sew = eew;
            vlmul = nf[2] ? LMUL_8 : nf[1] ? LMUL_4 : nf[0] ? LMUL_2 : LMUL_1;
            legal = width_ok && !mew && vm && (nf == 3'd0 || nf == 3'd1 ||
                nf == 3'd3 || nf == 3'd7) && (!store || funct3 == WIDTH_E8);
          end
          default: legal = 1'b0;
        endcase
      end
      MOP_STRIDED: mode = MEM_STRIDED;
      // indexed data is SEW wide at LMUL, the index takes the EEW and EMUL of the width
      default: begin
        mode = (mop == MOP_IDX_ORD) ? MEM_IDX_ORD : MEM_IDX_UNO;
        regs = lmul_regs;
      end
    endcase

    // segment fields each take a group of EMUL registers, at most eight in all,
    // and never run past v31
    fields = ((mode == MEM_WHOLE) || (mode == MEM_MASK)) ? 4'd1 : 4'(nf) + 4'd1;
    group  = 7'(regs) * 7'(fields);
    if (group > 7'd8) legal = 1'b0;
    if (7'(vd) + group > 7'd32) legal = 1'b0;

    if (!aligned(vd, regs)) legal = 1'b0;
    if (!store && masked && vd == '0) legal = 1'b0;

    // index group alignment, and where a load's data may overlap its index
    indexed = (mop == MOP_IDX_UNO) || (mop == MOP_IDX_ORD);
    idx_regs = group_regs(emul_l);
    idx_overlap = ({2'b00, rs2_field} < 7'(vd) + group) &&
        (7'(vd) < {2'b00, rs2_field} + 7'(idx_regs));
    if (indexed) begin
      if (!aligned(rs2_field, idx_regs)) legal = 1'b0;
      if (!store) begin
        if (nf != '0) begin
          if (idx_overlap) legal = 1'b0;
        end else if (eew[1:0] < vtype_i.vsew[1:0]) begin
          if (!narrow_overlap_ok(rs2_field, idx_regs, vd, regs, emul_l < 0)) begin
            legal = 1'b0;
          end
        end else if (eew[1:0] > vtype_i.vsew[1:0]) begin
          if (!low_overlap_ok(rs2_field, idx_regs, vd, regs)) legal = 1'b0;
        end
      end
    end
  end

  // Scoreboard registration
  always_comb begin
    sb_o = '0;
    if (store) sb_o.src[SRC_VD] = opnd(vd, group[3:0], RATE_SAME);
    else sb_o.dst = opnd(vd, group[3:0], RATE_SAME);
    if (masked) sb_o.src[SRC_V0] = opnd('0, 4'd1, RATE_WHOLE);
    // the page checker reads the index rows, which stay held until the ID is freed
    if (indexed) sb_o.src[SRC_VS2] = opnd(rs2_field, idx_regs, RATE_WHOLE);
    sb_o.steps = STEP_CNT_W'(group) << 1;
  end

  assign store_o = store;
  assign legal_o = legal;
  assign mode_o  = mode;
  assign eew_o   = eew;
  assign evl_o   = evl;
  assign sew_o   = sew;
  assign vlmul_o = vlmul;

endmodule
