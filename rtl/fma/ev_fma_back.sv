// Back half of ev_fma, stages 3 to 5: the three-operand add with its
// leading-one prediction, one normalization shift, then correction, rounding
// and packing. It takes the front half's stage-3 flip-flops and ends in the
// unit's output flip-flops.
module ev_fma_back
  import ev_pkg::*;
  import ev_fma_pkg::*;
#(
    parameter type tag_t = logic
) (
    input  logic                                      clk_i,
    input  fp_fmt_e                                   in_fmt_i,
    input  logic       [           2:0]               in_rm_i,
    input  tag_t                                      in_tag_i,
    input  logic       [   FRAME_W-1:0]               in_sum_i,
    input  logic       [   FRAME_W-1:0]               in_carry_i,
    input  logic       [   FRAME_W-1:0]               in_addend_i,
    input  fma_slice_t [MAX_SLICES-1:0]               in_slice_i,
    output logic       [    LANE_W-1:0]               out_result_o,
    output logic       [           3:0][FFLAGS_W-1:0] out_fflags_o,
    output tag_t                                      out_tag_o
);

  // Carry-tree levels done in stage 3, the rest in stage 4
  localparam int unsigned ADD_SPLIT = 4;

  // Stage 3: three operands, LOP pre-encoding, adder start
  logic [MAX_SLICES-1:0] sub_s3;
  logic [FRAME_W-1:0] lop_a;
  logic [FRAME_W-1:0] lop_b;
  logic [FRAME_W-1:0] lop_c;
  logic [FRAME_W-1:0] add_half;
  logic [FRAME_W-1:0] add_gen;
  logic [FRAME_W-1:0] add_prop;
  logic [FRAME_W-1:0] add_stop;
  logic [FRAME_W-1:0] seg_lsb;
  logic [FRAME_W-1:0] lop_pos;
  logic [FRAME_W-1:0] lop_neg;
  logic [FRAME_W-1:0] lop_plus;
  logic [FRAME_W-1:0] lop_minus;

  always_comb begin
    for (int unsigned k = 0; k < MAX_SLICES; k++) sub_s3[k] = in_slice_i[k].sub;
    seg_lsb = '0;
    for (int unsigned f = 0; f < NUM_FMTS; f++) begin
      if (in_fmt_i == fp_fmt_e'(f)) seg_lsb = region_lsb_mask(f);
    end
  end

  ev_fma_add3 #(
      .FIRST_LEVELS(ADD_SPLIT)
  ) u_add3 (
      .fmt_i   (in_fmt_i),
      .sum_i   (in_sum_i),
      .carry_i (in_carry_i),
      .addend_i(in_addend_i),
      .sub_i   (sub_s3),
      .lop_a_o (lop_a),
      .lop_b_o (lop_b),
      .lop_c_o (lop_c),
      .half_o  (add_half),
      .gen_o   (add_gen),
      .prop_o  (add_prop),
      .stop_o  (add_stop)
  );

  ev_lop3 #(
      .WIDTH(FRAME_W)
  ) u_lop (
      .a_i      (lop_a),
      .b_i      (lop_b),
      .c_i      (lop_c),
      .seg_lsb_i(seg_lsb),
      .pos_o    (lop_pos),
      .neg_o    (lop_neg),
      .plus_o   (lop_plus),
      .minus_o  (lop_minus)
  );

  fp_fmt_e                     fmt_q4;
  logic       [           2:0] rm_q4;
  tag_t                        tag_q4;
  logic       [   FRAME_W-1:0] add_half_q4;
  logic       [   FRAME_W-1:0] add_gen_q4;
  logic       [   FRAME_W-1:0] add_prop_q4;
  logic       [   FRAME_W-1:0] add_stop_q4;
  logic       [   FRAME_W-1:0] lop_pos_q4;
  logic       [   FRAME_W-1:0] lop_neg_q4;
  logic       [   FRAME_W-1:0] lop_plus_q4;
  logic       [   FRAME_W-1:0] lop_minus_q4;
  fma_slice_t [MAX_SLICES-1:0] slice_q4;

  always_ff @(posedge clk_i) begin
    fmt_q4       <= in_fmt_i;
    rm_q4        <= in_rm_i;
    tag_q4       <= in_tag_i;
    add_half_q4  <= add_half;
    add_gen_q4   <= add_gen;
    add_prop_q4  <= add_prop;
    add_stop_q4  <= add_stop;
    lop_pos_q4   <= lop_pos;
    lop_neg_q4   <= lop_neg;
    lop_plus_q4  <= lop_plus;
    lop_minus_q4 <= lop_minus;
    slice_q4     <= in_slice_i;
  end

  // Stage 4: finish add, count, shift once
  logic [MAX_SLICES-1:0] sub_s4;
  logic [FRAME_W-1:0] mag;
  logic [MAX_SLICES-1:0] mag_neg;
  logic [MAX_SLICES-1:0] mag_zero;
  logic [MAX_SLICES-1:0][CNT_W-1:0] lead_count;
  logic [MAX_SLICES-1:0] lead_corr;
  logic [FRAME_W-1:0] norm_frame;
  logic [MAX_SLICES-1:0] norm_corr;
  logic [MAX_SLICES-1:0][EXP_W-1:0] norm_exp;

  always_comb begin
    for (int unsigned k = 0; k < MAX_SLICES; k++) sub_s4[k] = slice_q4[k].sub;
  end

  ev_fma_add4 #(
      .FIRST_LEVELS(ADD_SPLIT)
  ) u_add4 (
      .fmt_i (fmt_q4),
      .half_i(add_half_q4),
      .gen_i (add_gen_q4),
      .prop_i(add_prop_q4),
      .stop_i(add_stop_q4),
      .sub_i (sub_s4),
      .mag_o (mag),
      .neg_o (mag_neg),
      .zero_o(mag_zero)
  );

  ev_fma_lead u_lead (
      .fmt_i  (fmt_q4),
      .pos_i  (lop_pos_q4),
      .neg_i  (lop_neg_q4),
      .plus_i (lop_plus_q4),
      .minus_i(lop_minus_q4),
      .sign_i (mag_neg),
      .count_o(lead_count),
      .corr_o (lead_corr)
  );

  ev_fma_norm u_norm (
      .fmt_i  (fmt_q4),
      .mag_i  (mag),
      .count_i(lead_count),
      .corr_i (lead_corr),
      .slice_i(slice_q4),
      .frame_o(norm_frame),
      .corr_o (norm_corr),
      .exp_o  (norm_exp)
  );

  fp_fmt_e                                fmt_q5;
  logic       [           2:0]            rm_q5;
  tag_t                                   tag_q5;
  logic       [   FRAME_W-1:0]            norm_frame_q5;
  logic       [MAX_SLICES-1:0]            norm_corr_q5;
  logic       [MAX_SLICES-1:0][EXP_W-1:0] norm_exp_q5;
  logic       [MAX_SLICES-1:0]            mag_neg_q5;
  logic       [MAX_SLICES-1:0]            mag_zero_q5;
  fma_slice_t [MAX_SLICES-1:0]            slice_q5;

  always_ff @(posedge clk_i) begin
    fmt_q5        <= fmt_q4;
    rm_q5         <= rm_q4;
    tag_q5        <= tag_q4;
    norm_frame_q5 <= norm_frame;
    norm_corr_q5  <= norm_corr;
    norm_exp_q5   <= norm_exp;
    mag_neg_q5    <= mag_neg;
    mag_zero_q5   <= mag_zero;
    slice_q5      <= slice_q4;
  end

  // Stage 5: correct, round, pack
  logic [LANE_W-1:0] result;
  logic [MAX_SLICES-1:0][FFLAGS_W-1:0] fflags;

  ev_fma_round u_round (
      .fmt_i   (fmt_q5),
      .rm_i    (rm_q5),
      .frame_i (norm_frame_q5),
      .corr_i  (norm_corr_q5),
      .exp_i   (norm_exp_q5),
      .neg_i   (mag_neg_q5),
      .zero_i  (mag_zero_q5),
      .slice_i (slice_q5),
      .result_o(result),
      .fflags_o(fflags)
  );

  always_ff @(posedge clk_i) begin
    out_result_o <= result;
    out_fflags_o <= fflags;
    out_tag_o    <= tag_q5;
  end

endmodule
