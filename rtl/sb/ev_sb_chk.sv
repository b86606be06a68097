// Assertions for ev_sb_core against a shadow model of the live IDs. The bind
// connects the inputs behind the core's port registers, so the shadow follows
// the table.
module ev_sb_chk #(
    parameter int unsigned NUM_IDS = 16,
    parameter int unsigned NUM_SRC = 4,
    parameter int unsigned NUM_ROWS = 64,
    parameter int unsigned MAX_STEPS = 16,
    parameter int unsigned NUM_PROG = 3,
    localparam int unsigned ID_W = $clog2(NUM_IDS),
    localparam int unsigned ROW_IDX_W = $clog2(NUM_ROWS),
    localparam int unsigned ROW_LIM_W = ROW_IDX_W + 1,
    localparam int unsigned STEP_CNT_W = $clog2(MAX_STEPS) + 1,
    localparam int unsigned EXT_W = ((ROW_LIM_W > STEP_CNT_W) ? ROW_LIM_W : STEP_CNT_W) + 2
) (
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input logic                                                 alloc_valid_i,
    input logic [      ID_W-1:0]                                alloc_id_i,
    input logic                                                 alloc_dst_valid_i,
    input logic [ ROW_IDX_W-1:0]                                alloc_dst_base_i,
    input logic [ ROW_LIM_W-1:0]                                alloc_dst_rows_i,
    input logic [   NUM_SRC-1:0]                                alloc_src_valid_i,
    input logic [   NUM_SRC-1:0][ ROW_IDX_W-1:0]                alloc_src_base_i,
    input logic [   NUM_SRC-1:0][ ROW_LIM_W-1:0]                alloc_src_rows_i,
    input logic [   NUM_SRC-1:0][           1:0]                alloc_src_rate_i,
    input logic [STEP_CNT_W-1:0]                                alloc_steps_i,
    input logic                                                 free_valid_i,
    input logic [      ID_W-1:0]                                free_id_i,
    input logic [  NUM_PROG-1:0]                                rd_valid_i,
    input logic [  NUM_PROG-1:0][      ID_W-1:0]                rd_id_i,
    input logic [  NUM_PROG-1:0][STEP_CNT_W-1:0]                rd_count_i,
    input logic [  NUM_PROG-1:0]                                wr_valid_i,
    input logic [  NUM_PROG-1:0][      ID_W-1:0]                wr_id_i,
    input logic [  NUM_PROG-1:0][STEP_CNT_W-1:0]                wr_count_i,
    input logic [   NUM_IDS-1:0][   NUM_SRC-1:0][ROW_LIM_W-1:0] src_lim_o,
    input logic [   NUM_IDS-1:0][ ROW_LIM_W-1:0]                dst_lim_o,

    // core state named by the invariants, per entry in age order
    input logic [   ID_W-1:0]                                head_q,
    input logic [NUM_IDS-1:0]                                live_q,
    input logic [NUM_IDS-1:0]                                dst_valid_q,
    input logic [NUM_IDS-1:0][     EXT_W-1:0]                dst_base_q,
    input logic [NUM_IDS-1:0][     EXT_W-1:0]                dst_end_q,
    input logic [NUM_IDS-1:0][   NUM_SRC-1:0]                src_valid_q,
    input logic [NUM_IDS-1:0][   NUM_SRC-1:0][    EXT_W-1:0] src_base_q,
    input logic [NUM_IDS-1:0][   NUM_SRC-1:0][    EXT_W-1:0] src_end_q,
    input logic [NUM_IDS-1:0][   NUM_SRC-1:0][          1:0] src_rate_q,
    input logic [NUM_IDS-1:0][STEP_CNT_W-1:0]                steps_q,
    input logic [NUM_IDS-1:0][ ROW_LIM_W-1:0]                wr_front_q,
    input logic [NUM_IDS-1:0][   NUM_SRC-1:0][ROW_LIM_W-1:0] rd_front_q,
    input logic [NUM_IDS-1:0][   NUM_SRC-1:0][  NUM_IDS-1:0] raw_mask_q,
    input logic [NUM_IDS-1:0][   NUM_IDS-1:0]                waw_mask_q,
    input logic [NUM_IDS-1:0][   NUM_SRC-1:0][  NUM_IDS-1:0] war_mask_q,
    input logic [NUM_IDS-1:0][ ROW_LIM_W-1:0]                waw_min_q,
    input logic [NUM_IDS-1:0][   NUM_SRC-1:0][ROW_LIM_W-1:0] war_min_q
);

  localparam logic [EXT_W-1:0] NONE = EXT_W'(NUM_ROWS);
  localparam int unsigned SETTLE = 2;

  // The proof drives the inputs freely, so it assumes the input rules
