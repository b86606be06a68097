// Leading-one count of every region from the predicted strings. Both forms
// are counted, each with its own correction tree, and the sign of the sum
// selects one pair. The LZC has one tree per region of every format.
module ev_fma_lead
  import ev_pkg::*;
  import ev_fma_pkg::*;
(
    input  fp_fmt_e                             fmt_i,
    input  logic    [   FRAME_W-1:0]            pos_i,
    input  logic    [   FRAME_W-1:0]            neg_i,
    input  logic    [   FRAME_W-1:0]            plus_i,
    input  logic    [   FRAME_W-1:0]            minus_i,
    input  logic    [MAX_SLICES-1:0]            sign_i,
    output logic    [MAX_SLICES-1:0][CNT_W-1:0] count_o,
    output logic    [MAX_SLICES-1:0]            corr_o
);

  logic [NUM_FMTS-1:0][MAX_SLICES-1:0][CNT_W-1:0] count_fmt;
  logic [NUM_FMTS-1:0][MAX_SLICES-1:0] corr_fmt;

  for (genvar f = 0; f < NUM_FMTS; f++) begin : g_fmt
    localparam int unsigned RW = region_w(f);
    localparam int unsigned RCNT_W = $clog2(RW + 1);

    for (genvar k = 0; k < MAX_SLICES; k++) begin : g_slice
      if (k < fmt_slices(f)) begin : g_used
        localparam int unsigned BASE = region_base(f, k);
        logic [RCNT_W-1:0] pos_count;
        logic [RCNT_W-1:0] neg_count;
        logic pos_corr;
        logic neg_corr;
        logic [RW-1:0] nonzero;

        assign nonzero = plus_i[BASE+:RW] | minus_i[BASE+:RW];

        // Only the count and the correction leave the trees; a zero sum is
        // detected on the adder output instead
        // verilator lint_off PINCONNECTEMPTY
        ev_lzc #(
            .WIDTH(RW)
        ) u_lzc_pos (
            .data_i (pos_i[BASE+:RW]),
            .count_o(pos_count),
            .zero_o ()
        );

        ev_lzc #(
            .WIDTH(RW)
        ) u_lzc_neg (
            .data_i (neg_i[BASE+:RW]),
            .count_o(neg_count),
            .zero_o ()
        );

        ev_fma_lopfix #(
            .WIDTH(RW)
        ) u_fix_pos (
            .mark_i     (pos_i[BASE+:RW]),
            .nonzero_i  (nonzero),
            .bad_i      (minus_i[BASE+:RW]),
            .found_o    (),
            .nonzero_o  (),
            .first_bad_o(),
            .pending_o  (),
            .corr_o     (pos_corr)
        );

        ev_fma_lopfix #(
            .WIDTH(RW)
        ) u_fix_neg (
            .mark_i     (neg_i[BASE+:RW]),
            .nonzero_i  (nonzero),
            .bad_i      (plus_i[BASE+:RW]),
            .found_o    (),
            .nonzero_o  (),
            .first_bad_o(),
            .pending_o  (),
            .corr_o     (neg_corr)
        );
        // verilator lint_on PINCONNECTEMPTY

        assign count_fmt[f][k] = CNT_W'(sign_i[k] ? neg_count : pos_count);
        assign corr_fmt[f][k]  = sign_i[k] ? neg_corr : pos_corr;
      end else begin : g_unused
        assign count_fmt[f][k] = '0;
        assign corr_fmt[f][k]  = 1'b0;
      end
    end
  end

  always_comb begin
    count_o = '0;
    corr_o  = '0;
    for (int unsigned f = 0; f < NUM_FMTS; f++) begin
      if (fmt_i == fp_fmt_e'(f)) begin
        count_o = count_fmt[f];
        corr_o  = corr_fmt[f];
      end
    end
  end

endmodule
