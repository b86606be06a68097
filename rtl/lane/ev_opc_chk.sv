// Assertions for ev_opc: a micro-op turned away keeps the pick and is granted
// within three cycles, and shared reads and responses follow their requests
module ev_opc_chk
  import ev_pkg::*;
  import ev_lane_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     sel_valid,
    input logic [  LANE_UNIT_W-1:0] sel,
    input logic                     shared_ready,
    input logic                     retry_q,
    input logic [  LANE_UNIT_W-1:0] retry_unit_q,
    input logic [   NUM_RD_REQ-1:1] fire,
    input logic [NUM_SHARED_RD-1:0] shared_take,
    input logic [NUM_SHARED_RD-1:0] shared_req_q,
    input logic [NUM_SHARED_RD-1:0] shared_resp_q
);

  // Only the turned-away head is picked until it goes
  a_retry_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retry_q && sel_valid |-> sel == retry_unit_q);

  // Its write slot is free again two cycles after it was turned away, and it is
  // turned away at most once more, so it goes within three cycles
  a_retry_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retry_q [* 3] |=> !retry_q);

  // No shared read is taken while the grant is closed. A taken read reads its bank
  // in the next cycle, or waits there for one cycle at most, and is answered in the
  // cycle after its bank read, on its own port only.
  a_shared_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !shared_ready |-> shared_take == '0);

  a_shared_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (shared_req_q & ~fire[NUM_RD_REQ-1:1]) != '0 |=> fire[NUM_RD_REQ-1:1] == $past(
      shared_req_q & ~fire[NUM_RD_REQ-1:1]
  ));

  a_shared_resp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 shared_resp_q == $past(
      fire[NUM_RD_REQ-1:1]
  ));

endmodule

bind ev_opc ev_opc_chk u_ev_opc_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .sel_valid    (sel_valid),
    .sel          (sel),
    .shared_ready (shared_ready),
    .retry_q      (retry_q),
    .retry_unit_q (retry_unit_q),
    .fire         (fire[NUM_RD_REQ-1:1]),
    .shared_take  (shared_take),
    .shared_req_q (shared_req_q),
    .shared_resp_q(shared_resp_q)
);
