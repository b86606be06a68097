// ev_red in the netlist build, its interfaces taken to the flat ports of the ev_red_syn netlist
module ev_red
  import ev_pkg::*;
  import ev_red_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
           ev_red_if.dst      instr,
           ev_sb_if.unit      sb,
           ev_vrf_rd_if.src   vrf_rd,
           ev_vrf_wr_if.src   vrf_wr,
           ev_prog_if.unit    prog,
           ev_done_if.unit    done,
           ev_red_lane_if.red lanes [NUM_LANES],
    output logic              busy_o
);

  logic [NUM_IDS-1:0][NUM_SRC-1:0][ROW_LIM_W-1:0] src_lim;
  logic [NUM_IDS-1:0][ROW_LIM_W-1:0] dst_lim;
  red_op_e lane_op;
  vsew_e lane_sew;
  logic lane_widen;
  logic [2:0] lane_frm;
  logic [2:0] lane_rows_log;
  logic [NUM_LANES-1:0] row_valid;
  logic [NUM_LANES-1:0][LANE_W-1:0] row_word;
  logic [NUM_LANES-1:0][LANE_BYTES-1:0] row_active;
  logic [NUM_LANES-1:0] row_taken;
  logic [NUM_LANES-1:0] res_valid;
  logic [NUM_LANES-1:0][LANE_W-1:0] res_word;
  logic [NUM_LANES-1:0] res_present;
  logic [NUM_LANES-1:0][FFLAGS_W-1:0] res_fflags;

  for (genvar i = 0; i < NUM_IDS; i++) begin : g_lim
    assign src_lim[i] = sb.src_lim[i];
    assign dst_lim[i] = sb.dst_lim[i];
  end

  // The netlist has one copy of the instruction fields, which every lane port gets
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    assign lanes[l].op = lane_op;
    assign lanes[l].sew = lane_sew;
    assign lanes[l].widen = lane_widen;
    assign lanes[l].frm = lane_frm;
    assign lanes[l].rows_log = lane_rows_log;
    assign lanes[l].row_valid = row_valid[l];
    assign lanes[l].row_word = row_word[l];
    assign lanes[l].row_active = row_active[l];
    assign row_taken[l] = lanes[l].row_taken;
    assign res_valid[l] = lanes[l].res_valid;
    assign res_word[l] = lanes[l].res_word;
    assign res_present[l] = lanes[l].res_present;
    assign res_fflags[l] = lanes[l].res_fflags;
  end

  ev_red_syn_netlist u_netlist (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .instr_valid_i     (instr.valid),
      .instr_ready_o     (instr.ready),
      .instr_i           (instr.instr),
      .src_lim_i         (src_lim),
      .dst_lim_i         (dst_lim),
      .rd_req_valid_o    (vrf_rd.req_valid),
      .rd_req_ready_i    (vrf_rd.req_ready),
      .rd_req_id_o       (vrf_rd.req_id),
      .rd_req_row_o      (vrf_rd.req_row),
      .rd_resp_valid_i   (vrf_rd.resp_valid),
      .rd_resp_data_i    (vrf_rd.resp_data),
      .wr_valid_o        (vrf_wr.valid),
      .wr_ready_i        (vrf_wr.ready),
      .wr_id_o           (vrf_wr.id),
      .wr_row_o          (vrf_wr.row),
      .wr_data_o         (vrf_wr.data),
      .wr_be_o           (vrf_wr.be),
      .prog_rd_valid_o   (prog.rd_valid),
      .prog_rd_id_o      (prog.rd_id),
      .prog_rd_count_o   (prog.rd_count),
      .prog_wr_valid_o   (prog.wr_valid),
      .prog_wr_id_o      (prog.wr_id),
      .prog_wr_count_o   (prog.wr_count),
      .done_valid_o      (done.valid),
      .done_id_o         (done.id),
      .done_last_o       (done.last),
      .done_fflags_o     (done.fflags),
      .done_vxsat_o      (done.vxsat),
      .lane_op_o         (lane_op),
      .lane_sew_o        (lane_sew),
      .lane_widen_o      (lane_widen),
      .lane_frm_o        (lane_frm),
      .lane_rows_log_o   (lane_rows_log),
      .lane_row_valid_o  (row_valid),
      .lane_row_word_o   (row_word),
      .lane_row_active_o (row_active),
      .lane_row_taken_i  (row_taken),
      .lane_res_valid_i  (res_valid),
      .lane_res_word_i   (res_word),
      .lane_res_present_i(res_present),
      .lane_res_fflags_i (res_fflags),
      .busy_o            (busy_o)
  );

endmodule
