// FP side of an ev_fdiv slice. It classifies the operands and answers the
// special cases at once, prepares the significands for the recurrence and, once
// the quotient or root is complete, normalizes it, denormalizes it below the
// normal range and rounds it.
module ev_fdiv_fp
  import ev_pkg::*;
  import ev_fdiv_pkg::*;
#(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned PREC = 53,
    parameter int unsigned GROUP_W = 88
) (
    input  logic                 clk_i,
    input  logic                 prep_i,
    input  logic                 norm_i,
    input  logic                 shift_i,
    input  logic                 op_div_i,
    input  logic                 op_sqrt_i,
    input  logic                 op_rec_i,
    input  vsew_e                sew_i,
    input  logic  [         2:0] rm_i,
    input  logic  [   WIDTH-1:0] x_i,
    input  logic  [   WIDTH-1:0] y_i,
    input  logic  [   WIDTH-1:0] quot_i,
    input  logic                 rem_nz_i,
    output logic                 early_o,
    output logic  [ GROUP_W-1:0] rem_o,
    output logic  [ GROUP_W-1:0] divisor_o,
    output logic  [ GROUP_W-1:0] root_o,
    output logic  [ GROUP_W-1:0] root_minus_o,
    output logic  [   WIDTH-1:0] result_o,
    output logic  [FFLAGS_W-1:0] fflags_o
);

  localparam int unsigned SHIFT_W = $clog2(WIDTH);
  localparam int unsigned SIG_W = PREC + 1;
  localparam int unsigned SIG_IDX_W = $clog2(SIG_W);
  // Leading quotient bit of FP32 and FP64, tied off where the slice lacks the format
  localparam int unsigned TOP_S = WIDTH >= 32 ? 25 : 0;
  localparam int unsigned TOP_D = WIDTH >= 64 ? 55 : 0;
  localparam logic [PREC-1:0] MANT_ONE = {1'b1, {(PREC - 1) {1'b0}}};

  typedef logic signed [EXP_W-1:0] exp_t;

  // Operands
  logic x_sign;
  logic x_zero;
  logic x_inf;
  logic x_nan;
  logic x_snan;
  exp_t x_exp;
  logic [PREC-1:0] x_mant;
  logic y_sign;
  logic y_zero;
  logic y_inf;
  logic y_nan;
  logic y_snan;
  exp_t y_exp;
  logic [PREC-1:0] y_mant;

  ev_fdiv_unpack #(
      .WIDTH(WIDTH),
      .PREC (PREC)
  ) u_unpack_x (
      .sew_i  (sew_i),
      .value_i(x_i),
      .sign_o (x_sign),
      .zero_o (x_zero),
      .inf_o  (x_inf),
      .nan_o  (x_nan),
      .snan_o (x_snan),
      .exp_o  (x_exp),
      .mant_o (x_mant)
  );

  ev_fdiv_unpack #(
      .WIDTH(WIDTH),
      .PREC (PREC)
  ) u_unpack_y (
      .sew_i  (sew_i),
      .value_i(y_i),
      .sign_o (y_sign),
      .zero_o (y_zero),
      .inf_o  (y_inf),
      .nan_o  (y_nan),
      .snan_o (y_snan),
      .exp_o  (y_exp),
      .mant_o (y_mant)
  );

  // Format constants
  exp_t bias;
  logic [SHIFT_W-1:0] guard_shift;
  logic [5:0] prec;

  assign bias = exp_t'(fmt_bias(sew_i));
  assign prec = 6'(fmt_prec(sew_i));
  assign guard_shift = SHIFT_W'(WIDTH - 2) - SHIFT_W'(prec);

  // Special operands
  logic div_nan;
  logic div_inf;
  logic div_zero;
  logic [FFLAGS_W-1:0] div_flags;
  logic sqrt_nan;
  logic [FFLAGS_W-1:0] sqrt_flags;

  always_comb begin
    div_nan = x_nan || y_nan || (x_inf && y_inf) || (x_zero && y_zero);
    div_inf = !div_nan && (x_inf || y_zero);
    div_zero = !div_nan && (x_zero || y_inf);
    div_flags = '0;
    div_flags[FLAG_NV] = x_snan || y_snan || (x_inf && y_inf) || (x_zero && y_zero);
    div_flags[FLAG_DZ] = !div_nan && !x_inf && y_zero;
    sqrt_nan = x_nan || (x_sign && !x_zero);
    sqrt_flags = '0;
    sqrt_flags[FLAG_NV] = x_snan || (x_sign && !x_zero && !x_nan);
  end

  // Recurrence loads
  logic [PREC-1:0] x_sig;
  logic [PREC-1:0] y_sig;
  logic [WIDTH-1:0] div_quot;
  logic root_odd;
  logic div_exact;
  logic root_exact;

  // Significands aligned to their own format
  always_comb begin
    x_sig = x_mant;
    y_sig = y_mant;
    div_quot = '0;
    case (sew_i)
      SEW_16: begin
        x_sig = x_mant >> (PREC - 11);
        y_sig = y_mant >> (PREC - 11);
        div_quot = WIDTH'(x_sig) << 3;
      end
      SEW_32: begin
        x_sig = x_mant >> (PREC >= 24 ? PREC - 24 : 0);
        y_sig = y_mant >> (PREC >= 24 ? PREC - 24 : 0);
        div_quot = WIDTH'(x_sig) << 2;
      end
      default: begin
        div_quot = WIDTH'(x_sig) << 3;
      end
    endcase
  end

  // The radicand exponent is made even by doubling the significand. The bias
  // is odd, so an even biased exponent is the odd case.
  assign root_odd   = !x_exp[0];
  assign div_exact  = y_mant == MANT_ONE;
  assign root_exact = !root_odd && x_mant == MANT_ONE;

  // Placement in the element group of g bits, with the unit weight at g - 4:
  // divisor y in [1, 2), dividend x / 8, radicand in [1/4, 1) less the
  // starting root of one
  logic [GROUP_W-1:0] x_wide;
  logic [GROUP_W-1:0] y_wide;
  logic [GROUP_W-1:0] divisor_place;
  logic [GROUP_W-1:0] dividend_place;
  logic [GROUP_W-1:0] radicand_even;
  logic [GROUP_W-1:0] radicand_place;
  logic [GROUP_W-1:0] group_ones;
  logic [GROUP_W-1:0] root_one;
  logic [GROUP_W-1:0] root_half;

  assign x_wide = GROUP_W'(x_sig);
  assign y_wide = GROUP_W'(y_sig);

  always_comb begin
    case (sew_i)
      SEW_16: begin
        divisor_place  = y_wide << 8;
        dividend_place = x_wide << 5;
        radicand_even  = x_wide << 6;
        group_ones     = GROUP_W'({22{1'b1}});
        root_one       = GROUP_W'(1) << 18;
      end
      SEW_32: begin
        divisor_place = y_wide << (PREC >= 24 ? 17 : 0);
        dividend_place = x_wide << (PREC >= 24 ? 14 : 0);
        radicand_even = x_wide << (PREC >= 24 ? 15 : 0);
        group_ones = GROUP_W'({44{1'b1}});
        root_one = GROUP_W'(1) << (PREC >= 24 ? 40 : 0);
      end
      default: begin
        divisor_place = y_wide << (PREC >= 53 ? 32 : 0);
        dividend_place = x_wide << (PREC >= 53 ? 29 : 0);
        radicand_even = x_wide << (PREC >= 53 ? 30 : 0);
        group_ones = '1;
        root_one = GROUP_W'(1) << (PREC >= 53 ? 84 : 0);
      end
    endcase
  end

  assign radicand_place = root_odd ? radicand_even << 1 : radicand_even;
  assign root_half = root_one >> 1;

  always_comb begin
    if (op_sqrt_i) begin
      early_o   = sqrt_nan || x_zero || x_inf || root_exact;
      rem_o     = root_exact ? '0 : radicand_place | (group_ones & ~(root_one - 1'b1));
      divisor_o = '0;
    end else begin
      early_o   = div_nan || div_inf || div_zero || div_exact;
      rem_o     = div_exact ? '0 : dividend_place;
      divisor_o = divisor_place;
    end
  end

  // Quotient and decrement, a direct result where there is one
  always_comb begin
    if (op_sqrt_i) begin
      root_o       = root_exact ? root_half : root_one;
      root_minus_o = '0;
    end else begin
      root_o       = div_exact ? GROUP_W'(div_quot) : '0;
      root_minus_o = group_ones;
    end
  end

  // Held from the prepare step
  logic special_q;
  logic special_nan_q;
  logic special_inf_q;
  logic [FFLAGS_W-1:0] special_flags_q;
  logic sign_q;
  exp_t lead_base_q;
  exp_t root_exp;

  assign root_exp = x_exp - bias - exp_t'(root_odd);

  always_ff @(posedge clk_i) begin
    if (prep_i) begin
      if (op_sqrt_i) begin
        special_q       <= sqrt_nan || x_zero || x_inf;
        special_nan_q   <= sqrt_nan;
        special_inf_q   <= x_inf;
        special_flags_q <= sqrt_flags;
        sign_q          <= x_sign;
        lead_base_q     <= root_exp >>> 1;
      end else begin
        special_q       <= div_nan || div_inf || div_zero;
        special_nan_q   <= div_nan;
        special_inf_q   <= div_inf;
        special_flags_q <= div_flags;
        sign_q          <= x_sign ^ y_sign;
        lead_base_q     <= x_exp - y_exp;
      end
    end
  end

  // Normalize: the quotient has its leading one at 2n - 1 or 2n - 2, the
  // root at 2s - 1
  logic [WIDTH-1:0] norm_mant;
  logic quot_top;
  exp_t lead;
  exp_t denorm_dist;
  logic [SHIFT_W-1:0] frame_shift;

  always_comb begin
    quot_top  = 1'b1;
    norm_mant = quot_i;
    case (sew_i)
      SEW_16: begin
        quot_top  = quot_i[13];
        norm_mant = quot_i << (op_sqrt_i ? WIDTH - 12 : WIDTH - 14);
      end
      SEW_32: begin
        quot_top  = quot_i[TOP_S];
        norm_mant = quot_i << (WIDTH >= 32 ? WIDTH - 26 : 0);
      end
      default: begin
        quot_top  = quot_i[TOP_D];
        norm_mant = quot_i << (op_sqrt_i ? WIDTH - 54 : WIDTH - 56);
      end
    endcase
    if (op_div_i && !quot_top) begin
      norm_mant = norm_mant << 1;
    end
    lead = lead_base_q - exp_t'(op_div_i && !quot_top);
    denorm_dist = exp_t'(1) - bias - lead;
    frame_shift = guard_shift;
    if (denorm_dist > exp_t'(prec) + exp_t'(1)) begin
      frame_shift = guard_shift + SHIFT_W'(prec + 1);
    end else if (denorm_dist > 0) begin
      frame_shift = guard_shift + SHIFT_W'(denorm_dist);
    end
  end

  logic [WIDTH-1:0] norm_mant_q;
  logic [SHIFT_W-1:0] frame_shift_q;
  exp_t lead_q;
  logic denorm_q;
  logic rem_nz_q;

  always_ff @(posedge clk_i) begin
    if (norm_i) begin
      norm_mant_q   <= norm_mant;
      frame_shift_q <= frame_shift;
      lead_q        <= lead;
      denorm_q      <= denorm_dist > 0;
      rem_nz_q      <= rem_nz_i;
    end
  end

  // Denormalize into the rounding frame: significand, round bit, sticky bit
  logic [SIG_W:0] frame;
  logic [WIDTH-1:0] lost_mask;
  logic lost;

  assign frame = (SIG_W + 1)'(norm_mant_q >> frame_shift_q);
  assign lost_mask = ~({WIDTH{1'b1}} << frame_shift_q);
  assign lost = |(norm_mant_q & lost_mask) || rem_nz_q;

  logic [SIG_W:0] frame_q;
  logic lost_q;

  always_ff @(posedge clk_i) begin
    if (shift_i) begin
      frame_q <= frame;
      lost_q  <= lost;
    end
  end

  // Round
  logic [PREC-1:0] sig;
  logic round_bit;
  logic sticky;
  logic [SIG_W-1:0] sig_round;
  logic carry;
  exp_t exp_final;
  logic overflow;
  logic inexact;
  logic [10:0] exp_field;
  logic [51:0] frac;

  assign sig = frame_q[SIG_W:2];
  assign round_bit = frame_q[1];
  assign sticky = frame_q[0] || lost_q;
  assign sig_round = SIG_W'(sig) + SIG_W'(round_up(rm_i, sign_q, sig[0], round_bit, sticky));
  assign carry = sig_round[SIG_IDX_W'(prec)];
  assign exp_final = lead_q + exp_t'(carry);
  assign overflow = !denorm_q && exp_final > bias;
  assign inexact = round_bit || sticky;
  assign exp_field = denorm_q ? 11'(sig_round[SIG_IDX_W'(prec-6'd1)]) : 11'(exp_final + bias);
  assign frac = 52'(64'(sig_round) << (6'd53 - prec));

  // Estimates
  logic [WIDTH-1:0] est_result;
  logic [FFLAGS_W-1:0] est_fflags;

  ev_fdiv_est #(
      .WIDTH(WIDTH)
  ) u_est (
      .rec_i   (op_rec_i),
      .sew_i   (sew_i),
      .rm_i    (rm_i),
      .sign_i  (x_sign),
      .zero_i  (x_zero),
      .inf_i   (x_inf),
      .nan_i   (x_nan),
      .snan_i  (x_snan),
      .exp_i   (x_exp),
      .index_i (x_mant[PREC-2-:7]),
      .result_o(est_result),
      .fflags_o(est_fflags)
  );

  // Result select
  always_comb begin
    fflags_o = '0;
    if (!op_div_i && !op_sqrt_i) begin
      result_o = est_result;
      fflags_o = est_fflags;
    end else if (special_q) begin
      fflags_o = special_flags_q;
      if (special_nan_q) begin
        result_o = WIDTH'(fp_pack(sew_i, 1'b0, '1, 52'h8_0000_0000_0000));
      end else begin
        result_o = WIDTH'(fp_pack(sew_i, sign_q, special_inf_q ? '1 : '0, '0));
      end
    end else if (overflow) begin
      fflags_o[FLAG_OF] = 1'b1;
      fflags_o[FLAG_NX] = 1'b1;
      if (overflow_to_inf(rm_i, sign_q)) begin
        result_o = WIDTH'(fp_pack(sew_i, sign_q, '1, '0));
      end else begin
        result_o = WIDTH'(fp_pack(sew_i, sign_q, 11'h7fe, '1));
      end
    end else begin
      fflags_o[FLAG_NX] = inexact;
      // Tininess after rounding needs no extra check here. A quotient of two
      // p-bit significands never falls strictly within one unit of the last
      // place below a power of two, so a result below the normal range never
      // rounds up to it at full precision, and a root never gets near it.
      fflags_o[FLAG_UF] = inexact && denorm_q;
      result_o = WIDTH'(fp_pack(sew_i, sign_q, exp_field, frac));
    end
  end

endmodule
