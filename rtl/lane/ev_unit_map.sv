// Register reads and write behaviour of a lane micro-op for ev_ialu, ev_cvt and
// ev_fdiv; the FMA's come from ev_fma_map
module ev_unit_map
  import ev_pkg::*;
  import ev_lane_pkg::*;
(
    input  lane_uop_t                  uop_i,
    output logic      [XCHG_OPNDS-1:0] rd_en_o,
    output logic                       writes_o,
    output logic                       v0_data_o
);

  // Only the operation fields decide the mapping
  logic unused_uop;
  assign unused_uop = ^uop_i;

  ialu_op_e ialu_op;
  cvt_op_e cvt_op;
  fdiv_op_e fdiv_op;
  logic uses_vs1;
  logic uses_vs2;
  logic uses_vd;

  assign ialu_op = ialu_op_e'(uop_i.op);
  assign cvt_op  = cvt_op_e'(uop_i.op);
  assign fdiv_op = fdiv_op_e'(uop_i.op);

  always_comb begin
    uses_vs1  = 1'b1;
    uses_vs2  = 1'b1;
    uses_vd   = 1'b0;
    writes_o  = 1'b1;
    v0_data_o = 1'b0;
    unique case (uop_i.unit)
      UNIT_IALU: begin
        unique case (ialu_op)
          IALU_ZEXT, IALU_SEXT: uses_vs1 = 1'b0;
          IALU_MV: uses_vs2 = 1'b0;
          IALU_MACC, IALU_NMSAC, IALU_MADD, IALU_NMSUB, IALU_WMACC, IALU_WMACCU, IALU_WMACCSU,
              IALU_WMACCUS:
          uses_vd = 1'b1;
          IALU_ADC, IALU_SBC, IALU_MERGE: v0_data_o = 1'b1;
          IALU_MADC, IALU_MSBC: begin
            v0_data_o = 1'b1;
            writes_o  = 1'b0;
          end
          IALU_MSEQ, IALU_MSNE, IALU_MSLTU, IALU_MSLT, IALU_MSLEU, IALU_MSLE, IALU_MSGTU, IALU_MSGT:
          writes_o = 1'b0;
          default: ;
        endcase
      end
      UNIT_CVT: begin
        unique case (cvt_op)
          CVT_SGNJ, CVT_SGNJN, CVT_SGNJX, CVT_MIN, CVT_MAX: ;
          CVT_MERGE: v0_data_o = 1'b1;
          CVT_MV: begin
            uses_vs1 = 1'b0;
            uses_vs2 = 1'b0;
          end
          CVT_MFEQ, CVT_MFNE, CVT_MFLT, CVT_MFLE, CVT_MFGT, CVT_MFGE: writes_o = 1'b0;
          default: uses_vs1 = 1'b0;
        endcase
      end
      default: begin
        unique case (fdiv_op)
          FDIV_DIV, FDIV_RDIV, FDIV_DIVU, FDIV_DIVS, FDIV_REMU, FDIV_REMS: ;
          default: uses_vs1 = 1'b0;
        endcase
      end
    endcase
  end

  // The scalar stands in for vs1; a narrowing micro-op reads its second vs2 row in
  // the vd slot
  assign rd_en_o[XCHG_VS1] = uses_vs1 & ~uop_i.use_scalar;
  assign rd_en_o[XCHG_VS2] = uses_vs2;
  assign rd_en_o[XCHG_VD]  = uses_vd | (uop_i.narrow & uses_vs2);

endmodule
