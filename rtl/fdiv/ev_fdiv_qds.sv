// Radix-4 quotient digit selection of one residual group. The digit comes
// from an 8-bit estimate of the shifted carry-save residual (four integer and
// four fraction bits) and three divisor bits below the leading one. The first
// square root step has its own thresholds, because the root starts at one and
// is not yet near the final root.
module ev_fdiv_qds
  import ev_fdiv_pkg::*;
(
    input  logic   [EST_W-1:0] sum_i,
    input  logic   [EST_W-1:0] carry_i,
    input  logic   [      2:0] index_i,
    input  logic               first_i,
    output digit_t             digit_o
);

  typedef logic signed [EST_W-1:0] est_t;

  est_t estimate;
  est_t limit_two;
  est_t limit_one;
  est_t limit_zero;
  est_t limit_minus_one;

  assign estimate = est_t'(sum_i + carry_i);

  // Thresholds in sixteenths, one row per divisor interval
  always_comb begin
    case (index_i)
      3'd0: begin
        limit_two       = 8'sd25;
        limit_one       = 8'sd8;
        limit_zero      = -8'sd9;
        limit_minus_one = -8'sd26;
      end
      3'd1: begin
        limit_two       = 8'sd28;
        limit_one       = 8'sd8;
        limit_zero      = -8'sd9;
        limit_minus_one = -8'sd29;
      end
      3'd2: begin
        limit_two       = 8'sd31;
        limit_one       = 8'sd10;
        limit_zero      = -8'sd11;
        limit_minus_one = -8'sd32;
      end
      3'd3: begin
        limit_two       = 8'sd34;
        limit_one       = 8'sd11;
        limit_zero      = -8'sd12;
        limit_minus_one = -8'sd35;
      end
      3'd4: begin
        limit_two       = 8'sd37;
        limit_one       = 8'sd12;
        limit_zero      = -8'sd12;
        limit_minus_one = -8'sd38;
      end
      3'd5: begin
        limit_two       = 8'sd40;
        limit_one       = 8'sd13;
        limit_zero      = -8'sd14;
        limit_minus_one = -8'sd40;
      end
      3'd6: begin
        limit_two       = 8'sd43;
        limit_one       = 8'sd14;
        limit_zero      = -8'sd15;
        limit_minus_one = -8'sd44;
      end
      default: begin
        limit_two       = 8'sd46;
        limit_one       = 8'sd14;
        limit_zero      = -8'sd15;
        limit_minus_one = -8'sd47;
      end
    endcase

    // First root digit from the radicand alone, x - 1 in [-3/4, 0)
    if (first_i) begin
      limit_two       = 8'sd127;
      limit_one       = 8'sd127;
      limit_zero      = -8'sd16;
      limit_minus_one = -8'sd36;
    end
  end

  always_comb begin
    digit_o = '0;
    if (estimate >= limit_two) begin
      digit_o.two = 1'b1;
    end else if (estimate >= limit_one) begin
      digit_o.one = 1'b1;
    end else if (estimate >= limit_zero) begin
      digit_o = '0;
    end else if (estimate >= limit_minus_one) begin
      digit_o.neg = 1'b1;
      digit_o.one = 1'b1;
    end else begin
      digit_o.neg = 1'b1;
      digit_o.two = 1'b1;
    end
  end

endmodule
