// Assertions that every row a limit of ev_sb_core allows was written by every
// older writer in time for the fastest consumer of the limit. A FIXED_WR port
// is counted from its read reports, so here we follow the units' own write
// reports, with the ID order and ranges of the ev_sb_chk shadow.
module ev_sb_early_chk #(
    parameter int unsigned NUM_IDS = 16,
    parameter int unsigned NUM_SRC = 4,
    parameter int unsigned NUM_ROWS = 64,
    parameter int unsigned MAX_STEPS = 16,
    parameter int unsigned NUM_PROG = 3,
    parameter logic [NUM_PROG-1:0] FIXED_WR = '0,
    localparam int unsigned ID_W = $clog2(NUM_IDS),
    localparam int unsigned ROW_IDX_W = $clog2(NUM_ROWS),
    localparam int unsigned ROW_LIM_W = ROW_IDX_W + 1,
    localparam int unsigned STEP_CNT_W = $clog2(MAX_STEPS) + 1,
    localparam int unsigned EXT_W = ((ROW_LIM_W > STEP_CNT_W) ? ROW_LIM_W : STEP_CNT_W) + 2
) (
    input logic                                               clk_i,
    input logic                                               rst_ni,
    input logic [NUM_PROG-1:0]                                wr_valid_i,
    input logic [NUM_PROG-1:0][      ID_W-1:0]                wr_id_i,
    input logic [NUM_PROG-1:0][STEP_CNT_W-1:0]                wr_count_i,
    input logic [ NUM_IDS-1:0][   NUM_SRC-1:0][ROW_LIM_W-1:0] src_lim_o,
    input logic [ NUM_IDS-1:0][ ROW_LIM_W-1:0]                dst_lim_o,

    // shadow of ev_sb_chk, two cycles behind the core's input ports
    input logic [   ID_W-1:0]                         head,
    input logic [NUM_IDS-1:0]                         live,
    input logic [NUM_IDS-1:0]                         dst_valid,
    input logic [NUM_IDS-1:0][  EXT_W-1:0]            dst_base,
    input logic [NUM_IDS-1:0][  EXT_W-1:0]            dst_rows,
    input logic [NUM_IDS-1:0][NUM_SRC-1:0]            src_valid,
    input logic [NUM_IDS-1:0][NUM_SRC-1:0][EXT_W-1:0] src_base,
    input logic [NUM_IDS-1:0][NUM_SRC-1:0][EXT_W-1:0] src_rows
);

  typedef logic [EXT_W-1:0] ext_t;

  // Latest cycle, counted from a limit that allows a row, in which an older
  // write of that row may land. The LSU uses its v0 copy four cycles after
  // src_lim, and the copy takes a row three cycles after the bank write. A
  // younger writer writes two cycles after dst_lim at the earliest and must
  // come after the older write. Bank readers are later than both.
  localparam int unsigned LAND_AFTER_LIMIT = 1;

  // A landed row shows in landed_cnt three cycles after its write, so the
  // rows a limit allows are checked that many cycles after the landing bound
  localparam int unsigned LAND_SEEN = 3;
  localparam int unsigned CHECK_DELAY = LAND_AFTER_LIMIT + LAND_SEEN;

  // Write reports, realigned to the cycle of the write. The FMA reports a
  // write one cycle after the bank write, because both of its reports are
  // registered once more, so a fixed port lands from its first register. The
  // report of every other unit is taken as its write and lands from the
  // second.
  logic [NUM_PROG-1:0] report_valid_q;
  logic [NUM_PROG-1:0][ID_W-1:0] report_id_q;
  logic [NUM_PROG-1:0][STEP_CNT_W-1:0] report_count_q;
  logic [NUM_PROG-1:0] late_valid_q;
  logic [NUM_PROG-1:0][ID_W-1:0] late_id_q;
  logic [NUM_PROG-1:0][STEP_CNT_W-1:0] late_count_q;
  logic [NUM_PROG-1:0] land_valid;
  logic [NUM_PROG-1:0][ID_W-1:0] land_id;
  logic [NUM_PROG-1:0][STEP_CNT_W-1:0] land_count;
  ext_t [NUM_IDS-1:0] landed_cnt;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      report_valid_q <= '0;
      late_valid_q   <= '0;
    end else begin
      report_valid_q <= wr_valid_i;
      late_valid_q   <= report_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    report_id_q <= wr_id_i;
    report_count_q <= wr_count_i;
    late_id_q <= report_id_q;
    late_count_q <= report_count_q;
  end

  for (genvar p = 0; p < NUM_PROG; p++) begin : g_land
    if (FIXED_WR[p]) begin : g_fixed
      assign land_valid[p] = report_valid_q[p];
      assign land_id[p] = report_id_q[p];
      assign land_count[p] = report_count_q[p];
    end else begin : g_plain
      assign land_valid[p] = late_valid_q[p];
      assign land_id[p] = late_id_q[p];
      assign land_count[p] = late_count_q[p];
    end
  end

  // Rows written per ID, cleared while the ID is free
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      landed_cnt <= '0;
    end else begin
      for (int p = 0; p < NUM_PROG; p++) begin
        if (land_valid[p]) landed_cnt[land_id[p]] <= EXT_W'(land_count[p]);
      end
      for (int j = 0; j < NUM_IDS; j++) begin
        if (!live[j]) landed_cnt[j] <= '0;
      end
    end
  end

  function automatic logic is_older(logic [ID_W-1:0] older_id, logic [ID_W-1:0] younger_id);
    return live[older_id] && live[younger_id] && ((older_id - head) < (younger_id - head));
  endfunction

  function automatic logic in_range(ext_t row, ext_t base, ext_t rows);
    return (row >= base) && (row < base + rows);
  endfunction

