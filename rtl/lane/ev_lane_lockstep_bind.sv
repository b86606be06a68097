// Lockstep checker on the four lanes of ev_top
bind ev_top ev_lane_lockstep_chk u_ev_lane_lockstep_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .uop_ready({lane_uop[3].ready, lane_uop[2].ready, lane_uop[1].ready, lane_uop[0].ready}),
    .wr_ready(wr_ready),
    .rd_ready(rd_ready),
    .rd_resp_valid({
      lane_rd[3].resp_valid, lane_rd[2].resp_valid, lane_rd[1].resp_valid, lane_rd[0].resp_valid
    }),
    .perm_wr_ready(perm_wr_ready),
    .perm_rd_ready(perm_rd_ready),
    .perm_rd_resp_valid({
      lane_perm_rd[3].resp_valid,
      lane_perm_rd[2].resp_valid,
      lane_perm_rd[1].resp_valid,
      lane_perm_rd[0].resp_valid
    }),
    .red_wr_ready(red_wr_ready),
    .red_rd_ready(red_rd_ready),
    .red_rd_resp_valid({
      lane_red_rd[3].resp_valid,
      lane_red_rd[2].resp_valid,
      lane_red_rd[1].resp_valid,
      lane_red_rd[0].resp_valid
    }),
    .prog_rd_valid({
      {fdiv_prog[3].rd_valid, fdiv_prog[2].rd_valid, fdiv_prog[1].rd_valid, fdiv_prog[0].rd_valid},
      {cvt_prog[3].rd_valid, cvt_prog[2].rd_valid, cvt_prog[1].rd_valid, cvt_prog[0].rd_valid},
      {ialu_prog[3].rd_valid, ialu_prog[2].rd_valid, ialu_prog[1].rd_valid, ialu_prog[0].rd_valid},
      {fma_prog[3].rd_valid, fma_prog[2].rd_valid, fma_prog[1].rd_valid, fma_prog[0].rd_valid}
    }),
    .prog_rd_id({
      {fdiv_prog[3].rd_id, fdiv_prog[2].rd_id, fdiv_prog[1].rd_id, fdiv_prog[0].rd_id},
      {cvt_prog[3].rd_id, cvt_prog[2].rd_id, cvt_prog[1].rd_id, cvt_prog[0].rd_id},
      {ialu_prog[3].rd_id, ialu_prog[2].rd_id, ialu_prog[1].rd_id, ialu_prog[0].rd_id},
      {fma_prog[3].rd_id, fma_prog[2].rd_id, fma_prog[1].rd_id, fma_prog[0].rd_id}
    }),
    .prog_rd_count({
      {fdiv_prog[3].rd_count, fdiv_prog[2].rd_count, fdiv_prog[1].rd_count, fdiv_prog[0].rd_count},
      {cvt_prog[3].rd_count, cvt_prog[2].rd_count, cvt_prog[1].rd_count, cvt_prog[0].rd_count},
      {ialu_prog[3].rd_count, ialu_prog[2].rd_count, ialu_prog[1].rd_count, ialu_prog[0].rd_count},
      {fma_prog[3].rd_count, fma_prog[2].rd_count, fma_prog[1].rd_count, fma_prog[0].rd_count}
    }),
    .prog_wr_valid({
      {fdiv_prog[3].wr_valid, fdiv_prog[2].wr_valid, fdiv_prog[1].wr_valid, fdiv_prog[0].wr_valid},
      {cvt_prog[3].wr_valid, cvt_prog[2].wr_valid, cvt_prog[1].wr_valid, cvt_prog[0].wr_valid},
      {ialu_prog[3].wr_valid, ialu_prog[2].wr_valid, ialu_prog[1].wr_valid, ialu_prog[0].wr_valid},
      {fma_prog[3].wr_valid, fma_prog[2].wr_valid, fma_prog[1].wr_valid, fma_prog[0].wr_valid}
    }),
    .prog_wr_id({
      {fdiv_prog[3].wr_id, fdiv_prog[2].wr_id, fdiv_prog[1].wr_id, fdiv_prog[0].wr_id},
      {cvt_prog[3].wr_id, cvt_prog[2].wr_id, cvt_prog[1].wr_id, cvt_prog[0].wr_id},
      {ialu_prog[3].wr_id, ialu_prog[2].wr_id, ialu_prog[1].wr_id, ialu_prog[0].wr_id},
      {fma_prog[3].wr_id, fma_prog[2].wr_id, fma_prog[1].wr_id, fma_prog[0].wr_id}
    }),
    .prog_wr_count({
      {fdiv_prog[3].wr_count, fdiv_prog[2].wr_count, fdiv_prog[1].wr_count, fdiv_prog[0].wr_count},
      {cvt_prog[3].wr_count, cvt_prog[2].wr_count, cvt_prog[1].wr_count, cvt_prog[0].wr_count},
      {ialu_prog[3].wr_count, ialu_prog[2].wr_count, ialu_prog[1].wr_count, ialu_prog[0].wr_count},
      {fma_prog[3].wr_count, fma_prog[2].wr_count, fma_prog[1].wr_count, fma_prog[0].wr_count}
    }),
    .done_valid({
      {fdiv_done[3].valid, fdiv_done[2].valid, fdiv_done[1].valid, fdiv_done[0].valid},
      {cvt_done[3].valid, cvt_done[2].valid, cvt_done[1].valid, cvt_done[0].valid},
      {ialu_done[3].valid, ialu_done[2].valid, ialu_done[1].valid, ialu_done[0].valid},
      {fma_done[3].valid, fma_done[2].valid, fma_done[1].valid, fma_done[0].valid}
    }),
    .done_id({
      {fdiv_done[3].id, fdiv_done[2].id, fdiv_done[1].id, fdiv_done[0].id},
      {cvt_done[3].id, cvt_done[2].id, cvt_done[1].id, cvt_done[0].id},
      {ialu_done[3].id, ialu_done[2].id, ialu_done[1].id, ialu_done[0].id},
      {fma_done[3].id, fma_done[2].id, fma_done[1].id, fma_done[0].id}
    }),
    .done_last({
      {fdiv_done[3].last, fdiv_done[2].last, fdiv_done[1].last, fdiv_done[0].last},
      {cvt_done[3].last, cvt_done[2].last, cvt_done[1].last, cvt_done[0].last},
      {ialu_done[3].last, ialu_done[2].last, ialu_done[1].last, ialu_done[0].last},
      {fma_done[3].last, fma_done[2].last, fma_done[1].last, fma_done[0].last}
    })
);
