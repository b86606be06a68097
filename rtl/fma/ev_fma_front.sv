// Front half of ev_fma, stages 1 and 2: operands unpacked and Booth-encoded,
// exponents compared, then the partial products reduced to carry-save form
// beside the aligned addend. Every output is a stage-3 flip-flop, so the
// half can be laid out as a block of its own.
module ev_fma_front
  import ev_pkg::*;
  import ev_fma_pkg::*;
#(
    parameter type tag_t = logic
) (
    input  logic                        clk_i,
    input  fp_fmt_e                     in_fmt_i,
    input  logic                        in_a_narrow_i,
    input  logic                        in_b_narrow_i,
    input  logic                        in_c_narrow_i,
    input  logic       [    LANE_W-1:0] in_a_i,
    input  logic       [    LANE_W-1:0] in_b_i,
    input  logic       [    LANE_W-1:0] in_c_i,
    input  logic                        in_b_one_i,
    input  logic                        in_mul_only_i,
    input  logic                        in_neg_prod_i,
    input  logic                        in_neg_addend_i,
    input  logic       [           2:0] in_rm_i,
    input  tag_t                        in_tag_i,
    output fp_fmt_e                     out_fmt_o,
    output logic       [           2:0] out_rm_o,
    output tag_t                        out_tag_o,
    output logic       [   FRAME_W-1:0] out_sum_o,
    output logic       [   FRAME_W-1:0] out_carry_o,
    output logic       [   FRAME_W-1:0] out_addend_o,
    output fma_slice_t [MAX_SLICES-1:0] out_slice_o
);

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

  always_ff @(posedge clk_i) begin
    out_fmt_o    <= fmt_q2;
    out_rm_o     <= rm_q2;
    out_tag_o    <= tag_q2;
    out_sum_o    <= prod_sum;
    out_carry_o  <= prod_carry;
    out_addend_o <= addend;
    out_slice_o  <= slice_q2;
  end

endmodule
