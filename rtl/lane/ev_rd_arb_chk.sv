// Assertions for ev_rd_arb: port budget, distinct ports and no starvation
module ev_rd_arb_chk
  import ev_pkg::*;
  import ev_lane_pkg::*;
(
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input logic [NUM_RD_REQ-1:0]                                full_valid,
    input logic [NUM_RD_REQ-1:0][XCHG_OPNDS-1:0]                req_rd_en_i,
    input logic [NUM_RD_REQ-1:0][XCHG_OPNDS-1:0]                req_bank_i,
    input logic [NUM_RD_REQ-1:0]                                grant_o,
    input logic                                                 lsu_ready_o,
    input logic [NUM_RD_REQ-1:0][XCHG_OPNDS-1:0][RD_PORT_W-1:0] port_o
);

  // Ports taken by every granted read this cycle
  logic [NUM_BANKS-1:0][BANK_RD_PORTS-1:0] taken;
  logic clash;
  logic bad_port;

  always_comb begin
    taken = '0;
    clash = 1'b0;
    bad_port = 1'b0;
    for (int unsigned r = 0; r < NUM_RD_REQ; r++) begin
      for (int unsigned o = 0; o < XCHG_OPNDS; o++) begin
        if (full_valid[r] && grant_o[r] && req_rd_en_i[r][o]) begin
          if (port_o[r][o] >= RD_PORT_W'(BANK_RD_PORTS)) bad_port = 1'b1;
          else if (taken[req_bank_i[r][o]][port_o[r][o]]) clash = 1'b1;
          else taken[req_bank_i[r][o]][port_o[r][o]] = 1'b1;
        end
      end
    end
  end

  a_ports_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clash && !bad_port);

  a_lsu_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lsu_ready_o == grant_o[RQ_LSU]);

  // A requester turned away goes first in the next cycle, which is enough with
  // one unit queue beside the shared port
  for (genvar r = 0; r < NUM_UNIT_QUEUES; r++) begin : g_unit
    a_unit_served :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (full_valid[r] && !grant_o[r]) |=> grant_o[r]);
  end

  a_lsu_served :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lsu_ready_o |=> lsu_ready_o);

endmodule

bind ev_rd_arb ev_rd_arb_chk u_ev_rd_arb_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .full_valid (full_valid),
    .req_rd_en_i(req_rd_en_i),
    .req_bank_i (req_bank_i),
    .grant_o    (grant_o),
    .lsu_ready_o(lsu_ready_o),
    .port_o     (port_o)
);
