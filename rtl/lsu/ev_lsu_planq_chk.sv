// Assertions for ev_lsu_planq
module ev_lsu_planq_chk #(
    parameter int unsigned DEPTH = 40,
    parameter int unsigned CNT_W = 6,
    parameter int unsigned OUT_DEPTH = 3,
    parameter int unsigned OUT_CNT_W = 2
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 push_ready_o,
    input logic                 pop_valid_o,
    input logic                 pop_ready_i,
    input logic                 read,
    input logic                 direct,
    input logic                 read_pending_q,
    input logic [    CNT_W-1:0] count_q,
    input logic [    CNT_W-1:0] ram_count_q,
    input logic [OUT_CNT_W-1:0] out_count_q
);

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= DEPTH);

  // every entry sits in exactly one place
  a_count_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(count_q) == 32'(ram_count_q) + 32'(read_pending_q) + 32'(out_count_q));

  a_out_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(out_count_q) + 32'(read_pending_q) <= OUT_DEPTH);

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read |-> (ram_count_q != '0));

  // a direct push never passes an entry that is still in the RAM
  a_direct_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) direct |-> (ram_count_q == '0));

  // while anything is queued, the head is in the flop queue
  a_head_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (count_q != '0) |-> pop_valid_o);

  a_pop_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_o && !pop_ready_i |=>
      pop_valid_o);

  a_push_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (32'(count_q) < DEPTH) |-> push_ready_o);

endmodule

bind ev_lsu_planq ev_lsu_planq_chk #(
    .DEPTH    (DEPTH),
    .CNT_W    (CNT_W),
    .OUT_DEPTH(OUT_DEPTH),
    .OUT_CNT_W(OUT_CNT_W)
) u_ev_lsu_planq_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .push_ready_o  (push_ready_o),
    .pop_valid_o   (pop_valid_o),
    .pop_ready_i   (pop_ready_i),
    .read          (read),
    .direct        (direct),
    .read_pending_q(read_pending_q),
    .count_q       (count_q),
    .ram_count_q   (ram_count_q),
    .out_count_q   (out_count_q)
);