`ifndef FORMAL
  // Rows each consumer is allowed, carried until the write must have shown.
  // A record is dropped when its ID is released, so it never reaches a later
  // use of the ID.
  typedef logic [NUM_ROWS-1:0] rows_t;

  localparam rows_t ALL_ROWS = '1;

  function automatic rows_t row_span(ext_t base, ext_t count);
    return (ALL_ROWS << base) & ~(ALL_ROWS << (base + count));
  endfunction

  function automatic rows_t rows_below(ext_t limit);
    return ~(ALL_ROWS << limit);
  endfunction

  rows_t [NUM_IDS-1:0][NUM_SRC-1:0] src_open;
  rows_t [NUM_IDS-1:0] dst_open;
  rows_t [CHECK_DELAY-1:0][NUM_IDS-1:0][NUM_SRC-1:0] src_open_q;
  rows_t [CHECK_DELAY-1:0][NUM_IDS-1:0] dst_open_q;

  always_comb begin
    for (int i = 0; i < NUM_IDS; i++) begin
      dst_open[i] = (live[i] && dst_valid[i]) ?
          row_span(dst_base[i], dst_rows[i]) & rows_below(EXT_W'(dst_lim_o[i])) : '0;
      for (int s = 0; s < NUM_SRC; s++) begin
        src_open[i][s] = (live[i] && src_valid[i][s]) ?
            row_span(src_base[i][s], src_rows[i][s]) & rows_below(EXT_W'(src_lim_o[i][s])) : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int k = 0; k < CHECK_DELAY; k++) begin
        for (int i = 0; i < NUM_IDS; i++) begin
          src_open_q[k][i] <= '0;
          dst_open_q[k][i] <= '0;
        end
      end
    end else begin
      src_open_q[0] <= src_open;
      dst_open_q[0] <= dst_open;
      for (int k = 1; k < CHECK_DELAY; k++) begin
        for (int i = 0; i < NUM_IDS; i++) begin
          src_open_q[k][i] <= live[i] ? src_open_q[k-1][i] : '0;
          dst_open_q[k][i] <= live[i] ? dst_open_q[k-1][i] : '0;
        end
      end
    end
  end

  logic [NUM_IDS-1:0] raw_landed_ok;
  logic [NUM_IDS-1:0] waw_landed_ok;

  always_comb begin
    rows_t unlanded;
    for (int i = 0; i < NUM_IDS; i++) begin
      raw_landed_ok[i] = 1'b1;
      waw_landed_ok[i] = 1'b1;
      for (int j = 0; j < NUM_IDS; j++) begin
        unlanded = (dst_valid[j] && is_older(ID_W'(j), ID_W'(i))) ?
            row_span(dst_base[j], dst_rows[j]) & ~row_span(dst_base[j], landed_cnt[j]) : '0;
        if (live[i] && |(dst_open_q[CHECK_DELAY-1][i] & unlanded)) waw_landed_ok[i] = 1'b0;
        for (int s = 0; s < NUM_SRC; s++) begin
          if (live[i] && |(src_open_q[CHECK_DELAY-1][i][s] & unlanded)) raw_landed_ok[i] = 1'b0;
        end
      end
    end
  end

  for (genvar i = 0; i < NUM_IDS; i++) begin : g_id
    // a source row allowed in cycle c was written by every older writer of it
    // by c + LAND_AFTER_LIMIT
    a_raw_landed :
    assert property (@(posedge clk_i) !rst_ni || raw_landed_ok[i]);

    // and so was a destination row
    a_waw_landed :
    assert property (@(posedge clk_i) !rst_ni || waw_landed_ok[i]);
  end
`endif

