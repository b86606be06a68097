// SIMD left shift of a 64-bit word with a shift amount per slot
module ev_ialu_shl
  import ev_pkg::*;
  import ev_ialu_pkg::*;
(
    input  logic  [   LANE_W-1:0]            value_i,
    input  vsew_e                            width_i,
    input  logic  [MAX_SLOTS-1:0][AMT_W-1:0] amount_i,
    output logic  [   LANE_W-1:0]            value_o
);

  // Per-bit controls
  logic [LANE_W-1:0][AMT_W-1:0] bit_amount;

  always_comb begin
    bit_amount = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (width_i == vsew_e'(w)) begin
        for (int unsigned p = 0; p < LANE_W; p++) begin
          bit_amount[p] = amount_i[p>>(3+w)];
        end
      end
    end
  end

  // Log shifter
  logic [AMT_W:0][LANE_W-1:0] stage;

  assign stage[0] = value_i;

  for (genvar j = 0; j < AMT_W; j++) begin : g_stage
    for (genvar p = 0; p < LANE_W; p++) begin : g_bit
      if (p >= (1 << j)) begin : g_inside
        // The source bit lies in another slot at these widths
        localparam logic [3:0] EDGE = {
          (p % 64) < (1 << j), (p % 32) < (1 << j), (p % 16) < (1 << j), (p % 8) < (1 << j)
        };
        assign stage[j+1][p] = !bit_amount[p][j] ? stage[j][p]
            : EDGE[width_i[1:0]] ? 1'b0 : stage[j][p-(1<<j)];
      end else begin : g_bottom
        assign stage[j+1][p] = !bit_amount[p][j] & stage[j][p];
      end
    end
  end

  assign value_o = stage[AMT_W];

endmodule
