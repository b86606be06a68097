// Radix-4 SRT recurrence shared by every element of a word. The residual is
// kept in carry-save form over eight 11-bit chunks, and the chunks of one
// element form a group (one chunk at SEW 8 up to all eight at SEW 64). Every
// group picks its digit in {-2, ..., 2} from its own top bits and updates its
// residual with one 3:2 carry-save add. The quotient and its decrement are
// built on the fly, shifted in at the group bottom for divides and written at
// a moving position for square roots, whose multiples need the partial root.
// A resolve step adds the residual, corrects a negative one by the divisor
// and picks the matching quotient.
module ev_fdiv_iter
  import ev_pkg::*;
  import ev_fdiv_pkg::*;
(
    input  logic               clk_i,
    input  logic               load_i,
    input  logic               step_i,
    input  logic               resolve_i,
    input  vsew_e              sew_i,
    input  logic               sqrt_i,
    input  logic  [CHUNKS-1:0] hold_i,
    input  logic  [ REC_W-1:0] rem_i,
    input  logic  [ REC_W-1:0] divisor_i,
    input  logic  [ REC_W-1:0] root_i,
    input  logic  [ REC_W-1:0] root_minus_i,
    input  logic  [ REC_W-1:0] stream_i,
    output logic  [ REC_W-1:0] quot_o,
    output logic  [ REC_W-1:0] rem_o
);

  localparam int unsigned SPACED_W = REC_W + CHUNKS - 1;

  logic [REC_W-1:0] sum_q;
  logic [REC_W-1:0] carry_q;
  logic [REC_W-1:0] divisor_q;
  logic [REC_W-1:0] root_q;
  logic [REC_W-1:0] root_minus_q;
  logic [REC_W-1:0] stream_q;
  logic [REC_W-1:0] place_q;
  logic first_q;

  // Group layout: bottom bits, the lowest live bit and the chunks that start
  // a group. Everything below the lowest live bit stays zero.
  logic [REC_W-1:0] bottom;
  logic [REC_W-1:0] low_two;
  logic [REC_W-1:0] live_low;
  logic [REC_W-1:0] keep;
  logic [REC_W-1:0] place_init;
  logic [CHUNKS-1:0] chunk_bottom;

  always_comb begin
    bottom       = '0;
    live_low     = '0;
    keep         = '0;
    place_init   = '0;
    chunk_bottom = '0;
    case (sew_i)
      SEW_8: begin
        for (int b = 0; b < REC_W; b++) begin
          bottom[b]   = b % CHUNK_W == 0;
          live_low[b] = b % CHUNK_W == 0;
          keep[b]     = 1'b1;
        end
        chunk_bottom = '1;
      end
      SEW_16: begin
        for (int b = 0; b < REC_W; b++) begin
          bottom[b]     = b % (2 * CHUNK_W) == 0;
          live_low[b]   = b % (2 * CHUNK_W) == 2 * CHUNK_W - 19;
          keep[b]       = b % (2 * CHUNK_W) >= 2 * CHUNK_W - 19;
          place_init[b] = b % (2 * CHUNK_W) == 2 * CHUNK_W - 6;
        end
        chunk_bottom = 8'b0101_0101;
      end
      SEW_32: begin
        for (int b = 0; b < REC_W; b++) begin
          bottom[b]     = b % (4 * CHUNK_W) == 0;
          live_low[b]   = b % (4 * CHUNK_W) == 4 * CHUNK_W - 35;
          keep[b]       = b % (4 * CHUNK_W) >= 4 * CHUNK_W - 35;
          place_init[b] = b % (4 * CHUNK_W) == 4 * CHUNK_W - 6;
        end
        chunk_bottom = 8'b0001_0001;
      end
      default: begin
        for (int b = 0; b < REC_W; b++) begin
          bottom[b]     = b == 0;
          live_low[b]   = b == REC_W - 67;
          keep[b]       = b >= REC_W - 67;
          place_init[b] = b == REC_W - 6;
        end
        chunk_bottom = 8'b0000_0001;
      end
    endcase
  end

  assign low_two = bottom | (bottom << 1);

  // Shifted residual, with two dividend bits brought in above the lowest
  // live bit of every integer group
  logic [REC_W-1:0] stream_bits;
  logic [REC_W-1:0] sum_shifted;
  logic [REC_W-1:0] carry_shifted;

  always_comb begin
    stream_bits = '0;
    case (sew_i)
      SEW_8: begin
        for (int k = 0; k < 8; k++) begin
          stream_bits[k*CHUNK_W+:2] = stream_q[k*CHUNK_W+CHUNK_W-2+:2];
        end
      end
      SEW_16: begin
        for (int k = 0; k < 4; k++) begin
          stream_bits[k*2*CHUNK_W+3+:2] = stream_q[k*2*CHUNK_W+2*CHUNK_W-2+:2];
        end
      end
      SEW_32: begin
        for (int k = 0; k < 2; k++) begin
          stream_bits[k*4*CHUNK_W+9+:2] = stream_q[k*4*CHUNK_W+4*CHUNK_W-2+:2];
        end
      end
      default: stream_bits[REC_W-67+:2] = stream_q[REC_W-2+:2];
    endcase
  end

  assign sum_shifted   = ((sum_q << 2) & ~low_two) | stream_bits;
  assign carry_shifted = (carry_q << 2) & ~low_two;

  // Digit selection, one unit per possible group
  digit_t [CHUNKS-1:0] group_digit;
  digit_t [CHUNKS-1:0] chunk_digit;

  for (genvar k = 0; k < CHUNKS; k++) begin : g_qds
    logic [EST_W-1:0] est_sum;
    logic [EST_W-1:0] est_carry;
    logic [2:0] divisor_index;
    logic [2:0] root_index;
    logic root_whole;

    always_comb begin
      case (sew_i)
        SEW_8: begin
          est_sum       = sum_shifted[(k+1)*CHUNK_W-1-:EST_W];
          est_carry     = carry_shifted[(k+1)*CHUNK_W-1-:EST_W];
          divisor_index = divisor_q[(k+1)*CHUNK_W-5-:3];
          root_index    = root_q[(k+1)*CHUNK_W-6-:3];
          root_whole    = root_q[(k+1)*CHUNK_W-4];
        end
        SEW_16: begin
          est_sum       = sum_shifted[((k%4)+1)*2*CHUNK_W-1-:EST_W];
          est_carry     = carry_shifted[((k%4)+1)*2*CHUNK_W-1-:EST_W];
          divisor_index = divisor_q[((k%4)+1)*2*CHUNK_W-5-:3];
          root_index    = root_q[((k%4)+1)*2*CHUNK_W-6-:3];
          root_whole    = root_q[((k%4)+1)*2*CHUNK_W-4];
        end
        SEW_32: begin
          est_sum       = sum_shifted[((k%2)+1)*4*CHUNK_W-1-:EST_W];
          est_carry     = carry_shifted[((k%2)+1)*4*CHUNK_W-1-:EST_W];
          divisor_index = divisor_q[((k%2)+1)*4*CHUNK_W-5-:3];
          root_index    = root_q[((k%2)+1)*4*CHUNK_W-6-:3];
          root_whole    = root_q[((k%2)+1)*4*CHUNK_W-4];
        end
        default: begin
          est_sum       = sum_shifted[REC_W-1-:EST_W];
          est_carry     = carry_shifted[REC_W-1-:EST_W];
          divisor_index = divisor_q[REC_W-5-:3];
          root_index    = root_q[REC_W-6-:3];
          root_whole    = root_q[REC_W-4];
        end
      endcase
    end

    ev_fdiv_qds u_qds (
        .sum_i  (est_sum),
        .carry_i(est_carry),
        .index_i(sqrt_i ? (root_whole ? 3'd7 : root_index) : divisor_index),
        .first_i(sqrt_i && first_q),
        .digit_o(group_digit[k])
    );
  end

  always_comb begin
    for (int c = 0; c < CHUNKS; c++) begin
      case (sew_i)
        SEW_8:   chunk_digit[c] = group_digit[c];
        SEW_16:  chunk_digit[c] = group_digit[c/2];
        SEW_32:  chunk_digit[c] = group_digit[c/4];
        default: chunk_digit[c] = group_digit[0];
      endcase
    end
  end

  // Digit multiples. The root terms append the digit square below the
  // shifted root, at the position of the new digit.
  logic [REC_W-1:0] divisor_two;
  logic [REC_W-1:0] root_one;
  logic [REC_W-1:0] root_two;
  logic [REC_W-1:0] root_minus_one;
  logic [REC_W-1:0] root_minus_two;

  assign divisor_two    = divisor_q << 1;
  assign root_one       = (root_q << 1) | place_q;
  assign root_two       = (root_q << 2) | (place_q << 2);
  assign root_minus_one = (root_minus_q << 1) | place_q | (place_q << 1) | (place_q << 2);
  assign root_minus_two = (root_minus_q << 2) | (place_q << 2) | (place_q << 3);

  logic [REC_W-1:0] addend;
  logic [REC_W-1:0] carry_in;

  always_comb begin
    for (int c = 0; c < CHUNKS; c++) begin
      logic [CHUNK_W-1:0] multiple;
      digit_t digit;

      digit = chunk_digit[c];
      multiple = '0;
      if (sqrt_i) begin
        case ({
          digit.neg, digit.two, digit.one
        })
          3'b001:  multiple = root_one[c*CHUNK_W+:CHUNK_W];
          3'b010:  multiple = root_two[c*CHUNK_W+:CHUNK_W];
          3'b101:  multiple = root_minus_one[c*CHUNK_W+:CHUNK_W];
          3'b110:  multiple = root_minus_two[c*CHUNK_W+:CHUNK_W];
          default: multiple = '0;
        endcase
      end else if (digit.two) begin
        multiple = divisor_two[c*CHUNK_W+:CHUNK_W];
      end else if (digit.one) begin
        multiple = divisor_q[c*CHUNK_W+:CHUNK_W];
      end

      // A positive digit subtracts: complement above the lowest live bit
      // and add one there
      if (!digit.neg && (digit.one || digit.two)) begin
        addend[c*CHUNK_W+:CHUNK_W]   = ~multiple & keep[c*CHUNK_W+:CHUNK_W];
        carry_in[c*CHUNK_W+:CHUNK_W] = live_low[c*CHUNK_W+:CHUNK_W];
      end else begin
        addend[c*CHUNK_W+:CHUNK_W]   = multiple;
        carry_in[c*CHUNK_W+:CHUNK_W] = '0;
      end
    end
  end

  // Residual update
  logic [REC_W-1:0] sum_next;
  logic [REC_W-1:0] carry_next;

  assign sum_next = sum_shifted ^ carry_shifted ^ addend;
  assign carry_next = (((sum_shifted & carry_shifted) | (sum_shifted & addend) |
      (carry_shifted & addend)) << 1) & ~bottom | carry_in;

  // On-the-fly quotient and root, with the decrement kept alongside
  logic [REC_W-1:0] root_base;
  logic [REC_W-1:0] minus_base;
  logic [REC_W-1:0] position;
  logic [REC_W-1:0] position_high;
  logic [REC_W-1:0] root_next;
  logic [REC_W-1:0] root_minus_next;

  assign root_base = sqrt_i ? root_q : (root_q << 2) & ~low_two;
  assign minus_base = sqrt_i ? root_minus_q : (root_minus_q << 2) & ~low_two;
  assign position = sqrt_i ? place_q : bottom;

  // A digit pair can straddle two chunks, so its upper bit is placed at full
  // width
  assign position_high = position << 1;

  always_comb begin
    for (int c = 0; c < CHUNKS; c++) begin
      logic [CHUNK_W-1:0] low;
      logic [CHUNK_W-1:0] high;
      digit_t digit;

      digit = chunk_digit[c];
      low   = position[c*CHUNK_W+:CHUNK_W];
      high  = position_high[c*CHUNK_W+:CHUNK_W];
      case ({
        digit.neg, digit.two, digit.one
      })
        3'b010: begin
          root_next[c*CHUNK_W+:CHUNK_W]       = root_base[c*CHUNK_W+:CHUNK_W] | high;
          root_minus_next[c*CHUNK_W+:CHUNK_W] = root_base[c*CHUNK_W+:CHUNK_W] | low;
        end
        3'b001: begin
          root_next[c*CHUNK_W+:CHUNK_W]       = root_base[c*CHUNK_W+:CHUNK_W] | low;
          root_minus_next[c*CHUNK_W+:CHUNK_W] = root_base[c*CHUNK_W+:CHUNK_W];
        end
        3'b101: begin
          root_next[c*CHUNK_W+:CHUNK_W]       = minus_base[c*CHUNK_W+:CHUNK_W] | high | low;
          root_minus_next[c*CHUNK_W+:CHUNK_W] = minus_base[c*CHUNK_W+:CHUNK_W] | high;
        end
        3'b110: begin
          root_next[c*CHUNK_W+:CHUNK_W]       = minus_base[c*CHUNK_W+:CHUNK_W] | high;
          root_minus_next[c*CHUNK_W+:CHUNK_W] = minus_base[c*CHUNK_W+:CHUNK_W] | low;
        end
        default: begin
          root_next[c*CHUNK_W+:CHUNK_W]       = root_base[c*CHUNK_W+:CHUNK_W];
          root_minus_next[c*CHUNK_W+:CHUNK_W] = minus_base[c*CHUNK_W+:CHUNK_W] | high | low;
        end
      endcase
    end
  end

  // Resolve: the residual and the residual plus the divisor, each added with
  // the carries cut at the group bottoms
  function automatic logic [REC_W-1:0] group_add(logic [REC_W-1:0] a, logic [REC_W-1:0] b,
                                                 logic [CHUNKS-1:0] cut);
    logic [SPACED_W-1:0] spaced_a;
    logic [SPACED_W-1:0] spaced_b;
    logic [SPACED_W-1:0] spaced_sum;
    logic [REC_W-1:0] result;

    // A spacer bit of one passes the carry on, a spacer of zero stops it
    for (int c = 0; c < CHUNKS; c++) begin
      spaced_a[c*(CHUNK_W+1)+:CHUNK_W] = a[c*CHUNK_W+:CHUNK_W];
      spaced_b[c*(CHUNK_W+1)+:CHUNK_W] = b[c*CHUNK_W+:CHUNK_W];
      if (c + 1 < CHUNKS) begin
        spaced_a[c*(CHUNK_W+1)+CHUNK_W] = !cut[c+1];
        spaced_b[c*(CHUNK_W+1)+CHUNK_W] = 1'b0;
      end
    end
    spaced_sum = spaced_a + spaced_b;
    for (int c = 0; c < CHUNKS; c++) begin
      result[c*CHUNK_W+:CHUNK_W] = spaced_sum[c*(CHUNK_W+1)+:CHUNK_W];
    end
    return result;
  endfunction

  logic [REC_W-1:0] three_sum;
  logic [REC_W-1:0] three_carry;
  logic [REC_W-1:0] residual;
  logic [REC_W-1:0] residual_plus;

  assign three_sum = sum_q ^ carry_q ^ divisor_q;
  assign three_carry = ((sum_q & carry_q) | (sum_q & divisor_q) | (carry_q & divisor_q)) << 1 &
      ~bottom;
  assign residual = group_add(sum_q, carry_q, chunk_bottom);
  assign residual_plus = group_add(three_sum, three_carry, chunk_bottom);

  // Sign of each group from its top bit
  logic [CHUNKS-1:0] group_neg;
  logic [ REC_W-1:0] quot_resolved;
  logic [ REC_W-1:0] rem_resolved;

  always_comb begin
    for (int c = 0; c < CHUNKS; c++) begin
      case (sew_i)
        SEW_8:   group_neg[c] = residual[c*CHUNK_W+CHUNK_W-1];
        SEW_16:  group_neg[c] = residual[(c/2)*2*CHUNK_W+2*CHUNK_W-1];
        SEW_32:  group_neg[c] = residual[(c/4)*4*CHUNK_W+4*CHUNK_W-1];
        default: group_neg[c] = residual[REC_W-1];
      endcase
      if (group_neg[c]) begin
        quot_resolved[c*CHUNK_W+:CHUNK_W] = root_minus_q[c*CHUNK_W+:CHUNK_W];
        rem_resolved[c*CHUNK_W+:CHUNK_W]  = residual_plus[c*CHUNK_W+:CHUNK_W];
      end else begin
        quot_resolved[c*CHUNK_W+:CHUNK_W] = root_q[c*CHUNK_W+:CHUNK_W];
        rem_resolved[c*CHUNK_W+:CHUNK_W]  = residual[c*CHUNK_W+:CHUNK_W];
      end
    end
  end

  // State. A held chunk belongs to an element with a direct result.
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      sum_q        <= rem_i;
      carry_q      <= '0;
      divisor_q    <= divisor_i;
      root_q       <= root_i;
      root_minus_q <= root_minus_i;
      stream_q     <= stream_i;
      place_q      <= place_init;
      first_q      <= 1'b1;
    end else if (step_i) begin
      for (int c = 0; c < CHUNKS; c++) begin
        if (!hold_i[c]) begin
          sum_q[c*CHUNK_W+:CHUNK_W]        <= sum_next[c*CHUNK_W+:CHUNK_W];
          carry_q[c*CHUNK_W+:CHUNK_W]      <= carry_next[c*CHUNK_W+:CHUNK_W];
          root_q[c*CHUNK_W+:CHUNK_W]       <= root_next[c*CHUNK_W+:CHUNK_W];
          root_minus_q[c*CHUNK_W+:CHUNK_W] <= root_minus_next[c*CHUNK_W+:CHUNK_W];
        end
      end
      stream_q <= (stream_q << 2) & ~low_two;
      place_q  <= place_q >> 2;
      first_q  <= 1'b0;
    end else if (resolve_i) begin
      sum_q   <= rem_resolved;
      carry_q <= '0;
      root_q  <= quot_resolved;
    end
  end

  assign quot_o = root_q;
  assign rem_o  = sum_q;

endmodule
