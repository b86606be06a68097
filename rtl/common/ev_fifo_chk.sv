// Assertions for ev_fifo
module ev_fifo_chk #(
    parameter int unsigned DEPTH = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic push_valid_i,
    input logic push_ready_o,
    input logic pop_valid_o,
    input logic pop_ready_i,
    input logic [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  // the count width holds DEPTH and more only when DEPTH + 1 is no power of two
  if (DEPTH < (1 << CNT_W) - 1) begin : g_count_bound
    a_count_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= CNT_W'(DEPTH));
  end

  a_no_pop_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (count_o == 0) |-> !pop_valid_o);

  a_no_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (count_o == CNT_W'(DEPTH)) |-> !push_ready_o);

  // count follows the handshakes
  logic push;
  logic pop;

  assign push = push_valid_i & push_ready_o;
  assign pop  = pop_valid_o & pop_ready_i;

  a_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !flush_i |=> count_o == $past(
      count_o
  ) + CNT_W'($past(
      push
  )) - CNT_W'($past(
      pop
  )));

endmodule

bind ev_fifo ev_fifo_chk #(
    .DEPTH(DEPTH)
) u_ev_fifo_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .push_valid_i(push_valid_i),
    .push_ready_o(push_ready_o),
    .pop_valid_o (pop_valid_o),
    .pop_ready_i (pop_ready_i),
    .count_o     (count_o)
);
