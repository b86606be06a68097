// Assertions on the request side of the read pipe: read slots
module ev_lsu_rd_req_chk
  import ev_pkg::*;
  import ev_lsu_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [OUT_CNT_W-1:0] outstanding_q
);

  a_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q <= OUT_CNT_W'(MAX_READS));

endmodule

bind ev_lsu_rd_req ev_lsu_rd_req_chk u_ev_lsu_rd_req_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .outstanding_q(outstanding_q)
);
