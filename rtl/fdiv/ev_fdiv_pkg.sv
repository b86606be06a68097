// Formats and step counts of ev_fdiv
package ev_fdiv_pkg;

  import ev_pkg::*;

  // Signed exponent of the slices, wide enough for a quotient of two FP64 subnormals
  localparam int unsigned EXP_W = 14;

  // Shared recurrence: eight chunks of 11 bits, grouped by SEW into one
  // element residual each, with four integer bits and the sign on top
  localparam int unsigned CHUNK_W = 11;
  localparam int unsigned CHUNKS = 8;
  localparam int unsigned REC_W = CHUNK_W * CHUNKS;
  localparam int unsigned EST_W = 8;

  // Radix-4 digit in {-2, -1, 0, 1, 2}
  typedef struct packed {
    logic neg;
    logic one;
    logic two;
  } digit_t;

  function automatic int unsigned fmt_prec(vsew_e sew);
    case (sew)
      SEW_64:  return 53;
      SEW_32:  return 24;
      default: return 11;
    endcase
  endfunction

  function automatic int unsigned fmt_bias(vsew_e sew);
    case (sew)
      SEW_64:  return 1023;
      SEW_32:  return 127;
      default: return 15;
    endcase
  endfunction

  // Divide steps: the quotient of x / 8y in 2n + 2 bits equals that of x / 2y
  // in 2n bits, which cover the precision and a guard bit
  function automatic int unsigned div_steps(vsew_e sew);
    case (sew)
      SEW_64:  return 29;
      SEW_32:  return 14;
      default: return 8;
    endcase
  endfunction

  // Square root steps: 2s root bits cover the precision and a guard bit
  function automatic int unsigned sqrt_steps(vsew_e sew);
    case (sew)
      SEW_64:  return 27;
      SEW_32:  return 13;
      default: return 6;
    endcase
  endfunction

  // Integer steps: n + 2 quotient bits, so the first residual stays below a
  // quarter of the normalized divisor even for a divisor of one
  function automatic int unsigned int_steps(vsew_e sew);
    case (sew)
      SEW_64:  return 33;
      SEW_32:  return 17;
      SEW_16:  return 9;
      default: return 5;
    endcase
  endfunction

  // Rounding increment of IEEE 754 for one rounding mode
  function automatic logic round_up(logic [2:0] rm, logic sign, logic lsb, logic round_bit,
                                    logic sticky);
    case (rm)
      3'd0:    return round_bit & (sticky | lsb);
      3'd1:    return 1'b0;
      3'd2:    return sign & (round_bit | sticky);
      3'd3:    return !sign & (round_bit | sticky);
      3'd4:    return round_bit;
      default: return 1'b0;
    endcase
  endfunction

  // An overflow gives infinity, else the largest finite value
  function automatic logic overflow_to_inf(logic [2:0] rm, logic sign);
    case (rm)
      3'd1:    return 1'b0;
      3'd2:    return sign;
      3'd3:    return !sign;
      default: return 1'b1;
    endcase
  endfunction

  // Packs a result, the fraction given at the top of 52 bits
  function automatic logic [63:0] fp_pack(vsew_e sew, logic sign, logic [10:0] exp,
                                          logic [51:0] frac);
    case (sew)
      SEW_64:  return {sign, exp, frac};
      SEW_32:  return {32'b0, sign, exp[7:0], frac[51:29]};
      default: return {48'b0, sign, exp[4:0], frac[51:42]};
    endcase
  endfunction

endpackage
