// Operand exchange select. A widening micro-op takes its narrow source elements
// from lane 2*src_half + LANE/2, half LANE mod 2 of that word, and spreads narrow
// slot k into the low half of wide slot k. vzext/vsext by 2, 4 or 8 spread the same
// way from 1/2, 1/4 or 1/8 of a source word, picked by the step within the source
// row. A narrowing micro-op gets the two wide words its destination word covers,
// from the vs2 row read in the vs2 slot (lanes 0 and 1) or the one read in the vd
// slot (lanes 2 and 3). The scalar of a .vx, .vi or .vf form replaces vs1.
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
    input  logic                                               narrow_i,
    input  logic  [           1:0]                             ext_i,
    input  logic  [           2:0]                             step_i,
    input  logic                                               src_half_i,
    input  logic                                               use_scalar_i,
    input  logic  [      XLEN-1:0]                             scalar_i,
    output logic  [    LANE_W-1:0]                             vs1_o,
    output logic  [    WIDE_W-1:0]                             vs2_o,
    output logic  [    LANE_W-1:0]                             vd_o
);

  // SEW is at most 64, so its top bit is never set
  logic unused_sew;
  assign unused_sew = sew_i[2];

  localparam int unsigned HALF_W = LANE_W / 2;
  localparam int unsigned SRC_LANE_LO = LANE / 2;
  localparam int unsigned SRC_LANE_HI = 2 + LANE / 2;
  localparam int unsigned SRC_HALF = LANE % 2;

  // Narrow slot k of chunk moves to the low part of slot k at SEW wide_sew, which
  // is 2^factor times the narrow width
  function automatic logic [LANE_W-1:0] spread(logic [LANE_W-1:0] chunk, logic [1:0] wide_sew,
                                               logic [1:0] factor);
    logic [LANE_W-1:0] wide;
    int unsigned dest_w;
    int unsigned src_w;
    wide   = '0;
    dest_w = 8 << wide_sew;
    src_w  = dest_w >> factor;
    for (int unsigned k = 0; k < 8; k++) begin
      for (int unsigned b = 0; b < 32; b++) begin
        if (k < (LANE_W / dest_w) && b < src_w) wide[k*dest_w+b] = chunk[k*src_w+b];
      end
    end
    return wide;
  endfunction

  logic [XCHG_OPNDS-1:0][LANE_W-1:0] half_word;
  logic [XCHG_OPNDS-1:0][LANE_W-1:0] narrow_spread;
  logic [LANE_W-1:0] ext_chunk;
  logic [LANE_W-1:0] ext_word;
  logic [1:0] widened_sew;
  logic [WIDE_W-1:0] narrow_pair;

  always_comb begin
    logic [LANE_W-1:0] src;

    // Widening: half a word from the lane pair of this step
    widened_sew = sew_i[1:0] + 2'd1;
    for (int unsigned o = 0; o < XCHG_OPNDS; o++) begin
      src = src_half_i ? words_i[SRC_LANE_HI][o] : words_i[SRC_LANE_LO][o];
      half_word[o] = LANE_W'(src[SRC_HALF*HALF_W+:HALF_W]);
      narrow_spread[o] = spread(half_word[o], widened_sew, 2'd1);
    end

    // Extension: the part of vs2 that this step of the source row covers
    unique case (ext_i)
      2'd2: begin
        src = words_i[step_i[1:0]][XCHG_VS2];
        ext_chunk = LANE_W'(src[LANE*16+:16]);
      end
      2'd3: begin
        src = words_i[step_i[2:1]][XCHG_VS2];
        ext_chunk = LANE_W'(src[(step_i[0]*4+LANE)*8+:8]);
      end
      default: begin
        src = step_i[0] ? words_i[SRC_LANE_HI][XCHG_VS2] : words_i[SRC_LANE_LO][XCHG_VS2];
        ext_chunk = LANE_W'(src[SRC_HALF*HALF_W+:HALF_W]);
      end
    endcase
    ext_word = spread(ext_chunk, sew_i[1:0], ext_i);

    // Narrowing: two wide words of the vs2 row pair
    if (LANE < 2) begin
      narrow_pair = {words_i[2*SRC_HALF+1][XCHG_VS2], words_i[2*SRC_HALF][XCHG_VS2]};
    end else begin
      narrow_pair = {words_i[2*SRC_HALF+1][XCHG_VD], words_i[2*SRC_HALF][XCHG_VD]};
    end

    vs1_o = use_scalar_i ? scalar_i : widen_i ? narrow_spread[XCHG_VS1] : own_i[XCHG_VS1];
    if (narrow_i) vs2_o = narrow_pair;
    else if (ext_i != 2'd0) vs2_o = WIDE_W'(ext_word);
    else if (widen_i && !vs2_wide_i) vs2_o = WIDE_W'(narrow_spread[XCHG_VS2]);
    else vs2_o = WIDE_W'(own_i[XCHG_VS2]);
    vd_o = own_i[XCHG_VD];
  end

endmodule
