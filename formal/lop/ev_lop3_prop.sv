// Leading-one prediction at 16 bits: the mark is within one column of the
// true leading one of A + B - C, and the correction makes it exact
module ev_lop3_prop #(
    parameter  int unsigned WIDTH   = 16,
    localparam int unsigned COUNT_W = $clog2(WIDTH + 1)
) (
    input logic             clk_i,
    input logic [WIDTH-2:0] a_i,
    input logic [WIDTH-2:0] b_i,
    input logic [WIDTH-1:0] c_i
);

  logic [WIDTH-1:0] pos;
  logic [WIDTH-1:0] neg;
  logic [WIDTH-1:0] plus;
  logic [WIDTH-1:0] minus;

  ev_lop3 #(
      .WIDTH(WIDTH)
  ) u_lop (
      .a_i      ({1'b0, a_i}),
      .b_i      ({1'b0, b_i}),
      .c_i      (c_i),
      .seg_lsb_i(WIDTH'(1)),
      .pos_o    (pos),
      .neg_o    (neg),
      .plus_o   (plus),
      .minus_o  (minus)
  );

  // Exact difference and its leading zeros
  logic signed [WIDTH+1:0] diff;
  logic        [  WIDTH:0] mag;
  logic                    negative;
  logic        [COUNT_W:0] true_count;

  assign diff     = $signed({3'b000, a_i}) + $signed({3'b000, b_i}) - $signed({2'b00, c_i});
  assign negative = diff[WIDTH+1];
  assign mag      = negative ? (WIDTH + 1)'(-diff) : (WIDTH + 1)'(diff);

  always_comb begin
    true_count = (COUNT_W + 1)'(WIDTH);
    for (int i = 0; i < WIDTH; i++) begin
      if (mag[i]) true_count = (COUNT_W + 1)'(WIDTH - 1 - i);
    end
  end

  // Prediction and correction in both forms
  logic [COUNT_W-1:0] pos_count;
  logic [COUNT_W-1:0] neg_count;
  logic               pos_corr;
  logic               neg_corr;
  logic [COUNT_W-1:0] count;
  logic               corr;

  // Only the counts and the corrections are checked
  // verilator lint_off PINCONNECTEMPTY
  ev_lzc #(
      .WIDTH(WIDTH)
  ) u_lzc_pos (
      .data_i (pos),
      .count_o(pos_count),
      .zero_o ()
  );

  ev_lzc #(
      .WIDTH(WIDTH)
  ) u_lzc_neg (
      .data_i (neg),
      .count_o(neg_count),
      .zero_o ()
  );

  ev_fma_lopfix #(
      .WIDTH(WIDTH)
  ) u_fix_pos (
      .mark_i     (pos),
      .nonzero_i  (plus | minus),
      .bad_i      (minus),
      .found_o    (),
      .nonzero_o  (),
      .first_bad_o(),
      .pending_o  (),
      .corr_o     (pos_corr)
  );

  ev_fma_lopfix #(
      .WIDTH(WIDTH)
  ) u_fix_neg (
      .mark_i     (neg),
      .nonzero_i  (plus | minus),
      .bad_i      (plus),
      .found_o    (),
      .nonzero_o  (),
      .first_bad_o(),
      .pending_o  (),
      .corr_o     (neg_corr)
  );

  // verilator lint_on PINCONNECTEMPTY

  assign count = negative ? neg_count : pos_count;
  assign corr  = negative ? neg_corr : pos_corr;

  // Properties
  logic within_one;
  logic exact;

  assign within_one = (diff == '0) || (true_count == {1'b0, count}) ||
      (true_count == {1'b0, count} + 1'b1);
  assign exact = (diff == '0) || (true_count == {1'b0, count} + {{COUNT_W{1'b0}}, corr});

  always_ff @(posedge clk_i) begin
    a_within_one : assert (within_one);
    a_exact : assert (exact);
  end

endmodule
