// Sign injection, min/max, classify, merge, move and compares of one FP slot
module ev_cvt_fpops
  import ev_pkg::*;
#(
    parameter int unsigned WIDTH = 64
) (
    input  cvt_op_e                op_i,
    input  logic    [   WIDTH-1:0] vs2_i,
    input  logic    [   WIDTH-1:0] vs1_i,
    input  logic                   v0_i,
    output logic    [   WIDTH-1:0] result_o,
    output logic                   mask_o,
    output logic    [FFLAGS_W-1:0] flags_o
);

  localparam int unsigned EXP_BITS = WIDTH == 64 ? 11 : WIDTH == 32 ? 8 : 5;
  localparam int unsigned FRAC_BITS = WIDTH - 1 - EXP_BITS;
  localparam int unsigned CLASS_BITS = 10;

  logic [     WIDTH-2:0] a_mag;
  logic [     WIDTH-2:0] b_mag;
  logic                  a_sign;
  logic                  b_sign;
  logic                  a_nan;
  logic                  b_nan;
  logic                  a_snan;
  logic                  b_snan;
  logic                  any_snan;
  logic                  any_nan;
  logic                  both_zero;
  logic                  mag_less;
  logic                  mag_equal;
  logic                  same_bits;
  logic                  less_ab;
  logic                  less_ba;
  logic                  equal;
  logic                  zero_less;
  logic [     WIDTH-1:0] canonical_nan;
  logic [     WIDTH-1:0] min_max;
  logic [CLASS_BITS-1:0] class_mask;
  logic                  a_exp_zero;
  logic                  a_exp_ones;
  logic                  a_frac_zero;

  assign a_sign = vs2_i[WIDTH-1];
  assign b_sign = vs1_i[WIDTH-1];
  assign a_mag = vs2_i[WIDTH-2:0];
  assign b_mag = vs1_i[WIDTH-2:0];
  assign a_exp_zero = vs2_i[WIDTH-2-:EXP_BITS] == '0;
  assign a_exp_ones = &vs2_i[WIDTH-2-:EXP_BITS];
  assign a_frac_zero = vs2_i[FRAC_BITS-1:0] == '0;
  assign a_nan = a_exp_ones && !a_frac_zero;
  assign b_nan = &vs1_i[WIDTH-2-:EXP_BITS] && vs1_i[FRAC_BITS-1:0] != '0;
  assign a_snan = a_nan && !vs2_i[FRAC_BITS-1];
  assign b_snan = b_nan && !vs1_i[FRAC_BITS-1];
  assign any_nan = a_nan || b_nan;
  assign any_snan = a_snan || b_snan;
  assign canonical_nan = {1'b0, {EXP_BITS{1'b1}}, 1'b1, {(FRAC_BITS - 1) {1'b0}}};

  // Ordering of vs2 against vs1
  assign mag_less = a_mag < b_mag;
  assign mag_equal = a_mag == b_mag;
  assign same_bits = mag_equal && a_sign == b_sign;
  assign both_zero = a_mag == '0 && b_mag == '0;
  assign equal = !any_nan && (same_bits || both_zero);

  always_comb begin
    if (both_zero) begin
      less_ab = 1'b0;
      less_ba = 1'b0;
    end else if (a_sign != b_sign) begin
      less_ab = a_sign;
      less_ba = b_sign;
    end else if (!a_sign) begin
      less_ab = mag_less;
      less_ba = !mag_less && !mag_equal;
    end else begin
      less_ab = !mag_less && !mag_equal;
      less_ba = mag_less;
    end
  end

  // Min and max order -0 below +0
  assign zero_less = a_sign != b_sign ? a_sign : a_sign ? !mag_less && !mag_equal : mag_less;

  always_comb begin
    if (a_nan && b_nan) begin
      min_max = canonical_nan;
    end else if (a_nan) begin
      min_max = vs1_i;
    end else if (b_nan) begin
      min_max = vs2_i;
    end else if (zero_less == (op_i == CVT_MIN)) begin
      min_max = vs2_i;
    end else begin
      min_max = vs1_i;
    end
  end

  // Class bits from -inf up to quiet NaN
  always_comb begin
    class_mask    = '0;
    class_mask[0] = a_sign && a_exp_ones && a_frac_zero;
    class_mask[1] = a_sign && !a_exp_zero && !a_exp_ones;
    class_mask[2] = a_sign && a_exp_zero && !a_frac_zero;
    class_mask[3] = a_sign && a_exp_zero && a_frac_zero;
    class_mask[4] = !a_sign && a_exp_zero && a_frac_zero;
    class_mask[5] = !a_sign && a_exp_zero && !a_frac_zero;
    class_mask[6] = !a_sign && !a_exp_zero && !a_exp_ones;
    class_mask[7] = !a_sign && a_exp_ones && a_frac_zero;
    class_mask[8] = a_snan;
    class_mask[9] = a_nan && !a_snan;
  end

  always_comb begin
    result_o = vs2_i;
    mask_o   = 1'b0;
    flags_o  = '0;
    case (op_i)
      CVT_SGNJ:  result_o = {b_sign, a_mag};
      CVT_SGNJN: result_o = {~b_sign, a_mag};
      CVT_SGNJX: result_o = {a_sign ^ b_sign, a_mag};
      CVT_MIN, CVT_MAX: begin
        result_o         = min_max;
        flags_o[FLAG_NV] = any_snan;
      end
      CVT_CLASS: result_o = WIDTH'(class_mask);
      CVT_MERGE: result_o = v0_i ? vs1_i : vs2_i;
      CVT_MV:    result_o = vs1_i;
      CVT_MFEQ: begin
        mask_o           = equal;
        flags_o[FLAG_NV] = any_snan;
      end
      CVT_MFNE: begin
        mask_o           = !equal;
        flags_o[FLAG_NV] = any_snan;
      end
      CVT_MFLT: begin
        mask_o           = !any_nan && less_ab;
        flags_o[FLAG_NV] = any_nan;
      end
      CVT_MFLE: begin
        mask_o           = !any_nan && (less_ab || equal);
        flags_o[FLAG_NV] = any_nan;
      end
      CVT_MFGT: begin
        mask_o           = !any_nan && less_ba;
        flags_o[FLAG_NV] = any_nan;
      end
      CVT_MFGE: begin
        mask_o           = !any_nan && (less_ba || equal);
        flags_o[FLAG_NV] = any_nan;
      end
      default:   ;
    endcase
  end

endmodule
