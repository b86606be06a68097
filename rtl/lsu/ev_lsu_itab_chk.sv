// Assertions on the instruction table of an LSU pipe
module ev_lsu_itab_chk
  import ev_pkg::*;
  import ev_lsu_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [TAB_PTR_W-1:0] head_q,
    input logic [TAB_PTR_W-1:0] tail_q,
    input logic [TAB_PTR_W-1:0] used_q,
    input logic                 free_i,
    input logic                 prep_valid_q
);

  a_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_q <= TAB_PTR_W'(TAB_DEPTH));

  a_used_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   used_q == (tail_q - head_q + TAB_PTR_W'(prep_valid_q)));

  a_free_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_i |-> (head_q != tail_q));

  a_write_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   prep_valid_q |-> ((tail_q - head_q) < TAB_PTR_W'(TAB_DEPTH)));

endmodule

bind ev_lsu_itab ev_lsu_itab_chk u_ev_lsu_itab_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .head_q      (head_q),
    .tail_q      (tail_q),
    .used_q      (used_q),
    .free_i      (free_i),
    .prep_valid_q(prep_valid_q)
);
