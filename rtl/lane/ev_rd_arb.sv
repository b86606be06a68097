// Read port arbiter of the two register banks. The shared read ports hold a
// registered grant, and while it is set all three are ready and take their bank
// ports first; the micro-op picked from the unit queues gets the ports left over.
// Three one-row reads always fit into the three ports of one bank, so the shared
// ports never compete among themselves. A micro-op that was turned away clears
// the grant for the next cycle, in which it reads alone and always fits.
module ev_rd_arb
  import ev_pkg::*;
  import ev_lane_pkg::*;
(
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 unit_valid_i,
    input  logic                                                 lsu_fire_i,
    input  logic                                                 perm_fire_i,
    input  logic                                                 red_fire_i,
    input  logic [NUM_RD_REQ-1:0][XCHG_OPNDS-1:0]                req_rd_en_i,
    input  logic [NUM_RD_REQ-1:0][XCHG_OPNDS-1:0]                req_bank_i,
    output logic                                                 unit_grant_o,
    output logic                                                 shared_ready_o,
    output logic [NUM_RD_REQ-1:0][XCHG_OPNDS-1:0][RD_PORT_W-1:0] port_o
);

  localparam int unsigned USE_W = RD_PORT_W + 1;

  logic shared_grant_q;
  logic [NUM_RD_REQ-1:0] full_valid;
  logic unit_fits;

  // Shared reads take ports in the order LSU, ev_perm, ev_red, then the micro-op
  // fits or not
  always_comb begin
    logic [NUM_BANKS-1:0][USE_W-1:0] used;
    logic [NUM_BANKS-1:0][USE_W-1:0] need;
    logic [RD_REQ_W-1:0] r;
    used = '0;
    port_o = '0;
    unit_fits = 1'b1;
    for (int unsigned i = 0; i < NUM_RD_REQ; i++) begin
      r = (i == NUM_RD_REQ - 1) ? RD_REQ_W'(RQ_UNIT) : RD_REQ_W'(i + 1);
      need = '0;
      for (int unsigned o = 0; o < XCHG_OPNDS; o++) begin
        if (req_rd_en_i[r][o]) begin
          port_o[r][o] = RD_PORT_W'(used[req_bank_i[r][o]] + need[req_bank_i[r][o]]);
          need[req_bank_i[r][o]] = need[req_bank_i[r][o]] + 1'b1;
        end
      end
      if (r == RD_REQ_W'(RQ_UNIT)) begin
        for (int unsigned b = 0; b < NUM_BANKS; b++) begin
          if ((used[b] + need[b]) > USE_W'(BANK_RD_PORTS)) unit_fits = 1'b0;
        end
      end else if (full_valid[r]) begin
        for (int unsigned b = 0; b < NUM_BANKS; b++) used[b] = used[b] + need[b];
      end
    end
  end

  assign full_valid   = {red_fire_i, perm_fire_i, lsu_fire_i, unit_valid_i};
  assign unit_grant_o = unit_fits;

  // The grant is a flop, so no shared port's ready sees a valid or another
  // lane's arbitration in the same cycle. It is closed in reset and in the
  // first cycle after it.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shared_grant_q <= 1'b0;
    end else begin
      shared_grant_q <= ~(unit_valid_i & ~unit_fits);
    end
  end

  assign shared_ready_o = shared_grant_q;

endmodule
