// Assertions on the load and store order records and the instruction tables
module ev_lsu_ord_chk
  import ev_pkg::*;
  import ev_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enter_i,
    input logic enter_store_i,
    input logic ld_push_ready,
    input logic st_push_ready,
    input logic ld_valid_o,
    input logic ld_pop_i,
    input logic st_valid_o,
    input logic st_pop_i
);

  a_ld_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (enter_i && !enter_store_i) |-> ld_push_ready);

  a_st_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (enter_i && enter_store_i) |-> st_push_ready);

  a_ld_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ld_pop_i |-> ld_valid_o);

  a_st_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) st_pop_i |-> st_valid_o);

endmodule

bind ev_lsu_ord ev_lsu_ord_chk u_ev_lsu_ord_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .enter_i      (enter_i),
    .enter_store_i(enter_store_i),
    .ld_push_ready(ld_push_ready),
    .st_push_ready(st_push_ready),
    .ld_valid_o   (ld_valid_o),
    .ld_pop_i     (ld_pop_i),
    .st_valid_o   (st_valid_o),
    .st_pop_i     (st_pop_i)
);
