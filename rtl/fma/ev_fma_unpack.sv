// Operand unpacking for every slice of one 64-bit word. A narrow operand
// (half width, low half of each slot) is widened exactly. With NORM_NARROW a
// narrow subnormal is also normalized, which the addend needs because the
// alignment assumes that an addend above the minimum exponent is normalized.
module ev_fma_unpack
  import ev_pkg::*;
  import ev_fma_pkg::*;
#(
    parameter bit NORM_NARROW = 1'b0
) (
    input  fp_fmt_e                    fmt_i,
    input  logic                       narrow_i,
    input  logic      [    LANE_W-1:0] word_i,
    output fma_opnd_t [MAX_SLICES-1:0] opnd_o
);

  fma_opnd_t [NUM_FMTS-1:0][MAX_SLICES-1:0] wide;
  fma_opnd_t [NUM_FMTS-1:0][MAX_SLICES-1:0] narrow;

  for (genvar f = 0; f < NUM_FMTS; f++) begin : g_fmt
    localparam int unsigned PREC = fmt_prec(f);
    localparam int unsigned EXPW = fmt_expw(f);
    localparam int unsigned SLOT = fmt_slot_w(f);
    localparam int BIAS = fmt_bias(f);

    for (genvar k = 0; k < MAX_SLICES; k++) begin : g_slice
      if (k < fmt_slices(f)) begin : g_used

        // Same-width operand
        logic [SLOT-1:0] bits;
        logic [EXPW-1:0] field;
        logic [PREC-2:0] frac;

        assign bits  = word_i[k*SLOT+:SLOT];
        assign field = bits[SLOT-2-:EXPW];
        assign frac  = bits[PREC-2:0];

        always_comb begin
          wide[f][k].sign = bits[SLOT-1];
          wide[f][k].zero = (field == '0) && (frac == '0);
          wide[f][k].infinite = (field == '1) && (frac == '0);
          wide[f][k].nan = (field == '1) && (frac != '0);
          wide[f][k].snan = (field == '1) && (frac != '0) && !frac[PREC-2];
          wide[f][k].exp = (field == '0) ? EXP_W'(1 - BIAS) : EXP_W'($signed({1'b0, field}) - BIAS);
          wide[f][k].man = MAN_W'({field != '0, frac});
        end

        // Half-width operand in the low half of the slot
        if (f > 0) begin : g_narrow
          localparam int unsigned NPREC = fmt_prec(f - 1);
          localparam int unsigned NEXPW = fmt_expw(f - 1);
          localparam int unsigned NSLOT = fmt_slot_w(f - 1);
          localparam int NBIAS = fmt_bias(f - 1);
          localparam int unsigned NCNT_W = $clog2(NPREC + 1);

          logic [ NSLOT-1:0] nbits;
          logic [ NEXPW-1:0] nfield;
          logic [ NPREC-1:0] nman;
          logic [ NPREC-1:0] nman_norm;
          logic [NCNT_W-1:0] nlead;

          assign nbits  = word_i[k*SLOT+:NSLOT];
          assign nfield = nbits[NSLOT-2-:NEXPW];
          assign nman   = {nfield != '0, nbits[NPREC-2:0]};

          if (NORM_NARROW) begin : g_norm
            // A zero mantissa is flagged by the decode below, not by the LZC
            // verilator lint_off PINCONNECTEMPTY
            ev_lzc #(
                .WIDTH(NPREC)
            ) u_lzc (
                .data_i (nman),
                .count_o(nlead),
                .zero_o ()
            );
            // verilator lint_on PINCONNECTEMPTY
            assign nman_norm = nman << nlead;
          end else begin : g_raw
            assign nlead     = '0;
            assign nman_norm = nman;
          end

          always_comb begin
            narrow[f][k].sign = nbits[NSLOT-1];
            narrow[f][k].zero = (nfield == '0) && (nbits[NPREC-2:0] == '0);
            narrow[f][k].infinite = (nfield == '1) && (nbits[NPREC-2:0] == '0);
            narrow[f][k].nan = (nfield == '1) && (nbits[NPREC-2:0] != '0);
            narrow[f][k].snan = (nfield == '1) && (nbits[NPREC-2:0] != '0) && !nbits[NPREC-2];
            narrow[f][k].exp = (nfield == '0) ? EXP_W'(1 - NBIAS - $signed({1'b0, nlead})) :
                EXP_W'($signed({1'b0, nfield}) - NBIAS);
            narrow[f][k].man = MAN_W'({nman_norm, (PREC - NPREC)'(0)});
          end
        end else begin : g_no_narrow
          assign narrow[f][k] = wide[f][k];
        end

      end else begin : g_unused
        assign wide[f][k]   = '0;
        assign narrow[f][k] = '0;
      end
    end
  end

  // Format select
  always_comb begin
    opnd_o = '0;
    for (int unsigned f = 0; f < NUM_FMTS; f++) begin
      if (fmt_i == fp_fmt_e'(f)) opnd_o = narrow_i ? narrow[f] : wide[f];
    end
  end

endmodule
