// Read port arbiter of the two register banks. Requesters are visited in a
// rotating order, and each one is granted when all its reads still fit into the
// three ports of their banks, so a conflict costs the loser one cycle. A requester
// that was turned away goes first in the next cycle, which keeps both the unit
// queues and the shared read port from starving.
module ev_rd_arb
  import ev_pkg::*;
  import ev_lane_pkg::*;
(
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic [NUM_UNIT_QUEUES-1:0]                                unit_valid_i,
    input  logic                                                      lsu_valid_i,
    input  logic [     NUM_RD_REQ-1:0][XCHG_OPNDS-1:0]                req_rd_en_i,
    input  logic [     NUM_RD_REQ-1:0][XCHG_OPNDS-1:0]                req_bank_i,
    output logic [     NUM_RD_REQ-1:0]                                grant_o,
    output logic                                                      lsu_ready_o,
    output logic [     NUM_RD_REQ-1:0][XCHG_OPNDS-1:0][RD_PORT_W-1:0] port_o
);

  localparam int unsigned USE_W = RD_PORT_W + 1;

  typedef logic [NUM_RD_REQ-1:0] req_vec_t;
  typedef logic [NUM_RD_REQ-1:0][XCHG_OPNDS-1:0][RD_PORT_W-1:0] port_vec_t;

  logic [RD_REQ_W-1:0] first_q;
  req_vec_t blind_grant;
  req_vec_t full_grant;
  // Ports of the pass without the shared port are not used
  port_vec_t unused_blind_port;
  port_vec_t full_port;
  req_vec_t denied;
  logic [RD_REQ_W-1:0] first_next;

  function automatic logic [RD_REQ_W-1:0] rotate(logic [RD_REQ_W-1:0] first,
                                                 logic [RD_REQ_W:0] offset);
    logic [RD_REQ_W:0] sum;
    sum = {1'b0, first} + offset;
    if (sum >= (RD_REQ_W + 1)'(NUM_RD_REQ)) sum = sum - (RD_REQ_W + 1)'(NUM_RD_REQ);
    return sum[RD_REQ_W-1:0];
  endfunction

  // Greedy allocation in rotating order; grant[r] tells whether r fits, whether
  // or not it requests.
  function automatic void allocate(input logic [RD_REQ_W-1:0] first, input req_vec_t valid,
                                   output req_vec_t grant, output port_vec_t port);
    logic [NUM_BANKS-1:0][USE_W-1:0] used;
    logic [NUM_BANKS-1:0][USE_W-1:0] need;
    logic [RD_REQ_W-1:0] r;
    logic fits;
    used  = '0;
    grant = '0;
    port  = '0;
    for (int unsigned i = 0; i < NUM_RD_REQ; i++) begin
      r = rotate(first, (RD_REQ_W + 1)'(i));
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

  // The shared port's ready must not see its own valid, so it comes from a pass
  // that leaves the shared port out of the load.
  req_vec_t blind_valid;
  req_vec_t full_valid;

  assign blind_valid = {1'b0, unit_valid_i};
  assign full_valid  = {lsu_valid_i, unit_valid_i};

  always_comb begin
    allocate(first_q, blind_valid, blind_grant, unused_blind_port);
  end

  always_comb begin
    allocate(first_q, full_valid, full_grant, full_port);
  end

  always_comb begin
    grant_o = full_grant;
    grant_o[RQ_LSU] = blind_grant[RQ_LSU];
    port_o = full_port;
  end

  assign lsu_ready_o = blind_grant[RQ_LSU];

  // The turned-away requester nearest in rotating order goes first next
  always_comb begin
    denied = full_valid & ~full_grant;
    denied[RQ_LSU] = ~blind_grant[RQ_LSU];
    first_next = first_q;
    for (int unsigned i = NUM_RD_REQ; i > 0; i--) begin
      if (denied[rotate(first_q, (RD_REQ_W+1)'(i-1))])
        first_next = rotate(first_q, (RD_REQ_W + 1)'(i - 1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      first_q <= '0;
    end else begin
      first_q <= first_next;
    end
  end

endmodule
