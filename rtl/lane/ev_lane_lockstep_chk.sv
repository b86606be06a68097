// Lanes run in lockstep: every lane reports the same progress, completion and
// readiness in every cycle, so lane 0 can speak for all four
module ev_lane_lockstep_chk
  import ev_pkg::*;
(
    input logic                                                     clk_i,
    input logic                                                     rst_ni,
    input logic [     NUM_LANES-1:0]                                uop_ready,
    input logic [     NUM_LANES-1:0]                                wr_ready,
    input logic [     NUM_LANES-1:0]                                rd_ready,
    input logic [     NUM_LANES-1:0]                                rd_resp_valid,
    input logic [     NUM_LANES-1:0]                                perm_wr_ready,
    input logic [     NUM_LANES-1:0]                                perm_rd_ready,
    input logic [     NUM_LANES-1:0]                                perm_rd_resp_valid,
    input logic [     NUM_LANES-1:0]                                red_wr_ready,
    input logic [     NUM_LANES-1:0]                                red_rd_ready,
    input logic [     NUM_LANES-1:0]                                red_rd_resp_valid,
    input logic [NUM_LANE_UNITS-1:0][NUM_LANES-1:0]                 prog_rd_valid,
    input logic [NUM_LANE_UNITS-1:0][NUM_LANES-1:0][      ID_W-1:0] prog_rd_id,
    input logic [NUM_LANE_UNITS-1:0][NUM_LANES-1:0][STEP_CNT_W-1:0] prog_rd_count,
    input logic [NUM_LANE_UNITS-1:0][NUM_LANES-1:0]                 prog_wr_valid,
    input logic [NUM_LANE_UNITS-1:0][NUM_LANES-1:0][      ID_W-1:0] prog_wr_id,
    input logic [NUM_LANE_UNITS-1:0][NUM_LANES-1:0][STEP_CNT_W-1:0] prog_wr_count,
    input logic [NUM_LANE_UNITS-1:0][NUM_LANES-1:0]                 done_valid,
    input logic [NUM_LANE_UNITS-1:0][NUM_LANES-1:0][      ID_W-1:0] done_id,
    input logic [NUM_LANE_UNITS-1:0][NUM_LANES-1:0]                 done_last
);

  function automatic logic all_same(logic [NUM_LANES-1:0] bits);
    return (bits == '0) || (bits == '1);
  endfunction

  logic ids_agree;
  logic valids_agree;

  always_comb begin
    ids_agree = 1'b1;
    valids_agree = 1'b1;
    for (int unsigned u = 0; u < NUM_LANE_UNITS; u++) begin
      if (!all_same(prog_rd_valid[u]) || !all_same(prog_wr_valid[u]) || !all_same(done_valid[u]))
        valids_agree = 1'b0;
      for (int unsigned l = 1; l < NUM_LANES; l++) begin
        if (prog_rd_valid[u][0] && (prog_rd_id[u][l] != prog_rd_id[u][0] ||
                                    prog_rd_count[u][l] != prog_rd_count[u][0])) begin
          ids_agree = 1'b0;
        end
        if (prog_wr_valid[u][0] && (prog_wr_id[u][l] != prog_wr_id[u][0] ||
                                    prog_wr_count[u][l] != prog_wr_count[u][0])) begin
          ids_agree = 1'b0;
        end
        if (done_valid[u][0] && (done_id[u][l] != done_id[u][0] ||
                                 done_last[u][l] != done_last[u][0])) begin
          ids_agree = 1'b0;
        end
      end
    end
  end

  a_ready_lockstep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) all_same(
      uop_ready
  ) && all_same(
      wr_ready
  ) && all_same(
      rd_ready
  ));

  // ev_top joins the words of the shared ports under lane 0's valid
  a_shared_lockstep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) all_same(
      perm_wr_ready
  ) && all_same(
      perm_rd_ready
  ) && all_same(
      red_wr_ready
  ) && all_same(
      red_rd_ready
  ) && all_same(
      perm_rd_resp_valid
  ) && all_same(
      red_rd_resp_valid
  ));

  a_valid_lockstep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) all_same(rd_resp_valid) && valids_agree);

  a_event_lockstep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ids_agree);

endmodule
