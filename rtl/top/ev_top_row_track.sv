// Row tracking shared by the read-after-write and write-after-read checks of the LSU's
// register reads. Every ID takes an allocation number when it is allocated, which orders
// live IDs by age. The register writes and the LSU's read of each cycle go to
// ev_top_raw_chk and ev_top_war_chk with the allocation number of their instruction, and
// each check keeps its own table of rows.
module ev_top_row_track
  import ev_pkg::*;
  import ev_lane_pkg::*;
(
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       alloc_valid,
    input logic     [     ID_W-1:0]                   alloc_id,
    input logic                                       rd_fire,
    input logic     [     ID_W-1:0]                   rd_id,
    input logic     [ROW_IDX_W-1:0]                   rd_row,
    input logic                                       lsu_wr_fire,
    input logic     [     ID_W-1:0]                   lsu_wr_id,
    input logic     [ROW_IDX_W-1:0]                   lsu_wr_row,
    input logic                                       perm_wr_fire,
    input logic     [     ID_W-1:0]                   perm_wr_id,
    input logic     [ROW_IDX_W-1:0]                   perm_wr_row,
    input logic                                       red_wr_fire,
    input logic     [     ID_W-1:0]                   red_wr_id,
    input logic     [ROW_IDX_W-1:0]                   red_wr_row,
    input logic     [NUM_LANES-1:0][NUM_WR_UNITS-1:0] unit_wr_valid,
    input unit_wr_t [NUM_LANES-1:0][NUM_WR_UNITS-1:0] unit_wr,
    input logic                                       fdiv_wr_go,
    input unit_wr_t [NUM_LANES-1:0]                   fdiv_wr
);

  // Writes: the three shared ports, then per lane the three pipelined units and the divider
  localparam int unsigned AGE_W = 32;
  localparam int unsigned NUM_WRITES = 3 + NUM_LANES * (NUM_WR_UNITS + 1);

  ev_top_rows_if #(
      .AGE_W     (AGE_W),
      .NUM_WRITES(NUM_WRITES)
  ) rows ();

  // Allocation number of every ID
  logic [AGE_W-1:0] next_age_q;
  logic [NUM_IDS-1:0][AGE_W-1:0] id_age_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      next_age_q <= '0;
      id_age_q   <= '0;
    end else if (alloc_valid) begin
      id_age_q[alloc_id] <= next_age_q;
      next_age_q <= next_age_q + 1'b1;
    end
  end

  // Writes of this cycle
  logic [NUM_WRITES-1:0][ID_W-1:0] write_id;

  always_comb begin
    rows.write_valid = '0;
    write_id = '0;
    rows.write_row = '0;
    rows.write_valid[0] = lsu_wr_fire;
    write_id[0] = lsu_wr_id;
    rows.write_row[0] = lsu_wr_row;
    rows.write_valid[1] = perm_wr_fire;
    write_id[1] = perm_wr_id;
    rows.write_row[1] = perm_wr_row;
    rows.write_valid[2] = red_wr_fire;
    write_id[2] = red_wr_id;
    rows.write_row[2] = red_wr_row;
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int u = 0; u < NUM_WR_UNITS; u++) begin
        rows.write_valid[3+l*(NUM_WR_UNITS+1)+u] = unit_wr_valid[l][u];
        write_id[3+l*(NUM_WR_UNITS+1)+u] = unit_wr[l][u].id;
        rows.write_row[3+l*(NUM_WR_UNITS+1)+u] = unit_wr[l][u].row;
      end
      rows.write_valid[3+l*(NUM_WR_UNITS+1)+NUM_WR_UNITS] = fdiv_wr_go;
      write_id[3+l*(NUM_WR_UNITS+1)+NUM_WR_UNITS] = fdiv_wr[l].id;
      rows.write_row[3+l*(NUM_WR_UNITS+1)+NUM_WR_UNITS] = fdiv_wr[l].row;
    end
    for (int w = 0; w < NUM_WRITES; w++) begin
      rows.write_age[w] = id_age_q[write_id[w]];
    end
  end

  // The LSU's read
  assign rows.rd_fire = rd_fire;
  assign rows.rd_row  = rd_row;
  assign rows.rd_age  = id_age_q[rd_id];

  ev_top_raw_chk u_raw (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rows  (rows)
  );

  ev_top_war_chk u_war (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rows  (rows)
  );

endmodule

bind ev_top ev_top_row_track u_ev_top_row_track (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .alloc_valid(sb.alloc_valid),
    .alloc_id(sb.alloc_id),
    .rd_fire(lsu_rd.req_valid && lsu_rd.req_ready),
    .rd_id(lsu_rd.req_id),
    .rd_row(lsu_rd.req_row),
    .lsu_wr_fire(lsu_wr.valid && lsu_wr.ready),
    .lsu_wr_id(lsu_wr.id),
    .lsu_wr_row(lsu_wr.row),
    .perm_wr_fire(perm_wr.valid && perm_wr.ready),
    .perm_wr_id(perm_wr.id),
    .perm_wr_row(perm_wr.row),
    .red_wr_fire(red_wr.valid && red_wr.ready),
    .red_wr_id(red_wr.id),
    .red_wr_row(red_wr.row),
    .unit_wr_valid({
      g_lane[3].u_lane.unit_wr_valid,
      g_lane[2].u_lane.unit_wr_valid,
      g_lane[1].u_lane.unit_wr_valid,
      g_lane[0].u_lane.unit_wr_valid
    }),
    .unit_wr({
      g_lane[3].u_lane.unit_wr,
      g_lane[2].u_lane.unit_wr,
      g_lane[1].u_lane.unit_wr,
      g_lane[0].u_lane.unit_wr
    }),
    .fdiv_wr_go(fdiv_wr_go),
    .fdiv_wr({
      g_lane[3].u_lane.fdiv_wr,
      g_lane[2].u_lane.fdiv_wr,
      g_lane[1].u_lane.fdiv_wr,
      g_lane[0].u_lane.fdiv_wr
    })
);
