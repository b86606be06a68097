// Unit testbench of ev_sb with model units that move only as the limits allow
module ev_sb_tb #(
    // The lane unit writes every step a fixed time after its read report, and
    // ev_sb counts its rows from those reports
    parameter bit FMA_FIXED_WR = 1'b0
);
  import ev_pkg::*;

  localparam int unsigned NUM_INSTR = 4000;
  localparam int unsigned STALL_LIMIT = 300;
  localparam int unsigned NUM_UNITS = 3;
  localparam int unsigned UNIT_LANE = 0;
  localparam int unsigned UNIT_LD = 1;
  localparam int unsigned UNIT_ST = 2;

  logic clk;
  logic rst_n;

  ev_sb_if sb ();
  ev_prog_if lane_prog ();
  ev_prog_if ld_prog ();
  ev_prog_if st_prog ();

  // Ports this testbench does not drive
  ev_prog_if quiet_prog[5] ();

  for (genvar u = 0; u < 5; u++) begin : g_quiet
    assign quiet_prog[u].rd_valid = 1'b0;
    assign quiet_prog[u].rd_id = '0;
    assign quiet_prog[u].rd_count = '0;
    assign quiet_prog[u].wr_valid = 1'b0;
    assign quiet_prog[u].wr_id = '0;
    assign quiet_prog[u].wr_count = '0;
  end

  ev_sb #(
      .FMA_FIXED_WR(FMA_FIXED_WR)
  ) dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .sb       (sb),
      .fma_prog (lane_prog),
      .ialu_prog(quiet_prog[0]),
      .cvt_prog (quiet_prog[1]),
      .fdiv_prog(quiet_prog[2]),
      .ld_prog  (ld_prog),
      .st_prog  (st_prog),
      .perm_prog(quiet_prog[3]),
      .red_prog (quiet_prog[4])
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Model of every in-flight instruction
  typedef struct {
    bit        live;
    int        unit;
    sb_entry_t entry;
    int        rd_done;
    int        wr_done;
    int        wr_told;
    int        seq;
    int        alloc_cycle;
  } instr_t;

  instr_t instr[NUM_IDS];

  // Loop bounds as variables keep Verilator from unrolling the model loops,
  // which would make the testbench slow to compile
  int num_ids = NUM_IDS;
  int num_src = NUM_SRC;
  int head;
  int tail;
  int num_live;
  int issued;
  int retired;
  int errors;
  int cycle;
  int last_progress;
  int seq_count;

  // With FMA_FIXED_WR the units take the limits as late as the fastest
  // consumers of ev_top do. A model unit already acts one cycle after the
  // limit it sees, so a reader uses src_lim from two cycles before that (its
  // bank read three cycles after the limit) and a writer dst_lim from one
  // cycle before (its write two cycles after the limit).
  localparam int unsigned SRC_LAG = FMA_FIXED_WR ? 2 : 0;
  localparam int unsigned DST_LAG = FMA_FIXED_WR ? 1 : 0;
  localparam int unsigned LIM_DEPTH = 3;

  logic [LIM_DEPTH-1:0][NUM_IDS-1:0][NUM_SRC-1:0][ROW_LIM_W-1:0] src_lim_seen;
  logic [LIM_DEPTH-1:0][NUM_IDS-1:0][ROW_LIM_W-1:0] dst_lim_seen;

  // The lane's row of a step is written this many cycles after the step's
  // read report and reported written one cycle later
  localparam int unsigned FIXED_LAND = 6;
  localparam int unsigned FIXED_REPORT = 7;

  typedef struct {
    int id;
    int count;
    int land_cycle;
    int report_cycle;
  } fixed_wr_t;

  fixed_wr_t fixed_wr[$];

  // Cycle at which each row was last written, for the chaining distance
  int row_written_at[NUM_ROWS];
  int chain_min;

  function automatic bit is_older(int j, int i);
    return instr[j].live && instr[i].live && (instr[j].seq < instr[i].seq);
  endfunction

  function automatic bit in_range(sb_opnd_t opnd, int row);
    return opnd.valid && row >= int'(opnd.base) && row < int'(opnd.base) + int'(opnd.rows);
  endfunction

  // Has step-based reader j read row r of its source s
  function automatic bit has_read(int j, int s, int row);
    sb_opnd_t opnd;
    int offset;
    int steps;
    int done;
    opnd   = instr[j].entry.src[s];
    offset = row - int'(opnd.base);
    steps  = int'(instr[j].entry.steps);
    done   = instr[j].rd_done;
    case (opnd.rate)
      RATE_SAME: return offset >= steps || offset < done;
      RATE_HALF:
      return (2 * offset >= steps || 2 * offset < done) &&
          (2 * offset + 1 >= steps || 2 * offset + 1 < done);
      RATE_DOUBLE: return offset / 2 >= steps || offset / 2 < done;
      default: return 1'b0;
    endcase
  endfunction

  // Rows source s reads at step k
  function automatic void step_rows(int i, int s, int k, output int first, output int last);
    sb_opnd_t opnd;
    opnd = instr[i].entry.src[s];
    case (opnd.rate)
      RATE_SAME: begin
        first = int'(opnd.base) + k;
        last  = first;
      end
      RATE_HALF: begin
        first = int'(opnd.base) + k / 2;
        last  = first;
      end
      RATE_DOUBLE: begin
        first = int'(opnd.base) + 2 * k;
        last  = first + 1;
      end
      default: begin
        first = int'(opnd.base);
        last  = int'(opnd.base) + int'(opnd.rows) - 1;
      end
    endcase
    if (last > int'(opnd.base) + int'(opnd.rows) - 1) last = int'(opnd.base) + int'(opnd.rows) - 1;
  endfunction

  // Limits as the unit of instruction i sees them. A copy from before the
  // instruction's registration belongs to an earlier use of the ID and reads
  // zero, as the limit copies of ev_top do after a release.
  function automatic int src_limit(int i, int s);
    if (cycle - int'(SRC_LAG) <= instr[i].alloc_cycle) return 0;
    return int'(src_lim_seen[SRC_LAG][i][s]);
  endfunction

  function automatic int dst_limit(int i);
    if (cycle - int'(DST_LAG) <= instr[i].alloc_cycle) return 0;
    return int'(dst_lim_seen[DST_LAG][i]);
  endfunction

  // Read step rd_done of instruction i if the limits allow it
  function automatic bit can_read(int i);
    int first;
    int last;
    if (instr[i].rd_done >= int'(instr[i].entry.steps)) return 1'b0;
    for (int s = 0; s < num_src; s++) begin
      if (!instr[i].entry.src[s].valid) continue;
      if (instr[i].entry.src[s].rate == RATE_WHOLE && instr[i].rd_done > 0) continue;
      step_rows(i, s, instr[i].rd_done, first, last);
      if (last >= src_limit(i, s)) return 1'b0;
    end
    // the lane's write follows its read without a stall
    if (FMA_FIXED_WR && instr[i].unit == UNIT_LANE && instr[i].entry.dst.valid) begin
      if (int'(instr[i].entry.dst.base) + instr[i].rd_done >= dst_limit(i)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit can_write(int i);
    int row;
    if (FMA_FIXED_WR && instr[i].unit == UNIT_LANE) return 1'b0;
    if (!instr[i].entry.dst.valid) return 1'b0;
    if (instr[i].wr_done >= int'(instr[i].entry.dst.rows)) return 1'b0;
    if (instr[i].wr_done >= instr[i].rd_done) return 1'b0;
    row = int'(instr[i].entry.dst.base) + instr[i].wr_done;
    return row < dst_limit(i);
  endfunction

  task automatic check_read(int i);
    int first;
    int last;
    for (int s = 0; s < num_src; s++) begin
      if (!instr[i].entry.src[s].valid) continue;
      if (instr[i].entry.src[s].rate == RATE_WHOLE && instr[i].rd_done > 0) continue;
      step_rows(i, s, instr[i].rd_done, first, last);
      for (int row = first; row <= last; row++) begin
        for (int j = 0; j < num_ids; j++) begin
          if (is_older(
                  j, i
              ) && in_range(
                  instr[j].entry.dst, row
              ) && row - int'(instr[j].entry.dst.base) >= instr[j].wr_done) begin
            $display("ERROR cycle %0d: RAW id %0d reads row %0d before id %0d wrote it", cycle, i,
                     row, j);
            errors++;
          end
        end
        if (row_written_at[row] >= 0 && cycle - row_written_at[row] < chain_min) begin
          chain_min = cycle - row_written_at[row];
        end
      end
    end
  endtask

  task automatic check_write(int i);
    int row;
    row = int'(instr[i].entry.dst.base) + instr[i].wr_done;
    for (int j = 0; j < num_ids; j++) begin
      if (!is_older(j, i)) continue;
      if (in_range(
              instr[j].entry.dst, row
          ) && row - int'(instr[j].entry.dst.base) >= instr[j].wr_done) begin
        $display("ERROR cycle %0d: WAW id %0d writes row %0d before id %0d", cycle, i, row, j);
        errors++;
      end
      for (int s = 0; s < num_src; s++) begin
        if (in_range(instr[j].entry.src[s], row) && !has_read(j, s, row)) begin
          $display("ERROR cycle %0d: WAR id %0d writes row %0d before id %0d read it", cycle, i,
                   row, j);
          errors++;
        end
      end
    end
  endtask

  // Random instruction shapes as the sequencer registers them
  function automatic sb_opnd_t opnd(int base, int rows, sb_rate_e rate);
    sb_opnd_t o;
    o.valid = 1'b1;
    o.base  = ROW_IDX_W'(base);
    o.rows  = ROW_LIM_W'(rows);
    o.rate  = rate;
    return o;
  endfunction

  function automatic int pick_group(int rows, int span);
    return ($urandom_range(0, span / rows - 1)) * rows;
  endfunction

  task automatic make_instr(output sb_entry_t entry, output int unit);
    int rows;
    int span;
    int kind;
    entry = '0;
    rows  = 2 << $urandom_range(0, 3);
    span  = ($urandom_range(0, 3) == 0) ? 64 : 32;
    kind  = $urandom_range(0, 9);
    if (kind <= 1) begin
      unit = UNIT_LD;
      entry.dst = opnd(pick_group(rows, span), rows, RATE_SAME);
      entry.steps = STEP_CNT_W'(rows);
    end else if (kind == 2) begin
      unit = UNIT_ST;
      entry.src[SRC_VD] = opnd(pick_group(rows, span), rows, RATE_SAME);
      entry.steps = STEP_CNT_W'(rows);
    end else if (kind == 3 && rows > 2) begin
      // widening: narrow sources at half rate
      unit = UNIT_LANE;
      entry.dst = opnd(pick_group(rows, span), rows, RATE_SAME);
      entry.src[SRC_VS1] = opnd(pick_group(rows / 2, span), rows / 2, RATE_HALF);
      entry.src[SRC_VS2] = opnd(pick_group(rows / 2, span), rows / 2, RATE_HALF);
      entry.steps = STEP_CNT_W'(rows);
    end else if (kind == 4 && rows < 16) begin
      // narrowing: wide source at double rate
      unit = UNIT_LANE;
      entry.dst = opnd(pick_group(rows, span), rows, RATE_SAME);
      entry.src[SRC_VS2] = opnd(pick_group(rows * 2, span), rows * 2, RATE_DOUBLE);
      entry.steps = STEP_CNT_W'(rows);
    end else begin
      unit = UNIT_LANE;
      entry.dst = opnd(pick_group(rows, span), rows, RATE_SAME);
      entry.src[SRC_VS1] = opnd(pick_group(rows, span), rows, RATE_SAME);
      if ($urandom_range(0, 1)) entry.src[SRC_VS2] = opnd(pick_group(rows, span), rows, RATE_SAME);
      if ($urandom_range(0, 3) == 0) entry.src[SRC_VD] = entry.dst;
      entry.steps = STEP_CNT_W'(rows);
    end
    // masked forms read v0 whole
    if ($urandom_range(0, 4) == 0) entry.src[SRC_V0] = opnd(0, ROWS_PER_REG, RATE_WHOLE);
  endtask

  // Stimulus, one decision per clock
  task automatic drive_idle();
    sb.alloc_valid <= 1'b0;
    sb.alloc_id <= '0;
    sb.alloc_entry <= '0;
    sb.free_valid <= 1'b0;
    sb.free_id <= '0;
    lane_prog.rd_valid <= 1'b0;
    lane_prog.wr_valid <= 1'b0;
    ld_prog.rd_valid <= 1'b0;
    ld_prog.wr_valid <= 1'b0;
    st_prog.rd_valid <= 1'b0;
    st_prog.wr_valid <= 1'b0;
    lane_prog.rd_id <= '0;
    lane_prog.wr_id <= '0;
    ld_prog.rd_id <= '0;
    ld_prog.wr_id <= '0;
    st_prog.rd_id <= '0;
    st_prog.wr_id <= '0;
    lane_prog.rd_count <= '0;
    lane_prog.wr_count <= '0;
    ld_prog.rd_count <= '0;
    ld_prog.wr_count <= '0;
    st_prog.rd_count <= '0;
    st_prog.wr_count <= '0;
  endtask

  task automatic report(int unit, bit wr, int id, int count);
    case (unit)
      UNIT_LANE:
      if (wr) begin
        lane_prog.wr_valid <= 1'b1;
        lane_prog.wr_id <= ID_W'(id);
        lane_prog.wr_count <= STEP_CNT_W'(count);
      end else begin
        lane_prog.rd_valid <= 1'b1;
        lane_prog.rd_id <= ID_W'(id);
        lane_prog.rd_count <= STEP_CNT_W'(count);
      end
      UNIT_LD:
      if (wr) begin
        ld_prog.wr_valid <= 1'b1;
        ld_prog.wr_id <= ID_W'(id);
        ld_prog.wr_count <= STEP_CNT_W'(count);
      end else begin
        ld_prog.rd_valid <= 1'b1;
        ld_prog.rd_id <= ID_W'(id);
        ld_prog.rd_count <= STEP_CNT_W'(count);
      end
      default:
      if (wr) begin
        st_prog.wr_valid <= 1'b1;
        st_prog.wr_id <= ID_W'(id);
        st_prog.wr_count <= STEP_CNT_W'(count);
      end else begin
        st_prog.rd_valid <= 1'b1;
        st_prog.rd_id <= ID_W'(id);
        st_prog.rd_count <= STEP_CNT_W'(count);
      end
    endcase
  endtask

  task automatic step(int alloc_pct, int prog_pct);
    int order[NUM_IDS];
    bit rd_used[NUM_UNITS];
    bit wr_used[NUM_UNITS];
    bit freeing;
    int i;
    drive_idle();
    rd_used = '{default: 1'b0};
    wr_used = '{default: 1'b0};

    // lane writes that follow their reads
    foreach (fixed_wr[k]) begin
      if (fixed_wr[k].land_cycle == cycle) begin
        i = fixed_wr[k].id;
        check_write(i);
        row_written_at[int'(instr[i].entry.dst.base)+instr[i].wr_done] = cycle;
        instr[i].wr_done++;
        last_progress = cycle;
      end
    end
    if (fixed_wr.size() > 0 && fixed_wr[0].report_cycle == cycle) begin
      report(UNIT_LANE, 1'b1, fixed_wr[0].id, fixed_wr[0].count);
      instr[fixed_wr[0].id].wr_told = fixed_wr[0].count;
      last_progress = cycle;
      void'(fixed_wr.pop_front());
    end

    // progress: each unit port moves at most one ID per cycle, oldest first
    for (int k = 0; k < NUM_IDS; k++) order[k] = (head + k) % NUM_IDS;
    for (int k = 0; k < num_ids; k++) begin
      i = order[k];
      if (!instr[i].live || instr[i].seq < 0) continue;
      if (!rd_used[instr[i].unit] && can_read(i) && $urandom_range(0, 99) < prog_pct) begin
        check_read(i);
        instr[i].rd_done++;
        rd_used[instr[i].unit] = 1'b1;
        report(instr[i].unit, 1'b0, i, instr[i].rd_done);
        if (FMA_FIXED_WR && instr[i].unit == UNIT_LANE) begin
          fixed_wr.push_back('{i, instr[i].rd_done, cycle + FIXED_LAND, cycle + FIXED_REPORT});
        end
        last_progress = cycle;
      end
      if (!wr_used[instr[i].unit] && can_write(i) && $urandom_range(0, 99) < prog_pct) begin
        check_write(i);
        row_written_at[int'(instr[i].entry.dst.base)+instr[i].wr_done] = cycle;
        instr[i].wr_done++;
        instr[i].wr_told = instr[i].wr_done;
        wr_used[instr[i].unit] = 1'b1;
        report(instr[i].unit, 1'b1, i, instr[i].wr_done);
        last_progress = cycle;
      end
    end

    // release of the oldest once it has finished
    freeing = 1'b0;
    if (num_live > 0 && instr[head].rd_done == int'(instr[head].entry.steps) &&
        (!instr[head].entry.dst.valid || instr[head].wr_told == int'(instr[head].entry.dst.rows)) &&
        $urandom_range(
            0, 3
        ) != 0) begin
      sb.free_valid <= 1'b1;
      sb.free_id <= ID_W'(head);
      instr[head].live = 1'b0;
      head = (head + 1) % NUM_IDS;
      num_live--;
      retired++;
      freeing = 1'b1;
      last_progress = cycle;
    end

    // registration in circular order
    if (issued < NUM_INSTR && !instr[tail].live && !(freeing && (head + NUM_IDS - 1) % NUM_IDS == tail)
        && $urandom_range(
            0, 99
        ) < alloc_pct) begin
      sb_entry_t entry;
      int unit;
      make_instr(entry, unit);
      sb.alloc_valid <= 1'b1;
      sb.alloc_id <= ID_W'(tail);
      sb.alloc_entry <= entry;
      instr[tail].live = 1'b1;
      instr[tail].unit = unit;
      instr[tail].entry = entry;
      instr[tail].rd_done = 0;
      instr[tail].wr_done = 0;
      instr[tail].wr_told = 0;
      instr[tail].seq = seq_count++;
      instr[tail].alloc_cycle = cycle;
      tail = (tail + 1) % NUM_IDS;
      num_live++;
      issued++;
      last_progress = cycle;
    end
  endtask

  // One clock of stimulus; step is expanded here only, which keeps the model
  // from being compiled once per caller
  task automatic tick(int alloc_pct, int prog_pct);
    @(posedge clk);
    cycle++;
    take_limits();
    step(alloc_pct, prog_pct);
  endtask

  task automatic take_limits();
    for (int k = LIM_DEPTH - 1; k > 0; k--) begin
      src_lim_seen[k] = src_lim_seen[k-1];
      dst_lim_seen[k] = dst_lim_seen[k-1];
    end
    for (int i = 0; i < NUM_IDS; i++) begin
      src_lim_seen[0][i] = sb.src_lim[i];
      dst_lim_seen[0][i] = sb.dst_lim[i];
    end
  endtask

  // Directed chain: a load, an add reading it and a store of the sum, all at
  // full speed. In hardware a row can be read three cycles after its write;
  // the model units act on the limits seen at a clock edge and report in the
  // cycle after, which adds one. With FMA_FIXED_WR the store reads the lane's
  // rows two cycles after their write.
  localparam int unsigned CHAIN_CYCLES = FMA_FIXED_WR ? 2 : 4;

  task automatic chain_test();
    sb_entry_t entry;
    entry = '0;
    entry.dst = opnd(16, 16, RATE_SAME);
    entry.steps = 16;
    instr_alloc(entry, UNIT_LD);
    entry = '0;
    entry.dst = opnd(32, 16, RATE_SAME);
    entry.src[SRC_VS2] = opnd(16, 16, RATE_SAME);
    entry.steps = 16;
    instr_alloc(entry, UNIT_LANE);
    entry = '0;
    entry.src[SRC_VD] = opnd(32, 16, RATE_SAME);
    entry.steps = 16;
    instr_alloc(entry, UNIT_ST);
    chain_min = 1000;
    while (num_live > 0 && cycle - last_progress < STALL_LIMIT) begin
      tick(0, 100);
    end
    if (chain_min != CHAIN_CYCLES) begin
      $display("ERROR chain: consumer read a row %0d cycles after its write, expected %0d",
               chain_min, CHAIN_CYCLES);
      errors++;
    end
  endtask

  task automatic instr_alloc(sb_entry_t entry, int unit);
    @(posedge clk);
    cycle++;
    take_limits();
    drive_idle();
    sb.alloc_valid <= 1'b1;
    sb.alloc_id <= ID_W'(tail);
    sb.alloc_entry <= entry;
    instr[tail].live = 1'b1;
    instr[tail].unit = unit;
    instr[tail].entry = entry;
    instr[tail].rd_done = 0;
    instr[tail].wr_done = 0;
    instr[tail].wr_told = 0;
    instr[tail].seq = seq_count++;
    instr[tail].alloc_cycle = cycle;
    tail = (tail + 1) % NUM_IDS;
    num_live++;
    last_progress = cycle;
  endtask

  task automatic model_reset();
    for (int k = 0; k < NUM_IDS; k++) begin
      instr[k].live = 1'b0;
      instr[k].seq  = -1;
    end
    for (int r = 0; r < NUM_ROWS; r++) row_written_at[r] = -1;
    fixed_wr.delete();
    src_lim_seen = '0;
    dst_lim_seen = '0;
    head = 0;
    tail = 0;
    num_live = 0;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model_reset();
    issued = 0;
    retired = 0;
    errors = 0;
    cycle = 0;
    seq_count = 0;
    last_progress = 0;
    rst_n = 1'b0;
    drive_idle();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    chain_test();

    $display("ev_sb_tb: chain distance %0d cycles", chain_min);

    // random traffic, a reset in the middle of it, and more traffic from the
    // first cycle after the reset
    while (issued < NUM_INSTR / 2 && cycle - last_progress < STALL_LIMIT) begin
      tick(60, 70);
    end
    @(posedge clk);
    cycle++;
    drive_idle();
    rst_n <= 1'b0;
    repeat (2) begin
      @(posedge clk);
      cycle++;
    end
    model_reset();
    rst_n <= 1'b1;
    last_progress = cycle;
    while ((issued < NUM_INSTR || num_live > 0) && cycle - last_progress < STALL_LIMIT) begin
      tick(60, 70);
    end
    @(posedge clk);
    drive_idle();
    repeat (3) @(posedge clk);

    if (num_live > 0 || issued < NUM_INSTR) begin
      $display("ERROR: stalled with %0d live, %0d of %0d issued", num_live, issued, NUM_INSTR);
      errors++;
    end
    $display("ev_sb_tb: %0d instructions retired in %0d cycles", retired, cycle);
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
