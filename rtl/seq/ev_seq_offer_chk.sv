// Assertions for ev_seq_offer
module ev_seq_offer_chk #(
    parameter  int unsigned DEPTH = 3,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             pop_i,
    input logic [CNT_W-1:0] count_o
);

  a_pop_filled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> count_o != '0);

endmodule

bind ev_seq_offer ev_seq_offer_chk #(
    .DEPTH(DEPTH)
) u_ev_seq_offer_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .pop_i  (pop_i),
    .count_o(count_o)
);
