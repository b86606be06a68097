// One vector lane: the register file slice with its operand collector and the four
// lane units. A micro-op is decoded as it enters, waits in its unit's operand queue,
// reads its rows, crosses the operand exchange and enters its unit from flops two
// cycles after its read. FMA, IALU and CVT results are written in the cycle they
// leave the unit, into the write slot reserved when the read was granted. Divide
// results wait in ev_fdiv until every lane has its result and owns the bank of its
// row, so the four lanes write them in the same cycle.
module ev_lane
  import ev_pkg::*;
  import ev_lane_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input  logic                                                               clk_i,
    input  logic                                                               rst_ni,
           ev_uop_if.lane                                                      uop,
           ev_vrf_wr_if.lane                                                   lsu_wr,
           ev_vrf_rd_if.lane                                                   lsu_rd,
           ev_vrf_wr_if.lane                                                   perm_wr,
           ev_vrf_rd_if.lane                                                   perm_rd,
           ev_vrf_wr_if.lane                                                   red_wr,
           ev_vrf_rd_if.lane                                                   red_rd,
    input  logic               [NUM_SHARED_WR-1:0]                             shared_wr_pend_i,
           ev_red_lane_if.lane                                                 red_lane,
           ev_v0_if.src                                                        v0_wr,
           ev_v0_if.dst                                                        v0_bcast,
    output logic               [   XCHG_OPNDS-1:0][    LANE_W-1:0]             xchg_word_o,
    input  logic               [    NUM_LANES-1:0][XCHG_OPNDS-1:0][LANE_W-1:0] xchg_words_i,
           ev_prog_if.unit                                                     fma_prog,
           ev_prog_if.unit                                                     ialu_prog,
           ev_prog_if.unit                                                     cvt_prog,
           ev_prog_if.unit                                                     fdiv_prog,
           ev_done_if.unit                                                     fma_done,
           ev_done_if.unit                                                     ialu_done,
           ev_done_if.unit                                                     cvt_done,
           ev_done_if.unit                                                     fdiv_done,
           ev_mask_if.src                                                      ialu_mask,
           ev_mask_if.src                                                      cvt_mask,
    output logic                                                               fdiv_in_free_o,
    input  logic                                                               fdiv_issue_ok_i,
    output logic                                                               fdiv_wr_valid_o,
    output logic                                                               fdiv_wr_soon_o,
    output logic                                                               fdiv_wr_ready_o,
    input  logic                                                               fdiv_wr_next_i,
    input  logic                                                               fdiv_wr_go_i
);

  // Decode at entry
  opq_entry_t uop_entry;
  logic [XCHG_OPNDS-1:0] fma_rd_en;
  logic [XCHG_OPNDS-1:0] unit_rd_en;
  logic unit_writes;
  logic unit_v0_data;

  ev_fma_map u_fma_map (
      .uop_i  (uop.uop),
      .ctl_o  (uop_entry.ctl),
      .rd_en_o(fma_rd_en)
  );

  ev_unit_map u_unit_map (
      .uop_i    (uop.uop),
      .rd_en_o  (unit_rd_en),
      .writes_o (unit_writes),
      .v0_data_o(unit_v0_data)
  );

  assign uop_entry.uop = uop.uop;
  assign uop_entry.rd_en = (uop.uop.unit == UNIT_FMA) ? fma_rd_en : unit_rd_en;
  assign uop_entry.writes = (uop.uop.unit == UNIT_FMA) | unit_writes;
  assign uop_entry.v0_data = (uop.uop.unit != UNIT_FMA) & unit_v0_data;

  // Register file
  logic iss_valid;
  opq_entry_t iss_entry;
  logic [LANE_W-1:0] iss_vs1;
  logic [WIDE_W-1:0] iss_vs2;
  logic [LANE_W-1:0] iss_vd;
  logic [WORD_SLOTS-1:0] iss_active;
  logic [WORD_SLOTS-1:0] iss_v0;
  logic [LANE_BYTES-1:0] iss_be;
  logic [NUM_UNIT_QUEUES-1:0] prog_rd_valid;
  logic [ID_W-1:0] prog_rd_id;
  logic [STEP_CNT_W-1:0] prog_rd_count;
  logic [NUM_WR_UNITS-1:0] unit_wr_valid;
  unit_wr_t [NUM_WR_UNITS-1:0] unit_wr;
  unit_wr_t fdiv_wr;

  ev_vrf #(
      .LANE(LANE)
  ) u_vrf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .uop             (uop),
      .uop_entry_i     (uop_entry),
      .lsu_wr          (lsu_wr),
      .lsu_rd          (lsu_rd),
      .perm_wr         (perm_wr),
      .perm_rd         (perm_rd),
      .red_wr          (red_wr),
      .red_rd          (red_rd),
      .shared_wr_pend_i(shared_wr_pend_i),
      .v0_wr           (v0_wr),
      .v0_bcast        (v0_bcast),
      .xchg_word_o     (xchg_word_o),
      .xchg_words_i    (xchg_words_i),
      .fdiv_issue_ok_i (fdiv_issue_ok_i),
      .iss_valid_o     (iss_valid),
      .iss_entry_o     (iss_entry),
      .iss_vs1_o       (iss_vs1),
      .iss_vs2_o       (iss_vs2),
      .iss_vd_o        (iss_vd),
      .iss_active_o    (iss_active),
      .iss_v0_o        (iss_v0),
      .iss_be_o        (iss_be),
      .prog_rd_valid_o (prog_rd_valid),
      .prog_rd_id_o    (prog_rd_id),
      .prog_rd_count_o (prog_rd_count),
      .unit_wr_valid_i (unit_wr_valid),
      .unit_wr_i       (unit_wr),
      .fdiv_wr_ready_o (fdiv_wr_ready_o),
      .fdiv_wr_next_i  (fdiv_wr_next_i),
      .fdiv_wr_go_i    (fdiv_wr_go_i),
      .fdiv_wr_i       (fdiv_wr)
  );

  // Micro-op as it leaves the exchange
  lane_uop_t iss_uop;
  logic [LANE_UNIT_W-1:0] iss_unit;
  unit_tag_t iss_tag;
  fma_tag_t iss_fma_tag;
  logic [XCHG_OPNDS-1:0][LANE_W-1:0] iss_opnd;

  assign iss_uop = iss_entry.uop;
  assign iss_unit = unit_index(iss_uop.unit);
  assign iss_opnd[XCHG_VS1] = iss_vs1;
  assign iss_opnd[XCHG_VS2] = iss_vs2[LANE_W-1:0];
  assign iss_opnd[XCHG_VD] = iss_vd;

  assign iss_tag.red = 1'b0;
  assign iss_tag.id = iss_uop.id;
  assign iss_tag.last = iss_uop.last;
  assign iss_tag.step = iss_uop.step;
  assign iss_tag.row = iss_uop.vd_row;
  assign iss_tag.be = iss_be;
  assign iss_tag.writes = iss_entry.writes;
  assign iss_tag.sew = iss_uop.sew;
  assign iss_tag.active = iss_active;

  assign iss_fma_tag.red = 1'b0;
  assign iss_fma_tag.id = iss_uop.id;
  assign iss_fma_tag.last = iss_uop.last;
  assign iss_fma_tag.step = iss_uop.step;
  assign iss_fma_tag.row = iss_uop.vd_row;
  assign iss_fma_tag.be = iss_be;
  assign iss_fma_tag.active = iss_active[FMA_SLOTS-1:0];

  // Read enables matter only before the units
  logic unused_iss;
  assign unused_iss = ^{iss_entry.rd_en, iss_entry.v0_data, iss_uop};

  logic iss_fma;
  logic iss_ialu;
  logic iss_cvt;
  logic iss_fdiv;

  assign iss_fma  = iss_valid & (iss_unit == LANE_UNIT_W'(LU_FMA));
  assign iss_ialu = iss_valid & (iss_unit == LANE_UNIT_W'(LU_IALU));
  assign iss_cvt  = iss_valid & (iss_unit == LANE_UNIT_W'(LU_CVT));
  assign iss_fdiv = iss_valid & (iss_unit == LANE_UNIT_W'(LU_FDIV));

  // Reduction engine; its adds take a unit's input slot when the lane leaves it free
  logic red_req;
  red_unit_e red_unit;
  logic red_grant;
  logic [LANE_W-1:0] red_a;
  logic [LANE_W-1:0] red_c;
  logic [LANE_BYTES-1:0] red_both;
  vsew_e red_esize;
  fp_fmt_e red_fmt;
  ialu_op_e red_ialu_op;
  cvt_op_e red_cvt_op;
  logic [2:0] red_frm;
  logic red_fma_go;
  logic red_ialu_go;
  logic red_cvt_go;
  logic red_fma_back;
  logic red_ialu_back;
  logic red_cvt_back;
  logic fma_unit_valid;
  logic [LANE_W-1:0] fma_out_result;
  logic [FMA_SLOTS-1:0][FFLAGS_W-1:0] fma_out_fflags;
  logic ialu_out_valid;
  logic [LANE_W-1:0] ialu_out_result;
  logic cvt_out_valid;
  logic [LANE_W-1:0] cvt_out_result;
  logic [FFLAGS_W-1:0] cvt_out_fflags;

  always_comb begin
    unique case (red_unit)
      RU_FMA:  red_grant = ~iss_fma;
      RU_IALU: red_grant = ~iss_ialu;
      default: red_grant = ~iss_cvt;
    endcase
  end

  assign red_fma_go  = red_req & red_grant & (red_unit == RU_FMA);
  assign red_ialu_go = red_req & red_grant & (red_unit == RU_IALU);
  assign red_cvt_go  = red_req & red_grant & (red_unit == RU_CVT);

  ev_lane_red u_red (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .red          (red_lane),
      .req_valid_o  (red_req),
      .req_unit_o   (red_unit),
      .req_grant_i  (red_grant),
      .req_a_o      (red_a),
      .req_c_o      (red_c),
      .req_both_o   (red_both),
      .req_esize_o  (red_esize),
      .req_fmt_o    (red_fmt),
      .req_ialu_op_o(red_ialu_op),
      .req_cvt_op_o (red_cvt_op),
      .req_frm_o    (red_frm),
      .fma_valid_i  (red_fma_back),
      .fma_result_i (fma_out_result),
      .fma_fflags_i (fma_out_fflags),
      .ialu_valid_i (red_ialu_back),
      .ialu_result_i(ialu_out_result),
      .cvt_valid_i  (red_cvt_back),
      .cvt_result_i (cvt_out_result),
      .cvt_fflags_i (cvt_out_fflags)
  );

  // Micro-op fields of an engine add on the IALU or CVT
  lane_uop_t red_uop;
  unit_tag_t red_tag;
  fma_tag_t  red_fma_tag;

  always_comb begin
    red_uop = '0;
    red_uop.op = (red_unit == RU_CVT) ? UOP_OP_W'(red_cvt_op) : UOP_OP_W'(red_ialu_op);
    red_uop.sew = red_esize;
    red_uop.vm = 1'b1;
    red_uop.frm = red_frm;
    red_tag = '0;
    red_tag.red = 1'b1;
    red_fma_tag = '0;
    red_fma_tag.red = 1'b1;
  end

  // FMA input flops
  fma_ctl_t iss_ctl;
  logic fma_in_valid;
  fp_fmt_e fma_in_fmt;
  logic fma_in_a_narrow;
  logic fma_in_b_narrow;
  logic fma_in_c_narrow;
  logic [LANE_W-1:0] fma_in_a;
  logic [LANE_W-1:0] fma_in_b;
  logic [LANE_W-1:0] fma_in_c;
  logic fma_in_b_one;
  logic fma_in_mul_only;
  logic fma_in_neg_prod;
  logic fma_in_neg_addend;
  logic [2:0] fma_in_rm;
  fma_tag_t fma_in_tag;

  assign iss_ctl = iss_entry.ctl;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fma_in_valid <= 1'b0;
    end else begin
      fma_in_valid <= iss_fma | red_fma_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (iss_fma) begin
      fma_in_fmt <= iss_ctl.fmt;
      fma_in_a_narrow <= iss_ctl.a_narrow;
      fma_in_b_narrow <= iss_ctl.b_narrow;
      fma_in_c_narrow <= iss_ctl.c_narrow;
      fma_in_a <= iss_opnd[iss_ctl.a_sel];
      fma_in_b <= iss_opnd[iss_ctl.b_sel];
      fma_in_c <= iss_opnd[iss_ctl.c_sel];
      fma_in_b_one <= iss_ctl.b_one;
      fma_in_mul_only <= iss_ctl.mul_only;
      fma_in_neg_prod <= iss_ctl.neg_prod;
      fma_in_neg_addend <= iss_ctl.neg_addend;
      fma_in_rm <= iss_uop.frm;
      fma_in_tag <= iss_fma_tag;
    end else if (red_fma_go) begin
      fma_in_fmt <= red_fmt;
      fma_in_a_narrow <= 1'b0;
      fma_in_b_narrow <= 1'b0;
      fma_in_c_narrow <= 1'b0;
      fma_in_a <= red_a;
      fma_in_b <= red_c;
      fma_in_c <= red_c;
      fma_in_b_one <= 1'b1;
      fma_in_mul_only <= 1'b0;
      fma_in_neg_prod <= 1'b0;
      fma_in_neg_addend <= 1'b0;
      fma_in_rm <= red_frm;
      fma_in_tag <= red_fma_tag;
    end
  end

  // FMA
  logic fma_out_valid;
  fma_tag_t fma_out_tag;

  ev_fma #(
      .tag_t(fma_tag_t)
  ) u_fma (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (fma_in_valid),
      .in_fmt_i       (fma_in_fmt),
      .in_a_narrow_i  (fma_in_a_narrow),
      .in_b_narrow_i  (fma_in_b_narrow),
      .in_c_narrow_i  (fma_in_c_narrow),
      .in_a_i         (fma_in_a),
      .in_b_i         (fma_in_b),
      .in_c_i         (fma_in_c),
      .in_b_one_i     (fma_in_b_one),
      .in_mul_only_i  (fma_in_mul_only),
      .in_neg_prod_i  (fma_in_neg_prod),
      .in_neg_addend_i(fma_in_neg_addend),
      .in_rm_i        (fma_in_rm),
      .in_tag_i       (fma_in_tag),
      .out_valid_o    (fma_unit_valid),
      .out_result_o   (fma_out_result),
      .out_fflags_o   (fma_out_fflags),
      .out_tag_o      (fma_out_tag)
  );

  assign fma_out_valid = fma_unit_valid & ~fma_out_tag.red;
  assign red_fma_back  = fma_unit_valid & fma_out_tag.red;

  // FMA result into its write slot, with the flags of active elements only
  always_comb begin
    unit_wr_valid[LU_FMA] = fma_out_valid;
    unit_wr[LU_FMA].id = fma_out_tag.id;
    unit_wr[LU_FMA].last = fma_out_tag.last;
    unit_wr[LU_FMA].step = fma_out_tag.step;
    unit_wr[LU_FMA].row = fma_out_tag.row;
    unit_wr[LU_FMA].data = fma_out_result;
    unit_wr[LU_FMA].be = fma_out_tag.be;
    unit_wr[LU_FMA].fflags = '0;
    unit_wr[LU_FMA].vxsat = 1'b0;
    for (int unsigned k = 0; k < FMA_SLOTS; k++) begin
      if (fma_out_tag.active[k]) unit_wr[LU_FMA].fflags |= fma_out_fflags[k];
    end
  end

  // IALU and CVT input flops
  logic ialu_in_valid;
  logic cvt_in_valid;
  lane_uop_t ialu_in_uop;
  lane_uop_t cvt_in_uop;
  logic [LANE_W-1:0] ialu_in_vs1;
  logic [WIDE_W-1:0] ialu_in_vs2;
  logic [LANE_W-1:0] ialu_in_vd;
  logic [WORD_SLOTS-1:0] ialu_in_active;
  logic [WORD_SLOTS-1:0] ialu_in_v0;
  unit_tag_t ialu_in_tag;
  logic [LANE_W-1:0] cvt_in_vs1;
  logic [WIDE_W-1:0] cvt_in_vs2;
  logic [LANE_W-1:0] cvt_in_vd;
  logic [WORD_SLOTS-1:0] cvt_in_active;
  logic [WORD_SLOTS-1:0] cvt_in_v0;
  unit_tag_t cvt_in_tag;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ialu_in_valid <= 1'b0;
      cvt_in_valid  <= 1'b0;
    end else begin
      ialu_in_valid <= iss_ialu | red_ialu_go;
      cvt_in_valid  <= iss_cvt | red_cvt_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (iss_ialu) begin
      ialu_in_uop <= iss_uop;
      ialu_in_vs1 <= iss_vs1;
      ialu_in_vs2 <= iss_vs2;
      ialu_in_vd <= iss_vd;
      ialu_in_active <= iss_active;
      ialu_in_v0 <= iss_v0;
      ialu_in_tag <= iss_tag;
    end else if (red_ialu_go) begin
      ialu_in_uop <= red_uop;
      ialu_in_vs1 <= red_c;
      ialu_in_vs2 <= WIDE_W'(red_a);
      ialu_in_vd <= '0;
      ialu_in_active <= '1;
      ialu_in_v0 <= '0;
      ialu_in_tag <= red_tag;
    end
    if (iss_cvt) begin
      cvt_in_uop <= iss_uop;
      cvt_in_vs1 <= iss_vs1;
      cvt_in_vs2 <= iss_vs2;
      cvt_in_vd <= iss_vd;
      cvt_in_active <= iss_active;
      cvt_in_v0 <= iss_v0;
      cvt_in_tag <= iss_tag;
    end else if (red_cvt_go) begin
      cvt_in_uop <= red_uop;
      cvt_in_vs1 <= red_c;
      cvt_in_vs2 <= WIDE_W'(red_a);
      cvt_in_vd <= '0;
      cvt_in_active <= red_both;
      cvt_in_v0 <= '0;
      cvt_in_tag <= red_tag;
    end
  end

  // IALU
  logic ialu_lane_valid;
  logic [WORD_SLOTS-1:0] ialu_out_mask;
  logic ialu_out_vxsat;
  unit_tag_t ialu_out_tag;

  ev_ialu #(
      .tag_t(unit_tag_t)
  ) u_ialu (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (ialu_in_valid),
      .in_op_i      (ialu_op_e'(ialu_in_uop.op)),
      .in_sew_i     (ialu_in_uop.sew),
      .in_widen_i   (ialu_in_uop.widen),
      .in_vs2_wide_i(ialu_in_uop.vs2_wide),
      .in_narrow_i  (ialu_in_uop.narrow),
      .in_ext_i     (ialu_in_uop.ext),
      .in_vm_i      (ialu_in_uop.vm),
      .in_vxrm_i    (ialu_in_uop.vxrm),
      .in_vs1_i     (ialu_in_vs1),
      .in_vs2_i     (ialu_in_vs2),
      .in_vd_i      (ialu_in_vd),
      .in_active_i  (ialu_in_active),
      .in_v0_i      (ialu_in_v0),
      .in_tag_i     (ialu_in_tag),
      .out_valid_o  (ialu_out_valid),
      .out_result_o (ialu_out_result),
      .out_mask_o   (ialu_out_mask),
      .out_vxsat_o  (ialu_out_vxsat),
      .out_tag_o    (ialu_out_tag)
  );

  // CVT
  logic cvt_lane_valid;
  logic [WORD_SLOTS-1:0] cvt_out_mask;
  unit_tag_t cvt_out_tag;

  ev_cvt #(
      .tag_t(unit_tag_t)
  ) u_cvt (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (cvt_in_valid),
      .in_op_i      (cvt_op_e'(cvt_in_uop.op)),
      .in_sew_i     (cvt_in_uop.sew),
      .in_widen_i   (cvt_in_uop.widen),
      .in_vs2_wide_i(cvt_in_uop.vs2_wide),
      .in_narrow_i  (cvt_in_uop.narrow),
      .in_rm_i      (cvt_in_uop.frm),
      .in_vs1_i     (cvt_in_vs1),
      .in_vs2_i     (cvt_in_vs2),
      .in_vd_i      (cvt_in_vd),
      .in_active_i  (cvt_in_active),
      .in_v0_i      (cvt_in_v0),
      .in_tag_i     (cvt_in_tag),
      .out_valid_o  (cvt_out_valid),
      .out_result_o (cvt_out_result),
      .out_mask_o   (cvt_out_mask),
      .out_fflags_o (cvt_out_fflags),
      .out_tag_o    (cvt_out_tag)
  );

  assign ialu_lane_valid = ialu_out_valid & ~ialu_out_tag.red;
  assign cvt_lane_valid  = cvt_out_valid & ~cvt_out_tag.red;
  assign red_ialu_back   = ialu_out_valid & ialu_out_tag.red;
  assign red_cvt_back    = cvt_out_valid & cvt_out_tag.red;

  // Only the operation fields of the input micro-ops reach the units
  logic unused_in_uop;
  assign unused_in_uop = ^{ialu_in_uop, cvt_in_uop};

  // IALU and CVT results into their write slots; the mask fields of the tag stay behind
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic unit_wr_t unit_result(unit_tag_t tag, logic [LANE_W-1:0] data,
                                           logic [FFLAGS_W-1:0] fflags, logic vxsat);
    unit_wr_t wr;
    wr.id = tag.id;
    wr.last = tag.last;
    wr.step = tag.step;
    wr.row = tag.row;
    wr.data = data;
    wr.be = tag.be;
    wr.fflags = fflags;
    wr.vxsat = vxsat;
    return wr;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign unit_wr_valid[LU_IALU] = ialu_lane_valid & ialu_out_tag.writes;
  assign unit_wr[LU_IALU] = unit_result(ialu_out_tag, ialu_out_result, '0, ialu_out_vxsat);
  assign unit_wr_valid[LU_CVT] = cvt_lane_valid & cvt_out_tag.writes;
  assign unit_wr[LU_CVT] = unit_result(cvt_out_tag, cvt_out_result, cvt_out_fflags, 1'b0);

  // Divide input register; it is loaded only when every lane's is free, so the
  // lanes issue divides together even though they finish apart
  logic fdiv_in_valid;
  logic fdiv_in_ready;
  lane_uop_t fdiv_in_uop;
  logic [LANE_W-1:0] fdiv_in_vs1;
  logic [LANE_W-1:0] fdiv_in_vs2;
  logic [WORD_SLOTS-1:0] fdiv_in_active;
  unit_tag_t fdiv_in_tag;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fdiv_in_valid <= 1'b0;
    end else if (iss_fdiv) begin
      fdiv_in_valid <= 1'b1;
    end else if (fdiv_in_ready) begin
      fdiv_in_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (iss_fdiv) begin
      fdiv_in_uop <= iss_uop;
      fdiv_in_vs1 <= iss_vs1;
      fdiv_in_vs2 <= iss_vs2[LANE_W-1:0];
      fdiv_in_active <= iss_active;
      fdiv_in_tag <= iss_tag;
    end
  end

  assign fdiv_in_free_o = ~fdiv_in_valid & ~iss_fdiv;

  // FDIV
  logic fdiv_out_valid;
  logic fdiv_out_soon;
  logic [LANE_W-1:0] fdiv_out_result;
  logic [FFLAGS_W-1:0] fdiv_out_fflags;
  unit_tag_t fdiv_out_tag;

  ev_fdiv #(
      .tag_t(unit_tag_t)
  ) u_fdiv (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (fdiv_in_valid),
      .in_ready_o  (fdiv_in_ready),
      .in_op_i     (fdiv_op_e'(fdiv_in_uop.op)),
      .in_sew_i    (fdiv_in_uop.sew),
      .in_rm_i     (fdiv_in_uop.frm),
      .in_vs1_i    (fdiv_in_vs1),
      .in_vs2_i    (fdiv_in_vs2),
      .in_active_i (fdiv_in_active),
      .in_tag_i    (fdiv_in_tag),
      .out_valid_o (fdiv_out_valid),
      .out_soon_o  (fdiv_out_soon),
      .out_ready_i (fdiv_wr_go_i),
      .out_result_o(fdiv_out_result),
      .out_fflags_o(fdiv_out_fflags),
      .out_tag_o   (fdiv_out_tag)
  );

  logic unused_fdiv_uop;
  assign unused_fdiv_uop = ^{fdiv_in_uop, fdiv_out_tag.writes, fdiv_out_tag.sew,
                             fdiv_out_tag.active, fdiv_out_tag.red};

  assign fdiv_wr_valid_o = fdiv_out_valid;
  assign fdiv_wr_soon_o = fdiv_out_soon;
  assign fdiv_wr = unit_result(fdiv_out_tag, fdiv_out_result, fdiv_out_fflags, 1'b0);

  // Progress and completion per unit; a mask-producing micro-op reports its flags
  // with last low, because ev_perm writes the mask and reports the instruction done
  ev_lane_report u_fma_report (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_valid_i  (prog_rd_valid[LU_FMA]),
      .rd_id_i     (prog_rd_id),
      .rd_count_i  (prog_rd_count),
      .wr_valid_i  (unit_wr_valid[LU_FMA]),
      .done_valid_i(unit_wr_valid[LU_FMA]),
      .result_i    (unit_wr[LU_FMA]),
      .prog        (fma_prog),
      .done        (fma_done)
  );

  ev_lane_report u_ialu_report (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_valid_i  (prog_rd_valid[LU_IALU]),
      .rd_id_i     (prog_rd_id),
      .rd_count_i  (prog_rd_count),
      .wr_valid_i  (unit_wr_valid[LU_IALU]),
      .done_valid_i(ialu_lane_valid),
      .result_i    (unit_wr[LU_IALU]),
      .prog        (ialu_prog),
      .done        (ialu_done)
  );

  ev_lane_report u_cvt_report (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_valid_i  (prog_rd_valid[LU_CVT]),
      .rd_id_i     (prog_rd_id),
      .rd_count_i  (prog_rd_count),
      .wr_valid_i  (unit_wr_valid[LU_CVT]),
      .done_valid_i(cvt_lane_valid),
      .result_i    (unit_wr[LU_CVT]),
      .prog        (cvt_prog),
      .done        (cvt_done)
  );

  ev_lane_report u_fdiv_report (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_valid_i  (prog_rd_valid[LU_FDIV]),
      .rd_id_i     (prog_rd_id),
      .rd_count_i  (prog_rd_count),
      .wr_valid_i  (fdiv_wr_go_i),
      .done_valid_i(fdiv_wr_go_i),
      .result_i    (fdiv_wr),
      .prog        (fdiv_prog),
      .done        (fdiv_done)
  );

  // Mask bits of compares, vmadc and vmsbc to ev_perm, this lane's slots in place
  ev_lane_mask_out #(
      .LANE(LANE)
  ) u_ialu_mask (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(ialu_lane_valid & ~ialu_out_tag.writes),
      .tag_i  (ialu_out_tag),
      .bits_i (ialu_out_mask),
      .mask   (ialu_mask)
  );

  ev_lane_mask_out #(
      .LANE(LANE)
  ) u_cvt_mask (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(cvt_lane_valid & ~cvt_out_tag.writes),
      .tag_i  (cvt_out_tag),
      .bits_i (cvt_out_mask),
      .mask   (cvt_mask)
  );

endmodule
