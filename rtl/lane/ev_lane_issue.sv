// Unit input stage of one lane. The micro-op leaving the operand exchange is loaded
// into the input flops of its unit, three cycles after its read. An add of the reduction
// engine takes the FMA, IALU or CVT input in a cycle in which the lane's own micro-op
// leaves that unit free, and the divide input register holds its micro-op until ev_fdiv
// takes it.
module ev_lane_issue
  import ev_pkg::*;
  import ev_lane_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        iss_valid_i,
    input  opq_entry_t                  iss_entry_i,
    input  logic       [    LANE_W-1:0] iss_vs1_i,
    input  logic       [    WIDE_W-1:0] iss_vs2_i,
    input  logic       [    LANE_W-1:0] iss_vd_i,
    input  logic       [WORD_SLOTS-1:0] iss_active_i,
    input  logic       [WORD_SLOTS-1:0] iss_v0_i,
    input  logic       [LANE_BYTES-1:0] iss_be_i,
    input  logic                        red_req_valid_i,
    input  red_unit_e                   red_req_unit_i,
    output logic                        red_req_grant_o,
    input  logic       [    LANE_W-1:0] red_req_a_i,
    input  logic       [    LANE_W-1:0] red_req_c_i,
    input  logic       [LANE_BYTES-1:0] red_req_both_i,
    input  vsew_e                       red_req_esize_i,
    input  fp_fmt_e                     red_req_fmt_i,
    input  ialu_op_e                    red_req_ialu_op_i,
    input  cvt_op_e                     red_req_cvt_op_i,
    input  logic       [           2:0] red_req_frm_i,
    output logic                        fma_in_valid_o,
    output fma_in_t                     fma_in_o,
    output logic                        ialu_in_valid_o,
    output unit_in_t                    ialu_in_o,
    output logic                        cvt_in_valid_o,
    output unit_in_t                    cvt_in_o,
    output logic                        fdiv_in_valid_o,
    output fdiv_in_t                    fdiv_in_o,
    input  logic                        fdiv_in_ready_i,
    output logic                        fdiv_in_free_o
);

  // Micro-op as it leaves the exchange
  lane_uop_t iss_uop;
  logic [LANE_UNIT_W-1:0] iss_unit;
  unit_tag_t iss_tag;
  fma_tag_t iss_fma_tag;
  logic [XCHG_OPNDS-1:0][LANE_W-1:0] iss_opnd;

  assign iss_uop = iss_entry_i.uop;
  assign iss_unit = unit_index(iss_uop.unit);
  assign iss_opnd[XCHG_VS1] = iss_vs1_i;
  assign iss_opnd[XCHG_VS2] = iss_vs2_i[LANE_W-1:0];
  assign iss_opnd[XCHG_VD] = iss_vd_i;

  assign iss_tag.red = 1'b0;
  assign iss_tag.id = iss_uop.id;
  assign iss_tag.last = iss_uop.last;
  assign iss_tag.step = iss_uop.step;
  assign iss_tag.row = iss_uop.vd_row;
  assign iss_tag.be = iss_be_i;
  assign iss_tag.writes = iss_entry_i.writes;
  assign iss_tag.sew = iss_uop.sew;
  assign iss_tag.active = iss_active_i;

  assign iss_fma_tag.red = 1'b0;
  assign iss_fma_tag.id = iss_uop.id;
  assign iss_fma_tag.last = iss_uop.last;
  assign iss_fma_tag.step = iss_uop.step;
  assign iss_fma_tag.row = iss_uop.vd_row;
  assign iss_fma_tag.be = iss_be_i;
  assign iss_fma_tag.active = iss_active_i[FMA_SLOTS-1:0];

  // Read enables matter only before the units
  logic unused_iss;
  assign unused_iss = ^{iss_entry_i.rd_en, iss_entry_i.v0_data, iss_uop};

  logic iss_fma;
  logic iss_ialu;
  logic iss_cvt;
  logic iss_fdiv;

  assign iss_fma  = iss_valid_i & (iss_unit == LANE_UNIT_W'(LU_FMA));
  assign iss_ialu = iss_valid_i & (iss_unit == LANE_UNIT_W'(LU_IALU));
  assign iss_cvt  = iss_valid_i & (iss_unit == LANE_UNIT_W'(LU_CVT));
  assign iss_fdiv = iss_valid_i & (iss_unit == LANE_UNIT_W'(LU_FDIV));

  // Engine adds go into a unit's input slot that the lane leaves free
  logic red_fma_go;
  logic red_ialu_go;
  logic red_cvt_go;

  always_comb begin
    unique case (red_req_unit_i)
      RU_FMA:  red_req_grant_o = ~iss_fma;
      RU_IALU: red_req_grant_o = ~iss_ialu;
      default: red_req_grant_o = ~iss_cvt;
    endcase
  end

  assign red_fma_go  = red_req_valid_i & red_req_grant_o & (red_req_unit_i == RU_FMA);
  assign red_ialu_go = red_req_valid_i & red_req_grant_o & (red_req_unit_i == RU_IALU);
  assign red_cvt_go  = red_req_valid_i & red_req_grant_o & (red_req_unit_i == RU_CVT);

  // Micro-op fields of an engine add on the IALU or CVT
  lane_uop_t red_uop;
  unit_tag_t red_tag;
  fma_tag_t  red_fma_tag;

  always_comb begin
    red_uop = '0;
    red_uop.op = (red_req_unit_i == RU_CVT) ? UOP_OP_W'(red_req_cvt_op_i) :
        UOP_OP_W'(red_req_ialu_op_i);
    red_uop.sew = red_req_esize_i;
    red_uop.vm = 1'b1;
    red_uop.frm = red_req_frm_i;
    red_tag = '0;
    red_tag.red = 1'b1;
    red_fma_tag = '0;
    red_fma_tag.red = 1'b1;
  end

  // FMA input flops
  fma_ctl_t iss_ctl;

  assign iss_ctl = iss_entry_i.ctl;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fma_in_valid_o <= 1'b0;
    end else begin
      fma_in_valid_o <= iss_fma | red_fma_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (iss_fma) begin
      fma_in_o.fmt <= iss_ctl.fmt;
      fma_in_o.a_narrow <= iss_ctl.a_narrow;
      fma_in_o.b_narrow <= iss_ctl.b_narrow;
      fma_in_o.c_narrow <= iss_ctl.c_narrow;
      fma_in_o.a <= iss_opnd[iss_ctl.a_sel];
      fma_in_o.b <= iss_opnd[iss_ctl.b_sel];
      fma_in_o.c <= iss_opnd[iss_ctl.c_sel];
      fma_in_o.b_one <= iss_ctl.b_one;
      fma_in_o.mul_only <= iss_ctl.mul_only;
      fma_in_o.neg_prod <= iss_ctl.neg_prod;
      fma_in_o.neg_addend <= iss_ctl.neg_addend;
      fma_in_o.rm <= iss_uop.frm;
      fma_in_o.tag <= iss_fma_tag;
    end else if (red_fma_go) begin
      fma_in_o.fmt <= red_req_fmt_i;
      fma_in_o.a_narrow <= 1'b0;
      fma_in_o.b_narrow <= 1'b0;
      fma_in_o.c_narrow <= 1'b0;
      fma_in_o.a <= red_req_a_i;
      fma_in_o.b <= red_req_c_i;
      fma_in_o.c <= red_req_c_i;
      fma_in_o.b_one <= 1'b1;
      fma_in_o.mul_only <= 1'b0;
      fma_in_o.neg_prod <= 1'b0;
      fma_in_o.neg_addend <= 1'b0;
      fma_in_o.rm <= red_req_frm_i;
      fma_in_o.tag <= red_fma_tag;
    end
  end

  // IALU and CVT input flops
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ialu_in_valid_o <= 1'b0;
      cvt_in_valid_o  <= 1'b0;
    end else begin
      ialu_in_valid_o <= iss_ialu | red_ialu_go;
      cvt_in_valid_o  <= iss_cvt | red_cvt_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (iss_ialu) begin
      ialu_in_o.uop <= iss_uop;
      ialu_in_o.vs1 <= iss_vs1_i;
      ialu_in_o.vs2 <= iss_vs2_i;
      ialu_in_o.vd <= iss_vd_i;
      ialu_in_o.active <= iss_active_i;
      ialu_in_o.v0 <= iss_v0_i;
      ialu_in_o.tag <= iss_tag;
    end else if (red_ialu_go) begin
      ialu_in_o.uop <= red_uop;
      ialu_in_o.vs1 <= red_req_c_i;
      ialu_in_o.vs2 <= WIDE_W'(red_req_a_i);
      ialu_in_o.vd <= '0;
      ialu_in_o.active <= '1;
      ialu_in_o.v0 <= '0;
      ialu_in_o.tag <= red_tag;
    end
    if (iss_cvt) begin
      cvt_in_o.uop <= iss_uop;
      cvt_in_o.vs1 <= iss_vs1_i;
      cvt_in_o.vs2 <= iss_vs2_i;
      cvt_in_o.vd <= iss_vd_i;
      cvt_in_o.active <= iss_active_i;
      cvt_in_o.v0 <= iss_v0_i;
      cvt_in_o.tag <= iss_tag;
    end else if (red_cvt_go) begin
      cvt_in_o.uop <= red_uop;
      cvt_in_o.vs1 <= red_req_c_i;
      cvt_in_o.vs2 <= WIDE_W'(red_req_a_i);
      cvt_in_o.vd <= '0;
      cvt_in_o.active <= red_req_both_i;
      cvt_in_o.v0 <= '0;
      cvt_in_o.tag <= red_tag;
    end
  end

  // Divide input register; it is loaded only when every lane's is free, so the
  // lanes issue divides together even though they finish apart
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fdiv_in_valid_o <= 1'b0;
    end else if (iss_fdiv) begin
      fdiv_in_valid_o <= 1'b1;
    end else if (fdiv_in_ready_i) begin
      fdiv_in_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (iss_fdiv) begin
      fdiv_in_o.uop <= iss_uop;
      fdiv_in_o.vs1 <= iss_vs1_i;
      fdiv_in_o.vs2 <= iss_vs2_i[LANE_W-1:0];
      fdiv_in_o.active <= iss_active_i;
      fdiv_in_o.tag <= iss_tag;
    end
  end

  assign fdiv_in_free_o = ~fdiv_in_valid_o & ~iss_fdiv;

endmodule
