// Assertions for ev_red
module ev_red_chk
  import ev_pkg::*;
  import ev_red_pkg::*;
#(
    parameter int unsigned CREDIT_W = $clog2(RED_LANE_ROWS + 1)
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 instr_valid_i,
    input logic                                 instr_ready_i,
    input logic                                 rd_req_valid_i,
    input logic                                 rd_req_ready_i,
    input logic [  ROW_IDX_W-1:0]               rd_req_row_i,
    input logic                                 rsp_valid_i,
    input logic                                 rsp_tag_valid_i,
    input logic                                 wr_valid_i,
    input logic                                 wr_ready_i,
    input logic [  ROW_IDX_W-1:0]               wr_row_i,
    input logic [  ROW_BYTES-1:0]               wr_be_i,
    input logic                                 busy_i,
    input logic                                 done_valid_i,
    input logic                                 prog_rd_valid_i,
    input logic                                 prog_wr_valid_i,
    input logic                                 int_valid_i,
    input logic                                 sum_valid_i,
    input logic                                 order_issue_i,
    input logic                                 order_busy_i,
    input logic                                 order_back_i,
    input logic [  NUM_LANES-1:0][CREDIT_W-1:0] credit_i,
    input logic                                 lane_send_i,
    input logic [  NUM_LANES-1:0]               row_taken_i,
    input logic [ORDER_CNT_W-1:0]               order_count_i,
    input logic                                 order_send_i,
    input logic                                 order_row_i,
    input logic                                 order_room_i,
    input logic                                 order_row_free_i
);

  // Nothing is offered in reset
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !rd_req_valid_i && !wr_valid_i && !instr_ready_i);

  // One instruction at a time
  a_take_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (instr_valid_i && instr_ready_i) |-> !busy_i);

  // Every read response has its tag
  a_rsp_tagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> rsp_tag_valid_i);

  // Requests hold until taken
  a_rd_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rd_req_valid_i && !rd_req_ready_i) |=> rd_req_valid_i && $stable(
      rd_req_row_i
  ));

  a_wr_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wr_valid_i && !wr_ready_i) |=> wr_valid_i && $stable(
      wr_row_i
  ) && $stable(
      wr_be_i
  ));

  // Only element 0 of vd is written, in lane 0
  a_wr_element0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_i |-> wr_be_i != '0 && wr_be_i[ROW_BYTES-1:LANE_BYTES] == '0 && !wr_row_i[0]);

  // Progress and done are reported while an instruction is held
  a_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_i |=> !done_valid_i);

  a_rd_prog_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prog_rd_valid_i |=> !prog_rd_valid_i);

  a_wr_prog_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prog_wr_valid_i |=> !prog_wr_valid_i);

  // The two datapaths never finish together
  a_one_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(int_valid_i && sum_valid_i));

  // The ordered sum has one add in flight, and the next one follows its result
  a_order_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      order_issue_i |-> !order_busy_i || order_back_i);

  // Lane row credits: a row is sent only with a credit, a credit comes back only
  // for a row that was sent, and every credit is back when the instruction is done
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_credit
    a_credit_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        credit_i[l] <= CREDIT_W'(RED_LANE_ROWS));

    a_send_with_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lane_send_i |-> credit_i[l] != '0);

    a_return_owed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        row_taken_i[l] |-> credit_i[l] != CREDIT_W'(RED_LANE_ROWS));

    a_credit_back :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        done_valid_i |-> credit_i[l] == CREDIT_W'(RED_LANE_ROWS));
  end

  // Ordered row buffer: reserved at the request, so a response always finds a free row
  a_order_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      order_count_i <= ORDER_CNT_W'(ORDER_ROWS));

  a_order_send_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_send_i |-> order_room_i);

  a_order_row_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_row_i |-> order_row_free_i);

  a_order_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_i |-> order_count_i == '0);

  // Nothing reaches a datapath while the unit is idle
  a_quiet_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !busy_i |-> !int_valid_i && !sum_valid_i && !order_issue_i);

endmodule

bind ev_red ev_red_chk u_ev_red_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .instr_valid_i   (instr.valid),
    .instr_ready_i   (instr.ready),
    .rd_req_valid_i  (vrf_rd.req_valid),
    .rd_req_ready_i  (vrf_rd.req_ready),
    .rd_req_row_i    (vrf_rd.req_row),
    .rsp_valid_i     (vrf_rd.resp_valid),
    .rsp_tag_valid_i (rsp_tag_valid),
    .wr_valid_i      (vrf_wr.valid),
    .wr_ready_i      (vrf_wr.ready),
    .wr_row_i        (vrf_wr.row),
    .wr_be_i         (vrf_wr.be),
    .busy_i          (busy_o),
    .done_valid_i    (done.valid),
    .prog_rd_valid_i (prog.rd_valid),
    .prog_wr_valid_i (prog.wr_valid),
    .int_valid_i     (int_valid),
    .sum_valid_i     (sum_valid),
    .order_issue_i   (u_fsum.order_issue),
    .order_busy_i    (u_fsum.busy_q),
    .order_back_i    (u_fsum.order_back),
    .credit_i        (credit_q),
    .lane_send_i     (lane_send),
    .row_taken_i     (row_taken),
    .order_count_i   (u_ostream.count_q),
    .order_send_i    (order_send),
    .order_row_i     (u_ostream.row_valid_i),
    .order_room_i    (order_room),
    .order_row_free_i(!u_ostream.full_q[u_ostream.wr_ptr_q])
);
