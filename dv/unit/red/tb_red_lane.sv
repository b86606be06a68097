// One lane's reduction engine with its own FMA, IALU and CVT; the lane's
// micro-ops are stood in for by random cycles in which the unit is taken
module tb_red_lane
  import ev_pkg::*;
  import ev_lane_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input int                 busy_pct,
          ev_red_lane_if.lane red
);

  logic req;
  red_unit_e unit;
  logic grant;
  logic [LANE_W-1:0] opnd_a;
  logic [LANE_W-1:0] opnd_c;
  logic [LANE_BYTES-1:0] both;
  vsew_e esize;
  fp_fmt_e fmt;
  ialu_op_e ialu_op;
  cvt_op_e cvt_op;
  logic [2:0] frm;
  logic fma_valid;
  logic [LANE_W-1:0] fma_result;
  logic [FMA_SLOTS-1:0][FFLAGS_W-1:0] fma_fflags;
  logic ialu_valid;
  logic [LANE_W-1:0] ialu_result;
  logic cvt_valid;
  logic [LANE_W-1:0] cvt_result;
  logic [FFLAGS_W-1:0] cvt_fflags;
  logic taken;

  always_ff @(posedge clk_i) taken <= $urandom_range(99) < busy_pct;

  assign grant = !taken;

  ev_lane_red u_engine (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .red          (red),
      .req_valid_o  (req),
      .req_unit_o   (unit),
      .req_grant_i  (grant),
      .req_a_o      (opnd_a),
      .req_c_o      (opnd_c),
      .req_both_o   (both),
      .req_esize_o  (esize),
      .req_fmt_o    (fmt),
      .req_ialu_op_o(ialu_op),
      .req_cvt_op_o (cvt_op),
      .req_frm_o    (frm),
      .fma_valid_i  (fma_valid),
      .fma_result_i (fma_result),
      .fma_fflags_i (fma_fflags),
      .ialu_valid_i (ialu_valid),
      .ialu_result_i(ialu_result),
      .cvt_valid_i  (cvt_valid),
      .cvt_result_i (cvt_result),
      .cvt_fflags_i (cvt_fflags)
  );

  // Unit input flops, loaded only by the engine here
  logic fma_go;
  logic ialu_go;
  logic cvt_go;
  logic fma_in_valid;
  logic ialu_in_valid;
  logic cvt_in_valid;
  logic [LANE_W-1:0] in_a;
  logic [LANE_W-1:0] in_c;
  logic [LANE_BYTES-1:0] in_both;
  vsew_e in_esize;
  fp_fmt_e in_fmt;
  ialu_op_e in_ialu_op;
  cvt_op_e in_cvt_op;
  logic [2:0] in_frm;

  assign fma_go  = req && grant && unit == RU_FMA;
  assign ialu_go = req && grant && unit == RU_IALU;
  assign cvt_go  = req && grant && unit == RU_CVT;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fma_in_valid  <= 1'b0;
      ialu_in_valid <= 1'b0;
      cvt_in_valid  <= 1'b0;
    end else begin
      fma_in_valid  <= fma_go;
      ialu_in_valid <= ialu_go;
      cvt_in_valid  <= cvt_go;
    end
    in_a <= opnd_a;
    in_c <= opnd_c;
    in_both <= both;
    in_esize <= esize;
    in_fmt <= fmt;
    in_ialu_op <= ialu_op;
    in_cvt_op <= cvt_op;
    in_frm <= frm;
  end

  logic fma_tag;
  logic ialu_tag;
  logic cvt_tag;
  logic [LANE_BYTES-1:0] ialu_mask;
  logic ialu_vxsat;
  logic [LANE_BYTES-1:0] cvt_mask;

  ev_fma u_fma (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (fma_in_valid),
      .in_fmt_i       (in_fmt),
      .in_a_narrow_i  (1'b0),
      .in_b_narrow_i  (1'b0),
      .in_c_narrow_i  (1'b0),
      .in_a_i         (in_a),
      .in_b_i         (in_c),
      .in_c_i         (in_c),
      .in_b_one_i     (1'b1),
      .in_mul_only_i  (1'b0),
      .in_neg_prod_i  (1'b0),
      .in_neg_addend_i(1'b0),
      .in_rm_i        (in_frm),
      .in_tag_i       (1'b0),
      .out_valid_o    (fma_valid),
      .out_result_o   (fma_result),
      .out_fflags_o   (fma_fflags),
      .out_tag_o      (fma_tag)
  );

  ev_ialu u_ialu (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (ialu_in_valid),
      .in_op_i      (in_ialu_op),
      .in_sew_i     (in_esize),
      .in_widen_i   (1'b0),
      .in_vs2_wide_i(1'b0),
      .in_narrow_i  (1'b0),
      .in_ext_i     (2'd0),
      .in_vm_i      (1'b1),
      .in_vxrm_i    (2'd0),
      .in_vs1_i     (in_c),
      .in_vs2_i     ({LANE_W'(0), in_a}),
      .in_vd_i      ('0),
      .in_active_i  ('1),
      .in_v0_i      ('0),
      .in_tag_i     (1'b0),
      .out_valid_o  (ialu_valid),
      .out_result_o (ialu_result),
      .out_mask_o   (ialu_mask),
      .out_vxsat_o  (ialu_vxsat),
      .out_tag_o    (ialu_tag)
  );

  ev_cvt u_cvt (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (cvt_in_valid),
      .in_op_i      (in_cvt_op),
      .in_sew_i     (in_esize),
      .in_widen_i   (1'b0),
      .in_vs2_wide_i(1'b0),
      .in_narrow_i  (1'b0),
      .in_rm_i      (in_frm),
      .in_vs1_i     (in_c),
      .in_vs2_i     ({LANE_W'(0), in_a}),
      .in_vd_i      ('0),
      .in_active_i  (in_both),
      .in_v0_i      ('0),
      .in_tag_i     (1'b0),
      .out_valid_o  (cvt_valid),
      .out_result_o (cvt_result),
      .out_mask_o   (cvt_mask),
      .out_fflags_o (cvt_fflags),
      .out_tag_o    (cvt_tag)
  );

  logic unused;
  assign unused = ^{fma_tag, ialu_tag, cvt_tag, ialu_mask, ialu_vxsat, cvt_mask};

endmodule
