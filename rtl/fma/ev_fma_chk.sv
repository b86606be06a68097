// Assertions for ev_fma: fixed latency, tags, known outputs, and the
// leading-one prediction and single normalization shift on live data
module ev_fma_chk
  import ev_pkg::*;
  import ev_fma_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      in_valid_i,
    input logic       [     TAG_W-1:0]               in_tag_i,
    input logic                                      out_valid_o,
    input logic       [    LANE_W-1:0]               out_result_o,
    input logic       [           3:0][FFLAGS_W-1:0] out_fflags_o,
    input logic       [     TAG_W-1:0]               out_tag_o,
    input logic       [           4:2]               valid_q,
    input logic       [   FRAME_W-1:0]               lop_a,
    input logic       [   FRAME_W-1:0]               lop_b,
    input logic       [   FRAME_W-1:0]               seg_lsb,
    input fp_fmt_e                                   fmt_q4,
    input logic       [   FRAME_W-1:0]               mag,
    input logic       [MAX_SLICES-1:0]               mag_zero,
    input logic       [MAX_SLICES-1:0][   CNT_W-1:0] lead_count,
    input logic       [MAX_SLICES-1:0]               lead_corr,
    input fp_fmt_e                                   fmt_q5,
    input logic       [   FRAME_W-1:0]               norm_frame_q5,
    input logic       [MAX_SLICES-1:0]               norm_corr_q5,
    input logic       [MAX_SLICES-1:0][   EXP_W-1:0] norm_exp_q5,
    input logic       [MAX_SLICES-1:0]               mag_zero_q5,
    input fma_slice_t [MAX_SLICES-1:0]               slice_q5
);

  localparam int unsigned LATENCY = 5;

  // Cycles out of reset. A property looks k cycles back only with reset_free[k]
  // set, so that it never reads the junk that flops hold before a reset.
  logic [LATENCY:1] reset_free;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_free <= '0;
    end else begin
      reset_free <= {reset_free[LATENCY-1:1], 1'b1};
    end
  end

  // Pipeline
  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##LATENCY out_valid_o);

  a_no_extra_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> reset_free[LATENCY] && $past(
      in_valid_i, LATENCY
  ));

  a_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reset_free[LATENCY] && out_valid_o |-> out_tag_o == $past(
      in_tag_i, LATENCY
  ));

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !$isunknown(
      {out_result_o, out_fflags_o}
  ));

  for (genvar k = 0; k < 4; k++) begin : g_flag
    a_no_dz :
    assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !out_fflags_o[k][FLAG_DZ]);
  end

  // The leading-one proof takes A and B with a zero top bit, so that no
  // transfer leaves the top column. Here every segment of the frame must
  // meet it.
  logic [FRAME_W-1:0] seg_top;

  assign seg_top = {1'b1, {(FRAME_W - 1) {1'b0}}} | (seg_lsb >> 1);

  a_lop_top_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[2] |-> ((lop_a | lop_b) & seg_top) == '0);

  // Leading-one prediction per region
  function automatic int unsigned lead_zeros(logic [FRAME_W-1:0] value, int unsigned base,
                                             int unsigned width);
    for (int i = int'(width) - 1; i >= 0; i--) begin
      if (value[base+i]) return width - 1 - i;
    end
    return width;
  endfunction

  for (genvar k = 0; k < MAX_SLICES; k++) begin : g_slice
    int unsigned true_count;
    int unsigned top_q5;
    logic active_q4;
    logic active_q5;

    always_comb begin
      true_count = 0;
      active_q4  = 1'b0;
      active_q5  = 1'b0;
      top_q5     = 0;
      for (int unsigned f = 0; f < NUM_FMTS; f++) begin
        if (fmt_q4 == fp_fmt_e'(f) && k < fmt_slices(f)) begin
          active_q4  = 1'b1;
          true_count = lead_zeros(mag, region_base(f, k), region_w(f));
        end
        if (fmt_q5 == fp_fmt_e'(f) && k < fmt_slices(f)) begin
          active_q5 = 1'b1;
          top_q5    = region_base(f, k) + region_w(f) - 1;
        end
      end
    end

    // The mark is the leading one or one column above it
    a_lop_within_one :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[3] && active_q4 && !mag_zero[k] |->
        true_count == 32'(lead_count[k]) || true_count == 32'(lead_count[k]) + 1);

    // The correction makes the count exact
    a_lop_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[3] && active_q4 && !mag_zero[k] |->
        true_count == 32'(lead_count[k]) + 32'(lead_corr[k]));

    // One shift plus the correction normalizes unless the exponent floor
    // was reached
    a_normalized :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[4] && active_q5 && !mag_zero_q5[k] && !slice_q5[k].tiny && norm_exp_q5[k] != '0
        |-> norm_frame_q5[top_q5-32'(norm_corr_q5[k])]);
  end

endmodule

bind ev_fma ev_fma_chk #(
    .TAG_W($bits(tag_t))
) u_ev_fma_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .in_valid_i   (in_valid_i),
    .in_tag_i     (in_tag_i),
    .out_valid_o  (out_valid_o),
    .out_result_o (out_result_o),
    .out_fflags_o (out_fflags_o),
    .out_tag_o    (out_tag_o),
    .valid_q      (valid_q[4:2]),
    .lop_a        (u_back.lop_a),
    .lop_b        (u_back.lop_b),
    .seg_lsb      (u_back.seg_lsb),
    .fmt_q4       (u_back.fmt_q4),
    .mag          (u_back.mag),
    .mag_zero     (u_back.mag_zero),
    .lead_count   (u_back.lead_count),
    .lead_corr    (u_back.lead_corr),
    .fmt_q5       (u_back.fmt_q5),
    .norm_frame_q5(u_back.norm_frame_q5),
    .norm_corr_q5 (u_back.norm_corr_q5),
    .norm_exp_q5  (u_back.norm_exp_q5),
    .mag_zero_q5  (u_back.mag_zero_q5),
    .slice_q5     (u_back.slice_q5)
);
