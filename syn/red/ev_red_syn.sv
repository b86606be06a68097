// ev_red with flat ports, for synthesis of the unit alone
module ev_red_syn
  import ev_pkg::*;
(
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic                                                       instr_valid_i,
    output logic                                                       instr_ready_o,
    input  red_instr_t                                                 instr_i,
    input  logic       [   NUM_IDS-1:0][   NUM_SRC-1:0][ROW_LIM_W-1:0] src_lim_i,
    input  logic       [   NUM_IDS-1:0][ ROW_LIM_W-1:0]                dst_lim_i,
    output logic                                                       rd_req_valid_o,
    input  logic                                                       rd_req_ready_i,
    output logic       [      ID_W-1:0]                                rd_req_id_o,
    output logic       [ ROW_IDX_W-1:0]                                rd_req_row_o,
    input  logic                                                       rd_resp_valid_i,
    input  logic       [     ROW_W-1:0]                                rd_resp_data_i,
    output logic                                                       wr_valid_o,
    input  logic                                                       wr_ready_i,
    output logic       [      ID_W-1:0]                                wr_id_o,
    output logic       [ ROW_IDX_W-1:0]                                wr_row_o,
    output logic       [     ROW_W-1:0]                                wr_data_o,
    output logic       [ ROW_BYTES-1:0]                                wr_be_o,
    output logic                                                       prog_rd_valid_o,
    output logic       [      ID_W-1:0]                                prog_rd_id_o,
    output logic       [STEP_CNT_W-1:0]                                prog_rd_count_o,
    output logic                                                       prog_wr_valid_o,
    output logic       [      ID_W-1:0]                                prog_wr_id_o,
    output logic       [STEP_CNT_W-1:0]                                prog_wr_count_o,
    output logic                                                       done_valid_o,
    output logic       [      ID_W-1:0]                                done_id_o,
    output logic                                                       done_last_o,
    output logic       [  FFLAGS_W-1:0]                                done_fflags_o,
    output logic                                                       done_vxsat_o,
    output red_op_e                                                    lane_op_o,
    output vsew_e                                                      lane_sew_o,
    output logic                                                       lane_widen_o,
    output logic       [           2:0]                                lane_frm_o,
    output logic       [           2:0]                                lane_rows_log_o,
    output logic       [ NUM_LANES-1:0]                                lane_row_valid_o,
    output logic       [ NUM_LANES-1:0][    LANE_W-1:0]                lane_row_word_o,
    output logic       [ NUM_LANES-1:0][LANE_BYTES-1:0]                lane_row_active_o,
    input  logic       [ NUM_LANES-1:0]                                lane_row_taken_i,
    input  logic       [ NUM_LANES-1:0]                                lane_res_valid_i,
    input  logic       [ NUM_LANES-1:0][    LANE_W-1:0]                lane_res_word_i,
    input  logic       [ NUM_LANES-1:0]                                lane_res_present_i,
    input  logic       [ NUM_LANES-1:0][  FFLAGS_W-1:0]                lane_res_fflags_i,
    output logic                                                       busy_o
);

  ev_red_if instr ();
  ev_sb_if sb ();
  ev_vrf_rd_if vrf_rd ();
  ev_vrf_wr_if vrf_wr ();
  ev_prog_if prog ();
  ev_done_if done ();
  ev_red_lane_if lanes[NUM_LANES] ();

  assign instr.valid   = instr_valid_i;
  assign instr.instr   = instr_i;
  assign instr_ready_o = instr.ready;

  for (genvar i = 0; i < NUM_IDS; i++) begin : g_lim
    assign sb.src_lim[i] = src_lim_i[i];
    assign sb.dst_lim[i] = dst_lim_i[i];
  end

  assign rd_req_valid_o = vrf_rd.req_valid;
  assign rd_req_id_o = vrf_rd.req_id;
  assign rd_req_row_o = vrf_rd.req_row;
  assign vrf_rd.req_ready = rd_req_ready_i;
  assign vrf_rd.resp_valid = rd_resp_valid_i;
  assign vrf_rd.resp_data = rd_resp_data_i;

  assign wr_valid_o = vrf_wr.valid;
  assign wr_id_o = vrf_wr.id;
  assign wr_row_o = vrf_wr.row;
  assign wr_data_o = vrf_wr.data;
  assign wr_be_o = vrf_wr.be;
  assign vrf_wr.ready = wr_ready_i;

  assign prog_rd_valid_o = prog.rd_valid;
  assign prog_rd_id_o = prog.rd_id;
  assign prog_rd_count_o = prog.rd_count;
  assign prog_wr_valid_o = prog.wr_valid;
  assign prog_wr_id_o = prog.wr_id;
  assign prog_wr_count_o = prog.wr_count;
  assign done_valid_o = done.valid;
  assign done_id_o = done.id;
  assign done_last_o = done.last;
  assign done_fflags_o = done.fflags;
  assign done_vxsat_o = done.vxsat;

  // The instruction fields are the same on every lane port
  assign lane_op_o = lanes[0].op;
  assign lane_sew_o = lanes[0].sew;
  assign lane_widen_o = lanes[0].widen;
  assign lane_frm_o = lanes[0].frm;
  assign lane_rows_log_o = lanes[0].rows_log;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    assign lane_row_valid_o[l] = lanes[l].row_valid;
    assign lane_row_word_o[l] = lanes[l].row_word;
    assign lane_row_active_o[l] = lanes[l].row_active;
    assign lanes[l].row_taken = lane_row_taken_i[l];
    assign lanes[l].res_valid = lane_res_valid_i[l];
    assign lanes[l].res_word = lane_res_word_i[l];
    assign lanes[l].res_present = lane_res_present_i[l];
    assign lanes[l].res_fflags = lane_res_fflags_i[l];
  end

  ev_red u_red (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .instr (instr),
      .sb    (sb),
      .vrf_rd(vrf_rd),
      .vrf_wr(vrf_wr),
      .prog  (prog),
      .done  (done),
      .lanes (lanes),
      .busy_o(busy_o)
  );

endmodule
