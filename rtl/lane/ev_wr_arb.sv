// Write arbiter of the two banks. A pipelined lane unit reserves its bank's write
// port when its micro-op is granted a read, for the cycle its pipeline will deliver
// the result, and the reservation calendar shifts down by one every cycle. The
// shared write ports and then the divide result buffer take what the calendar
// leaves free in this cycle, in fixed priority, so their ready comes from flops,
// the rows and the valids of the ports ahead of them.
module ev_wr_arb
  import ev_pkg::*;
  import ev_lane_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic                                                      res_valid_i,
    input  logic             [        ROW_IDX_W-1:0]                  res_row_i,
    input  logic             [$clog2(CAL_SLOTS)-1:0]                  res_slot_i,
    output logic             [        NUM_BANKS-1:0][  CAL_SLOTS-1:0] busy_o,
    output logic             [        CAL_SLOTS-1:0]                  v0_busy_o,
    input  logic             [     NUM_WR_UNITS-1:0]                  unit_wr_valid_i,
    input  unit_wr_t         [     NUM_WR_UNITS-1:0]                  unit_wr_i,
           ev_vrf_wr_if.lane                                          lsu_wr,
           ev_vrf_wr_if.lane                                          perm_wr,
           ev_vrf_wr_if.lane                                          red_wr,
    input  logic             [        ROW_IDX_W-1:0]                  fdiv_row_i,
    output logic                                                      fdiv_ready_o,
    input  logic                                                      fdiv_go_i,
    input  unit_wr_t                                                  fdiv_wr_i,
    output logic             [        NUM_BANKS-1:0]                  wr_en_o,
    output logic             [        NUM_BANKS-1:0][BANK_ADDR_W-1:0] wr_addr_o,
    output logic             [        NUM_BANKS-1:0][     LANE_W-1:0] wr_data_o,
    output logic             [        NUM_BANKS-1:0][ LANE_BYTES-1:0] wr_be_o,
    output logic                                                      v0_valid_o,
    output logic                                                      v0_row_o,
    output logic             [           LANE_W-1:0]                  v0_word_o,
    output logic             [       LANE_BYTES-1:0]                  v0_be_o
);

  // Reservation calendar: slot k is k cycles from now
  logic [NUM_BANKS-1:0][CAL_SLOTS-1:0] busy_q;
  logic [CAL_SLOTS-1:0] v0_busy_q;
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
        if (res_valid_i && (res_row_i[0] == b[0])) busy_q[b][res_slot_i-1'b1] <= 1'b1;
      end
      v0_busy_q <= v0_busy_q >> 1;
      if (res_valid_i && is_v0_row(res_row_i)) v0_busy_q[res_slot_i-1'b1] <= 1'b1;
    end
  end

  assign busy_o = busy_q;
  assign v0_busy_o = v0_busy_q;

  // Shared ports in priority order, each taking a bank the calendar and the ports
  // ahead of it leave free
  logic lsu_bank;
  logic perm_bank;
  logic red_bank;
  logic lsu_v0;
  logic perm_v0;
  logic red_v0;
  logic lsu_fire;
  logic perm_fire;
  logic red_fire;
  logic fdiv_bank;
  logic fdiv_v0;

  assign lsu_bank = lsu_wr.row[0];
  assign perm_bank = perm_wr.row[0];
  assign red_bank = red_wr.row[0];
  assign fdiv_bank = fdiv_row_i[0];
  assign lsu_v0 = is_v0_row(lsu_wr.row);
  assign perm_v0 = is_v0_row(perm_wr.row);
  assign red_v0 = is_v0_row(red_wr.row);
  assign fdiv_v0 = is_v0_row(fdiv_row_i);

  assign lsu_wr.ready = live_q & ~busy_q[lsu_bank][0] & ~(lsu_v0 & v0_busy_q[0]);
  assign lsu_fire = lsu_wr.valid & lsu_wr.ready;

  assign perm_wr.ready = live_q & ~busy_q[perm_bank][0] & ~(lsu_fire & (lsu_bank == perm_bank)) &
      ~(perm_v0 & (v0_busy_q[0] | (lsu_fire & lsu_v0)));
  assign perm_fire = perm_wr.valid & perm_wr.ready;

  assign red_wr.ready = live_q & ~busy_q[red_bank][0] & ~(lsu_fire & (lsu_bank == red_bank)) &
      ~(perm_fire & (perm_bank == red_bank)) &
      ~(red_v0 & (v0_busy_q[0] | (lsu_fire & lsu_v0) | (perm_fire & perm_v0)));
  assign red_fire = red_wr.valid & red_wr.ready;

  assign fdiv_ready_o = live_q & ~busy_q[fdiv_bank][0] & ~(lsu_fire & (lsu_bank == fdiv_bank)) &
      ~(perm_fire & (perm_bank == fdiv_bank)) & ~(red_fire & (red_bank == fdiv_bank)) &
      ~(fdiv_v0 & (v0_busy_q[0] | (lsu_fire & lsu_v0) | (perm_fire & perm_v0) |
                   (red_fire & red_v0)));

  logic [NUM_SHARED_WR-1:0] sh_fire;
  logic [NUM_SHARED_WR-1:0][ROW_IDX_W-1:0] sh_row;
  logic [NUM_SHARED_WR-1:0][LANE_W-1:0] sh_data;
  logic [NUM_SHARED_WR-1:0][LANE_BYTES-1:0] sh_be;

  assign sh_fire = {red_fire, perm_fire, lsu_fire};
  assign sh_row = {red_wr.row, perm_wr.row, lsu_wr.row};
  assign sh_data = {
    red_wr.data[LANE*LANE_W+:LANE_W],
    perm_wr.data[LANE*LANE_W+:LANE_W],
    lsu_wr.data[LANE*LANE_W+:LANE_W]
  };
  assign sh_be = {
    red_wr.be[LANE*LANE_BYTES+:LANE_BYTES],
    perm_wr.be[LANE*LANE_BYTES+:LANE_BYTES],
    lsu_wr.be[LANE*LANE_BYTES+:LANE_BYTES]
  };

  // The IDs of shared writes and the completion fields are not needed for the write
  logic unused_wr;
  assign unused_wr = ^{unit_wr_i, fdiv_wr_i.id, fdiv_wr_i.last, fdiv_wr_i.step, fdiv_wr_i.fflags,
                       fdiv_wr_i.vxsat, lsu_wr.id, perm_wr.id, red_wr.id};

  // Bank write ports: the reserved unit write, else a shared port, else the divide
  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      wr_en_o[b]   = 1'b0;
      wr_addr_o[b] = '0;
      wr_data_o[b] = '0;
      wr_be_o[b]   = '0;
      if (fdiv_go_i && (fdiv_wr_i.row[0] == b[0])) begin
        wr_en_o[b]   = 1'b1;
        wr_addr_o[b] = fdiv_wr_i.row[ROW_IDX_W-1:1];
        wr_data_o[b] = fdiv_wr_i.data;
        wr_be_o[b]   = fdiv_wr_i.be;
      end
      for (int s = NUM_SHARED_WR - 1; s >= 0; s--) begin
        if (sh_fire[s] && (sh_row[s][0] == b[0])) begin
          wr_en_o[b]   = 1'b1;
          wr_addr_o[b] = sh_row[s][ROW_IDX_W-1:1];
          wr_data_o[b] = sh_data[s];
          wr_be_o[b]   = sh_be[s];
        end
      end
      for (int unsigned u = 0; u < NUM_WR_UNITS; u++) begin
        if (unit_wr_valid_i[u] && (unit_wr_i[u].row[0] == b[0])) begin
          wr_en_o[b]   = 1'b1;
          wr_addr_o[b] = unit_wr_i[u].row[ROW_IDX_W-1:1];
          wr_data_o[b] = unit_wr_i[u].data;
          wr_be_o[b]   = unit_wr_i[u].be;
        end
      end
    end
  end

  // Writes of v0 rows, at most one per cycle
  always_comb begin
    v0_valid_o = 1'b0;
    v0_row_o = 1'b0;
    v0_word_o = '0;
    v0_be_o = '0;
    if (fdiv_go_i && is_v0_row(fdiv_wr_i.row)) begin
      v0_valid_o = 1'b1;
      v0_row_o = fdiv_wr_i.row[0];
      v0_word_o = fdiv_wr_i.data;
      v0_be_o = fdiv_wr_i.be;
    end
    for (int s = NUM_SHARED_WR - 1; s >= 0; s--) begin
      if (sh_fire[s] && is_v0_row(sh_row[s])) begin
        v0_valid_o = 1'b1;
        v0_row_o = sh_row[s][0];
        v0_word_o = sh_data[s];
        v0_be_o = sh_be[s];
      end
    end
    for (int unsigned u = 0; u < NUM_WR_UNITS; u++) begin
      if (unit_wr_valid_i[u] && is_v0_row(unit_wr_i[u].row)) begin
        v0_valid_o = 1'b1;
        v0_row_o = unit_wr_i[u].row[0];
        v0_word_o = unit_wr_i[u].data;
        v0_be_o = unit_wr_i[u].be;
      end
    end
  end

endmodule
