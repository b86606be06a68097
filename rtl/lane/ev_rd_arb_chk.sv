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
    input logic [NUM_SHARED_RD-1:0]                                shared_read_o,
    input logic                                                    shared_ready_o,
    input logic [   NUM_RD_REQ-1:0][XCHG_OPNDS-1:0][RD_PORT_W-1:0] port_o
);

  // The registered grant relies on every shared read fitting beside the others,
  // and on a micro-op alone fitting
  if (NUM_SHARED_RD > BANK_RD_PORTS || XCHG_OPNDS > BANK_RD_PORTS) begin : g_budget
    $error("ev_rd_arb: the shared reads or one micro-op exceed the ports of a bank");
  end

  // Ports taken by every granted read this cycle
  logic [NUM_RD_REQ-1:0] granted;
  logic [NUM_BANKS-1:0][BANK_RD_PORTS-1:0] taken;
  logic clash;
  logic bad_port;

  assign granted = {shared_read_o, unit_grant_o};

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

  // A micro-op turned away reads first in the next cycle, so the grant is never
  // closed for two cycles in a row. While the grant is open every registered
  // shared read gets its port.
  a_unit_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      full_valid[RQ_UNIT] && !unit_grant_o |=> !shared_ready_o && unit_grant_o);

  a_grant_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !shared_ready_o |=> shared_ready_o);

  a_shared_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      shared_ready_o |-> shared_read_o == full_valid[NUM_RD_REQ-1:1]);

endmodule

bind ev_rd_arb ev_rd_arb_chk u_ev_rd_arb_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .full_valid    (full_valid),
    .req_rd_en_i   (req_rd_en_i),
    .req_bank_i    (req_bank_i),
    .unit_grant_o  (unit_grant_o),
    .shared_read_o (shared_read_o),
    .shared_ready_o(shared_ready_o),
    .port_o        (port_o)
);
