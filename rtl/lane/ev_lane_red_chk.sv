// Assertions for ev_lane_red
module ev_lane_red_chk
  import ev_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic row_push,
    input logic row_room,
    input logic issue,
    input logic flight_room,
    input logic unit_back,
    input logic flight_avail,
    input logic res_room,
    input logic [2:0] units_back,
    input logic res_valid,
    input logic row_avail,
    input logic res_avail,
    input logic [3:0] outstanding
);

  // ev_red offers a row only with a credit, so the row queue never overflows
  a_row_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_push |-> row_room);

  // The credit of adds keeps both queues of adds from overflowing
  a_flight_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> flight_room);

  a_res_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unit_back |-> res_room);

  a_outstanding_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding <= 4'd8);

  // Every unit result belongs to an add in flight, and one unit at a time answers
  a_back_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unit_back |-> flight_avail);

  a_one_unit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(units_back));

  // The result leaves with nothing left behind
  a_result_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_valid |-> !row_avail && !res_avail && outstanding == '0);

endmodule

bind ev_lane_red ev_lane_red_chk u_ev_lane_red_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .row_push    (red.row_valid),
    .row_room    (u_rows.push_ready_o),
    .issue       (issue),
    .flight_room (u_flight.push_ready_o),
    .unit_back   (unit_back),
    .flight_avail(flight_avail),
    .res_room    (u_results.push_ready_o),
    .units_back  ({cvt_valid_i, ialu_valid_i, fma_valid_i}),
    .res_valid   (red.res_valid),
    .row_avail   (row_avail),
    .res_avail   (res_avail),
    .outstanding (outstanding_q)
);
