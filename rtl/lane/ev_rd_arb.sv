// Read port arbiter of the two register banks. The micro-op picked from the unit
// queues and the shared read ports are served in one of two orders, the micro-op
// first or the shared ports first, and each requester is granted when all its
// reads still fit into the three ports of their banks, so a conflict costs the
// loser one cycle. Where a requester was turned away, its side goes first in the
// next cycle. The shared ports keep a fixed order among themselves, so a shared
// port's ready depends only on the micro-op and the shared ports ahead of it.
module ev_rd_arb
  import ev_pkg::*;
  import ev_lane_pkg::*;
(
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 unit_valid_i,
    input  logic                                                 lsu_valid_i,
    input  logic                                                 perm_valid_i,
    input  logic                                                 red_valid_i,
    input  logic [NUM_RD_REQ-1:0][XCHG_OPNDS-1:0]                req_rd_en_i,
    input  logic [NUM_RD_REQ-1:0][XCHG_OPNDS-1:0]                req_bank_i,
    output logic                                                 unit_grant_o,
    output logic                                                 lsu_ready_o,
    output logic                                                 perm_ready_o,
    output logic                                                 red_ready_o,
    output logic [NUM_RD_REQ-1:0][XCHG_OPNDS-1:0][RD_PORT_W-1:0] port_o
);

  localparam int unsigned USE_W = RD_PORT_W + 1;

  typedef logic [NUM_RD_REQ-1:0] req_vec_t;
  typedef logic [NUM_RD_REQ-1:0][XCHG_OPNDS-1:0][RD_PORT_W-1:0] port_vec_t;

  logic shared_first_q;
  req_vec_t full_valid;
  req_vec_t full_grant;
  port_vec_t full_port;

  // Greedy allocation in the order of the cycle; grant[r] tells whether r fits,
  // whether or not it requests.
  function automatic void allocate(input logic shared_first, input req_vec_t valid,
                                   output req_vec_t grant, output port_vec_t port);
    logic [NUM_BANKS-1:0][USE_W-1:0] used;
    logic [NUM_BANKS-1:0][USE_W-1:0] need;
    logic [RD_REQ_W-1:0] r;
    logic fits;
    used  = '0;
    grant = '0;
    port  = '0;
    for (int unsigned i = 0; i < NUM_RD_REQ; i++) begin
      if (shared_first) r = (i == NUM_RD_REQ - 1) ? RD_REQ_W'(RQ_UNIT) : RD_REQ_W'(i + 1);
      else r = RD_REQ_W'(i);
      need = '0;
      for (int unsigned o = 0; o < XCHG_OPNDS; o++) begin
        if (req_rd_en_i[r][o]) begin
          port[r][o] = RD_PORT_W'(used[req_bank_i[r][o]] + need[req_bank_i[r][o]]);
          need[req_bank_i[r][o]] = need[req_bank_i[r][o]] + 1'b1;
        end
      end
      fits = 1'b1;
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if ((used[b] + need[b]) > USE_W'(BANK_RD_PORTS)) fits = 1'b0;
      end
      grant[r] = fits;
      if (fits && valid[r]) begin
        for (int unsigned b = 0; b < NUM_BANKS; b++) used[b] = used[b] + need[b];
      end
    end
  endfunction

  assign full_valid = {red_valid_i, perm_valid_i, lsu_valid_i, unit_valid_i};

  always_comb begin
    allocate(shared_first_q, full_valid, full_grant, full_port);
  end

  // A shared port's ready must not see its own valid, so each one comes from a
  // pass that leaves that port and the ones behind it out. Where the port is
  // valid, that pass and the full one agree on everything ahead of it. The passes
  // take the valids one by one, so no vector carries a valid into its own ready.
  req_vec_t  lsu_blind_valid;
  req_vec_t  perm_blind_valid;
  req_vec_t  red_blind_valid;
  // Only the port's own grant and none of the ports of a blind pass are used
  /* verilator lint_off UNUSEDSIGNAL */
  req_vec_t  lsu_blind_grant;
  req_vec_t  perm_blind_grant;
  req_vec_t  red_blind_grant;
  port_vec_t lsu_blind_port;
  port_vec_t perm_blind_port;
  port_vec_t red_blind_port;
  /* verilator lint_on UNUSEDSIGNAL */

  assign lsu_blind_valid  = {3'b000, unit_valid_i};
  assign perm_blind_valid = {2'b00, lsu_valid_i, unit_valid_i};
  assign red_blind_valid  = {1'b0, perm_valid_i, lsu_valid_i, unit_valid_i};

  always_comb begin
    allocate(shared_first_q, lsu_blind_valid, lsu_blind_grant, lsu_blind_port);
  end

  always_comb begin
    allocate(shared_first_q, perm_blind_valid, perm_blind_grant, perm_blind_port);
  end

  always_comb begin
    allocate(shared_first_q, red_blind_valid, red_blind_grant, red_blind_port);
  end

  assign lsu_ready_o = lsu_blind_grant[RQ_LSU];
  assign perm_ready_o = perm_blind_grant[RQ_PERM];
  assign red_ready_o = red_blind_grant[RQ_RED];
  assign unit_grant_o = full_grant[RQ_UNIT];
  assign port_o = full_port;

  // The side that was turned away goes first next; the micro-op wins a tie
  logic unit_denied;
  logic shared_denied;

  assign unit_denied   = unit_valid_i & ~full_grant[RQ_UNIT];
  assign shared_denied = |(full_valid[NUM_RD_REQ-1:1] & ~full_grant[NUM_RD_REQ-1:1]);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shared_first_q <= 1'b0;
    end else if (unit_denied) begin
      shared_first_q <= 1'b0;
    end else if (shared_denied) begin
      shared_first_q <= 1'b1;
    end
  end

endmodule
