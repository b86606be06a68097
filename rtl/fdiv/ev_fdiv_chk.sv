// Assertions for ev_fdiv: both handshakes, a held result and the step counter
module ev_fdiv_chk
  import ev_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                in_valid_i,
    input logic                in_ready_o,
    input logic                out_valid_o,
    input logic                out_soon_o,
    input logic                out_ready_i,
    input logic [        63:0] out_result_o,
    input logic [FFLAGS_W-1:0] out_fflags_o,
    input logic [   TAG_W-1:0] out_tag_o,
    input logic [         5:0] count_q,
    input logic                step
);

  // Reset
  a_no_accept_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !in_ready_o);

  a_no_result_after_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !out_valid_o);

  // One word at a time
  a_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && in_ready_o |=> !in_ready_o);

  a_not_both :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(in_ready_o && out_valid_o));

  // A result holds until taken
  a_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o && !out_ready_i |=>
      out_valid_o && $stable(
      out_result_o
  ) && $stable(
      out_fflags_o
  ) && $stable(
      out_tag_o
  ));

  a_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o && out_ready_i |=>
      !out_valid_o);

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !$isunknown(
      {out_result_o, out_fflags_o}
  ));

  // Every accepted word returns within the longest recurrence
  a_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && in_ready_o |->
      ##[1:48] out_valid_o);

  // The write arbiter of the lane claims a bank for the result on this warning
  a_soon :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_soon_o |=> out_valid_o);

  a_soon_not_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(out_soon_o && out_valid_o));

  a_step_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step |-> count_q != '0 && count_q <= 6'd33);

endmodule

bind ev_fdiv ev_fdiv_chk #(
    .TAG_W($bits(tag_t))
) u_ev_fdiv_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (in_valid_i),
    .in_ready_o  (in_ready_o),
    .out_valid_o (out_valid_o),
    .out_soon_o  (out_soon_o),
    .out_ready_i (out_ready_i),
    .out_result_o(out_result_o),
    .out_fflags_o(out_fflags_o),
    .out_tag_o   (out_tag_o),
    .count_q     (count_q),
    .step        (step)
);