`ifdef FORMAL
  // The proof states the same for one consumer, producer, slot and row,
  // chosen freely and held over the run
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
  logic src_open;
  logic dst_open;
  logic [CHECK_DELAY-1:0] src_open_q;
  logic [CHECK_DELAY-1:0] dst_open_q;
  logic row_unlanded;

  assign row = EXT_W'(pick_row);

  always_comb begin
    src_open = live[pick_i] && (32'(pick_s) < NUM_SRC) && src_valid[pick_i][pick_s] &&
        in_range(row, src_base[pick_i][pick_s], src_rows[pick_i][pick_s]) &&
        EXT_W'(src_lim_o[pick_i][pick_s]) > row;
    dst_open = live[pick_i] && dst_valid[pick_i] &&
        in_range(row, dst_base[pick_i], dst_rows[pick_i]) && EXT_W'(dst_lim_o[pick_i]) > row;
    row_unlanded = is_older(pick_j, pick_i) && dst_valid[pick_j] && in_range(
        row, dst_base[pick_j], dst_rows[pick_j]) && row - dst_base[pick_j] >= landed_cnt[pick_j];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      src_open_q <= '0;
      dst_open_q <= '0;
    end else begin
      src_open_q <= {src_open_q[CHECK_DELAY-2:0] & {(CHECK_DELAY - 1) {live[pick_i]}}, src_open};
      dst_open_q <= {dst_open_q[CHECK_DELAY-2:0] & {(CHECK_DELAY - 1) {live[pick_i]}}, dst_open};
    end
  end

  f_raw_landed :
  assert property (@(posedge clk_i) !rst_ni || !(src_open_q[CHECK_DELAY-1] && row_unlanded));
  f_waw_landed :
  assert property (@(posedge clk_i) !rst_ni || !(dst_open_q[CHECK_DELAY-1] && row_unlanded));
`endif

endmodule

bind ev_sb_core ev_sb_early_chk #(
    .NUM_IDS  (NUM_IDS),
    .NUM_SRC  (NUM_SRC),
    .NUM_ROWS (NUM_ROWS),
    .MAX_STEPS(MAX_STEPS),
    .NUM_PROG (NUM_PROG),
    .FIXED_WR (FIXED_WR)
) u_ev_sb_early_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .wr_valid_i(wr_valid_i),
    .wr_id_i   (wr_id_i),
    .wr_count_i(wr_count_i),
    .src_lim_o (src_lim_o),
    .dst_lim_o (dst_lim_o),
    .head      (u_ev_sb_chk.head),
    .live      (u_ev_sb_chk.live),
    .dst_valid (u_ev_sb_chk.dst_valid),
    .dst_base  (u_ev_sb_chk.dst_base),
    .dst_rows  (u_ev_sb_chk.dst_rows),
    .src_valid (u_ev_sb_chk.src_valid),
    .src_base  (u_ev_sb_chk.src_base),
    .src_rows  (u_ev_sb_chk.src_rows)
);
