// Operand exchange select. A widening micro-op takes its narrow source elements
// from lane 2*src_half + LANE/2, half LANE mod 2 of that word, and spreads narrow
// slot k into the low half of wide slot k. Wide and plain operands use the lane's
// own word, and the scalar of a .vf form replaces vs1.
module ev_xchg_sel
  import ev_pkg::*;
  import ev_lane_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input  logic  [ NUM_LANES-1:0][XCHG_OPNDS-1:0][LANE_W-1:0] words_i,
    input  logic  [XCHG_OPNDS-1:0][    LANE_W-1:0]             own_i,
    input  vsew_e                                              sew_i,
    input  logic                                               widen_i,
    input  logic                                               vs2_wide_i,
    input  logic                                               src_half_i,
    input  logic                                               use_scalar_i,
    input  logic  [      XLEN-1:0]                             scalar_i,
    output logic  [XCHG_OPNDS-1:0][    LANE_W-1:0]             opnd_o
);

  localparam int unsigned HALF_W = LANE_W / 2;
  localparam int unsigned SRC_LANE_LO = LANE / 2;
  localparam int unsigned SRC_LANE_HI = 2 + LANE / 2;
  localparam int unsigned SRC_HALF = LANE % 2;

  function automatic logic [LANE_W-1:0] spread(logic [HALF_W-1:0] half, vsew_e sew);
    logic [LANE_W-1:0] wide;
    wide = '0;
    case (sew)
      SEW_8:   for (int unsigned k = 0; k < 4; k++) wide[k*16+:8] = half[k*8+:8];
      SEW_16:  for (int unsigned k = 0; k < 2; k++) wide[k*32+:16] = half[k*16+:16];
      default: wide[HALF_W-1:0] = half;
    endcase
    return wide;
  endfunction

  logic [XCHG_OPNDS-1:0][LANE_W-1:0] src_word;
  logic [XCHG_OPNDS-1:0][LANE_W-1:0] narrow;

  always_comb begin
    for (int unsigned o = 0; o < XCHG_OPNDS; o++) begin
      src_word[o] = src_half_i ? words_i[SRC_LANE_HI][o] : words_i[SRC_LANE_LO][o];
      narrow[o]   = spread(src_word[o][SRC_HALF*HALF_W+:HALF_W], sew_i);
    end

    opnd_o[XCHG_VS1] = use_scalar_i ? scalar_i : widen_i ? narrow[XCHG_VS1] : own_i[XCHG_VS1];
    opnd_o[XCHG_VS2] = (widen_i && !vs2_wide_i) ? narrow[XCHG_VS2] : own_i[XCHG_VS2];
    opnd_o[XCHG_VD]  = own_i[XCHG_VD];
  end

endmodule
