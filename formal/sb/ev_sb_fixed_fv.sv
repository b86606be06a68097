// Hazard proof harness with an early write count: ev_sb_core at 4 IDs, 8 rows,
// two source slots and two progress ports, the first one counted from its
// read reports like the FMA's port of ev_sb
module ev_sb_fixed_fv #(
    parameter int unsigned NUM_IDS = 4,
    parameter int unsigned NUM_SRC = 2,
    parameter int unsigned NUM_ROWS = 8,
    parameter int unsigned MAX_STEPS = 8,
    parameter int unsigned NUM_PROG = 2,
    parameter int unsigned FIXED_PORT = 0,
    // as FMA_WR_DELAY of ev_sb
    parameter int unsigned FIXED_WR_DELAY = 2,
    localparam int unsigned ID_W = $clog2(NUM_IDS),
    localparam int unsigned ROW_IDX_W = $clog2(NUM_ROWS),
    localparam int unsigned ROW_LIM_W = ROW_IDX_W + 1,
    localparam int unsigned STEP_CNT_W = $clog2(MAX_STEPS) + 1,
    localparam int unsigned EXT_W = ((ROW_LIM_W > STEP_CNT_W) ? ROW_LIM_W : STEP_CNT_W) + 2
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  alloc_valid_i,
    input logic [      ID_W-1:0]                 alloc_id_i,
    input logic                                  alloc_fixed_i,
    input logic                                  alloc_dst_valid_i,
    input logic [ ROW_IDX_W-1:0]                 alloc_dst_base_i,
    input logic [ ROW_LIM_W-1:0]                 alloc_dst_rows_i,
    input logic [   NUM_SRC-1:0]                 alloc_src_valid_i,
    input logic [   NUM_SRC-1:0][ ROW_IDX_W-1:0] alloc_src_base_i,
    input logic [   NUM_SRC-1:0][ ROW_LIM_W-1:0] alloc_src_rows_i,
    input logic [   NUM_SRC-1:0][           1:0] alloc_src_rate_i,
    input logic [STEP_CNT_W-1:0]                 alloc_steps_i,
    input logic                                  free_valid_i,
    input logic [      ID_W-1:0]                 free_id_i,
    input logic [  NUM_PROG-1:0]                 rd_valid_i,
    input logic [  NUM_PROG-1:0][      ID_W-1:0] rd_id_i,
    input logic [  NUM_PROG-1:0][STEP_CNT_W-1:0] rd_count_i,
    input logic [  NUM_PROG-1:0]                 wr_valid_i,
    input logic [  NUM_PROG-1:0][      ID_W-1:0] wr_id_i,
    input logic [  NUM_PROG-1:0][STEP_CNT_W-1:0] wr_count_i
);

  localparam int unsigned F = FIXED_PORT;
  localparam logic [NUM_PROG-1:0] FIXED_WR = NUM_PROG'(1) << FIXED_PORT;

  // The FMA writes every step a fixed time after its read report, and its
  // write report follows the read report by this many cycles
  localparam int unsigned RD_TO_WR = ev_lane_pkg::WR_SLOT_FMA - 1;

  typedef logic [EXT_W-1:0] ext_t;

  logic [NUM_IDS-1:0][NUM_SRC-1:0][ROW_LIM_W-1:0] src_lim;
  logic [NUM_IDS-1:0][ROW_LIM_W-1:0] dst_lim;

  // the proof starts in reset
  logic started = 1'b0;
  always_ff @(posedge clk_i) started <= 1'b1;
  always_comb begin
    if (!started) assume (!rst_ni);
  end

  // Read reports of the fixed port by age. Entry k holds the report that
  // left the core's read port register k cycles ago, entry RD_TO_WR - 1
  // drives the unit's write report, and entry RD_TO_WR is that report in the
  // early checker's register.
  logic [RD_TO_WR:0] pending_valid;
  logic [RD_TO_WR:0][ID_W-1:0] pending_id;
  logic [RD_TO_WR:0][STEP_CNT_W-1:0] pending_count;

  assign pending_valid[0] = u_core.rd_valid_q[F];
  assign pending_id[0] = u_core.rd_id_q[F];
  assign pending_count[0] = u_core.rd_count_q[F];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_valid[RD_TO_WR:1] <= '0;
    end else begin
      pending_valid[RD_TO_WR:1] <= pending_valid[RD_TO_WR-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    pending_id[RD_TO_WR:1] <= pending_id[RD_TO_WR-1:0];
    pending_count[RD_TO_WR:1] <= pending_count[RD_TO_WR-1:0];
  end

  logic [NUM_PROG-1:0] wr_valid;
  logic [NUM_PROG-1:0][ID_W-1:0] wr_id;
  logic [NUM_PROG-1:0][STEP_CNT_W-1:0] wr_count;

  always_comb begin
    wr_valid = wr_valid_i;
    wr_id = wr_id_i;
    wr_count = wr_count_i;
    wr_valid[F] = pending_valid[RD_TO_WR-1];
    wr_id[F] = pending_id[RD_TO_WR-1];
    wr_count[F] = pending_count[RD_TO_WR-1];
  end

  ev_sb_core #(
      .NUM_IDS       (NUM_IDS),
      .NUM_SRC       (NUM_SRC),
      .NUM_ROWS      (NUM_ROWS),
      .MAX_STEPS     (MAX_STEPS),
      .NUM_PROG      (NUM_PROG),
      .FIXED_WR      (FIXED_WR),
      .FIXED_WR_DELAY(FIXED_WR_DELAY)
  ) u_core (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (alloc_valid_i),
      .alloc_id_i       (alloc_id_i),
      .alloc_dst_valid_i(alloc_dst_valid_i),
      .alloc_dst_base_i (alloc_dst_base_i),
      .alloc_dst_rows_i (alloc_dst_rows_i),
      .alloc_src_valid_i(alloc_src_valid_i),
      .alloc_src_base_i (alloc_src_base_i),
      .alloc_src_rows_i (alloc_src_rows_i),
      .alloc_src_rate_i (alloc_src_rate_i),
      .alloc_steps_i    (alloc_steps_i),
      .free_valid_i     (free_valid_i),
      .free_id_i        (free_id_i),
      .rd_valid_i       (rd_valid_i),
      .rd_id_i          (rd_id_i),
      .rd_count_i       (rd_count_i),
      .wr_valid_i       (wr_valid),
      .wr_id_i          (wr_id),
      .wr_count_i       (wr_count),
      .src_lim_o        (src_lim),
      .dst_lim_o        (dst_lim)
  );

  // Shadow of ev_sb_chk and the landed rows of ev_sb_early_chk
  logic [NUM_IDS-1:0] live;
  logic [NUM_IDS-1:0] dst_valid;
  ext_t [NUM_IDS-1:0] dst_rows;
  ext_t [NUM_IDS-1:0] steps;
  ext_t [NUM_IDS-1:0] rd_cnt;
  ext_t [NUM_IDS-1:0] wr_cnt;
  ext_t [NUM_IDS-1:0] landed_cnt;

  assign live = u_core.u_ev_sb_chk.live;
  assign dst_valid = u_core.u_ev_sb_chk.dst_valid;
  assign dst_rows = u_core.u_ev_sb_chk.dst_rows;
  assign steps = u_core.u_ev_sb_chk.steps;
  assign rd_cnt = u_core.u_ev_sb_chk.rd_cnt;
  assign wr_cnt = u_core.u_ev_sb_chk.wr_cnt;
  assign landed_cnt = u_core.u_ev_sb_early_chk.landed_cnt;

  // IDs of the fixed port's unit, taken with the registration
  logic alloc_fixed_q;
  logic [NUM_IDS-1:0] fixed_owner_q;

  always_ff @(posedge clk_i) alloc_fixed_q <= alloc_fixed_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fixed_owner_q <= '0;
    end else if (u_core.alloc_valid_q) begin
      fixed_owner_q[u_core.alloc_id_q] <= alloc_fixed_q;
    end
  end

  // Input rules of the fixed port's unit, at the core's port registers like
  // those of ev_sb_chk. Every unit reports only its own IDs. The FMA writes
  // one row per step, so its count stays within the destination. An ID is
  // released only after its last write report.
  logic rule_owner;
  logic rule_rows;
  logic rule_hold;

  always_comb begin
    rule_owner = !u_core.rd_valid_q[F] || fixed_owner_q[u_core.rd_id_q[F]];
    for (int p = 0; p < NUM_PROG; p++) begin
      if (p != F) begin
        rule_owner = rule_owner &&
            (!u_core.rd_valid_q[p] || !fixed_owner_q[u_core.rd_id_q[p]]) &&
            (!u_core.wr_valid_q[p] || !fixed_owner_q[u_core.wr_id_q[p]]);
      end
    end
    rule_rows = !u_core.rd_valid_q[F] || !dst_valid[u_core.rd_id_q[F]] ||
        EXT_W'(u_core.rd_count_q[F]) <= dst_rows[u_core.rd_id_q[F]];
    rule_hold = 1'b1;
    for (int k = 0; k <= RD_TO_WR; k++) begin
      rule_hold = rule_hold &&
          !(u_core.free_valid_q && pending_valid[k] && pending_id[k] == u_core.free_id_q);
    end
  end

  m_fixed_owner :
  assume property (@(posedge clk_i) !rst_ni || rule_owner);
  m_fixed_rows :
  assume property (@(posedge clk_i) !rst_ni || rule_rows);
  m_fixed_hold :
  assume property (@(posedge clk_i) !rst_ni || rule_hold);

  // The early count meets the progress rules as it enters the write port
  // register. ev_sb_chk assumes them there, so they are proved one cycle
  // ahead, from the unit's rules above.
  localparam int unsigned LAST = FIXED_WR_DELAY - 1;

  logic [ID_W-1:0] early_id;
  logic [STEP_CNT_W-1:0] early_count;
  logic early_ok;

  assign early_id = u_core.fixed_id[LAST][F];
  assign early_count = u_core.fixed_count[LAST][F];

  always_comb begin
    early_ok = live[early_id] && !(u_core.free_valid_q && u_core.free_id_q == early_id) &&
        EXT_W'(early_count) >= wr_cnt[early_id] &&
        (!dst_valid[early_id] || EXT_W'(early_count) <= dst_rows[early_id]);
    for (int p = 0; p < NUM_PROG; p++) begin
      early_ok = early_ok && !(u_core.wr_valid_q[p] && u_core.wr_id_q[p] == early_id &&
                               u_core.wr_count_q[p] > early_count);
    end
  end

  f_early_count_rules :
  assert property (@(posedge clk_i) !rst_ni || !u_core.fixed_valid[LAST][F] || early_ok);

  // Invariants that make the proof inductive. The core's fixed stages and the
  // early checker's report registers hold the pending reports, every pending
  // report belongs to a live ID of the unit, and the counts of the shadow are
  // the landed count or the newest pending report past it.
  logic pipe_ok;
  logic pending_ok;
  logic count_ok;

  always_comb begin
    ext_t rd_expect;
    ext_t wr_expect;
    logic [ID_W-1:0] id_k;

    pipe_ok = 1'b1;
    for (int d = 1; d < FIXED_WR_DELAY; d++) begin
      pipe_ok = pipe_ok && (u_core.fixed_valid[d][F] == pending_valid[d]) &&
          (!pending_valid[d] || (u_core.fixed_id[d][F] == pending_id[d] &&
                              u_core.fixed_count[d][F] == pending_count[d]));
    end
    pipe_ok = pipe_ok && (u_core.wr_valid_q[F] == pending_valid[FIXED_WR_DELAY]) &&
        (!pending_valid[FIXED_WR_DELAY] ||
         (u_core.wr_id_q[F] == pending_id[FIXED_WR_DELAY] &&
          u_core.wr_count_q[F] == pending_count[FIXED_WR_DELAY]));
    pipe_ok = pipe_ok && (u_core.u_ev_sb_early_chk.report_valid_q[F] == pending_valid[RD_TO_WR]) &&
        (!pending_valid[RD_TO_WR] ||
         (u_core.u_ev_sb_early_chk.report_id_q[F] == pending_id[RD_TO_WR] &&
          u_core.u_ev_sb_early_chk.report_count_q[F] == pending_count[RD_TO_WR]));
    for (int p = 0; p < NUM_PROG; p++) begin
      if (p != F) begin
        pipe_ok = pipe_ok &&
            (u_core.u_ev_sb_early_chk.report_valid_q[p] == u_core.wr_valid_q[p]) &&
            (!u_core.wr_valid_q[p] ||
             (u_core.u_ev_sb_early_chk.report_id_q[p] == u_core.wr_id_q[p] &&
              u_core.u_ev_sb_early_chk.report_count_q[p] == u_core.wr_count_q[p]));
      end
    end

    pending_ok = 1'b1;
    for (int p = 0; p < NUM_PROG; p++) begin
      id_k = u_core.u_ev_sb_early_chk.late_id_q[p];
      if (p != F) begin
        pending_ok = pending_ok && !(u_core.u_ev_sb_early_chk.late_valid_q[p] && live[id_k] &&
                               fixed_owner_q[id_k]);
      end
    end
    for (int k = 1; k <= RD_TO_WR; k++) begin
      id_k = pending_id[k];
      pending_ok = pending_ok && (!pending_valid[k] ||
                            (live[id_k] && fixed_owner_q[id_k] &&
                             EXT_W'(pending_count[k]) <= steps[id_k] &&
                             (!dst_valid[id_k] || EXT_W'(pending_count[k]) <= dst_rows[id_k]) &&
                             EXT_W'(pending_count[k]) >= landed_cnt[id_k]));
      for (int m = k + 1; m <= RD_TO_WR; m++) begin
        pending_ok = pending_ok && !(pending_valid[k] && pending_valid[m] && pending_id[k] == pending_id[m] &&
                               pending_count[k] < pending_count[m]);
      end
    end

    count_ok = 1'b1;
    for (int j = 0; j < NUM_IDS; j++) begin
      rd_expect = landed_cnt[j];
      wr_expect = landed_cnt[j];
      if (fixed_owner_q[j]) begin
        for (int k = RD_TO_WR; k >= 1; k--) begin
          if (pending_valid[k] && pending_id[k] == ID_W'(j)) begin
            rd_expect = EXT_W'(pending_count[k]);
            if (k > FIXED_WR_DELAY) wr_expect = EXT_W'(pending_count[k]);
          end
        end
      end else begin
        for (int p = 0; p < NUM_PROG; p++) begin
          if (p != F && u_core.u_ev_sb_early_chk.late_valid_q[p] &&
              u_core.u_ev_sb_early_chk.late_id_q[p] == ID_W'(j)) begin
            wr_expect = EXT_W'(u_core.u_ev_sb_early_chk.late_count_q[p]);
          end
        end
        rd_expect = rd_cnt[j];
      end
      count_ok = count_ok && (!live[j] || (rd_cnt[j] == rd_expect && wr_cnt[j] == wr_expect));
    end
  end

  i_early_pipe :
  assert property (@(posedge clk_i) !rst_ni || pipe_ok);
  i_early_pending :
  assert property (@(posedge clk_i) !rst_ni || pending_ok);
  i_early_counts :
  assert property (@(posedge clk_i) !rst_ni || count_ok);

  // The early count at work: a row of a fixed-port writer is allowed to a
  // younger reader before the unit has reported writing it
  logic early_release;

  always_comb begin
    logic [ID_W-1:0] consumer;
    logic [ID_W-1:0] producer;
    ext_t row;
    ext_t base;
    ext_t reported;
    consumer = u_core.u_ev_sb_early_chk.pick_i;
    producer = u_core.u_ev_sb_early_chk.pick_j;
    row = EXT_W'(u_core.u_ev_sb_early_chk.pick_row);
    base = u_core.u_ev_sb_chk.dst_base[producer];
    reported = landed_cnt[producer];
    for (int k = RD_TO_WR; k >= RD_TO_WR - 1; k--) begin
      if (pending_valid[k] && pending_id[k] == producer) reported = EXT_W'(pending_count[k]);
    end
    early_release = rst_ni && fixed_owner_q[producer] && u_core.u_ev_sb_early_chk.src_open &&
        u_core.u_ev_sb_early_chk.is_older(producer, consumer) && dst_valid[producer] &&
        row >= base && row < base + dst_rows[producer] && row - base >= reported;
  end

  c_early_release :
  cover property (@(posedge clk_i) early_release);

endmodule
