// Assertions on the read pipe: read slots, plan order, row writes and progress
module ev_lsu_rd_chk
  import ev_pkg::*;
  import ev_lsu_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [ OUT_CNT_W-1:0] outstanding_q,
    input logic                  r_valid,
    input logic                  r_ready,
    input logic                  r_last,
    input logic                  plan_valid,
    input logic                  plan_data,
    input logic                  plan_last_beat,
    input logic                  s2_valid_q,
    input logic                  s2_marker_q,
    input logic [ ROW_BYTES-1:0] s2_hi_q,
    input logic                  part_valid_q,
    input logic                  part_final_q,
    input logic [ REL_ROW_W-1:0] part_row_q,
    input logic [ REL_ROW_W-1:0] s2_row_q,
    input logic                  wr_seg,
    input logic                  wr_valid,
    input logic                  wr_ready,
    input logic [      ID_W-1:0] wr_id,
    input logic [ ROW_IDX_W-1:0] wr_row,
    input logic [ ROW_LIM_W-1:0] wr_lim,
    input logic                  prog_valid,
    input logic [      ID_W-1:0] prog_id,
    input logic [STEP_CNT_W-1:0] prog_count,
    input logic                  done_valid,
    input logic [      ID_W-1:0] done_id
);

  a_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q <= OUT_CNT_W'(MAX_READS));

  // every R beat leaving the R queue has a data plan entry and WLAST-like framing
  a_r_plan :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (r_valid && r_ready) |-> plan_valid && plan_data && (r_last == plan_last_beat));

  // unit-stride beats arrive without gaps, so a carried-over high part always meets its row
  a_no_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (s2_valid_q && !s2_marker_q && part_valid_q && !part_final_q &&
                    (part_row_q != s2_row_q) && (part_row_q != s2_row_q - 1'b1)) |-> (s2_hi_q == '0));

  // row writes respect the scoreboard and rise within an instruction, except
  // for segment fields
  logic last_valid_q;
  logic [ID_W-1:0] last_id_q;
  logic [ROW_IDX_W-1:0] last_row_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_id_q <= '0;
      last_row_q <= '0;
    end else begin
      if (wr_valid && wr_ready) begin
        last_valid_q <= 1'b1;
        last_id_q <= wr_id;
        last_row_q <= wr_row;
      end
      if (done_valid && (done_id == last_id_q)) last_valid_q <= 1'b0;
    end
  end

  a_row_lim :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid |-> (ROW_LIM_W'(wr_row) < wr_lim));

  a_row_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (wr_valid && wr_ready && !wr_seg && last_valid_q && (wr_id == last_id_q)) |->
                   (wr_row > last_row_q));

  // progress only grows until the instruction is done
  logic [NUM_IDS-1:0][STEP_CNT_W-1:0] count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      if (prog_valid) count_q[prog_id] <= prog_count;
      if (done_valid) count_q[done_id] <= '0;
    end
  end

  a_prog_grows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   prog_valid |-> (prog_count >= count_q[prog_id]));

  a_done_after_prog :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid |-> (count_q[done_id] != '0));

endmodule

bind ev_lsu_rd ev_lsu_rd_chk u_ev_lsu_rd_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .outstanding_q (outstanding_q),
    .r_valid       (rq_valid),
    .r_ready       (rq_pop),
    .r_last        (rq_head.last),
    .plan_valid    (plan_valid),
    .plan_data     (plan_data),
    .plan_last_beat(plan_last_beat),
    .s2_valid_q    (s2_valid_q),
    .s2_marker_q   (s2_marker_q),
    .s2_hi_q       (s2_hi_q),
    .part_valid_q  (part_valid_q),
    .part_final_q  (part_final_q),
    .part_row_q    (part_row_q),
    .s2_row_q      (s2_row_q),
    .wr_seg        (e2_seg_q),
    .wr_valid      (vrf_wr.valid),
    .wr_ready      (vrf_wr.ready),
    .wr_id         (vrf_wr.id),
    .wr_row        (vrf_wr.row),
    .wr_lim        (sb.dst_lim[vrf_wr.id]),
    .prog_valid    (prog.wr_valid),
    .prog_id       (prog.wr_id),
    .prog_count    (prog.wr_count),
    .done_valid    (done.valid),
    .done_id       (done.id)
);
