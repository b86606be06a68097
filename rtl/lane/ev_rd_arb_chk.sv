// Assertions for ev_rd_arb: port budget, distinct ports and no starvation
module ev_rd_arb_chk
  import ev_pkg::*;
  import ev_lane_pkg::*;
(
    input logic                                                    clk_i,
    input logic                                                    rst_ni,
    input logic [   NUM_RD_REQ-1:0]                                full_valid,
    input logic [   NUM_RD_REQ-1:0][XCHG_OPNDS-1:0]                req_rd_en_i,
    input logic [   NUM_RD_REQ-1:0][XCHG_OPNDS-1:0]                req_bank_i,
    input logic                                                    unit_grant_o,
    input logic [NUM_SHARED_RD-1:0]                                shared_ready_o,
    input logic [   NUM_RD_REQ-1:0][XCHG_OPNDS-1:0][RD_PORT_W-1:0] port_o
);

  // Ports taken by every granted read this cycle
  logic [NUM_RD_REQ-1:0] granted;
  logic [NUM_BANKS-1:0][BANK_RD_PORTS-1:0] taken;
  logic clash;
  logic bad_port;

  assign granted = {shared_ready_o, unit_grant_o};

  always_comb begin
    taken = '0;
    clash = 1'b0;
    bad_port = 1'b0;
    for (int unsigned r = 0; r < NUM_RD_REQ; r++) begin
      for (int unsigned o = 0; o < XCHG_OPNDS; o++) begin
        if (full_valid[r] && granted[r] && req_rd_en_i[r][o]) begin
          if (port_o[r][o] >= RD_PORT_W'(BANK_RD_PORTS)) bad_port = 1'b1;
          else if (taken[req_bank_i[r][o]][port_o[r][o]]) clash = 1'b1;
          else taken[req_bank_i[r][o]][port_o[r][o]] = 1'b1;
        end
      end
    end
  end

  a_ports_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clash && !bad_port);

  // A requester turned away while it keeps asking is served within two cycles,
  // because its side goes first in the next one
  logic [NUM_RD_REQ-1:0][1:0] wait_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_RD_REQ; r++) begin
        if (full_valid[r] && !granted[r])
          wait_q[r] <= (wait_q[r] == 2'd3) ? 2'd3 : wait_q[r] + 1'b1;
        else wait_q[r] <= '0;
      end
    end
  end

  for (genvar r = 0; r < NUM_RD_REQ; r++) begin : g_req
    a_served :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q[r] <= 2'd2);
  end

endmodule

bind ev_rd_arb ev_rd_arb_chk u_ev_rd_arb_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .full_valid    (full_valid),
    .req_rd_en_i   (req_rd_en_i),
    .req_bank_i    (req_bank_i),
    .unit_grant_o  (unit_grant_o),
    .shared_ready_o({red_ready_o, perm_ready_o, lsu_ready_o}),
    .port_o        (port_o)
);
