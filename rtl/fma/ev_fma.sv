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

  // Carry-tree levels done in stage 3, the rest in stage 4
  localparam int unsigned ADD_SPLIT = 4;

  // Valid pipeline
  logic [4:0] valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[3:0], in_valid_i};
    end
  end

  // Stage 1: unpack, Booth encode, compare exponents
  fma_opnd_t [MAX_SLICES-1:0] opnd_a;
  fma_opnd_t [MAX_SLICES-1:0] opnd_b_raw;
  fma_opnd_t [MAX_SLICES-1:0] opnd_b;
  fma_opnd_t [MAX_SLICES-1:0] opnd_c;

  ev_fma_unpack #(
      .NORM_NARROW(1'b0)
  ) u_unpack_a (
      .fmt_i   (in_fmt_i),
      .narrow_i(in_a_narrow_i),
      .word_i  (in_a_i),
      .opnd_o  (opnd_a)
  );

  ev_fma_unpack #(
      .NORM_NARROW(1'b0)
  ) u_unpack_b (
      .fmt_i   (in_fmt_i),
      .narrow_i(in_b_narrow_i),
      .word_i  (in_b_i),
      .opnd_o  (opnd_b_raw)
  );

  ev_fma_unpack #(
      .NORM_NARROW(1'b1)
  ) u_unpack_c (
      .fmt_i   (in_fmt_i),
      .narrow_i(in_c_narrow_i),
      .word_i  (in_c_i),
      .opnd_o  (opnd_c)
  );

  // b = 1.0 for additions
  always_comb begin
    opnd_b = opnd_b_raw;
    if (in_b_one_i) begin
      for (int unsigned k = 0; k < MAX_SLICES; k++) begin
        opnd_b[k]     = '0;
        opnd_b[k].man = MAN_W'(1) << (fmt_prec(2) - 1);
        for (int unsigned f = 0; f < NUM_FMTS; f++) begin
          if (in_fmt_i == fp_fmt_e'(f)) opnd_b[k].man = MAN_W'(1) << (fmt_prec(f) - 1);
        end
      end
    end
  end

  logic [BOOTH_ROWS-1:0] booth_neg;
  logic [BOOTH_ROWS-1:0] booth_one;
  logic [BOOTH_ROWS-1:0] booth_two;

  ev_fma_booth u_booth (
      .fmt_i(in_fmt_i),
      .b_i  (opnd_b),
      .neg_o(booth_neg),
      .one_o(booth_one),
      .two_o(booth_two)
  );

  logic [MAX_SLICES-1:0][AMT_W-1:0] align_shift;
  fma_slice_t [MAX_SLICES-1:0] slice_s1;

  ev_fma_expo u_expo (
      .fmt_i       (in_fmt_i),
      .a_i         (opnd_a),
      .b_i         (opnd_b),
      .c_i         (opnd_c),
      .mul_only_i  (in_mul_only_i),
      .neg_prod_i  (in_neg_prod_i),
      .neg_addend_i(in_neg_addend_i),
      .shift_o     (align_shift),
      .slice_o     (slice_s1)
  );

  // Mantissas packed by slot
  logic [NUM_FMTS-1:0][LANE_W-1:0] man_a_fmt;
  logic [NUM_FMTS-1:0][LANE_W-1:0] man_c_fmt;
  logic [LANE_W-1:0] man_a_s1;
  logic [LANE_W-1:0] man_c_s1;

  for (genvar f = 0; f < NUM_FMTS; f++) begin : g_pack
    always_comb begin
      man_a_fmt[f] = '0;
      man_c_fmt[f] = '0;
      for (int unsigned k = 0; k < fmt_slices(f); k++) begin
        man_a_fmt[f][k*fmt_slot_w(f)+:fmt_prec(f)] = opnd_a[k].man[fmt_prec(f)-1:0];
        man_c_fmt[f][k*fmt_slot_w(f)+:fmt_prec(f)] = opnd_c[k].man[fmt_prec(f)-1:0];
      end
    end
  end

  always_comb begin
    man_a_s1 = '0;
    man_c_s1 = '0;
    for (int unsigned f = 0; f < NUM_FMTS; f++) begin
      if (in_fmt_i == fp_fmt_e'(f)) begin
        man_a_s1 = man_a_fmt[f];
        man_c_s1 = in_mul_only_i ? '0 : man_c_fmt[f];
      end
    end
  end

  fp_fmt_e                                fmt_q2;
  logic       [           2:0]            rm_q2;
  tag_t                                   tag_q2;
  logic       [BOOTH_ROWS-1:0]            booth_neg_q2;
  logic       [BOOTH_ROWS-1:0]            booth_one_q2;
  logic       [BOOTH_ROWS-1:0]            booth_two_q2;
  logic       [    LANE_W-1:0]            man_a_q2;
  logic       [    LANE_W-1:0]            man_c_q2;
  logic       [MAX_SLICES-1:0][AMT_W-1:0] align_shift_q2;
  fma_slice_t [MAX_SLICES-1:0]            slice_q2;

  always_ff @(posedge clk_i) begin
    fmt_q2         <= in_fmt_i;
    rm_q2          <= in_rm_i;
    tag_q2         <= in_tag_i;
    booth_neg_q2   <= booth_neg;
    booth_one_q2   <= booth_one;
    booth_two_q2   <= booth_two;
    man_a_q2       <= man_a_s1;
    man_c_q2       <= man_c_s1;
    align_shift_q2 <= align_shift;
    slice_q2       <= slice_s1;
  end

  // Stage 2: reduce partial products, align addend
  logic [FRAME_W-1:0] prod_sum;
  logic [FRAME_W-1:0] prod_carry;
  logic [FRAME_W-1:0] addend;

  ev_fma_mul u_mul (
      .fmt_i  (fmt_q2),
      .neg_i  (booth_neg_q2),
      .one_i  (booth_one_q2),
      .two_i  (booth_two_q2),
      .man_i  (man_a_q2),
      .sum_o  (prod_sum),
      .carry_o(prod_carry)
  );

  ev_fma_align u_align (
      .fmt_i   (fmt_q2),
      .man_i   (man_c_q2),
      .shift_i (align_shift_q2),
      .addend_o(addend)
  );

  fp_fmt_e                     fmt_q3;
  logic       [           2:0] rm_q3;
  tag_t                        tag_q3;
  logic       [   FRAME_W-1:0] prod_sum_q3;
  logic       [   FRAME_W-1:0] prod_carry_q3;
  logic       [   FRAME_W-1:0] addend_q3;
  fma_slice_t [MAX_SLICES-1:0] slice_q3;

  always_ff @(posedge clk_i) begin
    fmt_q3        <= fmt_q2;
    rm_q3         <= rm_q2;
    tag_q3        <= tag_q2;
    prod_sum_q3   <= prod_sum;
    prod_carry_q3 <= prod_carry;
    addend_q3     <= addend;
    slice_q3      <= slice_q2;
  end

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
    for (int unsigned k = 0; k < MAX_SLICES; k++) sub_s3[k] = slice_q3[k].sub;
    seg_lsb = '0;
    for (int unsigned f = 0; f < NUM_FMTS; f++) begin
      if (fmt_q3 == fp_fmt_e'(f)) seg_lsb = region_lsb_mask(f);
    end
  end

  ev_fma_add3 #(
      .FIRST_LEVELS(ADD_SPLIT)
  ) u_add3 (
      .fmt_i   (fmt_q3),
      .sum_i   (prod_sum_q3),
      .carry_i (prod_carry_q3),
      .addend_i(addend_q3),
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
    fmt_q4       <= fmt_q3;
    rm_q4        <= rm_q3;
    tag_q4       <= tag_q3;
    add_half_q4  <= add_half;
    add_gen_q4   <= add_gen;
    add_prop_q4  <= add_prop;
    add_stop_q4  <= add_stop;
    lop_pos_q4   <= lop_pos;
    lop_neg_q4   <= lop_neg;
    lop_plus_q4  <= lop_plus;
    lop_minus_q4 <= lop_minus;
    slice_q4     <= slice_q3;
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

  assign out_valid_o = valid_q[4];

endmodule
