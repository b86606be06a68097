// Assertions on the row assembly of the read pipe: plan order and the row carry
module ev_lsu_rd_asm_chk
  import ev_pkg::*;
  import ev_lsu_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 r_valid,
    input logic                 r_ready,
    input logic                 r_last,
    input logic                 plan_valid,
    input logic                 plan_data,
    input logic                 plan_last_beat,
    input logic                 s2_valid_q,
    input logic                 s2_marker_q,
    input logic [ROW_BYTES-1:0] s2_hi_q,
    input logic                 part_valid_q,
    input logic                 part_final_q,
    input logic [REL_ROW_W-1:0] part_row_q,
    input logic [REL_ROW_W-1:0] s2_row_q
);

  // every R beat leaving the R queue has a data plan entry and WLAST-like framing
  a_r_plan :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (r_valid && r_ready) |-> plan_valid && plan_data && (r_last == plan_last_beat));

  // unit-stride beats arrive without gaps, so a carried-over high part always meets its row
  a_no_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (s2_valid_q && !s2_marker_q && part_valid_q && !part_final_q &&
                    (part_row_q != s2_row_q) && (part_row_q != s2_row_q - 1'b1)) |-> (s2_hi_q == '0));

endmodule

bind ev_lsu_rd_asm ev_lsu_rd_asm_chk u_ev_lsu_rd_asm_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .r_valid       (rq_valid),
    .r_ready       (rq_pop),
    .r_last        (rq_head.last),
    .plan_valid    (plan.valid),
    .plan_data     (plan_data),
    .plan_last_beat(plan_last_beat),
    .s2_valid_q    (s2_valid_q),
    .s2_marker_q   (s2_marker_q),
    .s2_hi_q       (s2_hi_q),
    .part_valid_q  (part_valid_q),
    .part_final_q  (part_final_q),
    .part_row_q    (part_row_q),
    .s2_row_q      (s2_row_q)
);
