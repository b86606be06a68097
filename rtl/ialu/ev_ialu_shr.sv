// SIMD right shift of a 128-bit word at one of four slot widths, logical or
// arithmetic, with a shift amount per slot. Besides the shifted word it gives
// each slot's round bit (the last bit shifted out) and sticky bit (any bit
// below it), which the fixed-point rounding needs.
module ev_ialu_shr
  import ev_pkg::*;
  import ev_ialu_pkg::*;
(
    input  logic  [   WIDE_W-1:0]            value_i,
    input  vsew_e                            width_i,
    input  logic                             arith_i,
    input  logic  [MAX_SLOTS-1:0][AMT_W-1:0] amount_i,
    output logic  [   WIDE_W-1:0]            value_o,
    output logic  [MAX_SLOTS-1:0]            round_o,
    output logic  [MAX_SLOTS-1:0]            sticky_o
);

  // Per-bit controls
  logic [WIDE_W-1:0][AMT_W-1:0] bit_amount;
  logic [WIDE_W-1:0]            fill;
  logic [WIDE_W-1:0]            below_amount;
  logic [WIDE_W-1:0]            below_round;

  always_comb begin
    bit_amount   = '0;
    fill         = '0;
    below_amount = '0;
    below_round  = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (width_i == vsew_e'(w)) begin
        for (int unsigned p = 0; p < WIDE_W; p++) begin
          bit_amount[p] = amount_i[(p>>(3+w))%MAX_SLOTS];
          fill[p] = arith_i & value_i[p-(p%(CHUNK_W<<w))+(CHUNK_W<<w)-1];
          below_amount[p] = 32'(bit_amount[p]) > p % (CHUNK_W << w);
          below_round[p] = 32'(bit_amount[p]) > p % (CHUNK_W << w) + 1;
        end
      end
    end
  end

  // Log shifter
  logic [AMT_W:0][WIDE_W-1:0] stage;

  assign stage[0] = value_i;

  for (genvar j = 0; j < AMT_W; j++) begin : g_stage
    for (genvar p = 0; p < WIDE_W; p++) begin : g_bit
      if (p + (1 << j) < WIDE_W) begin : g_inside
        // The source bit lies in another slot at these widths
        localparam logic [3:0] EDGE = {
          (p % 64) + (1 << j) >= 64,
          (p % 32) + (1 << j) >= 32,
          (p % 16) + (1 << j) >= 16,
          (p % 8) + (1 << j) >= 8
        };
        assign stage[j+1][p] = !bit_amount[p][j] ? stage[j][p]
            : EDGE[width_i[1:0]] ? fill[p] : stage[j][p+(1<<j)];
      end else begin : g_top
        assign stage[j+1][p] = bit_amount[p][j] ? fill[p] : stage[j][p];
      end
    end
  end

  assign value_o = stage[AMT_W];

  // Round and sticky per slot
  logic [WIDE_W-1:0] round_bits;
  logic [WIDE_W-1:0] sticky_bits;

  assign round_bits  = value_i & below_amount & ~below_round;
  assign sticky_bits = value_i & below_round;

  always_comb begin
    round_o  = '0;
    sticky_o = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (width_i == vsew_e'(w)) begin
        for (int unsigned p = 0; p < WIDE_W; p++) begin
          if ((p >> (3 + w)) < MAX_SLOTS) begin
            round_o[p>>(3+w)]  = round_o[p>>(3+w)] | round_bits[p];
            sticky_o[p>>(3+w)] = sticky_o[p>>(3+w)] | sticky_bits[p];
          end
        end
      end
    end
  end

endmodule
