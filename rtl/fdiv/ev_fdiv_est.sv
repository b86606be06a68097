// vfrec7 and vfrsqrt7 of one slice from the 128-entry tables. The operand
// arrives normalized, so a subnormal input has a negative biased exponent.
// Reciprocals of the largest normal inputs are denormalized by one or two
// places, and those of the smallest subnormal inputs overflow.
module ev_fdiv_est
  import ev_pkg::*;
  import ev_fdiv_pkg::*;
  import ev_fdiv_est_pkg::*;
#(
    parameter int unsigned WIDTH = 64
) (
    input  logic                 rec_i,
    input  vsew_e                sew_i,
    input  logic  [         2:0] rm_i,
    input  logic                 sign_i,
    input  logic                 zero_i,
    input  logic                 inf_i,
    input  logic                 nan_i,
    input  logic                 snan_i,
    input  logic  [   EXP_W-1:0] exp_i,
    input  logic  [         6:0] index_i,
    output logic  [   WIDTH-1:0] result_o,
    output logic  [FFLAGS_W-1:0] fflags_o
);

  typedef logic signed [EXP_W-1:0] exp_t;

  exp_t bias;
  exp_t exp_in;
  exp_t rec_exp;
  logic [10:0] rsqrt_field;
  logic [6:0] rec_index;
  logic [6:0] rsqrt_index;
  logic [6:0] rec_sig;
  logic [6:0] rsqrt_sig;
  logic [51:0] rec_denorm;

  assign bias = exp_t'(fmt_bias(sew_i));
  assign exp_in = exp_t'(exp_i);

  // Table lookups
  assign rec_index = index_i;
  assign rsqrt_index = {exp_i[0], index_i[6:1]};
  assign rec_sig = REC7_TABLE[rec_index];
  assign rsqrt_sig = RSQRT7_TABLE[rsqrt_index];

  // Output exponents: 2B - 1 - e and floor((3B - 1 - e) / 2)
  assign rec_exp = (bias <<< 1) - exp_t'(1) - exp_in;
  assign rsqrt_field = 11'((bias + (bias <<< 1) - exp_t'(1) - exp_in) >>> 1);
  assign rec_denorm = 52'({1'b1, rec_sig, 45'b0} >> (rec_exp == 0 ? 1 : 2));

  always_comb begin
    fflags_o = '0;
    if (nan_i || (!rec_i && sign_i && !zero_i)) begin
      result_o = WIDTH'(fp_pack(sew_i, 1'b0, '1, 52'h8_0000_0000_0000));
      fflags_o[FLAG_NV] = snan_i || !nan_i;
    end else if (zero_i) begin
      result_o = WIDTH'(fp_pack(sew_i, sign_i, '1, '0));
      fflags_o[FLAG_DZ] = 1'b1;
    end else if (inf_i) begin
      result_o = WIDTH'(fp_pack(sew_i, sign_i, '0, '0));
    end else if (!rec_i) begin
      result_o = WIDTH'(fp_pack(sew_i, 1'b0, rsqrt_field, {rsqrt_sig, 45'b0}));
    end else if (rec_exp > (bias <<< 1)) begin
      fflags_o[FLAG_OF] = 1'b1;
      fflags_o[FLAG_NX] = 1'b1;
      if (overflow_to_inf(rm_i, sign_i)) begin
        result_o = WIDTH'(fp_pack(sew_i, sign_i, '1, '0));
      end else begin
        result_o = WIDTH'(fp_pack(sew_i, sign_i, 11'h7fe, '1));
      end
    end else if (rec_exp <= 0) begin
      result_o = WIDTH'(fp_pack(sew_i, sign_i, '0, rec_denorm));
    end else begin
      result_o = WIDTH'(fp_pack(sew_i, sign_i, 11'(rec_exp), {rec_sig, 45'b0}));
    end
  end

endmodule
