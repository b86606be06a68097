// Lane fused multiply-add over one FP64, two FP32 or four FP16 slices in five
// stages. The Booth product stays in carry-save form and meets the aligned
// addend as three operands, A + B - C. A three-operand leading-one prediction
// runs beside the adder, so the sum is normalized by one shift and the
// prediction's one-column error is corrected in the rounding stage.
module ev_fma
  import ev_pkg::*;
  import ev_fma_pkg::*;
#(
    parameter type tag_t = logic
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               in_valid_i,
    input  fp_fmt_e                            in_fmt_i,
    input  logic                               in_a_narrow_i,
    input  logic                               in_b_narrow_i,
    input  logic                               in_c_narrow_i,
    input  logic    [LANE_W-1:0]               in_a_i,
    input  logic    [LANE_W-1:0]               in_b_i,
    input  logic    [LANE_W-1:0]               in_c_i,
    input  logic                               in_b_one_i,
    input  logic                               in_mul_only_i,
    input  logic                               in_neg_prod_i,
    input  logic                               in_neg_addend_i,
    input  logic    [       2:0]               in_rm_i,
    input  tag_t                               in_tag_i,
    output logic                               out_valid_o,
    output logic    [LANE_W-1:0]               out_result_o,
    output logic    [       3:0][FFLAGS_W-1:0] out_fflags_o,
    output tag_t                               out_tag_o
);

  // Valid pipeline
  logic [4:0] valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[3:0], in_valid_i};
    end
  end

  // Halves, joined at the stage-3 flip-flops
  fp_fmt_e                     fmt_q3;
  logic       [           2:0] rm_q3;
  tag_t                        tag_q3;
  logic       [   FRAME_W-1:0] prod_sum_q3;
  logic       [   FRAME_W-1:0] prod_carry_q3;
  logic       [   FRAME_W-1:0] addend_q3;
  fma_slice_t [MAX_SLICES-1:0] slice_q3;

  ev_fma_front #(
      .tag_t(tag_t)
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
      .out_fmt_o      (fmt_q3),
      .out_rm_o       (rm_q3),
      .out_tag_o      (tag_q3),
      .out_sum_o      (prod_sum_q3),
      .out_carry_o    (prod_carry_q3),
      .out_addend_o   (addend_q3),
      .out_slice_o    (slice_q3)
  );

  ev_fma_back #(
      .tag_t(tag_t)
  ) u_back (
      .clk_i       (clk_i),
      .in_fmt_i    (fmt_q3),
      .in_rm_i     (rm_q3),
      .in_tag_i    (tag_q3),
      .in_sum_i    (prod_sum_q3),
      .in_carry_i  (prod_carry_q3),
      .in_addend_i (addend_q3),
      .in_slice_i  (slice_q3),
      .out_result_o(out_result_o),
      .out_fflags_o(out_fflags_o),
      .out_tag_o   (out_tag_o)
  );

  assign out_valid_o = valid_q[4];

endmodule
