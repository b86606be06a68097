// FMA operand mapping of a lane micro-op: sources, signs, formats and reads
module ev_fma_map
  import ev_pkg::*;
  import ev_lane_pkg::*;
(
    input  lane_uop_t                  uop_i,
    output fma_ctl_t                   ctl_o,
    output logic      [XCHG_OPNDS-1:0] rd_en_o
);

  fma_op_e op;
  logic vs1_narrow;
  logic vs2_narrow;
  logic reads_vd;

  // Only the operation fields decide the mapping
  logic unused_uop;
  assign unused_uop = ^uop_i;

  assign op = fma_op_e'(uop_i.op);
  assign vs1_narrow = uop_i.widen;
  assign vs2_narrow = uop_i.widen & ~uop_i.vs2_wide;

  always_comb begin
    ctl_o = '0;
    reads_vd = 1'b0;

    case (dest_sew(
        uop_i.sew, uop_i.widen
    ))
      2'd1: ctl_o.fmt = FMT_FP16;
      2'd2: ctl_o.fmt = FMT_FP32;
      default: ctl_o.fmt = FMT_FP64;
    endcase

    // Source roles
    case (op)
      FMA_ADD, FMA_SUB: begin
        ctl_o.a_sel = SRC_SEL_VS2;
        ctl_o.b_sel = SRC_SEL_VS1;
        ctl_o.c_sel = SRC_SEL_VS1;
        ctl_o.b_one = 1'b1;
        ctl_o.neg_addend = (op == FMA_SUB);
      end
      FMA_RSUB: begin
        ctl_o.a_sel = SRC_SEL_VS1;
        ctl_o.b_sel = SRC_SEL_VS1;
        ctl_o.c_sel = SRC_SEL_VS2;
        ctl_o.b_one = 1'b1;
        ctl_o.neg_addend = 1'b1;
      end
      FMA_MUL: begin
        ctl_o.a_sel = SRC_SEL_VS2;
        ctl_o.b_sel = SRC_SEL_VS1;
        ctl_o.c_sel = SRC_SEL_VS1;
        ctl_o.mul_only = 1'b1;
      end
      FMA_MACC, FMA_NMACC, FMA_MSAC, FMA_NMSAC: begin
        ctl_o.a_sel = SRC_SEL_VS1;
        ctl_o.b_sel = SRC_SEL_VS2;
        ctl_o.c_sel = SRC_SEL_VD;
        ctl_o.neg_prod = (op == FMA_NMACC) | (op == FMA_NMSAC);
        ctl_o.neg_addend = (op == FMA_NMACC) | (op == FMA_MSAC);
        reads_vd = 1'b1;
      end
      default: begin
        ctl_o.a_sel = SRC_SEL_VS1;
        ctl_o.b_sel = SRC_SEL_VD;
        ctl_o.c_sel = SRC_SEL_VS2;
        ctl_o.neg_prod = (op == FMA_NMADD) | (op == FMA_NMSUB);
        ctl_o.neg_addend = (op == FMA_NMADD) | (op == FMA_MSUB);
        reads_vd = 1'b1;
      end
    endcase

    // Narrow operands of the widening forms
    ctl_o.a_narrow = (ctl_o.a_sel == SRC_SEL_VS1) ? vs1_narrow : vs2_narrow;
    case (ctl_o.b_sel)
      SRC_SEL_VS1: ctl_o.b_narrow = vs1_narrow & ~ctl_o.b_one;
      SRC_SEL_VS2: ctl_o.b_narrow = vs2_narrow;
      default: ctl_o.b_narrow = 1'b0;
    endcase
    case (ctl_o.c_sel)
      SRC_SEL_VS1: ctl_o.c_narrow = vs1_narrow & ~ctl_o.mul_only;
      SRC_SEL_VS2: ctl_o.c_narrow = vs2_narrow;
      default: ctl_o.c_narrow = 1'b0;
    endcase
  end

  // Register reads; the scalar of a .vf form stands in for vs1
  assign rd_en_o[XCHG_VS1] = ~uop_i.use_scalar;
  assign rd_en_o[XCHG_VS2] = 1'b1;
  assign rd_en_o[XCHG_VD]  = reads_vd;

endmodule
