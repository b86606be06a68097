// Decode and legality of the instructions of ev_perm: slides, gathers,
// vcompress, mask logic, vcpop, vfirst, the set-first family, viota, vid, the
// scalar moves and the whole-register moves. It also prepares the scalar and
// the scoreboard registration. Other encodings leave known_o low.
module ev_seq_dec_perm
  import ev_pkg::*;
  import ev_seq_pkg::*;
(
    input  logic      [        31:0] insn_i,
    input  logic      [    XLEN-1:0] rs1_i,
    input  logic      [         2:0] frm_i,
    // sew_hi is never set, because a reserved SEW sets vill instead
    /* verilator lint_off UNUSEDSIGNAL */
    input  vtype_t                   vtype_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [    VL_W-1:0] vl_i,
    input  logic      [VSTART_W-1:0] vstart_i,
    output logic                     known_o,
    output logic                     legal_o,
    output perm_op_e                 op_o,
    output vlmul_e                   vlmul_o,
    output logic      [    VL_W-1:0] vl_o,
    output logic      [    XLEN-1:0] scalar_o,
    output logic                     wr_v0_o,
    output sb_entry_t                sb_o
);

  // Every vector FP encoding is illegal under a reserved frm
  localparam logic [2:0] RM_FIRST_INVALID = 3'd5;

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

  function automatic logic overlap(logic [REG_IDX_W-1:0] a, logic [3:0] a_regs,
                                   logic [REG_IDX_W-1:0] b, logic [3:0] b_regs);
    return ({1'b0, a} < {1'b0, b} + (REG_IDX_W + 1)'(b_regs)) &&
        ({1'b0, b} < {1'b0, a} + (REG_IDX_W + 1)'(a_regs));
  endfunction

  // Group sizes
  logic signed [3:0] lmul_l;
  logic signed [3:0] ei16_l;
  logic [3:0] regs;
  logic [3:0] ei16_regs;
  logic [3:0] nregs;

  assign lmul_l = lmul_log(vtype_i.vlmul);
  assign ei16_l = lmul_l + 4'sd1 - 4'(signed'({2'b00, vtype_i.vsew[1:0]}));
  assign regs = group_regs(lmul_l);
  assign ei16_regs = group_regs(ei16_l);
  assign nregs = 4'(vs1[2:0]) + 4'd1;

  // FP scalar as RVV reads it at SEW
  logic [XLEN-1:0] fp_scalar;

  always_comb begin
    unique case (vtype_i.vsew)
      SEW_16:  fp_scalar = (rs1_i[XLEN-1:16] == '1) ? XLEN'(rs1_i[15:0]) : XLEN'(16'h7e00);
      SEW_32:  fp_scalar = (rs1_i[XLEN-1:32] == '1) ? XLEN'(rs1_i[31:0]) : XLEN'(32'h7fc0_0000);
      default: fp_scalar = rs1_i;
    endcase
  end

  // Operation
  typedef enum logic [2:0] {
    SHAPE_GROUP = 3'd0,
    SHAPE_MASK  = 3'd1,
    SHAPE_VALUE = 3'd2,
    SHAPE_WHOLE = 3'd3,
    SHAPE_ELEM0 = 3'd4
  } shape_e;

  logic   fp_op;
  logic   no_vstart;
  logic   unmasked_only;
  shape_e shape;

  always_comb begin
    known_o = 1'b0;
    op_o = PERM_SLIDEUP;
    fp_op = 1'b0;
    no_vstart = 1'b0;
    unmasked_only = 1'b0;
    shape = SHAPE_GROUP;
    scalar_o = rs1_i;
    if (opcode == OPC_OP_V) begin
      unique case (funct3)
        F3_OPIVV: begin
          known_o = funct6 == 6'b001100 || funct6 == 6'b001110;
          op_o = (funct6 == 6'b001100) ? PERM_RGATHER : PERM_RGATHEREI16;
        end
        F3_OPIVX, F3_OPIVI: begin
          if (funct3 == F3_OPIVI) scalar_o = XLEN'(vs1);
          unique case (funct6)
            6'b001100: begin
              known_o = 1'b1;
              op_o = PERM_RGATHER_X;
            end
            6'b001110: begin
              known_o = 1'b1;
              op_o = PERM_SLIDEUP;
            end
            6'b001111: begin
              known_o = 1'b1;
              op_o = PERM_SLIDEDOWN;
            end
            6'b100111: begin
              known_o = funct3 == F3_OPIVI;
              op_o = PERM_MV_NR;
              shape = SHAPE_WHOLE;
              unmasked_only = 1'b1;
            end
            default: ;
          endcase
        end
        F3_OPMVX, F3_OPFVF: begin
          fp_op = funct3 == F3_OPFVF;
          if (fp_op) scalar_o = fp_scalar;
          unique case (funct6)
            6'b001110: begin
              known_o = 1'b1;
              op_o = PERM_SLIDE1UP;
            end
            6'b001111: begin
              known_o = 1'b1;
              op_o = PERM_SLIDE1DOWN;
            end
            6'b010000: begin
              known_o = vs2 == '0;
              op_o = fp_op ? PERM_FMV_S_F : PERM_MV_S_X;
              shape = SHAPE_ELEM0;
              unmasked_only = 1'b1;
            end
            default: ;
          endcase
        end
        F3_OPMVV: begin
          unique case (funct6)
            6'b010111: begin
              known_o = 1'b1;
              op_o = PERM_COMPRESS;
              no_vstart = 1'b1;
              unmasked_only = 1'b1;
            end
            6'b011000, 6'b011001, 6'b011010, 6'b011011, 6'b011100, 6'b011101, 6'b011110,
                6'b011111: begin
              known_o = 1'b1;
              shape = SHAPE_MASK;
              unmasked_only = 1'b1;
              unique case (funct6[2:0])
                3'b000:  op_o = PERM_MANDN;
                3'b001:  op_o = PERM_MAND;
                3'b010:  op_o = PERM_MOR;
                3'b011:  op_o = PERM_MXOR;
                3'b100:  op_o = PERM_MORN;
                3'b101:  op_o = PERM_MNAND;
                3'b110:  op_o = PERM_MNOR;
                default: op_o = PERM_MXNOR;
              endcase
            end
            6'b010000: begin
              shape = SHAPE_VALUE;
              unique case (vs1)
                5'b00000: begin
                  known_o = 1'b1;
                  op_o = PERM_MV_X_S;
                  unmasked_only = 1'b1;
                end
                5'b10000: begin
                  known_o = 1'b1;
                  op_o = PERM_CPOP;
                  no_vstart = 1'b1;
                end
                5'b10001: begin
                  known_o = 1'b1;
                  op_o = PERM_FIRST;
                  no_vstart = 1'b1;
                end
                default: ;
              endcase
            end
            6'b010100: begin
              unique case (vs1)
                5'b00001, 5'b00010, 5'b00011: begin
                  known_o = 1'b1;
                  shape = SHAPE_MASK;
                  no_vstart = 1'b1;
                  op_o = (vs1 == 5'b00001) ? PERM_MSBF : (vs1 == 5'b00010) ? PERM_MSOF : PERM_MSIF;
                end
                5'b10000: begin
                  known_o = 1'b1;
                  op_o = PERM_IOTA;
                  no_vstart = 1'b1;
                end
                5'b10001: begin
                  known_o = vs2 == '0;
                  op_o = PERM_ID;
                end
                default: ;
              endcase
            end
            default: ;
          endcase
        end
        F3_OPFVV: begin
          known_o = funct6 == 6'b010000 && vs1 == '0;
          op_o = PERM_FMV_F_S;
          fp_op = 1'b1;
          shape = SHAPE_VALUE;
          unmasked_only = 1'b1;
        end
        default: ;
      endcase
    end
  end

  // Legality
  logic [3:0] dst_regs;

  always_comb begin
    unique case (shape)
      SHAPE_WHOLE: dst_regs = nregs;
      SHAPE_MASK, SHAPE_ELEM0, SHAPE_VALUE: dst_regs = 4'd1;
      default: dst_regs = regs;
    endcase

    legal_o = !vtype_i.vill;
    if (fp_op && (vtype_i.vsew == SEW_8 || frm_i >= RM_FIRST_INVALID)) legal_o = 1'b0;
    if (no_vstart && vstart_i != '0) legal_o = 1'b0;
    if (unmasked_only && !vm) legal_o = 1'b0;
    if (!vm && shape != SHAPE_VALUE && vd == '0) legal_o = 1'b0;
    if (!aligned(vd, dst_regs)) legal_o = 1'b0;

    unique case (op_o)
      PERM_SLIDEUP, PERM_SLIDE1UP, PERM_RGATHER_X: begin
        if (!aligned(vs2, regs) || overlap(vd, regs, vs2, regs)) legal_o = 1'b0;
      end
      PERM_SLIDEDOWN, PERM_SLIDE1DOWN: if (!aligned(vs2, regs)) legal_o = 1'b0;
      PERM_RGATHER: begin
        if (!aligned(vs2, regs) || !aligned(vs1, regs)) legal_o = 1'b0;
        if (overlap(vd, regs, vs2, regs) || overlap(vd, regs, vs1, regs)) legal_o = 1'b0;
      end
      PERM_RGATHEREI16: begin
        if (ei16_l < -4'sd3 || ei16_l > 4'sd3) legal_o = 1'b0;
        if (!aligned(vs2, regs) || !aligned(vs1, ei16_regs)) legal_o = 1'b0;
        if (overlap(vd, regs, vs2, regs) || overlap(vd, regs, vs1, ei16_regs)) legal_o = 1'b0;
      end
      PERM_COMPRESS: begin
        if (!aligned(vs2, regs)) legal_o = 1'b0;
        if (overlap(vd, regs, vs2, regs) || overlap(vd, regs, vs1, 4'd1)) legal_o = 1'b0;
      end
      PERM_MSBF, PERM_MSIF, PERM_MSOF: if (vd == vs2) legal_o = 1'b0;
      PERM_IOTA: if (overlap(vd, regs, vs2, 4'd1)) legal_o = 1'b0;
      PERM_MV_NR: begin
        if (vs1[4:3] != '0 || !(vs1[2:0] inside {3'd0, 3'd1, 3'd3, 3'd7})) legal_o = 1'b0;
        if (!aligned(vs2, nregs)) legal_o = 1'b0;
      end
      default: ;
    endcase
  end

  // Register group and length that ev_perm works with
  always_comb begin
    vlmul_o = vtype_i.vlmul;
    vl_o = vl_i;
    unique case (shape)
      SHAPE_WHOLE: begin
        vlmul_o = nregs[3] ? LMUL_8 : nregs[2] ? LMUL_4 : nregs[1] ? LMUL_2 : LMUL_1;
        vl_o = VL_W'(nregs) << (3'd6 - {1'b0, vtype_i.vsew[1:0]});
      end
      SHAPE_MASK, SHAPE_ELEM0, SHAPE_VALUE: vlmul_o = LMUL_1;
      default: ;
    endcase
  end

  // Scoreboard registration; every source is released at once after the
  // unit has read it, so all use the plain rate
  always_comb begin
    sb_o = '0;
    if (shape != SHAPE_VALUE) sb_o.dst = opnd(vd, dst_regs, RATE_SAME);
    sb_o.steps = STEP_CNT_W'(dst_regs) << 1;
    unique case (op_o)
      PERM_RGATHER: sb_o.src[SRC_VS1] = opnd(vs1, regs, RATE_SAME);
      PERM_RGATHEREI16: sb_o.src[SRC_VS1] = opnd(vs1, ei16_regs, RATE_SAME);
      PERM_COMPRESS: sb_o.src[SRC_VS1] = opnd(vs1, 4'd1, RATE_SAME);
      PERM_MAND, PERM_MNAND, PERM_MANDN, PERM_MXOR, PERM_MOR, PERM_MNOR, PERM_MORN, PERM_MXNOR:
      sb_o.src[SRC_VS1] = opnd(vs1, 4'd1, RATE_SAME);
      default: ;
    endcase
    unique case (op_o)
      PERM_ID, PERM_MV_S_X, PERM_FMV_S_F: ;
      PERM_MV_NR: sb_o.src[SRC_VS2] = opnd(vs2, nregs, RATE_SAME);
      PERM_MAND, PERM_MNAND, PERM_MANDN, PERM_MXOR, PERM_MOR, PERM_MNOR, PERM_MORN, PERM_MXNOR,
          PERM_CPOP, PERM_FIRST, PERM_MSBF, PERM_MSIF, PERM_MSOF, PERM_IOTA, PERM_MV_X_S,
          PERM_FMV_F_S:
      sb_o.src[SRC_VS2] = opnd(vs2, 4'd1, RATE_SAME);
      default: sb_o.src[SRC_VS2] = opnd(vs2, regs, RATE_SAME);
    endcase
    if (!vm) sb_o.src[SRC_V0] = opnd('0, 4'd1, RATE_SAME);
  end

  assign wr_v0_o = shape != SHAPE_VALUE && vd == '0;

endmodule
