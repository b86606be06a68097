// ev_fma_front with the lane's tag, for layout on its own and as a macro of the lane
module ev_fma_front_lane
  import ev_pkg::*;
  import ev_fma_pkg::*;
(
    input  logic                                   clk_i,
    input  fp_fmt_e                                in_fmt_i,
    input  logic                                   in_a_narrow_i,
    input  logic                                   in_b_narrow_i,
    input  logic                                   in_c_narrow_i,
    input  logic                  [    LANE_W-1:0] in_a_i,
    input  logic                  [    LANE_W-1:0] in_b_i,
    input  logic                  [    LANE_W-1:0] in_c_i,
    input  logic                                   in_b_one_i,
    input  logic                                   in_mul_only_i,
    input  logic                                   in_neg_prod_i,
    input  logic                                   in_neg_addend_i,
    input  logic                  [           2:0] in_rm_i,
    input  ev_lane_pkg::fma_tag_t                  in_tag_i,
    output fp_fmt_e                                out_fmt_o,
    output logic                  [           2:0] out_rm_o,
    output ev_lane_pkg::fma_tag_t                  out_tag_o,
    output logic                  [   FRAME_W-1:0] out_sum_o,
    output logic                  [   FRAME_W-1:0] out_carry_o,
    output logic                  [   FRAME_W-1:0] out_addend_o,
    output fma_slice_t            [MAX_SLICES-1:0] out_slice_o
);

  ev_fma_front #(
      .tag_t(ev_lane_pkg::fma_tag_t)
  ) u_front (
      .clk_i          (clk_i),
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
      .out_fmt_o      (out_fmt_o),
      .out_rm_o       (out_rm_o),
      .out_tag_o      (out_tag_o),
      .out_sum_o      (out_sum_o),
      .out_carry_o    (out_carry_o),
      .out_addend_o   (out_addend_o),
      .out_slice_o    (out_slice_o)
  );

endmodule
