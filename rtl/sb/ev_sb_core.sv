// Chaining scoreboard over flat ports, sized by parameters so that the hazard
// proof can run it small. Each live ID keeps its operand ranges and, per
// producer, the lowest row it still blocks (its front). The older and
// overlapping producers that gate an ID are fixed at allocation and kept as
// masks, so each cycle only masks fronts and reduces them with a min tree.
module ev_sb_core #(
    parameter int unsigned NUM_IDS = 16,
    parameter int unsigned NUM_SRC = 4,
    parameter int unsigned NUM_ROWS = 64,
    parameter int unsigned MAX_STEPS = 16,
    parameter int unsigned NUM_PROG = 3,
    localparam int unsigned ID_W = $clog2(NUM_IDS),
    localparam int unsigned ROW_IDX_W = $clog2(NUM_ROWS),
    localparam int unsigned ROW_LIM_W = ROW_IDX_W + 1,
    localparam int unsigned STEP_CNT_W = $clog2(MAX_STEPS) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // registration
    input logic                                 alloc_valid_i,
    input logic [      ID_W-1:0]                alloc_id_i,
    input logic                                 alloc_dst_valid_i,
    input logic [ ROW_IDX_W-1:0]                alloc_dst_base_i,
    input logic [ ROW_LIM_W-1:0]                alloc_dst_rows_i,
    input logic [   NUM_SRC-1:0]                alloc_src_valid_i,
    input logic [   NUM_SRC-1:0][ROW_IDX_W-1:0] alloc_src_base_i,
    input logic [   NUM_SRC-1:0][ROW_LIM_W-1:0] alloc_src_rows_i,
    input logic [   NUM_SRC-1:0][          1:0] alloc_src_rate_i,
    input logic [STEP_CNT_W-1:0]                alloc_steps_i,

    // release
    input logic            free_valid_i,
    input logic [ID_W-1:0] free_id_i,

    // progress
    input logic [NUM_PROG-1:0]                 rd_valid_i,
    input logic [NUM_PROG-1:0][      ID_W-1:0] rd_id_i,
    input logic [NUM_PROG-1:0][STEP_CNT_W-1:0] rd_count_i,
    input logic [NUM_PROG-1:0]                 wr_valid_i,
    input logic [NUM_PROG-1:0][      ID_W-1:0] wr_id_i,
    input logic [NUM_PROG-1:0][STEP_CNT_W-1:0] wr_count_i,

    // row limits
    output logic [NUM_IDS-1:0][  NUM_SRC-1:0][ROW_LIM_W-1:0] src_lim_o,
    output logic [NUM_IDS-1:0][ROW_LIM_W-1:0]                dst_lim_o
);

  // Wide enough for base + 2 * count and for the end of any range
  localparam int unsigned EXT_W = ((ROW_LIM_W > STEP_CNT_W) ? ROW_LIM_W : STEP_CNT_W) + 2;
  localparam logic [ROW_LIM_W-1:0] NO_LIMIT = ROW_LIM_W'(NUM_ROWS);

  typedef logic [ROW_LIM_W-1:0] lim_t;
  typedef logic [EXT_W-1:0] ext_t;

  // Minimum of four as two levels of compare and select. A one-hot select
  // over all six compares is one level shorter but twice the comparators, and
  // the 16-way tree meets the clock with margin without it.
  function automatic lim_t min2(lim_t a, lim_t b);
    return (a <= b) ? a : b;
  endfunction

  function automatic lim_t min4(lim_t a, lim_t b, lim_t c, lim_t d);
    return min2(min2(a, b), min2(c, d));
  endfunction

  // Minimum trees padded to a power of four
  localparam int unsigned ID_LEAVES = (NUM_IDS <= 4) ? 4 : (NUM_IDS <= 16) ? 16 : 64;
  localparam int unsigned DST_TERMS = NUM_SRC + 1;
  localparam int unsigned DST_LEAVES = (DST_TERMS <= 4) ? 4 : (DST_TERMS <= 16) ? 16 : 64;

  function automatic lim_t min_ids(lim_t [NUM_IDS-1:0] value);
    lim_t [ID_LEAVES-1:0] level;
    level = '1;
    for (int j = 0; j < NUM_IDS; j++) level[j] = value[j];
    for (int width = ID_LEAVES; width > 1; width = width / 4) begin
      for (int k = 0; k < width / 4; k++) begin
        level[k] = min4(level[4*k], level[4*k+1], level[4*k+2], level[4*k+3]);
      end
    end
    return level[0];
  endfunction

  function automatic lim_t min_dst(lim_t [DST_TERMS-1:0] value);
    lim_t [DST_LEAVES-1:0] level;
    level = '1;
    for (int j = 0; j < DST_TERMS; j++) level[j] = value[j];
    for (int width = DST_LEAVES; width > 1; width = width / 4) begin
      for (int k = 0; k < width / 4; k++) begin
        level[k] = min4(level[4*k], level[4*k+1], level[4*k+2], level[4*k+3]);
      end
    end
    return level[0];
  endfunction

  function automatic logic overlap(ext_t base_a, ext_t end_a, ext_t base_b, ext_t end_b);
    return (base_a < end_a) && (base_b < end_b) && (base_a < end_b) && (base_b < end_a);
  endfunction

  // Registered state per ID
  logic [NUM_IDS-1:0] live_q;
  logic [NUM_IDS-1:0] dst_valid_q;
  ext_t [NUM_IDS-1:0] dst_base_q;
  ext_t [NUM_IDS-1:0] dst_end_q;
  logic [NUM_IDS-1:0][NUM_SRC-1:0] src_valid_q;
  ext_t [NUM_IDS-1:0][NUM_SRC-1:0] src_base_q;
  ext_t [NUM_IDS-1:0][NUM_SRC-1:0] src_end_q;
  logic [NUM_IDS-1:0][NUM_SRC-1:0][1:0] src_rate_q;
  logic [NUM_IDS-1:0][STEP_CNT_W-1:0] steps_q;

  // Fronts: the lowest row each producer still blocks, NO_LIMIT when none
  lim_t [NUM_IDS-1:0] wr_front_q;
  lim_t [NUM_IDS-1:0][NUM_SRC-1:0] rd_front_q;

  // Gating masks, fixed at allocation: [consumer][slot][producer]
  logic [NUM_IDS-1:0][NUM_SRC-1:0][NUM_IDS-1:0] raw_mask_q;
  logic [NUM_IDS-1:0][NUM_IDS-1:0] waw_mask_q;
  logic [NUM_IDS-1:0][NUM_SRC-1:0][NUM_IDS-1:0] war_mask_q;

  // Reduction pipeline
  lim_t [NUM_IDS-1:0] waw_min_q;
  lim_t [NUM_IDS-1:0][NUM_SRC-1:0] war_min_q;
  lim_t [NUM_IDS-1:0][NUM_SRC-1:0] src_lim_q;
  lim_t [NUM_IDS-1:0] dst_lim_q;

  // Allocation decode
  logic [NUM_IDS-1:0] alloc_hit;
  logic [NUM_IDS-1:0] free_hit;
  logic [NUM_IDS-1:0] older;
  ext_t alloc_dst_base;
  ext_t alloc_dst_end;
  ext_t [NUM_SRC-1:0] alloc_src_base;
  ext_t [NUM_SRC-1:0] alloc_src_end;

  always_comb begin
    for (int j = 0; j < NUM_IDS; j++) begin
      alloc_hit[j] = alloc_valid_i && (alloc_id_i == ID_W'(j));
      free_hit[j]  = free_valid_i && (free_id_i == ID_W'(j));
    end
    older = live_q & ~free_hit;
    alloc_dst_base = EXT_W'(alloc_dst_base_i);
    alloc_dst_end = EXT_W'(alloc_dst_base_i) + EXT_W'(alloc_dst_rows_i);
    for (int s = 0; s < NUM_SRC; s++) begin
      alloc_src_base[s] = EXT_W'(alloc_src_base_i[s]);
      alloc_src_end[s]  = EXT_W'(alloc_src_base_i[s]) + EXT_W'(alloc_src_rows_i[s]);
    end
  end

  // Masks of the new ID against every older live ID
  logic [NUM_SRC-1:0][NUM_IDS-1:0] new_raw_mask;
  logic [NUM_IDS-1:0] new_waw_mask;
  logic [NUM_SRC-1:0][NUM_IDS-1:0] new_war_mask;

  always_comb begin
    for (int j = 0; j < NUM_IDS; j++) begin
      new_waw_mask[j] = older[j] && alloc_dst_valid_i && dst_valid_q[j] &&
          overlap(alloc_dst_base, alloc_dst_end, dst_base_q[j], dst_end_q[j]);
      for (int s = 0; s < NUM_SRC; s++) begin
        new_raw_mask[s][j] = older[j] && alloc_src_valid_i[s] && dst_valid_q[j] &&
            overlap(alloc_src_base[s], alloc_src_end[s], dst_base_q[j], dst_end_q[j]);
        new_war_mask[s][j] = older[j] && alloc_dst_valid_i && src_valid_q[j][s] &&
            overlap(alloc_dst_base, alloc_dst_end, src_base_q[j][s], src_end_q[j][s]);
      end
    end
  end

  // Progress merge; units own disjoint IDs, so the first match is the only one
  logic [NUM_IDS-1:0] rd_hit;
  logic [NUM_IDS-1:0] wr_hit;
  logic [NUM_IDS-1:0][STEP_CNT_W-1:0] rd_count;
  logic [NUM_IDS-1:0][STEP_CNT_W-1:0] wr_count;

  always_comb begin
    for (int j = 0; j < NUM_IDS; j++) begin
      rd_hit[j]   = 1'b0;
      wr_hit[j]   = 1'b0;
      rd_count[j] = '0;
      wr_count[j] = '0;
      for (int p = NUM_PROG - 1; p >= 0; p--) begin
        if (rd_valid_i[p] && (rd_id_i[p] == ID_W'(j))) begin
          rd_hit[j]   = 1'b1;
          rd_count[j] = rd_count_i[p];
        end
        if (wr_valid_i[p] && (wr_id_i[p] == ID_W'(j))) begin
          wr_hit[j]   = 1'b1;
          wr_count[j] = wr_count_i[p];
        end
      end
    end
  end

  // New fronts from the reported counts
  lim_t [NUM_IDS-1:0] wr_front_next;
  lim_t [NUM_IDS-1:0][NUM_SRC-1:0] rd_front_next;

  always_comb begin
    ext_t front;
    for (int j = 0; j < NUM_IDS; j++) begin
      front = dst_base_q[j] + EXT_W'(wr_count[j]);
      wr_front_next[j] = (front >= dst_end_q[j]) ? NO_LIMIT : ROW_LIM_W'(front);
      for (int s = 0; s < NUM_SRC; s++) begin
        unique case (src_rate_q[j][s])
          ev_pkg::RATE_HALF: front = src_base_q[j][s] + EXT_W'(rd_count[j][STEP_CNT_W-1:1]);
          ev_pkg::RATE_DOUBLE: front = src_base_q[j][s] + (EXT_W'(rd_count[j]) << 1);
          ev_pkg::RATE_WHOLE: front = src_base_q[j][s];
          default: front = src_base_q[j][s] + EXT_W'(rd_count[j]);
        endcase
        // A whole-group reader (v0) keeps its rows until it is freed, even
        // after its last step, because its units read the v0 copies
        if (src_rate_q[j][s] != ev_pkg::RATE_WHOLE && rd_count[j] >= steps_q[j]) begin
          rd_front_next[j][s] = NO_LIMIT;
        end else if (front >= src_end_q[j][s]) begin
          rd_front_next[j][s] = NO_LIMIT;
        end else begin
          rd_front_next[j][s] = ROW_LIM_W'(front);
        end
      end
    end
  end

  // Entries, fronts and masks
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_q      <= '0;
      dst_valid_q <= '0;
      dst_base_q  <= '0;
      dst_end_q   <= '0;
      src_valid_q <= '0;
      src_base_q  <= '0;
      src_end_q   <= '0;
      src_rate_q  <= '0;
      steps_q     <= '0;
      wr_front_q  <= {NUM_IDS{NO_LIMIT}};
      rd_front_q  <= {(NUM_IDS * NUM_SRC) {NO_LIMIT}};
      raw_mask_q  <= '0;
      waw_mask_q  <= '0;
      war_mask_q  <= '0;
    end else begin
      for (int j = 0; j < NUM_IDS; j++) begin
        if (alloc_hit[j]) begin
          live_q[j] <= 1'b1;
          dst_valid_q[j] <= alloc_dst_valid_i;
          dst_base_q[j] <= alloc_dst_base;
          dst_end_q[j] <= alloc_dst_end;
          src_valid_q[j] <= alloc_src_valid_i;
          src_base_q[j] <= alloc_src_base;
          src_end_q[j] <= alloc_src_end;
          src_rate_q[j] <= alloc_src_rate_i;
          steps_q[j] <= alloc_steps_i;
          raw_mask_q[j] <= new_raw_mask;
          waw_mask_q[j] <= new_waw_mask;
          war_mask_q[j] <= new_war_mask;

          // An empty range or a finished count blocks nothing
          wr_front_q[j] <= (alloc_dst_valid_i && alloc_dst_end > alloc_dst_base) ?
              ROW_LIM_W'(alloc_dst_base) : NO_LIMIT;
          for (int s = 0; s < NUM_SRC; s++) begin
            rd_front_q[j][s] <= (alloc_src_valid_i[s] && alloc_src_end[s] > alloc_src_base[s] &&
                                 (alloc_steps_i != '0 || alloc_src_rate_i[s] == ev_pkg::RATE_WHOLE)) ?
                ROW_LIM_W'(alloc_src_base[s]) : NO_LIMIT;
          end
        end else if (free_hit[j]) begin
          live_q[j] <= 1'b0;
          wr_front_q[j] <= NO_LIMIT;
          rd_front_q[j] <= {NUM_SRC{NO_LIMIT}};
        end else if (live_q[j]) begin
          if (wr_hit[j] && dst_valid_q[j]) wr_front_q[j] <= wr_front_next[j];
          if (rd_hit[j]) begin
            for (int s = 0; s < NUM_SRC; s++) begin
              if (src_valid_q[j][s]) rd_front_q[j][s] <= rd_front_next[j][s];
            end
          end
        end
      end

      // A reused ID is younger than every live ID, so it leaves their masks
      for (int i = 0; i < NUM_IDS; i++) begin
        if (alloc_valid_i && !alloc_hit[i]) begin
          waw_mask_q[i][alloc_id_i] <= 1'b0;
          for (int s = 0; s < NUM_SRC; s++) begin
            raw_mask_q[i][s][alloc_id_i] <= 1'b0;
            war_mask_q[i][s][alloc_id_i] <= 1'b0;
          end
        end
      end
    end
  end

  // Limit reduction. Every limit here may lag the fronts by one or two
  // cycles. That is safe because an older producer that gates a live ID stays
  // live for as long as the ID does and its fronts only grow, so a lagging
  // minimum is never above the current one. A limit is forced to zero while
  // its ID is free, allocated or freed, so no stage ever carries a value over
  // from an earlier use of the ID.
  logic [NUM_IDS-1:0] keep;
  lim_t [NUM_IDS-1:0][NUM_SRC-1:0] src_lim_next;
  lim_t [NUM_IDS-1:0] waw_min_next;
  lim_t [NUM_IDS-1:0][NUM_SRC-1:0] war_min_next;
  lim_t [NUM_IDS-1:0] dst_lim_next;

  assign keep = live_q & ~alloc_hit & ~free_hit;

  for (genvar i = 0; i < NUM_IDS; i++) begin : g_consumer
    lim_t [NUM_SRC-1:0][NUM_IDS-1:0] raw_cand;
    lim_t [NUM_IDS-1:0] waw_cand;
    lim_t [NUM_SRC-1:0][NUM_IDS-1:0] war_cand;
    lim_t [DST_TERMS-1:0] partial;

    // Masked fronts, NO_LIMIT where a producer does not gate this ID
    always_comb begin
      for (int j = 0; j < NUM_IDS; j++) begin
        waw_cand[j] = waw_mask_q[i][j] ? wr_front_q[j] : NO_LIMIT;
        for (int s = 0; s < NUM_SRC; s++) begin
          raw_cand[s][j] = raw_mask_q[i][s][j] ? wr_front_q[j] : NO_LIMIT;
          war_cand[s][j] = war_mask_q[i][s][j] ? rd_front_q[j][s] : NO_LIMIT;
        end
      end
    end

    // RAW in one stage, WAW and WAR per slot in the first of two
    for (genvar s = 0; s < NUM_SRC; s++) begin : g_slot
      assign src_lim_next[i][s] = keep[i] ? min_ids(raw_cand[s]) : '0;
      assign war_min_next[i][s] = keep[i] ? min_ids(war_cand[s]) : '0;
      assign partial[s+1] = war_min_q[i][s];
    end
    assign waw_min_next[i] = keep[i] ? min_ids(waw_cand) : '0;

    // Partial minima in the second stage
    assign partial[0] = waw_min_q[i];
    assign dst_lim_next[i] = keep[i] ? min_dst(partial) : '0;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      src_lim_q <= '0;
      waw_min_q <= '0;
      war_min_q <= '0;
      dst_lim_q <= '0;
    end else begin
      src_lim_q <= src_lim_next;
      waw_min_q <= waw_min_next;
      war_min_q <= war_min_next;
      dst_lim_q <= dst_lim_next;
    end
  end

  assign src_lim_o = src_lim_q;
  assign dst_lim_o = dst_lim_q;

endmodule
