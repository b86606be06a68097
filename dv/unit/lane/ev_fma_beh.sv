// Behavioral stand-in for ev_fma in the lane testbench: five-cycle pipeline,
// exact for the small-integer and infinite operands that the testbench uses
module ev_fma
  import ev_pkg::*;
  import ev_lane_tb_pkg::*;
#(
    parameter type tag_t = logic
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               in_valid_i,
    input  fp_fmt_e                            in_fmt_i,
    input  logic                               in_a_narrow_i,
    input  logic                               in_b_narrow_i,
    input  logic                               in_c_narrow_i,
    input  logic    [LANE_W-1:0]               in_a_i,
    input  logic    [LANE_W-1:0]               in_b_i,
    input  logic    [LANE_W-1:0]               in_c_i,
    input  logic                               in_b_one_i,
    input  logic                               in_mul_only_i,
    input  logic                               in_neg_prod_i,
    input  logic                               in_neg_addend_i,
    input  logic    [       2:0]               in_rm_i,
    input  tag_t                               in_tag_i,
    output logic                               out_valid_o,
    output logic    [LANE_W-1:0]               out_result_o,
    output logic    [       3:0][FFLAGS_W-1:0] out_fflags_o,
    output tag_t                               out_tag_o
);

  localparam int unsigned LATENCY = 5;

  function automatic fpval_t operand(logic [LANE_W-1:0] word, int unsigned slot, fp_fmt_e fmt,
                                     logic narrow);
    int unsigned w = fmt_width(fmt);
    logic [63:0] bits = (word >> (slot * w));
    if (narrow) return decode(bits & ((64'd1 << (w / 2)) - 1), half_fmt(fmt));
    return decode((w == 64) ? bits : bits & ((64'd1 << w) - 1), fmt);
  endfunction

  logic [LATENCY-1:0] valid_q;
  logic [LATENCY-1:0][LANE_W-1:0] result_q;
  logic [LATENCY-1:0][3:0][FFLAGS_W-1:0] fflags_q;
  tag_t tag_q[LATENCY];

  logic [LANE_W-1:0] result;
  logic [3:0][FFLAGS_W-1:0] fflags;

  always_comb begin
    int unsigned w;
    fpval_t a;
    fpval_t b;
    fpval_t c;
    fpval_t r;
    bit nv;
    w = fmt_width(in_fmt_i);
    result = '0;
    fflags = '0;
    for (int unsigned s = 0; s < 64 / w; s++) begin
      a = operand(in_a_i, s, in_fmt_i, in_a_narrow_i);
      b = operand(in_b_i, s, in_fmt_i, in_b_narrow_i);
      c = operand(in_c_i, s, in_fmt_i, in_c_narrow_i);
      if (in_b_one_i) b = '{is_nan: 1'b0, is_inf: 1'b0, sign: 1'b0, mag: 1.0};
      r = fused(a, b, in_neg_prod_i, c, in_neg_addend_i, in_mul_only_i, in_rm_i, nv);
      result |= (encode(r, in_fmt_i) & ((w == 64) ? '1 : (64'd1 << w) - 1)) << (s * w);
      fflags[s][FLAG_NV] = nv;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid_i};
    end
    result_q <= {result_q[LATENCY-2:0], result};
    fflags_q <= {fflags_q[LATENCY-2:0], fflags};
    tag_q[0] <= in_tag_i;
    for (int i = 1; i < LATENCY; i++) tag_q[i] <= tag_q[i-1];
  end

  assign out_valid_o = valid_q[LATENCY-1];
  assign out_result_o = result_q[LATENCY-1];
  assign out_fflags_o = fflags_q[LATENCY-1];
  assign out_tag_o = tag_q[LATENCY-1];

endmodule
