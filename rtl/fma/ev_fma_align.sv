// Addend alignment. The addend starts just below the sign column of its
// region and shifts right; whatever passes below column 1 is kept as a
// sticky bit in column 0.
module ev_fma_align
  import ev_pkg::*;
  import ev_fma_pkg::*;
(
    input  fp_fmt_e                             fmt_i,
    input  logic    [    LANE_W-1:0]            man_i,
    input  logic    [MAX_SLICES-1:0][AMT_W-1:0] shift_i,
    output logic    [   FRAME_W-1:0]            addend_o
);

  logic [NUM_FMTS-1:0][FRAME_W-1:0] placed_fmt;
  logic [NUM_FMTS-1:0][MAX_SLICES-1:0] sticky_fmt;
  logic [FRAME_W-1:0] placed;
  logic [FRAME_W-1:0] shifted;
  logic [FRAME_W-1:0] sticky_bits;
  logic [FRAME_W-1:0] lsb_mask;

  for (genvar f = 0; f < NUM_FMTS; f++) begin : g_fmt
    localparam int unsigned PREC = fmt_prec(f);
    localparam int unsigned SLOT = fmt_slot_w(f);

    for (genvar k = 0; k < MAX_SLICES; k++) begin : g_slice
      if (k < fmt_slices(f)) begin : g_used
        logic [ PREC-1:0] mantissa;
        logic [ PREC-1:0] lost;
        logic [AMT_W-1:0] below;

        assign mantissa = man_i[k*SLOT+:PREC];

        // Mantissa bits that end below column 1
        assign below = (shift_i[k] > AMT_W'(2 * PREC + 4)) ? shift_i[k] - AMT_W'(2 * PREC + 4) : '0;
        always_comb begin
          for (int unsigned m = 0; m < PREC; m++) lost[m] = (AMT_W'(m) < below);
        end
        assign sticky_fmt[f][k] = |(mantissa & lost);
      end else begin : g_unused
        assign sticky_fmt[f][k] = 1'b0;
      end
    end

    always_comb begin
      placed_fmt[f] = '0;
      for (int unsigned k = 0; k < fmt_slices(f); k++) begin
        placed_fmt[f][region_base(f, k)+2*PREC+5+:PREC] = man_i[k*SLOT+:PREC];
      end
    end
  end

  // Format select
  always_comb begin
    placed      = '0;
    sticky_bits = '0;
    lsb_mask    = '0;
    for (int unsigned f = 0; f < NUM_FMTS; f++) begin
      if (fmt_i == fp_fmt_e'(f)) begin
        placed   = placed_fmt[f];
        lsb_mask = region_lsb_mask(f);
        for (int unsigned k = 0; k < fmt_slices(f); k++) begin
          sticky_bits[region_base(f, k)] = sticky_fmt[f][k];
        end
      end
    end
  end

  ev_fma_segshift #(
      .LEFT(1'b0)
  ) u_shift (
      .fmt_i   (fmt_i),
      .data_i  (placed),
      .amount_i(shift_i),
      .data_o  (shifted)
  );

  assign addend_o = (shifted & ~lsb_mask) | sticky_bits;

endmodule
