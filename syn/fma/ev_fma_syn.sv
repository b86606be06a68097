// ev_fma with the lane's tag, for synthesis of the unit alone
module ev_fma_syn
  import ev_pkg::*;
  import ev_fma_pkg::*;
  import ev_lane_pkg::fma_tag_t;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                in_valid_i,
    input  fp_fmt_e                             in_fmt_i,
    input  logic                                in_a_narrow_i,
    input  logic                                in_b_narrow_i,
    input  logic                                in_c_narrow_i,
    input  logic     [LANE_W-1:0]               in_a_i,
    input  logic     [LANE_W-1:0]               in_b_i,
    input  logic     [LANE_W-1:0]               in_c_i,
    input  logic                                in_b_one_i,
    input  logic                                in_mul_only_i,
    input  logic                                in_neg_prod_i,
    input  logic                                in_neg_addend_i,
    input  logic     [       2:0]               in_rm_i,
    input  fma_tag_t                            in_tag_i,
    output logic                                out_valid_o,
    output logic     [LANE_W-1:0]               out_result_o,
    output logic     [       3:0][FFLAGS_W-1:0] out_fflags_o,
    output fma_tag_t                            out_tag_o
);

  ev_fma #(
      .tag_t(fma_tag_t)
  ) u_fma (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (in_valid_i),
      .in_fmt_i       (in_fmt_i),
      .in_a_narrow_i  (in_a_narrow_i),
      .in_b_narrow_i  (in_b_narrow_i),
      .in_c_narrow_i  (in_c_narrow_i),
      .in_a_i         (in_a_i),
      .in_b_i         (in_b_i),
      .in_c_i         (in_c_i),
      .in_b_one_i     (in_b_one_i),
      .in_mul_only_i  (in_mul_only_i),
      .in_neg_prod_i  (in_neg_prod_i),
      .in_neg_addend_i(in_neg_addend_i),
      .in_rm_i        (in_rm_i),
      .in_tag_i       (in_tag_i),
      .out_valid_o    (out_valid_o),
      .out_result_o   (out_result_o),
      .out_fflags_o   (out_fflags_o),
      .out_tag_o      (out_tag_o)
  );

endmodule
