// Operand collector of one lane. Micro-ops wait in the operand queue of their unit,
// so a busy unit holds up only its own queue. Each cycle one queue head is picked
// in rotating order among those whose write slot is free (and, for the divide, whose
// input register is free in every lane), and it is granted when its reads fit into
// the bank ports that the shared reads taken in the cycle before leave free. The
// words read are registered here and leave on the operand exchange. A shared read
// is registered as it is taken, reads its bank in the next cycle (or the one after,
// when a micro-op turned away reads first) and is answered in the cycle after that.
module ev_opc
  import ev_pkg::*;
  import ev_lane_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic clk_i,
    input logic rst_ni,
    ev_uop_if.lane uop,
    input opq_entry_t uop_entry_i,
    ev_vrf_rd_if.lane lsu_rd,
    ev_vrf_rd_if.lane perm_rd,
    ev_vrf_rd_if.lane red_rd,
    output logic [NUM_BANKS-1:0][BANK_RD_PORTS-1:0][BANK_ADDR_W-1:0] rd_addr_o,
    input logic [NUM_BANKS-1:0][BANK_RD_PORTS-1:0][LANE_W-1:0] rd_data_i,
    input logic [NUM_BANKS-1:0][CAL_SLOTS-1:0] busy_i,
    input logic [CAL_SLOTS-1:0] v0_busy_i,
    output logic res_valid_o,
    output logic [ROW_IDX_W-1:0] res_row_o,
    output logic [$clog2(CAL_SLOTS)-1:0] res_slot_o,
    input logic fdiv_issue_ok_i,
    output logic [XCHG_OPNDS-1:0][LANE_W-1:0] xchg_word_o,
    output logic x_valid_o,
    output opq_entry_t x_entry_o,
    output logic [NUM_UNIT_QUEUES-1:0] prog_rd_valid_o,
    output logic [ID_W-1:0] prog_rd_id_o,
    output logic [STEP_CNT_W-1:0] prog_rd_count_o
);

  localparam int unsigned SLOT_W = $clog2(CAL_SLOTS);

  function automatic logic [SLOT_W-1:0] unit_slot(logic [LANE_UNIT_W-1:0] unit);
    logic [SLOT_W-1:0] slot;
    case (unit)
      LANE_UNIT_W'(LU_FMA): slot = SLOT_W'(WR_SLOT_FMA);
      LANE_UNIT_W'(LU_IALU): slot = SLOT_W'(WR_SLOT_IALU);
      default: slot = SLOT_W'(WR_SLOT_CVT);
    endcase
    return slot;
  endfunction

  // Operand queues, one per lane unit
  logic [LANE_UNIT_W-1:0] push_unit;
  logic [NUM_UNIT_QUEUES-1:0] q_push_ready;
  logic [NUM_UNIT_QUEUES-1:0] q_head_valid;
  opq_entry_t q_head[NUM_UNIT_QUEUES];
  logic [NUM_UNIT_QUEUES-1:0] q_pop;

  assign push_unit = unit_index(uop.uop.unit);

  for (genvar u = 0; u < NUM_UNIT_QUEUES; u++) begin : g_opq
    ev_opq #(
        .DEPTH  (UQ_DEPTH),
        .entry_t(opq_entry_t)
    ) u_opq (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(uop.valid && push_unit == LANE_UNIT_W'(u)),
        .push_ready_o(q_push_ready[u]),
        .push_entry_i(uop_entry_i),
        .head_valid_o(q_head_valid[u]),
        .head_entry_o(q_head[u]),
        .pop_i       (q_pop[u])
    );
  end

  assign uop.unit_ready = q_push_ready;

  // Divide permission. The AND of every lane's free divide input register arrives
  // late from ev_top, so we register it and keep it off the pick. The divides
  // picked in the two cycles before are not yet in the permission of this cycle,
  // and they hold the pick back on their own.
  logic fdiv_issue_ok_q;
  logic x_fdiv;
  logic y_fdiv_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fdiv_issue_ok_q <= 1'b0;
      y_fdiv_q <= 1'b0;
    end else begin
      fdiv_issue_ok_q <= fdiv_issue_ok_i;
      y_fdiv_q <= x_fdiv;
    end
  end

  assign x_fdiv = x_valid_o & (unit_index(x_entry_o.uop.unit) == LANE_UNIT_W'(LU_FDIV));

  // Pick one queue head: its write slot must be free, and a divide needs every
  // lane's divide input register free
  logic [NUM_UNIT_QUEUES-1:0] eligible;
  logic [LANE_UNIT_W-1:0] first_q;
  logic [LANE_UNIT_W-1:0] sel;
  logic sel_valid;
  opq_entry_t sel_entry;
  logic retry_q;
  logic [LANE_UNIT_W-1:0] retry_unit_q;

  always_comb begin
    logic [ROW_IDX_W-1:0] row;
    logic [SLOT_W-1:0] slot;
    for (int unsigned u = 0; u < NUM_UNIT_QUEUES; u++) begin
      row  = q_head[u].uop.vd_row;
      slot = unit_slot(LANE_UNIT_W'(u));
      if (u == LU_FDIV) begin
        eligible[u] = q_head_valid[u] & fdiv_issue_ok_q & ~x_fdiv & ~y_fdiv_q;
      end else begin
        eligible[u] = q_head_valid[u] &
            (~q_head[u].writes | (~busy_i[row[0]][slot] & ~(is_v0_row(row) & v0_busy_i[slot])));
      end
      if (retry_q && retry_unit_q != LANE_UNIT_W'(u)) eligible[u] = 1'b0;
    end

    sel = first_q;
    sel_valid = 1'b0;
    for (int unsigned i = NUM_UNIT_QUEUES; i > 0; i--) begin
      if (eligible[first_q+LANE_UNIT_W'(i-1)]) begin
        sel = first_q + LANE_UNIT_W'(i - 1);
        sel_valid = 1'b1;
      end
    end
    sel_entry = q_head[sel];
  end

  // Shared read requests, registered as they are taken
  logic shared_ready;
  logic [NUM_SHARED_RD-1:0] shared_take;
  logic [NUM_SHARED_RD-1:0] shared_req_q;
  logic [NUM_SHARED_RD-1:0][ROW_IDX_W-1:0] shared_row_q;

  assign lsu_rd.req_ready = shared_ready;
  assign perm_rd.req_ready = shared_ready;
  assign red_rd.req_ready = shared_ready;
  assign shared_take[RQ_LSU-1] = lsu_rd.req_valid & shared_ready;
  assign shared_take[RQ_PERM-1] = perm_rd.req_valid & shared_ready;
  assign shared_take[RQ_RED-1] = red_rd.req_valid & shared_ready;

  // A registered read that found no bank port waits in its register, which takes
  // nothing new in that cycle because the grant is closed
  logic [NUM_SHARED_RD-1:0] shared_read;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shared_req_q <= '0;
    end else begin
      shared_req_q <= shared_take | (shared_req_q & ~shared_read);
    end
  end

  always_ff @(posedge clk_i) begin
    if (shared_take[RQ_LSU-1]) shared_row_q[RQ_LSU-1] <= lsu_rd.req_row;
    if (shared_take[RQ_PERM-1]) shared_row_q[RQ_PERM-1] <= perm_rd.req_row;
    if (shared_take[RQ_RED-1]) shared_row_q[RQ_RED-1] <= red_rd.req_row;
  end

  // Read requests; a narrowing micro-op reads its second vs2 row in the vd slot
  logic [NUM_RD_REQ-1:0][XCHG_OPNDS-1:0] req_rd_en;
  logic [NUM_RD_REQ-1:0][XCHG_OPNDS-1:0][ROW_IDX_W-1:0] req_row;
  logic [NUM_RD_REQ-1:0][XCHG_OPNDS-1:0] req_bank;
  logic unit_grant;
  logic [NUM_RD_REQ-1:0][XCHG_OPNDS-1:0][RD_PORT_W-1:0] port;
  logic unit_fire;
  logic lsu_fire;
  logic perm_fire;
  logic red_fire;

  always_comb begin
    req_rd_en = '0;
    req_row = '0;

    req_rd_en[RQ_UNIT] = sel_entry.rd_en;
    req_row[RQ_UNIT][XCHG_VS1] = sel_entry.uop.vs1_row;
    req_row[RQ_UNIT][XCHG_VS2] = sel_entry.uop.vs2_row;
    req_row[RQ_UNIT][XCHG_VD] = sel_entry.uop.narrow ? (sel_entry.uop.vs2_row | ROW_IDX_W'(1)) :
        sel_entry.uop.vd_row;

    for (int unsigned s = 0; s < NUM_SHARED_RD; s++) begin
      req_rd_en[1+s][0] = 1'b1;
      req_row[1+s][0]   = shared_row_q[s];
    end

    for (int unsigned r = 0; r < NUM_RD_REQ; r++) begin
      for (int unsigned o = 0; o < XCHG_OPNDS; o++) begin
        req_bank[r][o] = req_row[r][o][0];
      end
    end
  end

  ev_rd_arb u_rd_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .unit_valid_i  (sel_valid),
      .shared_valid_i(shared_req_q),
      .req_rd_en_i   (req_rd_en),
      .req_bank_i    (req_bank),
      .unit_grant_o  (unit_grant),
      .shared_read_o (shared_read),
      .shared_ready_o(shared_ready),
      .port_o        (port)
  );

  // Responses return in order, so the read IDs are not kept
  logic unused_rd_id;
  assign unused_rd_id = ^{lsu_rd.req_id, perm_rd.req_id, red_rd.req_id};

  assign lsu_fire = shared_read[RQ_LSU-1];
  assign perm_fire = shared_read[RQ_PERM-1];
  assign red_fire = shared_read[RQ_RED-1];
  assign unit_fire = sel_valid & unit_grant;

  always_comb begin
    q_pop = '0;
    q_pop[sel] = unit_fire;
  end

  // Write slot reservation of the granted micro-op
  assign res_valid_o = unit_fire & sel_entry.writes & (sel != LANE_UNIT_W'(LU_FDIV));
  assign res_row_o   = sel_entry.uop.vd_row;
  assign res_slot_o  = unit_slot(sel);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      first_q <= '0;
    end else if (unit_fire) begin
      first_q <= sel + 1'b1;
    end
  end

  // A micro-op that was turned away is the only head picked until it is granted.
  // Otherwise another head could take its cycle alone, and it could be turned away
  // again for as long as other queues are fed. Its write slot can still be taken in
  // the cycle after, by a micro-op granted two cycles before it with a longer
  // latency, but it is free in every cycle from the second on.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      retry_q <= 1'b0;
      retry_unit_q <= '0;
    end else begin
      retry_q <= (retry_q & ~unit_fire) | (sel_valid & ~unit_grant);
      if (sel_valid && !unit_grant) retry_unit_q <= sel;
    end
  end

  // Bank port addresses
  logic [NUM_RD_REQ-1:0] fire;

  always_comb begin
    fire = {red_fire, perm_fire, lsu_fire, unit_fire};
    rd_addr_o = '0;
    for (int unsigned r = 0; r < NUM_RD_REQ; r++) begin
      for (int unsigned o = 0; o < XCHG_OPNDS; o++) begin
        if (fire[r] && req_rd_en[r][o]) begin
          rd_addr_o[req_bank[r][o]][port[r][o]] = req_row[r][o][ROW_IDX_W-1:1];
        end
      end
    end
  end

  // Read stage registers
  logic [XCHG_OPNDS-1:0][LANE_W-1:0] unit_word;
  logic [NUM_SHARED_RD-1:0][LANE_W-1:0] shared_word;
  logic [NUM_SHARED_RD-1:0][LANE_W-1:0] shared_word_q;
  logic [NUM_SHARED_RD-1:0] shared_resp_q;

  always_comb begin
    for (int unsigned o = 0; o < XCHG_OPNDS; o++) begin
      unit_word[o] = rd_data_i[req_bank[RQ_UNIT][o]][port[RQ_UNIT][o]];
    end
    for (int unsigned s = 0; s < NUM_SHARED_RD; s++) begin
      shared_word[s] = rd_data_i[req_bank[1+s][0]][port[1+s][0]];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      x_valid_o <= 1'b0;
      shared_resp_q <= '0;
      prog_rd_valid_o <= '0;
    end else begin
      x_valid_o <= unit_fire;
      shared_resp_q <= {red_fire, perm_fire, lsu_fire};
      prog_rd_valid_o <= '0;
      prog_rd_valid_o[sel] <= unit_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (unit_fire) begin
      xchg_word_o <= unit_word;
      x_entry_o <= sel_entry;
      prog_rd_id_o <= sel_entry.uop.id;
      prog_rd_count_o <= STEP_CNT_W'(sel_entry.uop.step) + 1'b1;
    end
    for (int unsigned s = 0; s < NUM_SHARED_RD; s++) begin
      if (fire[1+s]) shared_word_q[s] <= shared_word[s];
    end
  end

  // Shared read responses, this lane's word in its own slot
  always_comb begin
    lsu_rd.resp_valid = shared_resp_q[RQ_LSU-1];
    lsu_rd.resp_data = '0;
    lsu_rd.resp_data[LANE*LANE_W+:LANE_W] = shared_word_q[RQ_LSU-1];
    perm_rd.resp_valid = shared_resp_q[RQ_PERM-1];
    perm_rd.resp_data = '0;
    perm_rd.resp_data[LANE*LANE_W+:LANE_W] = shared_word_q[RQ_PERM-1];
    red_rd.resp_valid = shared_resp_q[RQ_RED-1];
    red_rd.resp_data = '0;
    red_rd.resp_data[LANE*LANE_W+:LANE_W] = shared_word_q[RQ_RED-1];
  end

endmodule
