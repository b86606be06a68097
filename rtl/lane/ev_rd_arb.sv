// Read port arbiter of the two register banks. The shared read ports hold a
// registered grant, and while it is set all three are ready. The reads they take
// are registered and take their bank ports first in the next cycle, and the
// micro-op picked from the unit queues gets the ports left over. Three one-row
// reads always fit into the three ports of one bank, so the shared reads never
// compete among themselves. A micro-op that was turned away closes the grant for
// the next cycle, in which it reads first and always fits, and a registered shared
// read that finds no port left waits one cycle.
module ev_rd_arb
  import ev_pkg::*;
  import ev_lane_pkg::*;
(
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic                                                    unit_valid_i,
    input  logic [NUM_SHARED_RD-1:0]                                shared_valid_i,
    input  logic [   NUM_RD_REQ-1:0][XCHG_OPNDS-1:0]                req_rd_en_i,
    input  logic [   NUM_RD_REQ-1:0][XCHG_OPNDS-1:0]                req_bank_i,
    output logic                                                    unit_grant_o,
    output logic [NUM_SHARED_RD-1:0]                                shared_read_o,
    output logic                                                    shared_ready_o,
    output logic [   NUM_RD_REQ-1:0][XCHG_OPNDS-1:0][RD_PORT_W-1:0] port_o
);

  localparam int unsigned USE_W = RD_PORT_W + 1;

  typedef struct packed {
    logic [NUM_RD_REQ-1:0] fits;
    logic [NUM_RD_REQ-1:0][XCHG_OPNDS-1:0][RD_PORT_W-1:0] port;
  } alloc_t;

  logic shared_grant_q;
  logic [NUM_RD_REQ-1:0] full_valid;

  assign full_valid = {shared_valid_i, unit_valid_i};

  // Bank ports in a fixed order of the requests: each takes its ports if they fit
  // beside those taken before it
  function automatic alloc_t allocate(logic unit_first, logic [NUM_RD_REQ-1:0] valid,
                                      logic [NUM_RD_REQ-1:0][XCHG_OPNDS-1:0] rd_en,
                                      logic [NUM_RD_REQ-1:0][XCHG_OPNDS-1:0] bank);
    alloc_t alloc;
    logic [NUM_BANKS-1:0][USE_W-1:0] used;
    logic [NUM_BANKS-1:0][USE_W-1:0] need;
    logic [RD_REQ_W-1:0] r;
    alloc = '0;
    used  = '0;
    for (int unsigned i = 0; i < NUM_RD_REQ; i++) begin
      if (unit_first) r = RD_REQ_W'(i);
      else r = (i == NUM_RD_REQ - 1) ? RD_REQ_W'(RQ_UNIT) : RD_REQ_W'(i + 1);
      need = '0;
      for (int unsigned o = 0; o < XCHG_OPNDS; o++) begin
        if (rd_en[r][o]) begin
          alloc.port[r][o] = RD_PORT_W'(used[bank[r][o]] + need[bank[r][o]]);
          need[bank[r][o]] = need[bank[r][o]] + 1'b1;
        end
      end
      alloc.fits[r] = 1'b1;
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if ((used[b] + need[b]) > USE_W'(BANK_RD_PORTS)) alloc.fits[r] = 1'b0;
      end
      if (valid[r] && alloc.fits[r]) begin
        for (int unsigned b = 0; b < NUM_BANKS; b++) used[b] = used[b] + need[b];
      end
    end
    return alloc;
  endfunction

  // Both orders are worked out side by side, and the grant flop picks one
  alloc_t shared_first;
  alloc_t unit_first;
  alloc_t alloc;

  assign shared_first = allocate(1'b0, full_valid, req_rd_en_i, req_bank_i);
  assign unit_first = allocate(1'b1, full_valid, req_rd_en_i, req_bank_i);
  assign alloc = shared_grant_q ? shared_first : unit_first;

  assign unit_grant_o = alloc.fits[RQ_UNIT];
  assign shared_read_o = shared_valid_i & alloc.fits[NUM_RD_REQ-1:1];
  assign port_o = alloc.port;

  // The grant is a flop, so no shared port's ready sees a valid or another
  // lane's arbitration in the same cycle. It is closed in reset and in the
  // first cycle after it.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shared_grant_q <= 1'b0;
    end else begin
      shared_grant_q <= ~(unit_valid_i & ~unit_grant_o);
    end
  end

  assign shared_ready_o = shared_grant_q;

endmodule
