// Radix-4 Booth encoding of the multiplier. The slices of b are packed so
// that every slice starts on a digit boundary with zeros above it, so the
// same 27 digits serve one FP64, two FP32 or four FP16 multipliers.
module ev_fma_booth
  import ev_pkg::*;
  import ev_fma_pkg::*;
(
    input  fp_fmt_e                    fmt_i,
    input  fma_opnd_t [MAX_SLICES-1:0] b_i,
    output logic      [BOOTH_ROWS-1:0] neg_o,
    output logic      [BOOTH_ROWS-1:0] one_o,
    output logic      [BOOTH_ROWS-1:0] two_o
);

  // Slice packing, bit 0 is the implicit zero below the multiplier
  logic [NUM_FMTS-1:0][BPACK_W-1:0] packed_fmt;
  logic [BPACK_W-1:0] packed_b;

  for (genvar f = 0; f < NUM_FMTS; f++) begin : g_fmt
    always_comb begin
      packed_fmt[f] = '0;
      for (int unsigned k = 0; k < fmt_slices(f); k++) begin
        packed_fmt[f][1+2*slice_rows(f)*k+:fmt_prec(f)] = b_i[k].man[fmt_prec(f)-1:0];
      end
    end
  end

  always_comb begin
    packed_b = '0;
    for (int unsigned f = 0; f < NUM_FMTS; f++) begin
      if (fmt_i == fp_fmt_e'(f)) packed_b = packed_fmt[f];
    end
  end

  // Digit = -2 x2 + x1 + x0
  for (genvar r = 0; r < BOOTH_ROWS; r++) begin : g_digit
    logic x2;
    logic x1;
    logic x0;

    assign x2       = packed_b[2*r+2];
    assign x1       = packed_b[2*r+1];
    assign x0       = packed_b[2*r];
    assign neg_o[r] = x2;
    assign one_o[r] = x1 ^ x0;
    assign two_o[r] = (x2 & ~x1 & ~x0) | (~x2 & x1 & x0);
  end

endmodule
