// Lockstep checker on the four-lane harness, bound as on ev_top
bind ev_lane_quad ev_lane_lockstep_chk u_ev_lane_lockstep_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .uop_ready(uop_ready),
    .wr_ready(wr_ready),
    .rd_ready(rd_ready),
    .rd_resp_valid({
      lane_rd[3].resp_valid, lane_rd[2].resp_valid, lane_rd[1].resp_valid, lane_rd[0].resp_valid
    }),
    .prog_rd_valid(prog_rd_valid_o),
    .prog_rd_id(prog_rd_id_o),
    .prog_rd_count(prog_rd_count_o),
    .prog_wr_valid(prog_wr_valid_o),
    .prog_wr_id(prog_wr_id_o),
    .prog_wr_count(prog_wr_count_o),
    .done_valid(done_valid_o),
    .done_id(done_id_o),
    .done_last(done_last_o)
);
