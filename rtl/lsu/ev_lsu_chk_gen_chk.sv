// Assertions on the step generator of the page checker: index row requests
module ev_lsu_chk_gen_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic idx_req_fire,
    input logic idx_resp_valid,
    input logic idx_waiting,
    input logic rowq_push,
    input logic rowq_ready
);

  // Index rows: every response is expected, and the row queue never overflows
  logic [2:0] idx_inflight_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) idx_inflight_q <= '0;
    else idx_inflight_q <= idx_inflight_q + 3'(idx_req_fire) - 3'(idx_resp_valid);
  end

  a_idx_resp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idx_resp_valid |-> idx_inflight_q != '0);

  a_rowq_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rowq_push |-> rowq_ready);

  // An indexed access waiting for its ID has nothing in the step stages
  a_idx_wait_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idx_waiting |-> !idx_req_fire);

endmodule

bind ev_lsu_chk_gen ev_lsu_chk_gen_chk u_ev_lsu_chk_gen_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .idx_req_fire  (idx_req_fire),
    .idx_resp_valid(idx_rd.resp_valid),
    .idx_waiting   (gen_state_q == GEN_WAIT),
    .rowq_push     (idx_rd.resp_valid && (gen_state_q == GEN_INDEX) && !kill_i),
    .rowq_ready    (rowq_unused_ready)
);