`ifdef FORMAL
  localparam bit INPUT_ASSUME = 1'b1;
`else
  localparam bit INPUT_ASSUME = 1'b0;
`endif

  typedef logic [EXT_W-1:0] ext_t;

  // Shadow state
  logic [NUM_IDS-1:0] live;
  logic [NUM_IDS-1:0] fresh;
  logic [ID_W-1:0] head;
  logic [ID_W-1:0] tail;
  logic [1:0] quiet;
  logic [NUM_IDS-1:0] dst_valid;
  ext_t [NUM_IDS-1:0] dst_base;
  ext_t [NUM_IDS-1:0] dst_rows;
  logic [NUM_IDS-1:0][NUM_SRC-1:0] src_valid;
  ext_t [NUM_IDS-1:0][NUM_SRC-1:0] src_base;
  ext_t [NUM_IDS-1:0][NUM_SRC-1:0] src_rows;
  logic [NUM_IDS-1:0][NUM_SRC-1:0][1:0] src_rate;
  ext_t [NUM_IDS-1:0] steps;
  ext_t [NUM_IDS-1:0] rd_cnt;
  ext_t [NUM_IDS-1:0] wr_cnt;

  logic event_seen;
  assign event_seen = alloc_valid_i || free_valid_i || (|rd_valid_i) || (|wr_valid_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live <= '0;
      fresh <= '0;
      head <= '0;
      tail <= '0;
      quiet <= '0;
      dst_valid <= '0;
      dst_base <= '0;
      dst_rows <= '0;
      src_valid <= '0;
      src_base <= '0;
      src_rows <= '0;
      src_rate <= '0;
      steps <= '0;
      rd_cnt <= '0;
      wr_cnt <= '0;
    end else begin
      fresh <= '0;
      quiet <= event_seen ? 2'd0 : (quiet == 2'd3) ? quiet : quiet + 2'd1;
      for (int p = 0; p < NUM_PROG; p++) begin
        if (rd_valid_i[p]) rd_cnt[rd_id_i[p]] <= EXT_W'(rd_count_i[p]);
        if (wr_valid_i[p]) wr_cnt[wr_id_i[p]] <= EXT_W'(wr_count_i[p]);
      end
      if (free_valid_i) begin
        live[free_id_i] <= 1'b0;
        head <= free_id_i + 1'b1;
      end
      if (alloc_valid_i) begin
        live[alloc_id_i] <= 1'b1;
        fresh[alloc_id_i] <= 1'b1;
        tail <= alloc_id_i + 1'b1;
        dst_valid[alloc_id_i] <= alloc_dst_valid_i;
        dst_base[alloc_id_i] <= EXT_W'(alloc_dst_base_i);
        dst_rows[alloc_id_i] <= EXT_W'(alloc_dst_rows_i);
        src_valid[alloc_id_i] <= alloc_src_valid_i;
        for (int s = 0; s < NUM_SRC; s++) begin
          src_base[alloc_id_i][s] <= EXT_W'(alloc_src_base_i[s]);
          src_rows[alloc_id_i][s] <= EXT_W'(alloc_src_rows_i[s]);
        end
        src_rate[alloc_id_i] <= alloc_src_rate_i;
        steps[alloc_id_i] <= EXT_W'(alloc_steps_i);
        rd_cnt[alloc_id_i] <= '0;
        wr_cnt[alloc_id_i] <= '0;
      end
    end
  end

  // Rows a step reads, per rate, decide when a row counts as read
  function automatic logic row_read(logic [1:0] rate, ext_t offset, ext_t count, ext_t total);
    ext_t first;
    ext_t second;
    case (rate)
      ev_pkg::RATE_SAME: return (offset >= total) || (offset < count);
      ev_pkg::RATE_HALF: begin
        first  = offset << 1;
        second = first + 1'b1;
        return ((first >= total) || (first < count)) && ((second >= total) || (second < count));
      end
      ev_pkg::RATE_DOUBLE: return ((offset >> 1) >= total) || ((offset >> 1) < count);
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic overlap(ext_t base_a, ext_t rows_a, ext_t base_b, ext_t rows_b);
    return (rows_a != '0) && (rows_b != '0) && (base_a < base_b + rows_b) &&
        (base_b < base_a + rows_a);
  endfunction

  // Invariants of the core state against the shadow model. They make the
  // hazard properties inductive: the oldest entry is the shadow's head, every
  // entry holds the ranges and fronts that the shadow gives its ID, every
  // mask of a live pair equals its overlap, and every registered limit or
  // partial minimum is at or below the masked minimum of the current fronts,
  // which only grow while the masks hold. Entry p holds ID head + p.
  localparam logic [ROW_LIM_W-1:0] NO_LIMIT = ROW_LIM_W'(NUM_ROWS);

  typedef logic [ROW_LIM_W-1:0] lim_t;

  function automatic lim_t clip(ext_t front, ext_t range_end);
    return (front >= range_end) ? NO_LIMIT : ROW_LIM_W'(front);
  endfunction

  lim_t [NUM_IDS-1:0] exp_wr_front;
  lim_t [NUM_IDS-1:0][NUM_SRC-1:0] exp_rd_front;
  logic [NUM_IDS-1:0] front_ok;
  logic [NUM_IDS-1:0] mask_ok;
  logic [NUM_IDS-1:0] stage_ok;

  always_comb begin
    ext_t front;
    logic [ID_W-1:0] id_p;
    logic [ID_W-1:0] id_q;
    logic pair;
    lim_t raw_min;
    lim_t waw_min;
    lim_t war_min;
    lim_t dst_min;

    for (int j = 0; j < NUM_IDS; j++) begin
      exp_wr_front[j] = (live[j] && dst_valid[j]) ?
          clip(dst_base[j] + wr_cnt[j], dst_base[j] + dst_rows[j]) : NO_LIMIT;
      for (int s = 0; s < NUM_SRC; s++) begin
        case (src_rate[j][s])
          ev_pkg::RATE_HALF: front = src_base[j][s] + (rd_cnt[j] >> 1);
          ev_pkg::RATE_DOUBLE: front = src_base[j][s] + (rd_cnt[j] << 1);
          ev_pkg::RATE_WHOLE: front = src_base[j][s];
          default: front = src_base[j][s] + rd_cnt[j];
        endcase
        if (!live[j] || !src_valid[j][s] ||
            (src_rate[j][s] != ev_pkg::RATE_WHOLE && rd_cnt[j] >= steps[j])) begin
          exp_rd_front[j][s] = NO_LIMIT;
        end else begin
          exp_rd_front[j][s] = clip(front, src_base[j][s] + src_rows[j][s]);
        end
      end
    end

    for (int p = 0; p < NUM_IDS; p++) begin
      id_p = head + ID_W'(p);
      front_ok[p] = (live_q[p] == live[id_p]) && (wr_front_q[p] == exp_wr_front[id_p]) &&
          (rd_front_q[p] == exp_rd_front[id_p]);

      // a live entry holds the shadow's ranges, and its counts stay in them
      if (live[id_p]) begin
        front_ok[p] = front_ok[p] && (dst_valid_q[p] == dst_valid[id_p]) &&
            (dst_base_q[p] == dst_base[id_p]) &&
            (dst_end_q[p] == dst_base[id_p] + dst_rows[id_p]) &&
            (src_valid_q[p] == src_valid[id_p]) && (src_rate_q[p] == src_rate[id_p]) &&
            (EXT_W'(steps_q[p]) == steps[id_p]) && (steps[id_p] <= EXT_W'(MAX_STEPS)) &&
            (rd_cnt[id_p] <= steps[id_p]) && (dst_base[id_p] < NONE) &&
            (dst_rows[id_p] < EXT_W'(2 ** ROW_LIM_W)) &&
            (!dst_valid[id_p] ||
             (wr_cnt[id_p] <= dst_rows[id_p] && dst_base[id_p] + dst_rows[id_p] <= NONE));
        for (int s = 0; s < NUM_SRC; s++) begin
          front_ok[p] = front_ok[p] && (src_base_q[p][s] == src_base[id_p][s]) &&
              (src_end_q[p][s] == src_base[id_p][s] + src_rows[id_p][s]) &&
              (src_base[id_p][s] < NONE) && (src_rows[id_p][s] < EXT_W'(2 ** ROW_LIM_W)) &&
              (!src_valid[id_p][s] || src_base[id_p][s] + src_rows[id_p][s] <= NONE);
        end
      end else begin
        // a free entry carries nothing into the limit pipeline
        front_ok[p] = front_ok[p] && (waw_min_q[p] == '0) && (war_min_q[p] == '0);
      end
    end

    // Only the entries below a consumer gate it
    for (int p = 0; p < NUM_IDS; p++) begin
      id_p = head + ID_W'(p);
      mask_ok[p] = 1'b1;
      stage_ok[p] = 1'b1;
      waw_min = NO_LIMIT;
      for (int q = 0; q < p; q++) begin
        id_q = head + ID_W'(q);
        pair = live[id_p] && live[id_q];
        if (pair) begin
          mask_ok[p] = mask_ok[p] && (waw_mask_q[p][q] == (dst_valid[id_p] && dst_valid[id_q] &&
              overlap(dst_base[id_p], dst_rows[id_p], dst_base[id_q], dst_rows[id_q])));
        end
        if (waw_mask_q[p][q] && wr_front_q[q] < waw_min) waw_min = wr_front_q[q];
      end
      stage_ok[p] = stage_ok[p] && (waw_min_q[p] <= waw_min);
      dst_min = waw_min;
      for (int s = 0; s < NUM_SRC; s++) begin
        raw_min = NO_LIMIT;
        war_min = NO_LIMIT;
        for (int q = 0; q < p; q++) begin
          id_q = head + ID_W'(q);
          pair = live[id_p] && live[id_q];
          if (pair) begin
            mask_ok[p] = mask_ok[p] &&
                (raw_mask_q[p][s][q] == (src_valid[id_p][s] && dst_valid[id_q] && overlap(
                src_base[id_p][s], src_rows[id_p][s], dst_base[id_q], dst_rows[id_q]))) &&
                (war_mask_q[p][s][q] ==
                 (dst_valid[id_p] && src_valid[id_q][s] &&
                  overlap(dst_base[id_p], dst_rows[id_p], src_base[id_q][s], src_rows[id_q][s])));
          end
          if (raw_mask_q[p][s][q] && wr_front_q[q] < raw_min) raw_min = wr_front_q[q];
          if (war_mask_q[p][s][q] && rd_front_q[q][s] < war_min) war_min = rd_front_q[q][s];
        end
        stage_ok[p] = stage_ok[p] && (src_lim_o[id_p][s] <= raw_min) &&
            (war_min_q[p][s] <= war_min);
        if (war_min < dst_min) dst_min = war_min;
      end
      stage_ok[p] = stage_ok[p] && (dst_lim_o[id_p] <= dst_min);
    end
  end

  for (genvar i = 0; i < NUM_IDS; i++) begin : g_inv
    a_front_matches :
    assert property (@(posedge clk_i) !rst_ni || front_ok[i]);
    a_mask_matches :
    assert property (@(posedge clk_i) !rst_ni || mask_ok[i]);
    a_stage_below_fronts :
    assert property (@(posedge clk_i) !rst_ni || stage_ok[i]);
  end

  // Live IDs run from head to tail in circular order
  logic order_ok;

  always_comb begin
    order_ok = 1'b1;
    for (int j = 0; j < NUM_IDS; j++) begin
      order_ok = order_ok && (live[j] == ((ID_W'(j) - head) < (tail - head) ||
                                          (tail == head && live[head])));
    end
  end

  a_live_contiguous :
  assert property (@(posedge clk_i) !rst_ni || order_ok);

  // The core's oldest entry is the shadow's head
  a_head_matches :
  assert property (@(posedge clk_i) !rst_ni || head_q == head);

`ifndef FORMAL
  // Lowest row each producer has not yet written or read. The row search
  // runs to a variable bound so that Verilator keeps it a loop.
  int rows_to_search = NUM_ROWS;
  ext_t [NUM_IDS-1:0] low_unwritten;
  ext_t [NUM_IDS-1:0][NUM_SRC-1:0] low_unread;
  logic [NUM_IDS-1:0][NUM_SRC-1:0][NUM_ROWS-1:0] unread_rows;

  always_comb begin
    for (int j = 0; j < NUM_IDS; j++) begin
      low_unwritten[j] = (dst_valid[j] && wr_cnt[j] < dst_rows[j]) ? dst_base[j] + wr_cnt[j] : NONE;
      for (int s = 0; s < NUM_SRC; s++) begin
        low_unread[j][s]  = NONE;
        unread_rows[j][s] = '0;
        for (int r = rows_to_search - 1; r >= 0; r--) begin
          if (src_valid[j][s] && ext_t'(r) >= src_base[j][s] &&
              ext_t'(r) < src_base[j][s] + src_rows[j][s] &&
              !row_read(
                  src_rate[j][s], ext_t'(r) - src_base[j][s], rd_cnt[j], steps[j]
              )) begin
            low_unread[j][s] = ext_t'(r);
            unread_rows[j][s][r] = 1'b1;
          end
        end
      end
    end
  end

  // True bounds from the older overlapping producers
  ext_t [NUM_IDS-1:0][NUM_SRC-1:0] bound_src;
  ext_t [NUM_IDS-1:0] bound_dst;

  always_comb begin
    logic [ID_W-1:0] age_i;
    logic [ID_W-1:0] age_j;
    logic is_older;
    for (int i = 0; i < NUM_IDS; i++) begin
      bound_dst[i] = NONE;
      for (int s = 0; s < NUM_SRC; s++) bound_src[i][s] = NONE;
      age_i = ID_W'(i) - head;
      for (int j = 0; j < NUM_IDS; j++) begin
        age_j = ID_W'(j) - head;
        is_older = live[i] && live[j] && (age_j < age_i);
        for (int s = 0; s < NUM_SRC; s++) begin
          // RAW
          if (is_older && src_valid[i][s] && dst_valid[j] && overlap(
                  src_base[i][s], src_rows[i][s], dst_base[j], dst_rows[j]
              ) && low_unwritten[j] < bound_src[i][s]) begin
            bound_src[i][s] = low_unwritten[j];
          end
          // WAR
          if (is_older && dst_valid[i] && src_valid[j][s] && overlap(
                  dst_base[i], dst_rows[i], src_base[j][s], src_rows[j][s]
              ) && low_unread[j][s] < bound_dst[i]) begin
            bound_dst[i] = low_unread[j][s];
          end
        end
        // WAW
        if (is_older && dst_valid[i] && dst_valid[j] && overlap(
                dst_base[i], dst_rows[i], dst_base[j], dst_rows[j]
            ) && low_unwritten[j] < bound_dst[i]) begin
          bound_dst[i] = low_unwritten[j];
        end
      end
    end
  end

  // Limit checks per ID
  logic [NUM_IDS-1:0] lim_safe;
  logic [NUM_IDS-1:0] lim_exact;

  always_comb begin
    for (int i = 0; i < NUM_IDS; i++) begin
      lim_safe[i]  = EXT_W'(dst_lim_o[i]) <= bound_dst[i];
      lim_exact[i] = EXT_W'(dst_lim_o[i]) == bound_dst[i];
      for (int s = 0; s < NUM_SRC; s++) begin
        lim_safe[i]  = lim_safe[i] && (EXT_W'(src_lim_o[i][s]) <= bound_src[i][s]);
        lim_exact[i] = lim_exact[i] && (EXT_W'(src_lim_o[i][s]) == bound_src[i][s]);
      end
    end
  end
`endif

  logic [NUM_IDS-1:0] lim_zero;

  always_comb begin
    for (int i = 0; i < NUM_IDS; i++) begin
      lim_zero[i] = (dst_lim_o[i] == '0);
      for (int s = 0; s < NUM_SRC; s++) lim_zero[i] = lim_zero[i] && (src_lim_o[i][s] == '0);
    end
  end

  // The table sees a release one cycle after the port, and by then the
  // released ID's limits already read zero
  a_release_zero :
  assert property (@(posedge clk_i) !rst_ni || !free_valid_i || lim_zero[free_id_i]);

`ifndef FORMAL
  // Row-level hazard freedom for every consumer, producer and slot at once.
  // These are the proof's f_raw_row, f_waw_row and f_war_row over every
  // choice of its picks, with each row set held as a bit vector.
  typedef logic [NUM_ROWS-1:0] rows_t;

  localparam rows_t ALL_ROWS = '1;

  // Rows in [base, base + count); a shift past the width gives no rows
  function automatic rows_t row_span(ext_t base, ext_t count);
    return (ALL_ROWS << base) & ~(ALL_ROWS << (base + count));
  endfunction

  function automatic rows_t rows_below(ext_t limit);
    return ~(ALL_ROWS << limit);
  endfunction

  logic [NUM_IDS-1:0] raw_rows_ok;
  logic [NUM_IDS-1:0] waw_rows_ok;
  logic [NUM_IDS-1:0] war_rows_ok;

  always_comb begin
    logic [ID_W-1:0] age_i;
    logic [ID_W-1:0] age_j;
    logic older;
    rows_t dst_span_i;
    rows_t dst_open_i;
    rows_t src_open_i;
    rows_t dst_span_j;
    rows_t unwritten_j;

    for (int i = 0; i < NUM_IDS; i++) begin
      raw_rows_ok[i] = 1'b1;
      waw_rows_ok[i] = 1'b1;
      war_rows_ok[i] = 1'b1;
      age_i = ID_W'(i) - head;
      dst_span_i = row_span(dst_base[i], dst_rows[i]);
      dst_open_i = dst_span_i & rows_below(EXT_W'(dst_lim_o[i]));
      for (int j = 0; j < NUM_IDS; j++) begin
        age_j = ID_W'(j) - head;
        older = live[i] && live[j] && (age_j < age_i);
        dst_span_j = row_span(dst_base[j], dst_rows[j]);
        unwritten_j = dst_span_j & ~row_span(dst_base[j], wr_cnt[j]);

        // WAW
        if (older && dst_valid[i] && dst_valid[j] && |(dst_open_i & unwritten_j)) begin
          waw_rows_ok[i] = 1'b0;
        end

        for (int s = 0; s < NUM_SRC; s++) begin
          src_open_i = row_span(src_base[i][s], src_rows[i][s]) &
              rows_below(EXT_W'(src_lim_o[i][s]));

          // RAW
          if (older && src_valid[i][s] && dst_valid[j] && |(src_open_i & unwritten_j)) begin
            raw_rows_ok[i] = 1'b0;
          end

          // WAR
          if (older && dst_valid[i] && src_valid[j][s] && |(dst_open_i & unread_rows[j][s])) begin
            war_rows_ok[i] = 1'b0;
          end
        end
      end
    end
  end

  for (genvar i = 0; i < NUM_IDS; i++) begin : g_id
    // a source row below src_lim is written by every older writer of it
    a_raw_row :
    assert property (@(posedge clk_i) !rst_ni || raw_rows_ok[i]);

    // a destination row below dst_lim is written by every older writer of it
    a_waw_row :
    assert property (@(posedge clk_i) !rst_ni || waw_rows_ok[i]);

    // and read by every older reader of it
    a_war_row :
    assert property (@(posedge clk_i) !rst_ni || war_rows_ok[i]);

    // no row is allowed before every older overlapping producer has passed
    // it. This is stronger than the three above, because the bound is the
    // producer's lowest open row even where the consumer's range ends below it.
    a_limit_safe :
    assert property (@(posedge clk_i) !rst_ni || !live[i] || lim_safe[i]);

    a_idle_zero :
    assert property (@(posedge clk_i) !rst_ni || (live[i] && !fresh[i]) || lim_zero[i]);

    // With no event for SETTLE cycles the limits reach the bounds. This is a
    // performance property, left to simulation. An ID that the table releases
    // in this cycle was cleared from the release port already.
    a_settled_exact :
    assert property (@(posedge clk_i) !rst_ni || !live[i] || quiet < 2'(SETTLE) ||
                     (free_valid_i && free_id_i == ID_W'(i)) || lim_exact[i]);
  end
`endif

`ifdef FORMAL
  // The proof states hazard freedom row by row for one arbitrary consumer,
  // producer, slot and row, held constant over the run. Over all choices
  // these are a_raw_row, a_waw_row, a_war_row and a_idle_zero, which
  // simulation checks for every ID at once.
  localparam int unsigned SRC_W = (NUM_SRC > 1) ? $clog2(NUM_SRC) : 1;

  logic [ID_W-1:0] pick_i;
  logic [ID_W-1:0] pick_j;
  logic [SRC_W-1:0] pick_s;
  logic [ROW_IDX_W-1:0] pick_row;

  always_ff @(posedge clk_i) begin
    pick_i   <= pick_i;
    pick_j   <= pick_j;
    pick_s   <= pick_s;
    pick_row <= pick_row;
  end

  ext_t row;
  logic pair_older;
  logic raw_ok;
  logic waw_ok;
  logic war_ok;

  assign row = EXT_W'(pick_row);

  always_comb begin
    logic [ID_W-1:0] age_i;
    logic [ID_W-1:0] age_j;
    age_i = pick_i - head;
    age_j = pick_j - head;
    pair_older = live[pick_i] && live[pick_j] && (age_j < age_i) && (32'(pick_s) < NUM_SRC);

    // a source row below src_lim is written by every older writer of it
    raw_ok = !(pair_older && src_valid[pick_i][pick_s] && dst_valid[pick_j] &&
               row >= src_base[pick_i][pick_s] &&
               row < src_base[pick_i][pick_s] + src_rows[pick_i][pick_s] &&
               row >= dst_base[pick_j] && row < dst_base[pick_j] + dst_rows[pick_j] &&
               EXT_W'(src_lim_o[pick_i][pick_s]) > row) ||
        (row - dst_base[pick_j] < wr_cnt[pick_j]);

    // a destination row below dst_lim is written by every older writer of it
    waw_ok = !(pair_older && dst_valid[pick_i] && dst_valid[pick_j] &&
               row >= dst_base[pick_i] && row < dst_base[pick_i] + dst_rows[pick_i] &&
               row >= dst_base[pick_j] && row < dst_base[pick_j] + dst_rows[pick_j] &&
               EXT_W'(dst_lim_o[pick_i]) > row) ||
        (row - dst_base[pick_j] < wr_cnt[pick_j]);

    // and read by every older reader of it
    war_ok = !(pair_older && dst_valid[pick_i] && src_valid[pick_j][pick_s] &&
               row >= dst_base[pick_i] && row < dst_base[pick_i] + dst_rows[pick_i] &&
               row >= src_base[pick_j][pick_s] &&
               row < src_base[pick_j][pick_s] + src_rows[pick_j][pick_s] &&
               EXT_W'(dst_lim_o[pick_i]) > row) ||
        row_read(src_rate[pick_j][pick_s], row - src_base[pick_j][pick_s], rd_cnt[pick_j],
                 steps[pick_j]);
  end

  f_raw_row :
  assert property (@(posedge clk_i) !rst_ni || raw_ok);
  f_waw_row :
  assert property (@(posedge clk_i) !rst_ni || waw_ok);
  f_war_row :
  assert property (@(posedge clk_i) !rst_ni || war_ok);
  f_idle_zero :
  assert property (@(posedge clk_i) !rst_ni || (live[pick_i] && !fresh[pick_i]) || lim_zero[pick_i]);
`endif

  // Input rules
  logic rule_alloc;
  logic rule_free;
  logic rule_prog;

  always_comb begin
    rule_alloc = !alloc_valid_i || (alloc_id_i == tail && !live[alloc_id_i] &&
                                    EXT_W'(alloc_steps_i) <= EXT_W'(MAX_STEPS) &&
                                    (!alloc_dst_valid_i ||
                                     EXT_W'(alloc_dst_base_i) + EXT_W'(alloc_dst_rows_i) <= NONE));
    for (int s = 0; s < NUM_SRC; s++) begin
      rule_alloc = rule_alloc && (!alloc_valid_i || !alloc_src_valid_i[s] ||
                                  EXT_W'(alloc_src_base_i[s]) + EXT_W'(alloc_src_rows_i[s]) <= NONE);
    end
    rule_free = !free_valid_i || (live[free_id_i] && free_id_i == head);
    rule_prog = 1'b1;
    for (int p = 0; p < NUM_PROG; p++) begin
      rule_prog = rule_prog && (!rd_valid_i[p] || (live[rd_id_i[p]] &&
                                                   !(alloc_valid_i && alloc_id_i == rd_id_i[p]) &&
                                                   EXT_W'(rd_count_i[p]) >= rd_cnt[rd_id_i[p]] &&
                                                   EXT_W'(rd_count_i[p]) <= steps[rd_id_i[p]]));
      rule_prog = rule_prog && (!wr_valid_i[p] || (live[wr_id_i[p]] &&
                                                   !(alloc_valid_i && alloc_id_i == wr_id_i[p]) &&
                                                   EXT_W'(wr_count_i[p]) >= wr_cnt[wr_id_i[p]] &&
                                                   (!dst_valid[wr_id_i[p]] ||
                                                    EXT_W'(wr_count_i[p]) <= dst_rows[wr_id_i[p]])));
      for (int q = p + 1; q < NUM_PROG; q++) begin
        rule_prog = rule_prog && !(rd_valid_i[p] && rd_valid_i[q] && rd_id_i[p] == rd_id_i[q]);
        rule_prog = rule_prog && !(wr_valid_i[p] && wr_valid_i[q] && wr_id_i[p] == wr_id_i[q]);
      end
    end
  end

  if (INPUT_ASSUME) begin : g_assume
    m_alloc_in_order :
    assume property (@(posedge clk_i) !rst_ni || rule_alloc);
    m_free_oldest :
    assume property (@(posedge clk_i) !rst_ni || rule_free);
    m_prog_live_monotonic :
    assume property (@(posedge clk_i) !rst_ni || rule_prog);
  end else begin : g_assert
    // alloc of the next free ID in circular order, free of the oldest
    a_alloc_in_order :
    assert property (@(posedge clk_i) !rst_ni || rule_alloc);
    a_free_oldest :
    assert property (@(posedge clk_i) !rst_ni || rule_free);
    // progress only for live IDs, one unit per ID, counts only grow
    a_prog_live_monotonic :
    assert property (@(posedge clk_i) !rst_ni || rule_prog);
  end

endmodule

bind ev_sb_core ev_sb_chk #(
    .NUM_IDS  (NUM_IDS),
    .NUM_SRC  (NUM_SRC),
    .NUM_ROWS (NUM_ROWS),
    .MAX_STEPS(MAX_STEPS),
    .NUM_PROG (NUM_PROG)
) u_ev_sb_chk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .alloc_valid_i    (alloc_valid_q),
    .alloc_id_i       (alloc_id_q),
    .alloc_dst_valid_i(alloc_dst_valid_q),
    .alloc_dst_base_i (alloc_dst_base_q),
    .alloc_dst_rows_i (alloc_dst_rows_q),
    .alloc_src_valid_i(alloc_src_valid_q),
    .alloc_src_base_i (alloc_src_base_q),
    .alloc_src_rows_i (alloc_src_rows_q),
    .alloc_src_rate_i (alloc_src_rate_q),
    .alloc_steps_i    (alloc_steps_q),
    .free_valid_i     (free_valid_q),
    .free_id_i        (free_id_q),
    .rd_valid_i       (rd_valid_q),
    .rd_id_i          (rd_id_q),
    .rd_count_i       (rd_count_q),
    .wr_valid_i       (wr_valid_q),
    .wr_id_i          (wr_id_q),
    .wr_count_i       (wr_count_q),
    .src_lim_o        (src_lim_o),
    .dst_lim_o        (dst_lim_o),
    .head_q           (head_q),
    .live_q           (live_q),
    .dst_valid_q      (dst_valid_q),
    .dst_base_q       (dst_base_q),
    .dst_end_q        (dst_end_q),
    .src_valid_q      (src_valid_q),
    .src_base_q       (src_base_q),
    .src_end_q        (src_end_q),
    .src_rate_q       (src_rate_q),
    .steps_q          (steps_q),
    .wr_front_q       (wr_front_q),
    .rd_front_q       (rd_front_q),
    .raw_mask_q       (raw_mask_q),
    .waw_mask_q       (waw_mask_q),
    .war_mask_q       (war_mask_q),
    .waw_min_q        (waw_min_q),
    .war_min_q        (war_min_q)
);
