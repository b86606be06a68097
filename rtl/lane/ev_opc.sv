// Operand collector of one lane. Micro-ops wait in their unit's operand queue
// until the read arbiter finds bank ports for all their reads, and the shared
// read port competes for the same ports. The words read are registered here and
// leave on the operand exchange; shared reads are answered one cycle later.
module ev_opc
  import ev_pkg::*;
  import ev_lane_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input  logic                                                                  clk_i,
    input  logic                                                                  rst_ni,
           ev_uop_if.lane                                                         uop,
    input  fma_ctl_t                                                              uop_ctl_i,
    input  logic             [XCHG_OPNDS-1:0]                                     uop_rd_en_i,
           ev_vrf_rd_if.lane                                                      lsu_rd,
    output logic             [ NUM_BANKS-1:0][BANK_RD_PORTS-1:0][BANK_ADDR_W-1:0] rd_addr_o,
    input  logic             [ NUM_BANKS-1:0][BANK_RD_PORTS-1:0][     LANE_W-1:0] rd_data_i,
    output logic             [XCHG_OPNDS-1:0][       LANE_W-1:0]                  xchg_word_o,
    output logic                                                                  x_valid_o,
    output opq_entry_t                                                            x_entry_o,
    output logic                                                                  prog_rd_valid_o,
    output logic             [      ID_W-1:0]                                     prog_rd_id_o,
    output logic             [STEP_CNT_W-1:0]                                     prog_rd_count_o
);

  // FMA operand queue
  opq_entry_t push_entry;
  logic fma_head_valid;
  opq_entry_t fma_head;
  logic fma_fire;

  assign push_entry.uop   = uop.uop;
  assign push_entry.ctl   = uop_ctl_i;
  assign push_entry.rd_en = uop_rd_en_i;

  ev_opq #(
      .DEPTH  (UQ_DEPTH),
      .entry_t(opq_entry_t)
  ) u_fma_opq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(uop.valid),
      .push_ready_o(uop.ready),
      .push_entry_i(push_entry),
      .head_valid_o(fma_head_valid),
      .head_entry_o(fma_head),
      .pop_i       (fma_fire)
  );

  // Read requests
  logic [NUM_UNIT_QUEUES-1:0] req_valid;
  logic [NUM_RD_REQ-1:0][XCHG_OPNDS-1:0] req_rd_en;
  logic [NUM_RD_REQ-1:0][XCHG_OPNDS-1:0][ROW_IDX_W-1:0] req_row;
  logic [NUM_RD_REQ-1:0][XCHG_OPNDS-1:0] req_bank;
  logic [NUM_RD_REQ-1:0] grant;
  logic [NUM_RD_REQ-1:0][XCHG_OPNDS-1:0][RD_PORT_W-1:0] port;
  logic lsu_ready;
  logic lsu_fire;
  logic live_q;

  always_comb begin
    req_valid = '0;
    req_rd_en = '0;
    req_row = '0;

    req_valid[RQ_FMA] = fma_head_valid;
    req_rd_en[RQ_FMA] = fma_head.rd_en;
    req_row[RQ_FMA][XCHG_VS1] = fma_head.uop.vs1_row;
    req_row[RQ_FMA][XCHG_VS2] = fma_head.uop.vs2_row;
    req_row[RQ_FMA][XCHG_VD] = fma_head.uop.vd_row;

    req_rd_en[RQ_LSU][0] = 1'b1;
    req_row[RQ_LSU][0] = lsu_rd.req_row;

    for (int unsigned r = 0; r < NUM_RD_REQ; r++) begin
      for (int unsigned o = 0; o < XCHG_OPNDS; o++) begin
        req_bank[r][o] = req_row[r][o][0];
      end
    end
  end

  ev_rd_arb u_rd_arb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .unit_valid_i(req_valid[NUM_UNIT_QUEUES-1:0]),
      .lsu_valid_i (lsu_rd.req_valid),
      .req_rd_en_i (req_rd_en),
      .req_bank_i  (req_bank),
      .grant_o     (grant),
      .lsu_ready_o (lsu_ready),
      .port_o      (port)
  );

  // The shared port stays closed in reset and in the first cycle after it
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Responses return in order, so the read ID is not kept
  logic unused_rd_id;
  assign unused_rd_id = ^lsu_rd.req_id;

  assign lsu_rd.req_ready = live_q & lsu_ready;
  assign lsu_fire = lsu_rd.req_valid & lsu_rd.req_ready;
  assign fma_fire = fma_head_valid & grant[RQ_FMA];

  // Bank port addresses
  logic [NUM_RD_REQ-1:0] fire;

  always_comb begin
    fire = '0;
    fire[RQ_FMA] = fma_fire;
    fire[RQ_LSU] = lsu_fire;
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
  logic [XCHG_OPNDS-1:0][LANE_W-1:0] fma_word;
  logic [LANE_W-1:0] lsu_word;
  logic [LANE_W-1:0] lsu_word_q;
  logic lsu_resp_q;

  always_comb begin
    for (int unsigned o = 0; o < XCHG_OPNDS; o++) begin
      fma_word[o] = rd_data_i[req_bank[RQ_FMA][o]][port[RQ_FMA][o]];
    end
    lsu_word = rd_data_i[req_bank[RQ_LSU][0]][port[RQ_LSU][0]];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      x_valid_o <= 1'b0;
      lsu_resp_q <= 1'b0;
      prog_rd_valid_o <= 1'b0;
    end else begin
      x_valid_o <= fma_fire;
      lsu_resp_q <= lsu_fire;
      prog_rd_valid_o <= fma_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fma_fire) begin
      xchg_word_o <= fma_word;
      x_entry_o <= fma_head;
      prog_rd_id_o <= fma_head.uop.id;
      prog_rd_count_o <= STEP_CNT_W'(fma_head.uop.step) + 1'b1;
    end
    if (lsu_fire) lsu_word_q <= lsu_word;
  end

  // Shared read response, this lane's word in its own slot
  always_comb begin
    lsu_rd.resp_valid = lsu_resp_q;
    lsu_rd.resp_data = '0;
    lsu_rd.resp_data[LANE*LANE_W+:LANE_W] = lsu_word_q;
  end

endmodule
