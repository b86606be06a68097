// Write arbiter of the two banks. A lane unit reserves its bank's write port
// when a micro-op leaves the collector, for the cycle its pipeline will deliver
// the result, and the reservation calendar shifts down by one every cycle. The
// shared write port is ready when the calendar leaves its bank (and, for a v0
// row, the v0 broadcast) free in this cycle, so ready comes from flops and the
// row alone.
module ev_wr_arb
  import ev_pkg::*;
  import ev_lane_pkg::*;
#(
    parameter int unsigned LANE = 0,
    parameter int unsigned UNIT_DELAY = FMA_WR_DELAY
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               res_valid_i,
    input  logic             [ ROW_IDX_W-1:0]                  res_row_i,
    input  logic                                               unit_wr_valid_i,
    input  unit_wr_t                                           unit_wr_i,
           ev_vrf_wr_if.lane                                   lsu_wr,
    output logic             [ NUM_BANKS-1:0]                  wr_en_o,
    output logic             [ NUM_BANKS-1:0][BANK_ADDR_W-1:0] wr_addr_o,
    output logic             [ NUM_BANKS-1:0][     LANE_W-1:0] wr_data_o,
    output logic             [ NUM_BANKS-1:0][ LANE_BYTES-1:0] wr_be_o,
    output logic                                               v0_valid_o,
    output logic                                               v0_row_o,
    output logic             [    LANE_W-1:0]                  v0_word_o,
    output logic             [LANE_BYTES-1:0]                  v0_be_o
);

  // Reservation calendar: slot 0 is this cycle
  logic [NUM_BANKS-1:0][UNIT_DELAY-1:0] busy_q;
  logic [UNIT_DELAY-1:0] v0_busy_q;
  logic live_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q <= '0;
      v0_busy_q <= '0;
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        busy_q[b] <= busy_q[b] >> 1;
        busy_q[b][UNIT_DELAY-1] <= res_valid_i & (res_row_i[0] == b[0]);
      end
      v0_busy_q <= v0_busy_q >> 1;
      v0_busy_q[UNIT_DELAY-1] <= res_valid_i & is_v0_row(res_row_i);
    end
  end

  // Shared port
  logic lsu_bank;
  logic lsu_v0;
  logic [LANE_W-1:0] lsu_data;
  logic [LANE_BYTES-1:0] lsu_be;
  logic lsu_fire;

  // Completion fields and the shared write's ID are not needed for the write
  logic unused_wr;
  assign unused_wr = ^{unit_wr_i.id, unit_wr_i.last, unit_wr_i.step, unit_wr_i.fflags, lsu_wr.id};

  assign lsu_bank = lsu_wr.row[0];
  assign lsu_v0 = is_v0_row(lsu_wr.row);
  assign lsu_data = lsu_wr.data[LANE*LANE_W+:LANE_W];
  assign lsu_be = lsu_wr.be[LANE*LANE_BYTES+:LANE_BYTES];

  assign lsu_wr.ready = live_q & ~busy_q[lsu_bank][0] & ~(lsu_v0 & v0_busy_q[0]);
  assign lsu_fire = lsu_wr.valid & lsu_wr.ready;

  // Bank write ports
  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (unit_wr_valid_i && (unit_wr_i.row[0] == b[0])) begin
        wr_en_o[b]   = 1'b1;
        wr_addr_o[b] = unit_wr_i.row[ROW_IDX_W-1:1];
        wr_data_o[b] = unit_wr_i.data;
        wr_be_o[b]   = unit_wr_i.be;
      end else begin
        wr_en_o[b]   = lsu_fire & (lsu_bank == b[0]);
        wr_addr_o[b] = lsu_wr.row[ROW_IDX_W-1:1];
        wr_data_o[b] = lsu_data;
        wr_be_o[b]   = lsu_be;
      end
    end
  end

  // Writes of v0 rows, at most one per cycle
  always_comb begin
    if (unit_wr_valid_i && is_v0_row(unit_wr_i.row)) begin
      v0_valid_o = 1'b1;
      v0_row_o = unit_wr_i.row[0];
      v0_word_o = unit_wr_i.data;
      v0_be_o = unit_wr_i.be;
    end else begin
      v0_valid_o = lsu_fire & lsu_v0;
      v0_row_o = lsu_bank;
      v0_word_o = lsu_data;
      v0_be_o = lsu_be;
    end
  end

endmodule
