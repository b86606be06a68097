// Control types and FP format helpers of ev_cvt
package ev_cvt_pkg;
  import ev_pkg::*;

  // Signed exponent of the leading bit, wide enough for FP64 subnormals and every shift sum
  localparam int unsigned EXP_W = 13;

  // One conversion of a slot: source and destination kind and width inside the slot
  typedef struct packed {
    logic       src_fp;
    logic       src_wide;
    logic       src_signed;
    logic       dst_fp;
    logic       dst_wide;
    logic       dst_signed;
    logic       round_odd;
    logic [2:0] rm;
  } conv_ctl_t;

  // Exponent field width of the FP format of a given width; 8-bit slots have no FP format
  // and get the FP16 field so that the unused logic still elaborates
  function automatic int unsigned fp_exp_bits(int unsigned width);
    case (width)
      64: return 11;
      32: return 8;
      default: return 5;
    endcase
  endfunction

  function automatic int unsigned fp_prec(int unsigned width);
    return (width < 16 ? 16 : width) - fp_exp_bits(width);
  endfunction

  function automatic int unsigned fp_bias(int unsigned width);
    return (1 << (fp_exp_bits(width) - 1)) - 1;
  endfunction

  // Round-up decision for a truncated magnitude
  function automatic logic round_up(logic [2:0] rm, logic sign, logic lsb, logic round_bit,
                                    logic sticky);
    case (rm)
      RM_RNE:  return round_bit & (sticky | lsb);
      RM_RDN:  return sign & (round_bit | sticky);
      RM_RUP:  return ~sign & (round_bit | sticky);
      RM_RMM:  return round_bit;
      default: return 1'b0;
    endcase
  endfunction

  // Overflow of a rounded FP result goes to infinity rather than the largest finite number
  function automatic logic overflow_to_inf(logic [2:0] rm, logic sign);
    case (rm)
      RM_RNE, RM_RMM: return 1'b1;
      RM_RDN:         return sign;
      RM_RUP:         return ~sign;
      default:        return 1'b0;
    endcase
  endfunction

endpackage
