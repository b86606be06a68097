// Lockstep checker on the four lanes of ev_top
bind ev_top ev_lane_lockstep_chk u_ev_lane_lockstep_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .uop_ready(uop_ready),
    .wr_ready(wr_ready),
    .rd_ready(rd_ready),
    .rd_resp_valid({
      lane_rd[3].resp_valid, lane_rd[2].resp_valid, lane_rd[1].resp_valid, lane_rd[0].resp_valid
    }),
    .prog_rd_valid({
      lane_prog[3].rd_valid, lane_prog[2].rd_valid, lane_prog[1].rd_valid, lane_prog[0].rd_valid
    }),
    .prog_rd_id({lane_prog[3].rd_id, lane_prog[2].rd_id, lane_prog[1].rd_id, lane_prog[0].rd_id}),
    .prog_rd_count({
      lane_prog[3].rd_count, lane_prog[2].rd_count, lane_prog[1].rd_count, lane_prog[0].rd_count
    }),
    .prog_wr_valid({
      lane_prog[3].wr_valid, lane_prog[2].wr_valid, lane_prog[1].wr_valid, lane_prog[0].wr_valid
    }),
    .prog_wr_id({lane_prog[3].wr_id, lane_prog[2].wr_id, lane_prog[1].wr_id, lane_prog[0].wr_id}),
    .prog_wr_count({
      lane_prog[3].wr_count, lane_prog[2].wr_count, lane_prog[1].wr_count, lane_prog[0].wr_count
    }),
    .done_valid({lane_done[3].valid, lane_done[2].valid, lane_done[1].valid, lane_done[0].valid}),
    .done_id({lane_done[3].id, lane_done[2].id, lane_done[1].id, lane_done[0].id}),
    .done_last({lane_done[3].last, lane_done[2].last, lane_done[1].last, lane_done[0].last})
);
