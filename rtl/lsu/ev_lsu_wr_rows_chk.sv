// Assertions on the row reader and row buffer of the write pipe: buffer reservation
module ev_lsu_wr_rows_chk
  import ev_pkg::*;
  import ev_lsu_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic [ROWBUF_CNT_W-1:0] reserved_q,
    input logic                    resp_valid,
    input logic                    pend_valid,
    input logic                    rb_push_ready,
    input logic                    pend_push_ready,
    input logic                    rr_hs,
    input logic                    req_valid,
    input logic [   ROW_IDX_W-1:0] req_row,
    input logic [   ROW_LIM_W-1:0] req_lim
);

  a_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   reserved_q <= ROWBUF_CNT_W'(ROWBUF_DEPTH));

  // responses are always taken, so a buffer place and a tag wait for each
  a_resp_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   resp_valid |-> pend_valid && rb_push_ready);

  a_req_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rr_hs |-> pend_push_ready);

  a_req_lim :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid |-> (ROW_LIM_W'(req_row) < req_lim));

endmodule

bind ev_lsu_wr_rows ev_lsu_wr_rows_chk u_ev_lsu_wr_rows_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .reserved_q     (reserved_q),
    .resp_valid     (vrf_rd.resp_valid),
    .pend_valid     (pend_valid),
    .rb_push_ready  (rb_push_ready),
    .pend_push_ready(pend_push_ready),
    .rr_hs          (rr_hs),
    .req_valid      (vrf_rd.req_valid),
    .req_row        (vrf_rd.req_row),
    .req_lim        (sb.src_lim[vrf_rd.req_id][SRC_VD])
);
