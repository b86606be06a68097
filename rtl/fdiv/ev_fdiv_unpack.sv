// Splits one FP operand of a slice and normalizes a subnormal significand
module ev_fdiv_unpack
  import ev_pkg::*;
  import ev_fdiv_pkg::*;
#(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned PREC  = 53
) (
    input  vsew_e             sew_i,
    input  logic  [WIDTH-1:0] value_i,
    output logic              sign_o,
    output logic              zero_o,
    output logic              inf_o,
    output logic              nan_o,
    output logic              snan_o,
    output logic  [EXP_W-1:0] exp_o,
    output logic  [ PREC-1:0] mant_o
);

  localparam int unsigned COUNT_W = $clog2(PREC + 1);
  localparam int unsigned BIASED_W = 11;

  // Fields, the fraction aligned to the top of the widest format
  logic [63:0] value;
  logic [BIASED_W-1:0] biased;
  logic [BIASED_W-1:0] biased_max;
  logic [PREC-2:0] frac;

  assign value = 64'(value_i);

  always_comb begin
    sign_o = value[15];
    biased = BIASED_W'(value[14:10]);
    biased_max = BIASED_W'(5'h1f);
    frac = {value[9:0], {(PREC - 11) {1'b0}}};
    if (PREC >= 24 && sew_i == SEW_32) begin
      sign_o = value[31];
      biased = BIASED_W'(value[30:23]);
      biased_max = BIASED_W'(8'hff);
      frac = (PREC - 1)'({value[22:0], 29'b0} >> (53 - PREC));
    end
    if (PREC >= 53 && sew_i == SEW_64) begin
      sign_o = value[63];
      biased = value[62:52];
      biased_max = 11'h7ff;
      frac = (PREC - 1)'(value[51:0]);
    end
  end

  // Classes
  logic exp_zero;
  logic exp_max;

  assign exp_zero = biased == '0;
  assign exp_max = biased == biased_max;
  assign zero_o = exp_zero && frac == '0;
  assign inf_o = exp_max && frac == '0;
  assign nan_o = exp_max && frac != '0;
  assign snan_o = nan_o && !frac[PREC-2];

  // Normalization
  logic [PREC-1:0] mant_raw;
  logic [COUNT_W-1:0] lead_zeros;
  logic unused_all_zero;

  assign mant_raw = {!exp_zero, frac};

  ev_lzc #(
      .WIDTH(PREC)
  ) u_lzc (
      .data_i (mant_raw),
      .count_o(lead_zeros),
      .zero_o (unused_all_zero)
  );

  assign mant_o = mant_raw << lead_zeros;
  assign exp_o  = EXP_W'(exp_zero ? 11'd1 : biased) - EXP_W'(lead_zeros);

endmodule
