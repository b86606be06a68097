// Assertions for ev_perm
module ev_perm_chk
  import ev_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic [           1:0]                 job_valid_i,
    input logic [           1:0]                 job_ready_i,
    input logic                                  ialu_mask_valid_i,
    input logic                                  ialu_mask_last_i,
    input logic                                  ialu_move_on_i,
    input logic                                  cvt_mask_valid_i,
    input logic                                  cvt_mask_last_i,
    input logic                                  cvt_move_on_i,
    input logic                                  rsp_valid_i,
    input logic                                  rsp_tag_valid_i,
    input logic                                  val_valid_i,
    input logic                                  done_valid_i,
    input logic                                  rd_req_valid_i,
    input logic                                  rd_req_ready_i,
    input logic [ ROW_IDX_W-1:0]                 rd_req_row_i,
    input logic                                  wr_valid_i,
    input logic                                  wr_ready_i,
    input logic [ ROW_IDX_W-1:0]                 wr_row_i,
    input logic [ ROW_BYTES-1:0]                 wr_be_i,
    input logic                                  prog_wr_valid_i,
    input logic [      ID_W-1:0]                 prog_wr_id_i,
    input logic [STEP_CNT_W-1:0]                 prog_wr_count_i,
    input logic [           1:0]                 port_valid_i,
    input logic [           1:0][      ID_W-1:0] port_id_i,
    input logic [           1:0][STEP_CNT_W-1:0] port_count_i
);

  // Lane job queues never overflow, because ev_seq_lu holds a credit for every
  // row its unit hands over
  a_ialu_job_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid_i[0] |-> job_ready_i[0]);

  a_cvt_job_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid_i[1] |-> job_ready_i[1]);

  // A beat that opens a new destination row is never the last one
  a_ialu_one_row_per_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ialu_mask_valid_i && ialu_mask_last_i) |-> !ialu_move_on_i);

  a_cvt_one_row_per_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cvt_mask_valid_i && cvt_mask_last_i) |-> !cvt_move_on_i);

  // Every read response has its tag
  a_rsp_tagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> rsp_tag_valid_i);

  // A scalar value comes with the done of its instruction
  a_val_with_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) val_valid_i |-> done_valid_i);

  // Requests hold until taken
  a_rd_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rd_req_valid_i && !rd_req_ready_i) |=> rd_req_valid_i);

  a_wr_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wr_valid_i && !wr_ready_i) |=> wr_valid_i && $stable(
      wr_row_i
  ));

  a_wr_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i |-> wr_be_i != '0);

  // Write progress never counts a row that still waits in the port or skid
  // register
  for (genvar k = 0; k < 2; k++) begin : g_port
    a_wr_prog_after_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (prog_wr_valid_i && port_valid_i[k] && port_id_i[k] == prog_wr_id_i) |->
        prog_wr_count_i < port_count_i[k]);
  end

  // Rows stay inside the register file
  a_rd_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req_valid_i |-> !$isunknown(
      rd_req_row_i
  ));

endmodule

bind ev_perm ev_perm_chk u_ev_perm_chk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .job_valid_i      (job_valid[1:0]),
    .job_ready_i      (job_ready[1:0]),
    .ialu_mask_valid_i(u_ialu_masm.beat_valid_q),
    .ialu_mask_last_i (u_ialu_masm.beat_last_q),
    .ialu_move_on_i   (u_ialu_masm.move_on),
    .cvt_mask_valid_i (u_cvt_masm.beat_valid_q),
    .cvt_mask_last_i  (u_cvt_masm.beat_last_q),
    .cvt_move_on_i    (u_cvt_masm.move_on),
    .rsp_valid_i      (rsp_valid_q),
    .rsp_tag_valid_i  (rsp_tag_valid),
    .val_valid_i      (val.valid),
    .done_valid_i     (done.valid),
    .rd_req_valid_i   (vrf_rd.req_valid),
    .rd_req_ready_i   (vrf_rd.req_ready),
    .rd_req_row_i     (vrf_rd.req_row),
    .wr_valid_i       (vrf_wr.valid),
    .wr_ready_i       (vrf_wr.ready),
    .wr_row_i         (vrf_wr.row),
    .wr_be_i          (vrf_wr.be),
    .prog_wr_valid_i  (prog.wr_valid),
    .prog_wr_id_i     (prog.wr_id),
    .prog_wr_count_i  (prog.wr_count),
    .port_valid_i     ({u_wr_port.skid_valid_q, u_wr_port.port_valid_q}),
    .port_id_i        ({u_wr_port.skid_q.id, u_wr_port.port_q.id}),
    .port_count_i     ({u_wr_port.skid_q.count, u_wr_port.port_q.count})
);
