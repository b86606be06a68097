// Assertions for ev_wr_arb: results arrive in their reserved slot, the shared
// write never meets a unit write on its bank, and v0 takes one row per cycle
module ev_wr_arb_chk
  import ev_pkg::*;
  import ev_lane_pkg::*;
#(
    parameter int unsigned UNIT_DELAY = FMA_WR_DELAY
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic     [ NUM_BANKS-1:0][UNIT_DELAY-1:0] busy_q,
    input logic     [UNIT_DELAY-1:0]                 v0_busy_q,
    input logic                                      unit_wr_valid_i,
    input unit_wr_t                                  unit_wr_i,
    input logic                                      lsu_fire,
    input logic                                      lsu_bank,
    input logic                                      lsu_v0,
    input logic                                      lsu_ready,
    input logic     [ NUM_BANKS-1:0]                 wr_en_o
);

  // Only slot 0 and the row of the result are checked here
  logic unused_chk;
  assign unused_chk = ^{v0_busy_q, unit_wr_i};

  logic unit_bank;
  assign unit_bank = unit_wr_i.row[0];

  a_slot_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      unit_wr_valid_i == (busy_q[0][0] | busy_q[1][0]));

  a_slot_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      unit_wr_valid_i |-> busy_q[unit_bank][0] && (v0_busy_q[0] == is_v0_row(
      unit_wr_i.row
  )));

  a_one_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(busy_q[0][0] && busy_q[1][0]));

  a_bank_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(lsu_fire && unit_wr_valid_i && (lsu_bank == unit_bank)));

  a_v0_one_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(lsu_fire && lsu_v0 && unit_wr_valid_i && is_v0_row(
      unit_wr_i.row
  )));

  a_lsu_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lsu_fire |-> wr_en_o[lsu_bank]);

  a_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !lsu_ready);

endmodule

bind ev_wr_arb ev_wr_arb_chk #(
    .UNIT_DELAY(UNIT_DELAY)
) u_ev_wr_arb_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .busy_q         (busy_q),
    .v0_busy_q      (v0_busy_q),
    .unit_wr_valid_i(unit_wr_valid_i),
    .unit_wr_i      (unit_wr_i),
    .lsu_fire       (lsu_fire),
    .lsu_bank       (lsu_bank),
    .lsu_v0         (lsu_v0),
    .lsu_ready      (lsu_wr.ready),
    .wr_en_o        (wr_en_o)
);
