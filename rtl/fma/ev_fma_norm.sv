// Normalization: one left shift of every region by the predicted count,
// limited by the headroom above the minimum exponent
module ev_fma_norm
  import ev_pkg::*;
  import ev_fma_pkg::*;
(
    input  fp_fmt_e                                fmt_i,
    input  logic       [   FRAME_W-1:0]            mag_i,
    input  logic       [MAX_SLICES-1:0][CNT_W-1:0] count_i,
    input  logic       [MAX_SLICES-1:0]            corr_i,
    input  fma_slice_t [MAX_SLICES-1:0]            slice_i,
    output logic       [   FRAME_W-1:0]            frame_o,
    output logic       [MAX_SLICES-1:0]            corr_o,
    output logic       [MAX_SLICES-1:0][EXP_W-1:0] exp_o
);

  logic [MAX_SLICES-1:0][AMT_W-1:0] amount;

  for (genvar k = 0; k < MAX_SLICES; k++) begin : g_slice
    logic [AMT_W-1:0] room;
    logic limited;

    always_comb begin
      if (slice_i[k].room[EXP_W-1]) room = '0;
      else if (slice_i[k].room > EXP_W'((1 << AMT_W) - 1)) room = '1;
      else room = AMT_W'(slice_i[k].room);
    end

    // The correction may only move one column further while room is left
    assign limited   = ({1'b0, room} <= {1'b0, count_i[k]});
    assign amount[k] = limited ? room : AMT_W'(count_i[k]);
    assign corr_o[k] = corr_i[k] & ~limited;
    assign exp_o[k]  = slice_i[k].room - EXP_W'(amount[k]);
  end

  ev_fma_segshift #(
      .LEFT(1'b1)
  ) u_shift (
      .fmt_i   (fmt_i),
      .data_i  (mag_i),
      .amount_i(amount),
      .data_o  (frame_o)
  );

endmodule
