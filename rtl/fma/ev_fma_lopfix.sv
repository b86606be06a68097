// Correction tree of the leading-one prediction. It finds the first mark of
// the predicted string and reports whether the first nonzero digit below that
// mark has the wrong sign (bad_i), which means the true leading one sits one
// column lower. The tree has the same shape as ev_lzc and runs beside it.
module ev_fma_lopfix #(
    parameter int unsigned WIDTH = 16
) (
    input  logic [WIDTH-1:0] mark_i,
    input  logic [WIDTH-1:0] nonzero_i,
    input  logic [WIDTH-1:0] bad_i,
    output logic             found_o,
    output logic             nonzero_o,
    output logic             first_bad_o,
    output logic             pending_o,
    output logic             corr_o
);

  if (WIDTH == 1) begin : g_leaf

    assign found_o     = mark_i[0];
    assign nonzero_o   = nonzero_i[0];
    assign first_bad_o = bad_i[0];
    assign pending_o   = mark_i[0];
    assign corr_o      = 1'b0;

  end else begin : g_node

    localparam int unsigned HI_W = 1 << ($clog2(WIDTH) - 1);
    localparam int unsigned LO_W = WIDTH - HI_W;

    logic hi_found;
    logic hi_nonzero;
    logic hi_first_bad;
    logic hi_pending;
    logic hi_corr;
    logic lo_found;
    logic lo_nonzero;
    logic lo_first_bad;
    logic lo_pending;
    logic lo_corr;

    ev_fma_lopfix #(
        .WIDTH(HI_W)
    ) u_hi (
        .mark_i     (mark_i[WIDTH-1:LO_W]),
        .nonzero_i  (nonzero_i[WIDTH-1:LO_W]),
        .bad_i      (bad_i[WIDTH-1:LO_W]),
        .found_o    (hi_found),
        .nonzero_o  (hi_nonzero),
        .first_bad_o(hi_first_bad),
        .pending_o  (hi_pending),
        .corr_o     (hi_corr)
    );

    ev_fma_lopfix #(
        .WIDTH(LO_W)
    ) u_lo (
        .mark_i     (mark_i[LO_W-1:0]),
        .nonzero_i  (nonzero_i[LO_W-1:0]),
        .bad_i      (bad_i[LO_W-1:0]),
        .found_o    (lo_found),
        .nonzero_o  (lo_nonzero),
        .first_bad_o(lo_first_bad),
        .pending_o  (lo_pending),
        .corr_o     (lo_corr)
    );

    assign found_o     = hi_found | lo_found;
    assign nonzero_o   = hi_nonzero | lo_nonzero;
    assign first_bad_o = hi_nonzero ? hi_first_bad : lo_first_bad;
    assign pending_o   = hi_found ? (hi_pending & ~lo_nonzero) : lo_pending;
    assign corr_o      = hi_found ? (hi_pending ? (lo_nonzero & lo_first_bad) : hi_corr) : lo_corr;

  end

endmodule
