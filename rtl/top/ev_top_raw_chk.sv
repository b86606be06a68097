// Read-after-write check on the LSU's register reads
module ev_top_raw_chk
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

  localparam int unsigned AGE_W = 32;
  localparam int unsigned NUM_WRITES = 3 + NUM_LANES * (NUM_WR_UNITS + 1);

  // Allocation number of every ID, which orders live IDs by age
  logic [AGE_W-1:0] next_age_q;
  logic [NUM_IDS-1:0][AGE_W-1:0] id_age_q;

  // Youngest LSU reader of every row
  logic [NUM_ROWS-1:0] row_read_q;
  logic [NUM_ROWS-1:0][AGE_W-1:0] reader_age_q;

  // Writes of this cycle
  logic [NUM_WRITES-1:0] write_valid;
  logic [NUM_WRITES-1:0][ID_W-1:0] write_id;
  logic [NUM_WRITES-1:0][ROW_IDX_W-1:0] write_row;

  always_comb begin
    write_valid = '0;
    write_id = '0;
    write_row = '0;
    write_valid[0] = lsu_wr_fire;
    write_id[0] = lsu_wr_id;
    write_row[0] = lsu_wr_row;
    write_valid[1] = perm_wr_fire;
    write_id[1] = perm_wr_id;
    write_row[1] = perm_wr_row;
    write_valid[2] = red_wr_fire;
    write_id[2] = red_wr_id;
    write_row[2] = red_wr_row;
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int u = 0; u < NUM_WR_UNITS; u++) begin
        write_valid[3+l*(NUM_WR_UNITS+1)+u] = unit_wr_valid[l][u];
        write_id[3+l*(NUM_WR_UNITS+1)+u] = unit_wr[l][u].id;
        write_row[3+l*(NUM_WR_UNITS+1)+u] = unit_wr[l][u].row;
      end
      write_valid[3+l*(NUM_WR_UNITS+1)+NUM_WR_UNITS] = fdiv_wr_go;
      write_id[3+l*(NUM_WR_UNITS+1)+NUM_WR_UNITS] = fdiv_wr[l].id;
      write_row[3+l*(NUM_WR_UNITS+1)+NUM_WR_UNITS] = fdiv_wr[l].row;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      next_age_q <= '0;
      id_age_q <= '0;
      row_read_q <= '0;
      reader_age_q <= '0;
    end else begin
      if (alloc_valid) begin
        id_age_q[alloc_id] <= next_age_q;
        next_age_q <= next_age_q + 1'b1;
      end
      if (rd_fire && (!row_read_q[rd_row] || id_age_q[rd_id] > reader_age_q[rd_row])) begin
        row_read_q[rd_row] <= 1'b1;
        reader_age_q[rd_row] <= id_age_q[rd_id];
      end
    end
  end

  // A write of this cycle reaches a read of the same cycle, so only earlier reads count
  logic older_write;

  always_comb begin
    older_write = 1'b0;
    for (int w = 0; w < NUM_WRITES; w++) begin
      if (write_valid[w] && row_read_q[write_row[w]] &&
          id_age_q[write_id[w]] < reader_age_q[write_row[w]]) begin
        older_write = 1'b1;
      end
    end
  end

  // No instruction writes a row after a younger instruction's store data or index read of it
  // (read after write)
  a_no_older_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !older_write);

endmodule

bind ev_top ev_top_raw_chk u_ev_top_raw_chk (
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
