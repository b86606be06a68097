// Chaining scoreboard over flat ports, sized by parameters so that the hazard
// proof can run it small. Live IDs are kept in age order, entry 0 the oldest,
// and the entries move down by one when the oldest is freed. Each entry holds
// its operand ranges, the lowest row it still blocks per operand (its fronts)
// and, fixed at allocation, which older entries gate it. An entry's limits
// are minima over the masked fronts of the entries below it only, so the trees
// hold one leaf per older pair, and they are turned from age order back to
// IDs in front of the output registers. Every input is registered at its
// port and reaches the table one cycle later. The write progress of a unit
// that writes every step a fixed time after reading it can be taken from its
// read reports instead, delayed, so that its consumers start earlier.
module ev_sb_core #(
    parameter int unsigned NUM_IDS = 16,
    parameter int unsigned NUM_SRC = 4,
    parameter int unsigned NUM_ROWS = 64,
    parameter int unsigned MAX_STEPS = 16,
    parameter int unsigned NUM_PROG = 3,
    // Ports whose write progress the table takes from their read progress,
    // and the cycles from such a read report to the write report made of it
    parameter logic [NUM_PROG-1:0] FIXED_WR = '0,
    parameter int unsigned FIXED_WR_DELAY = 2,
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

  // Ranges move down at their own widths. Moved at EXT_W, the constant upper
  // bits would pass from entry to entry and synthesis would keep their flops.
  localparam int unsigned END_W = ROW_LIM_W + 1;

  typedef logic [ROW_IDX_W-1:0] base_t;
  typedef logic [END_W-1:0] end_t;

  function automatic lim_t min2(lim_t a, lim_t b);
    return (a <= b) ? a : b;
  endfunction

  // Minimum over the first count leaves as a binary tree. The count is a
  // constant at every call, so the leaves above it and the compares they
  // would feed are removed by synthesis.
  localparam int unsigned TREE_LEAVES = (NUM_IDS <= 4) ? 4 : (NUM_IDS <= 8) ? 8 :
      (NUM_IDS <= 16) ? 16 : 32;

  function automatic lim_t min_first(lim_t [NUM_IDS-1:0] value, int unsigned count);
    lim_t [TREE_LEAVES-1:0] level;
    logic [TREE_LEAVES-1:0] present;
    level   = {TREE_LEAVES{NO_LIMIT}};
    present = '0;
    for (int q = 0; q < NUM_IDS; q++) begin
      level[q]   = value[q];
      present[q] = 32'(q) < count;
    end
    for (int width = TREE_LEAVES; width > 1; width = width / 2) begin
      for (int k = 0; k < width / 2; k++) begin
        if (present[2*k] && present[2*k+1]) level[k] = min2(level[2*k], level[2*k+1]);
        else if (present[2*k]) level[k] = level[2*k];
        else level[k] = level[2*k+1];
        present[k] = present[2*k] || present[2*k+1];
      end
    end
    return present[0] ? level[0] : NO_LIMIT;
  endfunction

  localparam int unsigned DST_TERMS = NUM_SRC + 1;

  function automatic lim_t min_dst(lim_t [DST_TERMS-1:0] value);
    lim_t result;
    result = value[0];
    for (int t = 1; t < DST_TERMS; t++) result = min2(result, value[t]);
    return result;
  endfunction

  function automatic logic overlap(ext_t base_a, ext_t end_a, ext_t base_b, ext_t end_b);
    return (base_a < end_a) && (base_b < end_b) && (base_a < end_b) && (base_b < end_a);
  endfunction

  // Port registers. Behind the progress ports lie a compare with every entry
  // and the front adders, behind registration the overlap compares with every
  // entry, and behind release the move of every entry, all more than a unit
  // may spend after an input port. An event that reaches the table one cycle
  // late only holds limits back, so the table sees all of them one cycle late
  // and in their own order.
  logic alloc_valid_q;
  logic [ID_W-1:0] alloc_id_q;
  logic alloc_dst_valid_q;
  logic [ROW_IDX_W-1:0] alloc_dst_base_q;
  logic [ROW_LIM_W-1:0] alloc_dst_rows_q;
  logic [NUM_SRC-1:0] alloc_src_valid_q;
  logic [NUM_SRC-1:0][ROW_IDX_W-1:0] alloc_src_base_q;
  logic [NUM_SRC-1:0][ROW_LIM_W-1:0] alloc_src_rows_q;
  logic [NUM_SRC-1:0][1:0] alloc_src_rate_q;
  logic [STEP_CNT_W-1:0] alloc_steps_q;
  logic [NUM_PROG-1:0] rd_valid_q;
  logic [NUM_PROG-1:0][ID_W-1:0] rd_id_q;
  logic [NUM_PROG-1:0][STEP_CNT_W-1:0] rd_count_q;
  logic [NUM_PROG-1:0] wr_valid_q;
  logic [NUM_PROG-1:0][ID_W-1:0] wr_id_q;
  logic [NUM_PROG-1:0][STEP_CNT_W-1:0] wr_count_q;
  logic free_valid_q;
  logic [ID_W-1:0] free_id_q;

  // Write progress of the fixed-latency ports, from their read reports. Stage
  // 0 is the read port register, and the last stage feeds the write port
  // register in place of the unit's own write report.
  logic [FIXED_WR_DELAY-1:0][NUM_PROG-1:0] fixed_valid;
  logic [FIXED_WR_DELAY-1:0][NUM_PROG-1:0][ID_W-1:0] fixed_id;
  logic [FIXED_WR_DELAY-1:0][NUM_PROG-1:0][STEP_CNT_W-1:0] fixed_count;
  logic [NUM_PROG-1:0] wr_valid_in;
  logic [NUM_PROG-1:0][ID_W-1:0] wr_id_in;
  logic [NUM_PROG-1:0][STEP_CNT_W-1:0] wr_count_in;

  assign fixed_valid[0] = rd_valid_q;
  assign fixed_id[0] = rd_id_q;
  assign fixed_count[0] = rd_count_q;

  for (genvar d = 1; d < FIXED_WR_DELAY; d++) begin : g_fixed
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        fixed_valid[d] <= '0;
      end else begin
        fixed_valid[d] <= fixed_valid[d-1];
      end
    end

    always_ff @(posedge clk_i) begin
      fixed_id[d] <= fixed_id[d-1];
      fixed_count[d] <= fixed_count[d-1];
    end
  end

  for (genvar p = 0; p < NUM_PROG; p++) begin : g_wr_in
    assign wr_valid_in[p] = FIXED_WR[p] ? fixed_valid[FIXED_WR_DELAY-1][p] : wr_valid_i[p];
    assign wr_id_in[p] = FIXED_WR[p] ? fixed_id[FIXED_WR_DELAY-1][p] : wr_id_i[p];
    assign wr_count_in[p] = FIXED_WR[p] ? fixed_count[FIXED_WR_DELAY-1][p] : wr_count_i[p];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      alloc_valid_q <= 1'b0;
      rd_valid_q    <= '0;
      wr_valid_q    <= '0;
      free_valid_q  <= 1'b0;
    end else begin
      alloc_valid_q <= alloc_valid_i;
      rd_valid_q    <= rd_valid_i;
      wr_valid_q    <= wr_valid_in;
      free_valid_q  <= free_valid_i;
    end
  end

  // Payloads load every cycle and count only under their valids
  always_ff @(posedge clk_i) begin
    alloc_id_q <= alloc_id_i;
    alloc_dst_valid_q <= alloc_dst_valid_i;
    alloc_dst_base_q <= alloc_dst_base_i;
    alloc_dst_rows_q <= alloc_dst_rows_i;
    alloc_src_valid_q <= alloc_src_valid_i;
    alloc_src_base_q <= alloc_src_base_i;
    alloc_src_rows_q <= alloc_src_rows_i;
    alloc_src_rate_q <= alloc_src_rate_i;
    alloc_steps_q <= alloc_steps_i;
    rd_id_q <= rd_id_i;
    rd_count_q <= rd_count_i;
    wr_id_q <= wr_id_in;
    wr_count_q <= wr_count_in;
    free_id_q <= free_id_i;
  end

  // Registered state per entry, in age order
  logic [ID_W-1:0] head_q;
  logic [NUM_IDS-1:0] live_q;
  logic [NUM_IDS-1:0] dst_valid_q;
  ext_t [NUM_IDS-1:0] dst_base_q;
  ext_t [NUM_IDS-1:0] dst_end_q;
  logic [NUM_IDS-1:0][NUM_SRC-1:0] src_valid_q;
  ext_t [NUM_IDS-1:0][NUM_SRC-1:0] src_base_q;
  ext_t [NUM_IDS-1:0][NUM_SRC-1:0] src_end_q;
  logic [NUM_IDS-1:0][NUM_SRC-1:0][1:0] src_rate_q;
  logic [NUM_IDS-1:0][STEP_CNT_W-1:0] steps_q;

  // Fronts: the lowest row each entry still blocks, NO_LIMIT when none
  lim_t [NUM_IDS-1:0] wr_front_q;
  lim_t [NUM_IDS-1:0][NUM_SRC-1:0] rd_front_q;

  // Gating masks, fixed at allocation: [consumer][slot][older entry]. Only
  // bits below the consumer's own entry are ever set.
  logic [NUM_IDS-1:0][NUM_SRC-1:0][NUM_IDS-1:0] raw_mask_q;
  logic [NUM_IDS-1:0][NUM_IDS-1:0] waw_mask_q;
  logic [NUM_IDS-1:0][NUM_SRC-1:0][NUM_IDS-1:0] war_mask_q;

  // Reduction pipeline, per entry for the first stage, per ID at the outputs
  lim_t [NUM_IDS-1:0] waw_min_q;
  lim_t [NUM_IDS-1:0][NUM_SRC-1:0] war_min_q;
  lim_t [NUM_IDS-1:0][NUM_SRC-1:0] src_lim_q;
  lim_t [NUM_IDS-1:0] dst_lim_q;

  // Entry of the allocation and of every progress port
  logic shift;
  logic [ID_W-1:0] alloc_entry;
  logic [NUM_IDS-1:0] alloc_hit;
  logic [NUM_IDS-1:0] older;
  logic [NUM_IDS-1:0][ID_W-1:0] entry_id;
  ext_t alloc_dst_base;
  ext_t alloc_dst_end;
  ext_t [NUM_SRC-1:0] alloc_src_base;
  ext_t [NUM_SRC-1:0] alloc_src_end;

  // Only the oldest ID is ever freed, so a free moves every entry down by one
  assign shift = free_valid_q;
  assign alloc_entry = alloc_id_q - head_q;

  always_comb begin
    for (int j = 0; j < NUM_IDS; j++) begin
      entry_id[j]  = head_q + ID_W'(j);
      alloc_hit[j] = alloc_valid_q && (alloc_entry == ID_W'(j));
    end
    older = live_q;
    older[0] = live_q[0] && !shift;
    alloc_dst_base = EXT_W'(alloc_dst_base_q);
    alloc_dst_end = EXT_W'(alloc_dst_base_q) + EXT_W'(alloc_dst_rows_q);
    for (int s = 0; s < NUM_SRC; s++) begin
      alloc_src_base[s] = EXT_W'(alloc_src_base_q[s]);
      alloc_src_end[s]  = EXT_W'(alloc_src_base_q[s]) + EXT_W'(alloc_src_rows_q[s]);
    end
  end

  // Masks of the new entry against every older live entry
  logic [NUM_SRC-1:0][NUM_IDS-1:0] new_raw_mask;
  logic [NUM_IDS-1:0] new_waw_mask;
  logic [NUM_SRC-1:0][NUM_IDS-1:0] new_war_mask;

  always_comb begin
    for (int j = 0; j < NUM_IDS; j++) begin
      new_waw_mask[j] = older[j] && alloc_dst_valid_q && dst_valid_q[j] &&
          overlap(alloc_dst_base, alloc_dst_end, dst_base_q[j], dst_end_q[j]);
      for (int s = 0; s < NUM_SRC; s++) begin
        new_raw_mask[s][j] = older[j] && alloc_src_valid_q[s] && dst_valid_q[j] &&
            overlap(alloc_src_base[s], alloc_src_end[s], dst_base_q[j], dst_end_q[j]);
        new_war_mask[s][j] = older[j] && alloc_dst_valid_q && src_valid_q[j][s] &&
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
        if (rd_valid_q[p] && (rd_id_q[p] == entry_id[j])) begin
          rd_hit[j]   = 1'b1;
          rd_count[j] = rd_count_q[p];
        end
        if (wr_valid_q[p] && (wr_id_q[p] == entry_id[j])) begin
          wr_hit[j]   = 1'b1;
          wr_count[j] = wr_count_q[p];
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

  // Entries after registration, release and progress, before the move down.
  // Entry NUM_IDS is the empty entry that moves into the top one.
  logic [NUM_IDS:0] live_upd;
  logic [NUM_IDS:0] dst_valid_upd;
  base_t [NUM_IDS:0] dst_base_upd;
  end_t [NUM_IDS:0] dst_end_upd;
  logic [NUM_IDS:0][NUM_SRC-1:0] src_valid_upd;
  base_t [NUM_IDS:0][NUM_SRC-1:0] src_base_upd;
  end_t [NUM_IDS:0][NUM_SRC-1:0] src_end_upd;
  logic [NUM_IDS:0][NUM_SRC-1:0][1:0] src_rate_upd;
  logic [NUM_IDS:0][STEP_CNT_W-1:0] steps_upd;
  lim_t [NUM_IDS:0] wr_front_upd;
  lim_t [NUM_IDS:0][NUM_SRC-1:0] rd_front_upd;
  logic [NUM_IDS:0][NUM_SRC-1:0][NUM_IDS:0] raw_mask_upd;
  logic [NUM_IDS:0][NUM_IDS:0] waw_mask_upd;
  logic [NUM_IDS:0][NUM_SRC-1:0][NUM_IDS:0] war_mask_upd;

  always_comb begin
    live_upd      = '0;
    dst_valid_upd = '0;
    dst_base_upd  = '0;
    dst_end_upd   = '0;
    src_valid_upd = '0;
    src_base_upd  = '0;
    src_end_upd   = '0;
    src_rate_upd  = '0;
    steps_upd     = '0;
    wr_front_upd  = {(NUM_IDS + 1) {NO_LIMIT}};
    rd_front_upd  = {((NUM_IDS + 1) * NUM_SRC) {NO_LIMIT}};
    raw_mask_upd  = '0;
    waw_mask_upd  = '0;
    war_mask_upd  = '0;

    for (int j = 0; j < NUM_IDS; j++) begin
      live_upd[j] = live_q[j];
      dst_valid_upd[j] = dst_valid_q[j];
      dst_base_upd[j] = base_t'(dst_base_q[j]);
      dst_end_upd[j] = end_t'(dst_end_q[j]);
      src_valid_upd[j] = src_valid_q[j];
      for (int s = 0; s < NUM_SRC; s++) begin
        src_base_upd[j][s] = base_t'(src_base_q[j][s]);
        src_end_upd[j][s]  = end_t'(src_end_q[j][s]);
      end
      src_rate_upd[j] = src_rate_q[j];
      steps_upd[j] = steps_q[j];
      wr_front_upd[j] = wr_front_q[j];
      rd_front_upd[j] = rd_front_q[j];
      for (int q = 0; q < j; q++) begin
        waw_mask_upd[j][q] = waw_mask_q[j][q];
        for (int s = 0; s < NUM_SRC; s++) begin
          raw_mask_upd[j][s][q] = raw_mask_q[j][s][q];
          war_mask_upd[j][s][q] = war_mask_q[j][s][q];
        end
      end

      if (alloc_hit[j]) begin
        live_upd[j] = 1'b1;
        dst_valid_upd[j] = alloc_dst_valid_q;
        dst_base_upd[j] = alloc_dst_base_q;
        dst_end_upd[j] = END_W'(alloc_dst_end);
        src_valid_upd[j] = alloc_src_valid_q;
        src_base_upd[j] = alloc_src_base_q;
        for (int s = 0; s < NUM_SRC; s++) src_end_upd[j][s] = END_W'(alloc_src_end[s]);
        src_rate_upd[j] = alloc_src_rate_q;
        steps_upd[j] = alloc_steps_q;
        for (int q = 0; q < j; q++) begin
          waw_mask_upd[j][q] = new_waw_mask[q];
          for (int s = 0; s < NUM_SRC; s++) begin
            raw_mask_upd[j][s][q] = new_raw_mask[s][q];
            war_mask_upd[j][s][q] = new_war_mask[s][q];
          end
        end

        // An empty range or a finished count blocks nothing
        wr_front_upd[j] = (alloc_dst_valid_q && alloc_dst_end > alloc_dst_base) ?
            ROW_LIM_W'(alloc_dst_base) : NO_LIMIT;
        for (int s = 0; s < NUM_SRC; s++) begin
          rd_front_upd[j][s] = (alloc_src_valid_q[s] && alloc_src_end[s] > alloc_src_base[s] &&
              (alloc_steps_q != '0 || alloc_src_rate_q[s] == ev_pkg::RATE_WHOLE)) ?
              ROW_LIM_W'(alloc_src_base[s]) : NO_LIMIT;
        end
      end else if (live_q[j]) begin
        if (wr_hit[j] && dst_valid_q[j]) wr_front_upd[j] = wr_front_next[j];
        if (rd_hit[j]) begin
          for (int s = 0; s < NUM_SRC; s++) begin
            if (src_valid_q[j][s]) rd_front_upd[j][s] = rd_front_next[j][s];
          end
        end
      end
    end
  end

  // Entries, fronts and masks
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_q      <= '0;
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
      if (shift) head_q <= free_id_q + 1'b1;
      for (int j = 0; j < NUM_IDS; j++) begin
        live_q[j] <= live_upd[j+shift];
        dst_valid_q[j] <= dst_valid_upd[j+shift];
        dst_base_q[j] <= EXT_W'(dst_base_upd[j+shift]);
        dst_end_q[j] <= EXT_W'(dst_end_upd[j+shift]);
        src_valid_q[j] <= src_valid_upd[j+shift];
        for (int s = 0; s < NUM_SRC; s++) begin
          src_base_q[j][s] <= EXT_W'(src_base_upd[j+shift][s]);
          src_end_q[j][s]  <= EXT_W'(src_end_upd[j+shift][s]);
        end
        src_rate_q[j] <= src_rate_upd[j+shift];
        steps_q[j] <= steps_upd[j+shift];
        wr_front_q[j] <= wr_front_upd[j+shift];
        rd_front_q[j] <= rd_front_upd[j+shift];
        for (int q = 0; q < NUM_IDS; q++) begin
          waw_mask_q[j][q] <= waw_mask_upd[j+shift][q+shift];
          for (int s = 0; s < NUM_SRC; s++) begin
            raw_mask_q[j][s][q] <= raw_mask_upd[j+shift][s][q+shift];
            war_mask_q[j][s][q] <= war_mask_upd[j+shift][s][q+shift];
          end
        end
      end
    end
  end

  // Limit reduction. Every limit here may lag the fronts by one or two
  // cycles. That is safe because an older entry that gates a live ID stays
  // live for as long as the ID does and its fronts only grow, so a lagging
  // minimum is never above the current one. A limit is forced to zero while
  // its ID is free, allocated or freed, so no stage ever carries a value over
  // from an earlier use of the ID.
  logic [NUM_IDS-1:0] keep;
  lim_t [NUM_IDS-1:0][NUM_SRC-1:0] src_lim_next;
  lim_t [NUM_IDS-1:0] waw_min_next;
  lim_t [NUM_IDS-1:0][NUM_SRC-1:0] war_min_next;
  lim_t [NUM_IDS-1:0] dst_lim_next;

  always_comb begin
    keep = live_q & ~alloc_hit;
    keep[0] = keep[0] && !shift;
  end

  // The limit copies in ev_lsu, ev_perm and ev_red need a released ID to read
  // zero from the cycle after its release, before the table has moved, so the
  // release port also clears that ID's output registers. This is a decode and
  // one gate in front of the flops.
  logic [NUM_IDS-1:0] released;

  always_comb begin
    for (int i = 0; i < NUM_IDS; i++) released[i] = free_valid_i && (free_id_i == ID_W'(i));
  end

  for (genvar i = 0; i < NUM_IDS; i++) begin : g_consumer
    lim_t [NUM_SRC-1:0][NUM_IDS-1:0] raw_cand;
    lim_t [NUM_IDS-1:0] waw_cand;
    lim_t [NUM_SRC-1:0][NUM_IDS-1:0] war_cand;
    lim_t [DST_TERMS-1:0] partial;

    // Masked fronts, NO_LIMIT where an older entry does not gate this one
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
      assign src_lim_next[i][s] = keep[i] ? min_first(raw_cand[s], i) : '0;
      assign war_min_next[i][s] = keep[i] ? min_first(war_cand[s], i) : '0;
      assign partial[s+1] = war_min_q[i][s];
    end
    assign waw_min_next[i] = keep[i] ? min_first(waw_cand, i) : '0;

    // Partial minima in the second stage
    assign partial[0] = waw_min_q[i];
    assign dst_lim_next[i] = keep[i] ? min_dst(partial) : '0;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      waw_min_q <= '0;
      war_min_q <= '0;
      src_lim_q <= '0;
      dst_lim_q <= '0;
    end else begin
      // Partial minima move down with their entries
      waw_min_q <= shift ? waw_min_next >> ROW_LIM_W : waw_min_next;
      war_min_q <= shift ? war_min_next >> (NUM_SRC * ROW_LIM_W) : war_min_next;

      // From age order to IDs
      for (int i = 0; i < NUM_IDS; i++) begin
        src_lim_q[i] <= released[i] ? '0 : src_lim_next[ID_W'(i)-head_q];
        dst_lim_q[i] <= released[i] ? '0 : dst_lim_next[ID_W'(i)-head_q];
      end
    end
  end

  assign src_lim_o = src_lim_q;
  assign dst_lim_o = dst_lim_q;

endmodule
