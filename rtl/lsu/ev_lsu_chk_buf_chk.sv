// Assertions for ev_lsu_chk_buf
module ev_lsu_chk_buf_chk #(
    parameter int unsigned DEPTH = 512,
    parameter int unsigned CNT_W = 10
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             push_valid_i,
    input logic             push_ready_o,
    input logic             pop_valid_o,
    input logic             pop_ready_i,
    input logic             read,
    input logic             read_pending_q,
    input logic             out_push_ready,
    input logic [CNT_W-1:0] ram_count_q
);

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(ram_count_q) <= DEPTH);

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(ram_count_q) == DEPTH |->
      !push_ready_o);

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read |-> ram_count_q != '0);

  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_pending_q |-> out_push_ready);

  a_pop_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_o && !pop_ready_i |=>
      pop_valid_o);

  // Entries pushed while full would be lost
  a_push_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_i |-> push_ready_o);

endmodule

bind ev_lsu_chk_buf ev_lsu_chk_buf_chk #(
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_ev_lsu_chk_buf_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .push_valid_i  (push_valid_i),
    .push_ready_o  (push_ready_o),
    .pop_valid_o   (pop_valid_o),
    .pop_ready_i   (pop_ready_i),
    .read          (read),
    .read_pending_q(read_pending_q),
    .out_push_ready(out_push_ready),
    .ram_count_q   (ram_count_q)
);
