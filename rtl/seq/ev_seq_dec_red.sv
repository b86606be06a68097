// Decode and legality of the reductions of ev_red, with their scoreboard
// registration. Other encodings leave known_o low.
module ev_seq_dec_red
  import ev_pkg::*;
  import ev_seq_pkg::*;
(
    input  logic      [        31:0] insn_i,
    input  logic      [         2:0] frm_i,
    // sew_hi is never set, because a reserved SEW sets vill instead
    /* verilator lint_off UNUSEDSIGNAL */
    input  vtype_t                   vtype_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [VSTART_W-1:0] vstart_i,
    output logic                     known_o,
    output logic                     legal_o,
    output red_op_e                  op_o,
    output logic                     widen_o,
    output sb_entry_t                sb_o
);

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

  // Operation
  logic fp;

  always_comb begin
    known_o = 1'b0;
    op_o = RED_SUM;
    widen_o = 1'b0;
    fp = 1'b0;
    if (opcode == OPC_OP_V) begin
      unique case (funct3)
        F3_OPMVV: begin
          known_o = funct6[5:3] == 3'b000;
          unique case (funct6[2:0])
            3'd0: op_o = RED_SUM;
            3'd1: op_o = RED_AND;
            3'd2: op_o = RED_OR;
            3'd3: op_o = RED_XOR;
            3'd4: op_o = RED_MINU;
            3'd5: op_o = RED_MIN;
            3'd6: op_o = RED_MAXU;
            default: op_o = RED_MAX;
          endcase
        end
        F3_OPIVV: begin
          known_o = funct6[5:1] == 5'b11000;
          op_o = funct6[0] ? RED_SUM : RED_SUMU;
          widen_o = 1'b1;
        end
        F3_OPFVV: begin
          fp = 1'b1;
          unique case (funct6)
            6'b000001: {known_o, op_o} = {1'b1, RED_FUSUM};
            6'b000011: {known_o, op_o} = {1'b1, RED_FOSUM};
            6'b000101: {known_o, op_o} = {1'b1, RED_FMIN};
            6'b000111: {known_o, op_o} = {1'b1, RED_FMAX};
            6'b110001: {known_o, op_o, widen_o} = {1'b1, RED_FUSUM, 1'b1};
            6'b110011: {known_o, op_o, widen_o} = {1'b1, RED_FOSUM, 1'b1};
            default:   ;
          endcase
        end
        default: ;
      endcase
    end
  end

  // Legality
  logic signed [3:0] lmul_l;
  logic [3:0] regs;

  assign lmul_l = lmul_log(vtype_i.vlmul);
  assign regs   = group_regs(lmul_l);

  always_comb begin
    legal_o = !vtype_i.vill && vstart_i == '0 && aligned(vs2, regs);
    if (fp && (vtype_i.vsew == SEW_8 || frm_i >= RM_FIRST_INVALID)) legal_o = 1'b0;
    if (widen_o && vtype_i.vsew == SEW_64) legal_o = 1'b0;
  end

  // Registration: the sources are released together after the one step that
  // reads them, and vd as a whole once element 0 is written
  always_comb begin
    sb_o = '0;
    sb_o.dst = opnd(vd, 4'd1, RATE_SAME);
    sb_o.src[SRC_VS1] = opnd(vs1, 4'd1, RATE_SAME);
    sb_o.src[SRC_VS1].rows = ROW_LIM_W'(1);
    sb_o.src[SRC_VS2] = opnd(vs2, regs, RATE_SAME);
    if (lmul_l < 0) sb_o.src[SRC_VS2].rows = ROW_LIM_W'(1);
    if (!vm) sb_o.src[SRC_V0] = opnd('0, 4'd1, RATE_SAME);
    sb_o.steps = STEP_CNT_W'(1);
  end

endmodule
