// Assertions on the write pipe: write slots
module ev_lsu_wr_chk
  import ev_pkg::*;
  import ev_lsu_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic [$clog2(MAX_WRITES+1)-1:0] outstanding_q,
    input logic                            b_valid,
    input logic                            b_ready
);

  a_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q <= ($clog2(
      MAX_WRITES + 1
  ))'(MAX_WRITES));

  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (b_valid && b_ready) |-> (outstanding_q != '0));

endmodule

bind ev_lsu_wr ev_lsu_wr_chk u_ev_lsu_wr_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .outstanding_q(outstanding_q),
    .b_valid      (axi.b_valid),
    .b_ready      (axi.b_ready)
);
