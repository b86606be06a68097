// Logarithmic shifter over the frame that shifts every region by its own
// amount and never moves a bit across a region boundary
module ev_fma_segshift
  import ev_pkg::*;
  import ev_fma_pkg::*;
#(
    parameter bit LEFT = 1'b0
) (
    input  fp_fmt_e                             fmt_i,
    input  logic    [   FRAME_W-1:0]            data_i,
    input  logic    [MAX_SLICES-1:0][AMT_W-1:0] amount_i,
    output logic    [   FRAME_W-1:0]            data_o
);

  logic [FRAME_W-1:0] level[AMT_W+1];

  assign level[0] = data_i;

  for (genvar l = 0; l < AMT_W; l++) begin : g_level
    localparam int unsigned STEP = 1 << l;

    for (genvar i = 0; i < FRAME_W; i++) begin : g_bit
      localparam int SRC = LEFT ? i - STEP : i + STEP;
      logic [NUM_FMTS-1:0] take;
      logic [NUM_FMTS-1:0] from;

      for (genvar f = 0; f < NUM_FMTS; f++) begin : g_fmt
        localparam int unsigned SLICE = slice_of(f, i);
        localparam bit SRC_OK = (SRC >= 0) && (SRC < FRAME_W) && (SLICE != MAX_SLICES) && (slice_of(
            f, SRC
        ) == SLICE);

        if (SLICE != MAX_SLICES) begin : g_in
          assign take[f] = (fmt_i == fp_fmt_e'(f)) && amount_i[SLICE][l];
        end else begin : g_out
          assign take[f] = 1'b0;
        end

        if (SRC_OK) begin : g_src
          assign from[f] = level[l][SRC];
        end else begin : g_fill
          assign from[f] = 1'b0;
        end
      end

      assign level[l+1][i] = |take ? |(take & from) : level[l][i];
    end
  end

  assign data_o = level[AMT_W];

endmodule
