// Assertions for ev_wr_arb: results arrive in their reserved slot, no two writes
// meet on a bank, and v0 takes one row per cycle
module ev_wr_arb_chk
  import ev_pkg::*;
  import ev_lane_pkg::*;
(
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic     [    NUM_BANKS-1:0][CAL_SLOTS-1:0] busy_q,
    input logic     [    CAL_SLOTS-1:0]                v0_busy_q,
    input logic     [ NUM_WR_UNITS-1:0]                unit_wr_valid_i,
    input unit_wr_t [ NUM_WR_UNITS-1:0]                unit_wr_i,
    input logic     [NUM_SHARED_WR-1:0]                sh_fire,
    input logic     [NUM_SHARED_WR-1:0][ROW_IDX_W-1:0] sh_row,
    input logic                                        fdiv_go_i,
    input logic     [    ROW_IDX_W-1:0]                fdiv_row,
    input logic                                        lsu_ready,
    input logic     [    NUM_BANKS-1:0]                wr_en_o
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
    for (int unsigned s = 0; s < NUM_SHARED_WR; s++) begin
      if (sh_fire[s]) begin
        bank_writers[sh_row[s][0]] += 1'b1;
        if (is_v0_row(sh_row[s])) v0_writers += 1'b1;
      end
    end
    if (fdiv_go_i) begin
      bank_writers[fdiv_row[0]] += 1'b1;
      if (is_v0_row(fdiv_row)) v0_writers += 1'b1;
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

  a_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !lsu_ready);

endmodule

bind ev_wr_arb ev_wr_arb_chk u_ev_wr_arb_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .busy_q         (busy_q),
    .v0_busy_q      (v0_busy_q),
    .unit_wr_valid_i(unit_wr_valid_i),
    .unit_wr_i      (unit_wr_i),
    .sh_fire        (sh_fire),
    .sh_row         (sh_row),
    .fdiv_go_i      (fdiv_go_i),
    .fdiv_row       (fdiv_wr_i.row),
    .lsu_ready      (lsu_wr.ready),
    .wr_en_o        (wr_en_o)
);
