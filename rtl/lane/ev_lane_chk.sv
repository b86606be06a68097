// Assertions at the ports of ev_lane
module ev_lane_chk
  import ev_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      uop_valid,
    input logic                      uop_ready,
    input lane_uop_t                 uop,
    input logic                      wr_ready,
    input logic                      rd_req_valid,
    input logic                      rd_req_ready,
    input logic                      rd_resp_valid,
    input logic                      v0_valid,
    input logic      [ROW_IDX_W-1:0] v0_row,
    input logic                      prog_rd_valid,
    input logic                      prog_wr_valid,
    input logic                      done_valid,
    input logic                      fma_out_valid
);

  // Only the unit and format fields are checked here
  logic unused_uop;
  assign unused_uop = ^uop;

  // Micro-ops this lane can execute
  a_uop_unit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) uop_valid |-> uop.unit == UNIT_FMA);

  a_uop_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      uop_valid |-> (uop.op <= UOP_OP_W'(FMA_NMSUB)) && (uop.sew != SEW_8) && (uop.sew <= SEW_64)
                    && !(uop.widen && uop.sew == SEW_64));

  // Completion and write progress are one event
  a_done_is_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid == prog_wr_valid);

  a_write_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fma_out_valid |=> done_valid);

  a_v0_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) v0_valid |-> v0_row < ROW_IDX_W'(ROWS_PER_REG));

  // Shared reads are answered in the next cycle
  a_rd_resp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rd_req_valid && rd_req_ready) |=> rd_resp_valid);

  a_rd_resp_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_resp_valid |-> $past(
      rd_req_valid && rd_req_ready
  ));

  // Nothing is offered or taken in reset
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |=> !(uop_ready || wr_ready || rd_req_ready ||
      rd_resp_valid || v0_valid || prog_rd_valid || prog_wr_valid || done_valid));

endmodule

bind ev_lane ev_lane_chk u_ev_lane_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .uop_valid    (uop.valid),
    .uop_ready    (uop.ready),
    .uop          (uop.uop),
    .wr_ready     (lsu_wr.ready),
    .rd_req_valid (lsu_rd.req_valid),
    .rd_req_ready (lsu_rd.req_ready),
    .rd_resp_valid(lsu_rd.resp_valid),
    .v0_valid     (v0_wr.valid),
    .v0_row       (v0_wr.row),
    .prog_rd_valid(prog.rd_valid),
    .prog_wr_valid(prog.wr_valid),
    .done_valid   (done.valid),
    .fma_out_valid(fma_out_valid)
);
