// Assertions for ev_opq
module ev_opq_chk #(
    parameter int unsigned DEPTH = 4
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       push_valid_i,
    input logic                       push_ready_o,
    input logic                       head_valid_o,
    input logic                       pop_i,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count <= CNT_W'(DEPTH));

  a_no_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (count == CNT_W'(DEPTH)) |-> !push_ready_o);

  a_head_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid_o == (count != 0));

  a_no_pop_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o);

  // ready comes from next cycle's fill level, so a push never overflows
  a_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (push_valid_i && push_ready_o && !(pop_i && head_valid_o)) |=> (count == $past(
      count
  ) + 1));

  a_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !push_ready_o);

endmodule

bind ev_opq ev_opq_chk #(
    .DEPTH(DEPTH)
) u_ev_opq_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(push_valid_i),
    .push_ready_o(push_ready_o),
    .head_valid_o(head_valid_o),
    .pop_i       (pop_i),
    .count       (count)
);
