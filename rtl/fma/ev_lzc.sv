// Leading-zero counter as a 2-bit-grouped binary tree over any width. We
// follow "Design and Optimization of the 108-bit Leading Zero Counter's
// Circuit", sections 2.1 to 2.4: every node splits its input into a
// power-of-two upper part and the remainder below, and the zero flag of the
// upper part selects between the two counts. The all-zero count of every
// sub-tree equals its width, so no padding or fix-up is needed.
module ev_lzc #(
    parameter  int unsigned WIDTH   = 16,
    localparam int unsigned COUNT_W = $clog2(WIDTH + 1)
) (
    input  logic [  WIDTH-1:0] data_i,
    output logic [COUNT_W-1:0] count_o,
    output logic               zero_o
);

  if (WIDTH == 1) begin : g_leaf1

    assign zero_o  = ~data_i[0];
    assign count_o = ~data_i[0];

  end else if (WIDTH == 2) begin : g_leaf2

    assign zero_o  = ~(data_i[1] | data_i[0]);
    assign count_o = {zero_o, ~data_i[1] & data_i[0]};

  end else begin : g_node

    localparam int unsigned HI_W = 1 << ($clog2(WIDTH) - 1);
    localparam int unsigned LO_W = WIDTH - HI_W;
    localparam int unsigned HI_CNT_W = $clog2(HI_W + 1);
    localparam int unsigned LO_CNT_W = $clog2(LO_W + 1);
    localparam int unsigned K = HI_CNT_W - 1;

    logic [HI_CNT_W-1:0] hi_count;
    logic [LO_CNT_W-1:0] lo_count;
    logic                hi_zero;
    logic                lo_zero;

    ev_lzc #(
        .WIDTH(HI_W)
    ) u_hi (
        .data_i (data_i[WIDTH-1:LO_W]),
        .count_o(hi_count),
        .zero_o (hi_zero)
    );

    ev_lzc #(
        .WIDTH(LO_W)
    ) u_lo (
        .data_i (data_i[LO_W-1:0]),
        .count_o(lo_count),
        .zero_o (lo_zero)
    );

    assign zero_o = hi_zero & lo_zero;

    // Equal halves: the lower count may reach 2^K and sets the top bit
    if (LO_W == HI_W) begin : g_even
      assign count_o = hi_zero ? {lo_count[K], ~lo_count[K], lo_count[K-1:0]} : {1'b0, hi_count};
    end else begin : g_odd
      logic [K-1:0] lo_ext;
      assign lo_ext  = K'(lo_count);
      assign count_o = hi_zero ? {1'b1, lo_ext} : hi_count;
    end

  end

endmodule
