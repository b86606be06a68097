// ev_fma_back with the lane's tag, for layout on its own and as a macro of the lane
module ev_fma_back_lane
  import ev_pkg::*;
  import ev_fma_pkg::*;
(
    input  logic                                                 clk_i,
    input  fp_fmt_e                                              in_fmt_i,
    input  logic                  [           2:0]               in_rm_i,
    input  ev_lane_pkg::fma_tag_t                                in_tag_i,
    input  logic                  [   FRAME_W-1:0]               in_sum_i,
    input  logic                  [   FRAME_W-1:0]               in_carry_i,
    input  logic                  [   FRAME_W-1:0]               in_addend_i,
    input  fma_slice_t            [MAX_SLICES-1:0]               in_slice_i,
    output logic                  [    LANE_W-1:0]               out_result_o,
    output logic                  [           3:0][FFLAGS_W-1:0] out_fflags_o,
    output ev_lane_pkg::fma_tag_t                                out_tag_o
);

  ev_fma_back #(
      .tag_t(ev_lane_pkg::fma_tag_t)
  ) u_back (
      .clk_i       (clk_i),
      .in_fmt_i    (in_fmt_i),
      .in_rm_i     (in_rm_i),
      .in_tag_i    (in_tag_i),
      .in_sum_i    (in_sum_i),
      .in_carry_i  (in_carry_i),
      .in_addend_i (in_addend_i),
      .in_slice_i  (in_slice_i),
      .out_result_o(out_result_o),
      .out_fflags_o(out_fflags_o),
      .out_tag_o   (out_tag_o)
  );

endmodule
