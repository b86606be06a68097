// Assertions for ev_wr_arb: results arrive in their reserved slot, every bank and
// v0 have at most one owner, a granted write lands in that cycle, and a port that
// waits first on a free bank owns it in the next cycle
module ev_wr_arb_chk
  import ev_pkg::*;
  import ev_lane_pkg::*;
(
    input logic                                               clk_i,
    input logic                                               rst_ni,
    input logic     [        NUM_BANKS-1:0][   CAL_SLOTS-1:0] busy_q,
    input logic     [                  1:0]                   v0_busy_q,
    input logic                                               res_valid_i,
    input logic     [$clog2(CAL_SLOTS)-1:0]                   res_slot_i,
    input logic     [     NUM_WR_UNITS-1:0]                   unit_wr_valid_i,
    input unit_wr_t [     NUM_WR_UNITS-1:0]                   unit_wr_i,
    input logic     [     NUM_WR_PORTS-1:0]                   fire,
    input logic     [     NUM_WR_PORTS-1:0][   ROW_IDX_W-1:0] port_row,
    input logic     [     NUM_WR_PORTS-1:0][      LANE_W-1:0] port_data,
    input logic     [     NUM_WR_PORTS-1:0][  LANE_BYTES-1:0] port_be,
    input logic     [     NUM_WR_PORTS-1:0]                   ready,
    input logic     [     NUM_WR_PORTS-1:0]                   waits,
    input logic     [     NUM_WR_PORTS-1:0]                   aged,
    input logic     [        NUM_BANKS-1:0][NUM_WR_PORTS-1:0] own_q,
    input logic     [     NUM_WR_PORTS-1:0]                   v0_own_q,
    input logic     [        NUM_BANKS-1:0]                   wr_en_o,
    input logic     [        NUM_BANKS-1:0][   BANK_ROWS-1:0] wr_rows_o,
    input logic     [        NUM_BANKS-1:0][      LANE_W-1:0] wr_data_o,
    input logic     [        NUM_BANKS-1:0][  LANE_BYTES-1:0] wr_be_o,
    input logic                                               v0_valid_o,
    input logic                                               v0_row_o,
    input logic     [           LANE_W-1:0]                   v0_word_o,
    input logic     [       LANE_BYTES-1:0]                   v0_be_o
);

  // Only the rows of the results are checked here
  logic unused_chk;
  assign unused_chk = ^unit_wr_i;

  // Writers of each bank and of v0 this cycle
  logic [NUM_BANKS-1:0][2:0] bank_writers;
  logic [2:0] v0_writers;
  logic [NUM_BANKS-1:0] unit_bank;
  logic unit_v0;

  always_comb begin
    bank_writers = '0;
    v0_writers = '0;
    unit_bank = '0;
    unit_v0 = 1'b0;
    for (int unsigned u = 0; u < NUM_WR_UNITS; u++) begin
      if (unit_wr_valid_i[u]) begin
        bank_writers[unit_wr_i[u].row[0]] += 1'b1;
        unit_bank[unit_wr_i[u].row[0]] = 1'b1;
        if (is_v0_row(unit_wr_i[u].row)) begin
          v0_writers += 1'b1;
          unit_v0 = 1'b1;
        end
      end
    end
    for (int unsigned p = 0; p < NUM_WR_PORTS; p++) begin
      if (fire[p]) begin
        bank_writers[port_row[p][0]] += 1'b1;
        if (is_v0_row(port_row[p])) v0_writers += 1'b1;
      end
    end
  end

  a_slot_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unit_bank == {busy_q[1][0], busy_q[0][0]});

  a_v0_slot_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unit_v0 == v0_busy_q[0]);

  a_one_per_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_writers[0] <= 3'd1 && bank_writers[1] <= 3'd1);

  a_v0_one_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) v0_writers <= 3'd1);

  a_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      {bank_writers[1] != '0, bank_writers[0] != '0} == wr_en_o);

  // The owners are chosen a cycle ahead from slot 1 of the calendar, so no
  // reservation may be made for slot 0 or 1
  a_slot_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_i |-> res_slot_i >= 2);

  // Mutual exclusion: one owner per bank and for v0, and none on a reserved slot
  a_owner_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      own_q[0]
  ) && $onehot0(
      own_q[1]
  ) && $onehot0(
      v0_own_q
  ));

  a_owner_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (own_q[0] == '0 || !busy_q[0][0]) && (own_q[1] == '0 || !busy_q[1][0]) &&
      (v0_own_q == '0 || !v0_busy_q[0]));

  // A port is ready exactly when it owns its row's bank, and v0 for a v0 row
  for (genvar p = 0; p < NUM_WR_PORTS; p++) begin : g_port
    a_ready_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ready[p] == (own_q[port_row[p][0]][p] && (!is_v0_row(
        port_row[p]
    ) || v0_own_q[p])));

    a_fire_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fire[p] |-> ready[p]);

    // A granted port is written in the same cycle, with its own row, word and enables
    a_fire_written :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fire[p] |->
        wr_en_o[port_row[p][0]] &&
        wr_rows_o[port_row[p][0]] == BANK_ROWS'(1) << port_row[p][ROW_IDX_W-1:1] &&
        wr_data_o[port_row[p][0]] == port_data[p] && wr_be_o[port_row[p][0]] == port_be[p]);

    a_fire_v0 :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fire[p] && is_v0_row(
        port_row[p]
    ) |-> v0_valid_o && v0_row_o == port_row[p][0] && v0_word_o == port_data[p] &&
        v0_be_o == port_be[p]);
  end

  // Nothing is lost: the first port waiting on a bank, aged ports first, owns it in
  // the next cycle unless the calendar has that cycle, and the same holds for v0
  logic [NUM_BANKS-1:0][NUM_WR_PORTS-1:0] first_wait;
  logic [NUM_WR_PORTS-1:0] first_v0_wait;

  always_comb begin
    first_wait = '0;
    first_v0_wait = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      for (int p = NUM_WR_PORTS - 1; p >= 0; p--) begin
        if (waits[p] && port_row[p][0] == b[0]) first_wait[b] = NUM_WR_PORTS'(1) << p;
      end
      for (int p = NUM_WR_PORTS - 1; p >= 0; p--) begin
        if (aged[p] && port_row[p][0] == b[0]) first_wait[b] = NUM_WR_PORTS'(1) << p;
      end
    end
    for (int p = NUM_WR_PORTS - 1; p >= 0; p--) begin
      if (waits[p] && is_v0_row(port_row[p])) first_v0_wait = NUM_WR_PORTS'(1) << p;
    end
    for (int p = NUM_WR_PORTS - 1; p >= 0; p--) begin
      if (aged[p] && is_v0_row(port_row[p])) first_v0_wait = NUM_WR_PORTS'(1) << p;
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_wait_served :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        first_wait[b] != '0 && !busy_q[b][1] |=> own_q[b] == $past(
        first_wait[b]
    ));
  end

  a_v0_wait_served :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_v0_wait != '0 && !v0_busy_q[1] |=> v0_own_q == $past(
      first_v0_wait
  ));

  // No owner in reset or in the first cycle after it
  a_none_after_reset :
  assert property (@(posedge clk_i) !rst_ni |=> own_q == '0 && v0_own_q == '0 && ready == '0);

endmodule

bind ev_wr_arb ev_wr_arb_chk u_ev_wr_arb_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .busy_q         (busy_q),
    .v0_busy_q      (v0_busy_q[1:0]),
    .res_valid_i    (res_valid_i),
    .res_slot_i     (res_slot_i),
    .unit_wr_valid_i(unit_wr_valid_i),
    .unit_wr_i      (unit_wr_i),
    .fire           (fire),
    .port_row       (port_row),
    .port_data      (port_data),
    .port_be        (port_be),
    .ready          (ready),
    .waits          (waits),
    .aged           (aged),
    .own_q          (own_q),
    .v0_own_q       (v0_own_q),
    .wr_en_o        (wr_en_o),
    .wr_rows_o      (wr_rows_o),
    .wr_data_o      (wr_data_o),
    .wr_be_o        (wr_be_o),
    .v0_valid_o     (v0_valid_o),
    .v0_row_o       (v0_row_o),
    .v0_word_o      (v0_word_o),
    .v0_be_o        (v0_be_o)
);
