// Stage 4 of the add: the rest of the carry tree, both sums (F - 1 and F)
// and the magnitude of every region selected by its sign
module ev_fma_add4
  import ev_pkg::*;
  import ev_fma_pkg::*;
#(
    parameter int unsigned FIRST_LEVELS = 4
) (
    input  fp_fmt_e                  fmt_i,
    input  logic    [   FRAME_W-1:0] half_i,
    input  logic    [   FRAME_W-1:0] gen_i,
    input  logic    [   FRAME_W-1:0] prop_i,
    input  logic    [   FRAME_W-1:0] stop_i,
    input  logic    [MAX_SLICES-1:0] sub_i,
    output logic    [   FRAME_W-1:0] mag_o,
    output logic    [MAX_SLICES-1:0] neg_o,
    output logic    [MAX_SLICES-1:0] zero_o
);

  localparam int unsigned LEVELS = $clog2(FRAME_W);

  // The carry out of the top column is never used
  // verilator lint_off UNUSEDSIGNAL
  logic [FRAME_W-1:0] gen;
  logic [FRAME_W-1:0] prop;
  // verilator lint_on UNUSEDSIGNAL
  logic [FRAME_W-1:0] carry0;
  logic [FRAME_W-1:0] carry1;
  logic [FRAME_W-1:0] sum0;
  logic [FRAME_W-1:0] sum1;

  // The stop flags are not needed after the last level
  // verilator lint_off PINCONNECTEMPTY
  ev_fma_prefix #(
      .FIRST(FIRST_LEVELS),
      .LAST (LEVELS)
  ) u_prefix (
      .gen_i (gen_i),
      .prop_i(prop_i),
      .stop_i(stop_i),
      .gen_o (gen),
      .prop_o(prop),
      .stop_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Carry into every column, without and with the +1 of each region
  assign carry0 = {gen[FRAME_W-2:0], 1'b0};
  assign carry1 = {gen[FRAME_W-2:0] | prop[FRAME_W-2:0], 1'b1};
  assign sum0   = half_i ^ carry0;
  assign sum1   = half_i ^ carry1;

  // Sign and magnitude per region
  logic [NUM_FMTS-1:0][FRAME_W-1:0] mag_fmt;
  logic [NUM_FMTS-1:0][MAX_SLICES-1:0] neg_fmt;
  logic [NUM_FMTS-1:0][MAX_SLICES-1:0] zero_fmt;

  for (genvar f = 0; f < NUM_FMTS; f++) begin : g_fmt
    localparam int unsigned RW = region_w(f);

    for (genvar k = 0; k < MAX_SLICES; k++) begin : g_slice
      if (k < fmt_slices(f)) begin : g_used
        localparam int unsigned BASE = region_base(f, k);
        logic [RW-1:0] mag;

        assign neg_fmt[f][k]        = sub_i[k] & sum1[BASE+RW-1];
        assign mag                  = neg_fmt[f][k] ? ~sum0[BASE+:RW] : sum1[BASE+:RW];
        assign mag_fmt[f][BASE+:RW] = mag;
        assign zero_fmt[f][k]       = (mag == '0);
      end else begin : g_unused
        assign neg_fmt[f][k]  = 1'b0;
        assign zero_fmt[f][k] = 1'b1;
      end
    end

    if (fmt_slices(f) * RW < FRAME_W) begin : g_spare
      assign mag_fmt[f][FRAME_W-1:fmt_slices(f)*RW] = '0;
    end
  end

  always_comb begin
    mag_o  = '0;
    neg_o  = '0;
    zero_o = '1;
    for (int unsigned f = 0; f < NUM_FMTS; f++) begin
      if (fmt_i == fp_fmt_e'(f)) begin
        mag_o  = mag_fmt[f];
        neg_o  = neg_fmt[f];
        zero_o = zero_fmt[f];
      end
    end
  end

endmodule
