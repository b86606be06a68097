// Rounding and packing of every slice. The one-column correction of the
// leading-one prediction is applied first; tininess is detected after
// rounding, which needs a second rounding decision one column lower for a
// result just below the smallest normal.
module ev_fma_round
  import ev_pkg::*;
  import ev_fma_pkg::*;
(
    input  fp_fmt_e                                   fmt_i,
    input  logic       [           2:0]               rm_i,
    input  logic       [   FRAME_W-1:0]               frame_i,
    input  logic       [MAX_SLICES-1:0]               corr_i,
    input  logic       [MAX_SLICES-1:0][   EXP_W-1:0] exp_i,
    input  logic       [MAX_SLICES-1:0]               neg_i,
    input  logic       [MAX_SLICES-1:0]               zero_i,
    input  fma_slice_t [MAX_SLICES-1:0]               slice_i,
    output logic       [    LANE_W-1:0]               result_o,
    output logic       [MAX_SLICES-1:0][FFLAGS_W-1:0] fflags_o
);

  logic [NUM_FMTS-1:0][LANE_W-1:0] result_fmt;
  logic [NUM_FMTS-1:0][MAX_SLICES-1:0][FFLAGS_W-1:0] fflags_fmt;

  for (genvar f = 0; f < NUM_FMTS; f++) begin : g_fmt
    localparam int unsigned PREC = fmt_prec(f);
    localparam int unsigned EXPW = fmt_expw(f);
    localparam int unsigned SLOT = fmt_slot_w(f);
    localparam int unsigned RW = region_w(f);

    for (genvar k = 0; k < MAX_SLICES; k++) begin : g_slice
      if (k < fmt_slices(f)) begin : g_used
        localparam int unsigned BASE = region_base(f, k);

        logic [RW-1:0] norm;
        logic [PREC-2:0] frac;
        logic round_bit;
        logic sticky;
        logic round_low;
        logic sticky_low;
        logic signed [EXP_W-1:0] exp;
        logic sign;
        logic inexact;
        logic up;
        logic up_low;
        logic huge;
        logic [EXPW+PREC-2:0] rounded;
        logic [EXPW-1:0] exp_rounded;
        logic overflow;
        logic tiny;
        logic to_inf;
        logic [SLOT-1:0] value;
        logic [FFLAGS_W-1:0] flags;

        // Correction and rounding position
        assign norm = corr_i[k] ? {frame_i[BASE+:RW-1], 1'b0} : frame_i[BASE+:RW];

        always_comb begin
          if (slice_i[k].tiny) begin
            frac       = '0;
            round_bit  = 1'b0;
            sticky     = 1'b1;
            round_low  = 1'b0;
            sticky_low = 1'b1;
            exp        = '0;
          end else begin
            frac       = norm[RW-2-:PREC-1];
            round_bit  = norm[RW-1-PREC];
            sticky     = |norm[RW-2-PREC:0];
            round_low  = norm[RW-2-PREC];
            sticky_low = |norm[RW-3-PREC:0];
            exp        = $signed(exp_i[k]) - EXP_W'(corr_i[k]) + EXP_W'(norm[RW-1]);
          end
        end

        // Rounding decision
        assign sign    = slice_i[k].sign ^ neg_i[k];
        assign inexact = round_bit | sticky;

        always_comb begin
          unique case (rm_i)
            RM_RTZ: begin
              up     = 1'b0;
              up_low = 1'b0;
            end
            RM_RDN: begin
              up     = sign & inexact;
              up_low = sign & (round_low | sticky_low);
            end
            RM_RUP: begin
              up     = ~sign & inexact;
              up_low = ~sign & (round_low | sticky_low);
            end
            RM_RMM: begin
              up     = round_bit;
              up_low = round_low;
            end
            default: begin
              up     = round_bit & (sticky | frac[0]);
              up_low = round_low;
            end
          endcase
        end

        assign huge = (exp >= $signed(EXP_W'((1 << EXPW) - 1)));
        assign rounded = {exp[EXPW-1:0], frac} + (EXPW + PREC - 1)'(up);
        assign exp_rounded = rounded[EXPW+PREC-2-:EXPW];
        assign overflow = huge | (exp_rounded == '1);

        // Tiny after rounding: below the smallest normal even when rounded
        // at full precision with an unbounded exponent
        assign tiny = (exp_rounded == '0) ||
            ((exp == '0) && (exp_rounded == EXPW'(1)) && !(round_bit && up_low));
        assign to_inf = (rm_i == RM_RNE) || (rm_i == RM_RMM) || ((rm_i == RM_RUP) && !sign) ||
            ((rm_i == RM_RDN) && sign);

        always_comb begin
          flags = '0;
          if (slice_i[k].nan) begin
            value = {1'b0, {EXPW{1'b1}}, 1'b1, (PREC - 2)'(0)};
            flags[FLAG_NV] = slice_i[k].nv;
          end else if (slice_i[k].infinite) begin
            value = {slice_i[k].inf_sign, {EXPW{1'b1}}, (PREC - 1)'(0)};
          end else if (zero_i[k] && !slice_i[k].tiny) begin
            value = {slice_i[k].sub ? (rm_i == RM_RDN) : slice_i[k].sign, (SLOT - 1)'(0)};
          end else if (overflow) begin
            value = to_inf ? {sign, {EXPW{1'b1}}, (PREC - 1)'(0)}
                           : {sign, {(EXPW - 1) {1'b1}}, 1'b0, {(PREC - 1) {1'b1}}};
            flags[FLAG_OF] = 1'b1;
            flags[FLAG_NX] = 1'b1;
          end else begin
            value = {sign, rounded};
            flags[FLAG_UF] = tiny & inexact;
            flags[FLAG_NX] = inexact;
          end
        end

        assign result_fmt[f][k*SLOT+:SLOT] = value;
        assign fflags_fmt[f][k] = flags;
      end else begin : g_unused
        assign fflags_fmt[f][k] = '0;
      end
    end
  end

  always_comb begin
    result_o = '0;
    fflags_o = '0;
    for (int unsigned f = 0; f < NUM_FMTS; f++) begin
      if (fmt_i == fp_fmt_e'(f)) begin
        result_o = result_fmt[f];
        fflags_o = fflags_fmt[f];
      end
    end
  end

endmodule
