// ev_cvt with the lane's tag, for synthesis of the unit alone
module ev_cvt_syn
  import ev_pkg::*;
  import ev_cvt_pkg::*;
  import ev_lane_pkg::unit_tag_t;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       in_valid_i,
    input  cvt_op_e                    in_op_i,
    input  vsew_e                      in_sew_i,
    input  logic                       in_widen_i,
    input  logic                       in_vs2_wide_i,
    input  logic                       in_narrow_i,
    input  logic      [           2:0] in_rm_i,
    input  logic      [    LANE_W-1:0] in_vs1_i,
    input  logic      [  2*LANE_W-1:0] in_vs2_i,
    input  logic      [    LANE_W-1:0] in_vd_i,
    input  logic      [LANE_BYTES-1:0] in_active_i,
    input  logic      [LANE_BYTES-1:0] in_v0_i,
    input  unit_tag_t                  in_tag_i,
    output logic                       out_valid_o,
    output logic      [    LANE_W-1:0] out_result_o,
    output logic      [LANE_BYTES-1:0] out_mask_o,
    output logic      [  FFLAGS_W-1:0] out_fflags_o,
    output unit_tag_t                  out_tag_o
);

  ev_cvt #(
      .tag_t(unit_tag_t)
  ) u_cvt (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (in_valid_i),
      .in_op_i      (in_op_i),
      .in_sew_i     (in_sew_i),
      .in_widen_i   (in_widen_i),
      .in_vs2_wide_i(in_vs2_wide_i),
      .in_narrow_i  (in_narrow_i),
      .in_rm_i      (in_rm_i),
      .in_vs1_i     (in_vs1_i),
      .in_vs2_i     (in_vs2_i),
      .in_vd_i      (in_vd_i),
      .in_active_i  (in_active_i),
      .in_v0_i      (in_v0_i),
      .in_tag_i     (in_tag_i),
      .out_valid_o  (out_valid_o),
      .out_result_o (out_result_o),
      .out_mask_o   (out_mask_o),
      .out_fflags_o (out_fflags_o),
      .out_tag_o    (out_tag_o)
  );

endmodule
