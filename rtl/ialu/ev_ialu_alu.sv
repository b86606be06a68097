// Non-multiply path of the integer unit in three stages. Stage 1 runs the
// SIMD adder, both shifters and the simple operations, stage 2 picks compares,
// min/max and saturated sums and adds the fixed-point rounding increment, and
// stage 3 clips and packs the narrowing results.
module ev_ialu_alu
  import ev_pkg::*;
  import ev_ialu_pkg::*;
(
    input  logic                       clk_i,
    input  ialu_kind_e                 kind_i,
    input  ialu_op_e                   op_i,
    input  vsew_e                      width_i,
    input  logic                       narrow_i,
    input  logic       [          1:0] ext_i,
    input  logic                       vm_i,
    input  logic       [          1:0] vxrm_i,
    input  logic       [   LANE_W-1:0] a_i,
    input  logic       [   LANE_W-1:0] b_i,
    input  logic       [   WIDE_W-1:0] wide_i,
    input  logic       [MAX_SLOTS-1:0] v0_i,
    output logic       [   LANE_W-1:0] result_o,
    output logic       [MAX_SLOTS-1:0] mask_o,
    output logic       [MAX_SLOTS-1:0] sat_o
);

  localparam int unsigned WIDE_CHUNKS = WIDE_W / CHUNK_W;

  // Rounding increment of a value shifted right, from its new lsb, the last
  // bit shifted out and the OR of the bits below that
  function automatic logic round_up(logic [1:0] vxrm, logic lsb, logic round, logic sticky);
    logic up;
    case (vxrm)
      2'd0: up = round;
      2'd1: up = round & (sticky | lsb);
      2'd2: up = 1'b0;
      default: up = ~lsb & (round | sticky);
    endcase
    return up;
  endfunction

  // Stage 1: adder operands and carries
  logic sub;
  logic swap;
  logic [MAX_SLOTS-1:0] carry_in;

  always_comb begin
    sub      = 1'b0;
    carry_in = '0;
    case (op_i)
      IALU_SUB, IALU_RSUB, IALU_WSUBU, IALU_WSUB, IALU_SSUBU, IALU_SSUB, IALU_ASUBU, IALU_ASUB,
      IALU_MINU, IALU_MIN, IALU_MAXU, IALU_MAX, IALU_MSEQ, IALU_MSNE, IALU_MSLTU, IALU_MSLT,
      IALU_MSLEU, IALU_MSLE, IALU_MSGTU, IALU_MSGT: begin
        sub      = 1'b1;
        carry_in = '1;
      end
      IALU_ADC:  carry_in = v0_i;
      IALU_MADC: carry_in = v0_i & {MAX_SLOTS{~vm_i}};
      IALU_SBC: begin
        sub      = 1'b1;
        carry_in = ~v0_i;
      end
      IALU_MSBC: begin
        sub      = 1'b1;
        carry_in = ~(v0_i &{MAX_SLOTS{~vm_i}});
      end
      default:   ;
    endcase
  end

  assign swap = op_i == IALU_RSUB;

  logic [LANE_W-1:0] add_a;
  logic [LANE_W-1:0] add_b;
  logic [LANE_W-1:0] sum;
  logic [MAX_SLOTS-1:0] chunk_cout;

  assign add_a = swap ? b_i : a_i;
  assign add_b = (swap ? a_i : b_i) ^ {LANE_W{sub}};

  ev_ialu_add #(
      .WIDTH(LANE_W)
  ) u_add (
      .a_i    (add_a),
      .b_i    (add_b),
      .start_i(slot_starts(width_i)),
      .cin_i  (slots_to_chunks(carry_in, width_i)),
      .sum_o  (sum),
      .cout_o (chunk_cout)
  );

  // Shift amounts, masked to the slot width of the shifted value
  vsew_e shift_width;
  logic [MAX_SLOTS-1:0][AMT_W-1:0] amount;

  assign shift_width = narrow_i ? wider(width_i) : width_i;

  always_comb begin
    amount = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (width_i == vsew_e'(w)) begin
        for (int unsigned k = 0; k < (MAX_SLOTS >> w); k++) begin
          amount[k] = b_i[k*(CHUNK_W<<w)+:AMT_W]
              & (narrow_i ? AMT_W'((CHUNK_W << (w + 1)) - 1) : AMT_W'((CHUNK_W << w) - 1));
        end
      end
    end
  end

  logic [WIDE_W-1:0] shr_value;
  logic [MAX_SLOTS-1:0] shr_round;
  logic [MAX_SLOTS-1:0] shr_sticky;
  logic shr_arith;
  logic [LANE_W-1:0] shl_value;

  assign shr_arith = op_i inside {IALU_SRA, IALU_SSRA, IALU_NSRA, IALU_NCLIP};

  ev_ialu_shr u_shr (
      .value_i (narrow_i ? wide_i : {{LANE_W{1'b0}}, a_i}),
      .width_i (shift_width),
      .arith_i (shr_arith),
      .amount_i(amount),
      .value_o (shr_value),
      .round_o (shr_round),
      .sticky_o(shr_sticky)
  );

  ev_ialu_shl u_shl (
      .value_i (a_i),
      .width_i (width_i),
      .amount_i(amount),
      .value_o (shl_value)
  );

  // Simple results
  logic [LANE_W-1:0] simple;

  always_comb begin
    case (op_i)
      IALU_AND: simple = a_i & b_i;
      IALU_OR: simple = a_i | b_i;
      IALU_XOR: simple = a_i ^ b_i;
      IALU_SLL: simple = shl_value;
      IALU_SRL, IALU_SRA: simple = shr_value[LANE_W-1:0];
      IALU_ZEXT, IALU_SEXT: begin
        simple = extend(a_i, width_i, vsew_e'(width_i - 3'(ext_i)), op_i == IALU_SEXT);
      end
      IALU_MERGE:
      simple = (slots_to_bits(v0_i, width_i) & b_i) | (~slots_to_bits(v0_i, width_i) & a_i);
      IALU_MV: simple = b_i;
      default: simple = sum;
    endcase
  end

  ialu_kind_e kind_q2;
  ialu_op_e op_q2;
  vsew_e width_q2;
  vsew_e shift_width_q2;
  logic [1:0] vxrm_q2;
  logic [LANE_W-1:0] a_q2;
  logic [LANE_W-1:0] b_q2;
  logic [LANE_W-1:0] sum_q2;
  logic [MAX_SLOTS-1:0] cout_q2;
  logic [MAX_SLOTS-1:0] equal_q2;
  logic [WIDE_W-1:0] shr_value_q2;
  logic [MAX_SLOTS-1:0] shr_round_q2;
  logic [MAX_SLOTS-1:0] shr_sticky_q2;
  logic [LANE_W-1:0] simple_q2;

  always_ff @(posedge clk_i) begin
    kind_q2        <= kind_i;
    op_q2          <= op_i;
    width_q2       <= width_i;
    shift_width_q2 <= shift_width;
    vxrm_q2        <= vxrm_i;
    a_q2           <= a_i;
    b_q2           <= b_i;
    sum_q2         <= sum;
    cout_q2        <= chunks_to_slots(chunk_cout, width_i);
    equal_q2       <= ~slot_any(a_i ^ b_i, width_i);
    shr_value_q2   <= shr_value;
    shr_round_q2   <= shr_round;
    shr_sticky_q2  <= shr_sticky;
    simple_q2      <= simple;
  end

  // Stage 2: compares
  logic [MAX_SLOTS-1:0] slot_valid;
  logic [MAX_SLOTS-1:0] sign_a;
  logic [MAX_SLOTS-1:0] sign_b;
  logic [MAX_SLOTS-1:0] sign_sum;
  logic [MAX_SLOTS-1:0] less_u;
  logic [MAX_SLOTS-1:0] less_s;
  logic [MAX_SLOTS-1:0] mask;

  assign slot_valid = slot_present(width_q2);
  assign sign_a = slot_signs(a_q2, width_q2);
  assign sign_b = slot_signs(b_q2, width_q2);
  assign sign_sum = slot_signs(sum_q2, width_q2);
  assign less_u = ~cout_q2;
  assign less_s = (sign_a ^ sign_b) & sign_a | ~(sign_a ^ sign_b) & less_u;

  always_comb begin
    case (op_q2)
      IALU_MSEQ: mask = equal_q2;
      IALU_MSNE: mask = ~equal_q2;
      IALU_MSLTU: mask = less_u;
      IALU_MSLT: mask = less_s;
      IALU_MSLEU: mask = less_u | equal_q2;
      IALU_MSLE: mask = less_s | equal_q2;
      IALU_MSGTU: mask = ~(less_u | equal_q2);
      IALU_MSGT: mask = ~(less_s | equal_q2);
      IALU_MADC: mask = cout_q2;
      IALU_MSBC: mask = ~cout_q2;
      default: mask = '0;
    endcase
  end

  // Min and max
  logic [MAX_SLOTS-1:0] pick_a;
  logic [LANE_W-1:0] pick_a_bits;

  always_comb begin
    case (op_q2)
      IALU_MINU: pick_a = less_u;
      IALU_MIN:  pick_a = less_s;
      IALU_MAXU: pick_a = ~less_u;
      default:   pick_a = ~less_s;
    endcase
  end

  assign pick_a_bits = slots_to_bits(pick_a, width_q2);

  // Saturating add and subtract
  logic [MAX_SLOTS-1:0] overflow;
  logic [LANE_W-1:0] limit;

  always_comb begin
    case (op_q2)
      IALU_SADDU: overflow = cout_q2;
      IALU_SSUBU: overflow = ~cout_q2;
      IALU_SADD: overflow = ~(sign_a ^ sign_b) & (sign_sum ^ sign_a);
      default: overflow = (sign_a ^ sign_b) & (sign_sum ^ sign_a);
    endcase
  end

  always_comb begin
    case (op_q2)
      IALU_SADDU: limit = '1;
      IALU_SSUBU: limit = '0;
      default: limit = slot_tops(width_q2) ^ ~slots_to_bits(sign_a, width_q2);
    endcase
  end

  logic [LANE_W-1:0] overflow_bits;
  logic [LANE_W-1:0] saturated;

  assign overflow_bits = slots_to_bits(overflow, width_q2);
  assign saturated = (overflow_bits & limit) | (~overflow_bits & sum_q2);

  // Averaging: the sum with its carry as a (w+1)-bit value, halved
  logic [MAX_SLOTS-1:0] extra;
  logic [LANE_W-1:0] half_sum;

  always_comb begin
    case (op_q2)
      IALU_AADDU: extra = cout_q2;
      IALU_AADD: extra = sign_a ^ sign_b ^ cout_q2;
      IALU_ASUBU: extra = ~cout_q2;
      default: extra = sign_a ^ ~sign_b ^ cout_q2;
    endcase
  end

  assign half_sum = (slot_tops(
      width_q2
  ) & slots_to_bits(
      extra, width_q2
  )) | (~slot_tops(
      width_q2
  ) & {1'b0, sum_q2[LANE_W-1:1]});

  // Rounding increment per slot
  logic [MAX_SLOTS-1:0] sum_bit0;
  logic [MAX_SLOTS-1:0] sum_bit1;
  logic [MAX_SLOTS-1:0] shr_lsb;
  logic [MAX_SLOTS-1:0] increment;

  always_comb begin
    sum_bit0 = '0;
    sum_bit1 = '0;
    shr_lsb  = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (width_q2 == vsew_e'(w)) begin
        for (int unsigned k = 0; k < (MAX_SLOTS >> w); k++) begin
          sum_bit0[k] = sum_q2[k*(CHUNK_W<<w)];
          sum_bit1[k] = sum_q2[k*(CHUNK_W<<w)+1];
        end
      end
      if (shift_width_q2 == vsew_e'(w)) begin
        for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
          if (k * (CHUNK_W << w) < WIDE_W) shr_lsb[k] = shr_value_q2[k*(CHUNK_W<<w)];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
      case (op_q2)
        IALU_AADDU, IALU_AADD, IALU_ASUBU, IALU_ASUB: begin
          increment[k] = round_up(vxrm_q2, sum_bit1[k], sum_bit0[k], 1'b0);
        end
        IALU_SSRL, IALU_SSRA, IALU_NCLIPU, IALU_NCLIP: begin
          increment[k] = round_up(vxrm_q2, shr_lsb[k], shr_round_q2[k], shr_sticky_q2[k]);
        end
        default: increment[k] = 1'b0;
      endcase
    end
  end

  // One incrementer serves averaging, scaling shifts and clips
  logic [WIDE_W-1:0] round_in;
  logic [WIDE_CHUNKS-1:0] round_start;
  logic [WIDE_CHUNKS-1:0] round_cin;
  logic [WIDE_W-1:0] rounded;
  logic [WIDE_CHUNKS-1:0] round_carry_unused;

  assign round_in = (kind_q2 == KIND_AVG) ? {{LANE_W{1'b0}}, half_sum} : shr_value_q2;

  always_comb begin
    round_start = '0;
    round_cin   = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (shift_width_q2 == vsew_e'(w)) begin
        for (int unsigned c = 0; c < WIDE_CHUNKS; c++) begin
          round_start[c] = (c % (1 << w)) == 0;
          round_cin[c]   = increment[(c>>w)%MAX_SLOTS];
        end
      end
    end
  end

  ev_ialu_add #(
      .WIDTH(WIDE_W)
  ) u_round (
      .a_i    (round_in),
      .b_i    ('0),
      .start_i(round_start),
      .cin_i  (round_cin),
      .sum_o  (rounded),
      .cout_o (round_carry_unused)
  );

  logic [LANE_W-1:0] early;

  always_comb begin
    case (kind_q2)
      KIND_MINMAX: early = (pick_a_bits & a_q2) | (~pick_a_bits & b_q2);
      KIND_SAT: early = saturated;
      default: early = simple_q2;
    endcase
  end

  ialu_kind_e kind_q3;
  ialu_op_e op_q3;
  vsew_e width_q3;
  logic [WIDE_W-1:0] rounded_q3;
  logic [LANE_W-1:0] early_q3;
  logic [MAX_SLOTS-1:0] mask_q3;
  logic [MAX_SLOTS-1:0] sat_q3;

  always_ff @(posedge clk_i) begin
    kind_q3    <= kind_q2;
    op_q3      <= op_q2;
    width_q3   <= width_q2;
    rounded_q3 <= rounded;
    early_q3   <= early;
    mask_q3    <= (kind_q2 == KIND_MASK) ? mask & slot_valid : '0;
    sat_q3     <= (kind_q2 == KIND_SAT) ? overflow & slot_valid : '0;
  end

  // Stage 3: narrowing clip and pack; vnsrl and vnsra take the low half
  localparam int unsigned NARROW_WIDTHS = 3;

  logic [NARROW_WIDTHS-1:0][LANE_W-1:0] low_half;
  logic [NARROW_WIDTHS-1:0][MAX_SLOTS-1:0] over_unsigned;
  logic [NARROW_WIDTHS-1:0][MAX_SLOTS-1:0] over_signed;
  logic [NARROW_WIDTHS-1:0][MAX_SLOTS-1:0] source_sign;

  for (genvar w = 0; w < NARROW_WIDTHS; w++) begin : g_narrow
    localparam int unsigned SIZE = CHUNK_W << w;
    localparam int unsigned SLOTS = MAX_SLOTS >> w;
    for (genvar k = 0; k < SLOTS; k++) begin : g_slot
      logic [2*SIZE-1:0] source;
      assign source = rounded_q3[2*k*SIZE+:2*SIZE];
      assign low_half[w][k*SIZE+:SIZE] = source[SIZE-1:0];
      assign over_unsigned[w][k] = |source[2*SIZE-1:SIZE];
      assign over_signed[w][k] = source[2*SIZE-1] ? ~&source[2*SIZE-1:SIZE-1]
          : |source[2*SIZE-1:SIZE-1];
      assign source_sign[w][k] = source[2*SIZE-1];
    end
    if (SLOTS < MAX_SLOTS) begin : g_absent
      assign over_unsigned[w][MAX_SLOTS-1:SLOTS] = '0;
      assign over_signed[w][MAX_SLOTS-1:SLOTS]   = '0;
      assign source_sign[w][MAX_SLOTS-1:SLOTS]   = '0;
    end
  end

  logic [1:0] narrow_sel;
  logic [MAX_SLOTS-1:0] clipped;
  logic [LANE_W-1:0] clipped_bits;
  logic [LANE_W-1:0] limit_narrow;
  logic [LANE_W-1:0] narrowed;

  assign narrow_sel = (width_q3 == SEW_8) ? 2'd0 : (width_q3 == SEW_16) ? 2'd1 : 2'd2;

  always_comb begin
    case (op_q3)
      IALU_NCLIPU: begin
        clipped      = over_unsigned[narrow_sel];
        limit_narrow = '1;
      end
      IALU_NCLIP: begin
        clipped      = over_signed[narrow_sel];
        limit_narrow = slot_tops(width_q3) ^ ~slots_to_bits(source_sign[narrow_sel], width_q3);
      end
      default: begin
        clipped      = '0;
        limit_narrow = '0;
      end
    endcase
  end

  assign clipped_bits = slots_to_bits(clipped, width_q3);
  assign narrowed = (clipped_bits & limit_narrow) | (~clipped_bits & low_half[narrow_sel]);

  always_ff @(posedge clk_i) begin
    mask_o <= mask_q3;
    case (kind_q3)
      KIND_NARROW: begin
        result_o <= narrowed;
        sat_o    <= clipped & slot_present(width_q3);
      end
      KIND_AVG, KIND_SSR: begin
        result_o <= rounded_q3[LANE_W-1:0];
        sat_o    <= '0;
      end
      default: begin
        result_o <= early_q3;
        sat_o    <= sat_q3;
      end
    endcase
  end

endmodule
