// LSU copy of v0, written by the v0 broadcast. A mask may be used once the
// scoreboard has shown no older v0 writer for four cycles. ev_sb counts an FMA
// row as written ahead of the write, so the registered limit here can rise in
// the cycle of the lane write, and the row reaches this copy three cycles later.
module ev_lsu_v0
  import ev_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
           ev_v0_if.dst                v0,
           ev_sb_if.unit               sb,
    output logic         [   VLEN-1:0] v0_o,
    output logic         [NUM_IDS-1:0] v0_ok_o
);

  localparam int unsigned ROW_SEL_W = $clog2(ROWS_PER_REG);

  // v0 rows
  logic [ROWS_PER_REG-1:0][ROW_W-1:0] rows_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rows_q <= '0;
    end else if (v0.valid && (v0.row < ROW_IDX_W'(ROWS_PER_REG))) begin
      for (int b = 0; b < ROW_BYTES; b++) begin
        if (v0.be[b]) rows_q[v0.row[ROW_SEL_W-1:0]][b*8+:8] <= v0.data[b*8+:8];
      end
    end
  end

  assign v0_o = rows_q;

  // mask readiness per ID
  logic [NUM_IDS-1:0] free_now;
  logic [NUM_IDS-1:0] free_d1_q;
  logic [NUM_IDS-1:0] free_d2_q;
  logic [NUM_IDS-1:0] free_d3_q;

  for (genvar i = 0; i < NUM_IDS; i++) begin : g_free
    assign free_now[i] = sb.src_lim[i][SRC_V0] == ROW_LIM_W'(NUM_ROWS);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      free_d1_q <= '0;
      free_d2_q <= '0;
      free_d3_q <= '0;
    end else begin
      free_d1_q <= free_now;
      free_d2_q <= free_now & free_d1_q;
      free_d3_q <= free_now & free_d2_q;
    end
  end

  assign v0_ok_o = free_now & free_d1_q & free_d2_q & free_d3_q;

endmodule
