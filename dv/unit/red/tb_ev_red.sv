// ev_red unit testbench: cases from gen_vectors.py against a VRF model with
// random read and write backpressure and random scoreboard limits
module tb_ev_red;
  import ev_pkg::*;

  localparam int unsigned NUM_CASE_ROWS = 16;
  localparam int unsigned HEAD_FIELDS = 14;
  localparam int unsigned WATCHDOG = 4000;
  localparam int unsigned RUN_CYCLES_MAX = 400000;
  localparam int unsigned ORDER_SLACK = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  ev_red_if queue ();
  ev_sb_if sb ();
  ev_vrf_rd_if rd ();
  ev_vrf_wr_if wr ();
  ev_prog_if prog ();
  ev_done_if done ();
  ev_red_lane_if lanes[NUM_LANES] ();
  logic busy;
  int   lane_busy_pct = 30;

  ev_red dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .instr (queue),
      .sb    (sb),
      .vrf_rd(rd),
      .vrf_wr(wr),
      .prog  (prog),
      .done  (done),
      .lanes (lanes),
      .busy_o(busy)
  );

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    tb_red_lane u_lane (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .busy_pct(lane_busy_pct),
        .red     (lanes[l])
    );
  end

  // Scoreboard limits, the same for every ID and source
  logic [ROW_LIM_W-1:0] src_limit;
  logic [ROW_LIM_W-1:0] dst_limit;

  for (genvar i = 0; i < NUM_IDS; i++) begin : g_lim
    assign sb.src_lim[i] = {NUM_SRC{src_limit}};
    assign sb.dst_lim[i] = dst_limit;
  end

  // Register file model
  logic [ROW_W-1:0] vrf[NUM_ROWS];
  int ready_pct = 70;
  int seed = 1;
  int errors = 0;

  always_ff @(posedge clk) begin
    rd.req_ready <= rst_n && ($urandom_range(99) < ready_pct);
    wr.ready <= rst_n && ($urandom_range(99) < ready_pct);
    rd.resp_valid <= rst_n && rd.req_valid && rd.req_ready;
    if (rd.req_valid && rd.req_ready) rd.resp_data <= vrf[rd.req_row];
  end

  // Expected outcome of the case in flight
  logic [ID_W-1:0] exp_id;
  logic exp_write;
  logic [LANE_W-1:0] exp_result;
  logic [FFLAGS_W-1:0] exp_fflags;
  logic [ROW_IDX_W-1:0] exp_row;
  logic [LANE_BYTES-1:0] exp_be;
  int exp_active;
  logic exp_ordered;
  logic checking;
  int n_rd_prog;
  int n_wr_prog;
  int n_done;
  int n_writes;
  int n_offers;
  int order_overhead = 0;
  int rd_prog_cycle;
  int cycle;
  string case_text;

  task automatic fail(string what);
    errors++;
    if (errors < 20) $display("ERROR %s (%s) at cycle %0d", what, case_text, cycle);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && checking) begin
      if (rd.req_valid && rd.req_ready) begin
        if (ROW_LIM_W'(rd.req_row) >= src_limit)
          fail($sformatf("read of row %0d past the limit", rd.req_row));
        if (n_rd_prog != 0) fail("read after the sources were released");
        if (rd.req_id != exp_id) fail("read with a wrong ID");
      end
      // Ordered sums: from the read progress to the write offer, which no limit holds up
      if (wr.valid && n_offers == 0) begin
        n_offers <= 1;
        if (exp_ordered) begin
          if (cycle - rd_prog_cycle > 5 * exp_active + ORDER_SLACK)
            fail($sformatf(
                 "ordered sum took %0d cycles for %0d elements", cycle - rd_prog_cycle, exp_active
                 ));
          if (cycle - rd_prog_cycle - 5 * exp_active > order_overhead)
            order_overhead <= cycle - rd_prog_cycle - 5 * exp_active;
        end
      end
      if (wr.valid && wr.ready) begin
        n_writes <= n_writes + 1;
        if (!exp_write) fail("write with vl of 0");
        if (wr.row != exp_row) fail($sformatf("write to row %0d", wr.row));
        if (ROW_LIM_W'(wr.row) >= dst_limit) fail("write past the destination limit");
        if (wr.be != ROW_BYTES'(exp_be)) fail($sformatf("byte enables %h", wr.be));
        for (int b = 0; b < LANE_BYTES; b++) begin
          if (exp_be[b] && wr.data[b*8+:8] != exp_result[b*8+:8]) begin
            fail($sformatf("result %h, expected %h", wr.data[LANE_W-1:0], exp_result));
            break;
          end
        end
        if (wr.id != exp_id) fail("write with a wrong ID");
      end
      if (prog.rd_valid) begin
        n_rd_prog <= n_rd_prog + 1;
        rd_prog_cycle <= cycle;
        if (prog.rd_id != exp_id || prog.rd_count != STEP_CNT_W'(1)) fail("read progress");
      end
      if (prog.wr_valid) begin
        n_wr_prog <= n_wr_prog + 1;
        if (prog.wr_id != exp_id || prog.wr_count != STEP_CNT_W'(ROWS_PER_REG))
          fail("write progress");
        if (exp_write && n_writes == 0) fail("destination released before it was written");
      end
      if (done.valid) begin
        n_done <= n_done + 1;
        if (done.id != exp_id || !done.last) fail("done ID");
        if (done.fflags != exp_fflags)
          fail($sformatf("fflags %b, expected %b", done.fflags, exp_fflags));
        if (n_rd_prog != 1) fail("done before the read progress");
      end
    end
  end

  // Whole-run watchdog
  // It bounds every wait of the case driver, also the wait for the queue to take a case,
  // so a unit that stalls ends the run with a failure instead of running on.
  int run_cycles_max = RUN_CYCLES_MAX;

  always @(posedge clk) begin
    if (cycle >= run_cycles_max) begin
      $display("ERROR watchdog: run not finished after %0d cycles (%s)", cycle, case_text);
      $display("FAIL");
      $finish;
    end
  end

  // Handshakes of the instruction queue, counted at the clock edge
  int n_takes = 0;

  always @(posedge clk) if (rst_n && queue.valid && queue.ready) n_takes <= n_takes + 1;

  // Case driver
  logic [ROW_W-1:0] head[HEAD_FIELDS];
  logic [ROW_W-1:0] v0_rows[2];
  logic [ROW_W-1:0] vs1_row;
  logic [ROW_W-1:0] rows[NUM_CASE_ROWS];
  int reset_case = -1;

  task automatic random_limits(output int src_hold, output int dst_hold);
    src_hold  = ($urandom_range(3) == 0) ? $urandom_range(40) : 0;
    dst_hold  = ($urandom_range(3) == 0) ? $urandom_range(60) : 0;
    src_limit = (src_hold != 0) ? ROW_LIM_W'($urandom_range(NUM_ROWS)) : ROW_LIM_W'(NUM_ROWS);
    dst_limit = (dst_hold != 0) ? ROW_LIM_W'($urandom_range(NUM_ROWS)) : ROW_LIM_W'(NUM_ROWS);
  endtask

  initial begin
    string path;
    int fd;
    int count;
    int cases;
    int src_hold;
    int dst_hold;
    int waited;
    int takes_before;
    int reset_at;
    red_instr_t instr;
    logic just_reset;

    if (!$value$plusargs("vectors=%s", path)) path = "vectors.txt";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("ready=%d", ready_pct));
    void'($value$plusargs("lane_busy=%d", lane_busy_pct));
    void'($value$plusargs("reset_case=%d", reset_case));
    void'($value$plusargs("max_cycles=%d", run_cycles_max));
    void'($urandom(seed));
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR cannot open %s", path);
      $finish;
    end

    queue.valid = 1'b0;
    queue.instr = '0;
    src_limit = ROW_LIM_W'(NUM_ROWS);
    dst_limit = ROW_LIM_W'(NUM_ROWS);
    checking = 1'b0;
    cycle = 0;
    for (int r = 0; r < NUM_ROWS; r++) vrf[r] = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    cases = 0;
    just_reset = 1'b0;
    while (!$feof(
        fd
    )) begin
      count = 0;
      for (int f = 0; f < HEAD_FIELDS; f++) count += $fscanf(fd, " %h", head[f]);
      if (count != HEAD_FIELDS) break;
      count = 0;
      for (int k = 0; k < 2; k++) count += $fscanf(fd, " %h", v0_rows[k]);
      count += $fscanf(fd, " %h", vs1_row);
      for (int k = 0; k < NUM_CASE_ROWS; k++) count += $fscanf(fd, " %h", rows[k]);
      if (count != 3 + NUM_CASE_ROWS) begin
        $display("ERROR unparsed case line %0d", cases);
        errors++;
        break;
      end

      // Registers: the group, then vs1 and v0, which hold the same data where they overlap
      instr = '0;
      instr.id = ID_W'(cases);
      instr.op = red_op_e'(head[0][5:0]);
      instr.widen = head[1][0];
      instr.sew = vsew_e'(head[2][2:0]);
      instr.vlmul = vlmul_e'(head[3][2:0]);
      instr.vm = head[4][0];
      instr.vl = VL_W'(head[5]);
      instr.frm = head[6][2:0];
      instr.vd = REG_IDX_W'(head[7]);
      instr.vs1 = REG_IDX_W'(head[8]);
      instr.vs2 = REG_IDX_W'(head[9]);
      for (int k = 0; k < NUM_CASE_ROWS; k++) begin
        if (2 * int'(instr.vs2) + k < NUM_ROWS) vrf[2*instr.vs2+k] = rows[k];
      end
      vrf[2*instr.vs1] = vs1_row;
      vrf[0] = v0_rows[0];
      vrf[1] = v0_rows[1];

      exp_id = instr.id;
      exp_write = head[10][0];
      exp_result = head[11][LANE_W-1:0];
      exp_fflags = head[12][FFLAGS_W-1:0];
      exp_active = int'(head[13]);
      exp_row = {instr.vd, 1'b0};
      exp_be = LANE_BYTES'((1 << (1 << (instr.sew + 3'(instr.widen)))) - 1);
      exp_ordered = instr.op == RED_FOSUM;
      case_text = $sformatf(
          "case %0d op %0d widen %0d sew %0d lmul %0d vm %0d vl %0d frm %0d",
          cases,
          instr.op,
          instr.widen,
          instr.sew,
          instr.vlmul,
          instr.vm,
          instr.vl,
          instr.frm
      );
      n_rd_prog = 0;
      n_wr_prog = 0;
      n_done = 0;
      n_writes = 0;
      n_offers = 0;
      random_limits(src_hold, dst_hold);
      if (exp_ordered) begin
        dst_hold  = 0;
        dst_limit = ROW_LIM_W'(NUM_ROWS);
      end
      checking = 1'b1;

      // Stimulus changes at the falling edge, away from the sampling edge
      if (!just_reset) @(negedge clk);
      just_reset   = 1'b0;
      takes_before = n_takes;
      queue.valid  = 1'b1;
      queue.instr  = instr;
      while (n_takes == takes_before) @(negedge clk);
      queue.valid = 1'b0;

      // The reset lands on the first instruction from reset_case on that is still running
      reset_at = (reset_case >= 0 && cases >= reset_case) ? $urandom_range(2, 8) : -1;
      waited = 0;
      while (n_done == 0 && waited < WATCHDOG) begin
        @(negedge clk);
        waited++;
        if (waited == src_hold) src_limit = ROW_LIM_W'(NUM_ROWS);
        if (waited == dst_hold) dst_limit = ROW_LIM_W'(NUM_ROWS);
        if (waited == reset_at) break;
      end

      if (waited == reset_at) begin
        // Reset in mid-instruction; the next case is offered in the first cycle after it
        checking = 1'b0;
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        src_limit = ROW_LIM_W'(NUM_ROWS);
        dst_limit = ROW_LIM_W'(NUM_ROWS);
        just_reset = 1'b1;
        reset_case = -1;
        $display("reset during %s", case_text);
      end else begin
        if (waited >= WATCHDOG) fail("watchdog: no done");
        src_limit = ROW_LIM_W'(NUM_ROWS);
        dst_limit = ROW_LIM_W'(NUM_ROWS);
        @(negedge clk);
        checking = 1'b0;
        if (n_done != 1) fail("done count");
        if (n_rd_prog != 1) fail("read progress count");
        if (n_wr_prog != 1) fail("write progress count");
        if (n_writes != (exp_write ? 1 : 0)) fail($sformatf("%0d writes", n_writes));
      end
      cases++;

      // A case that never finished leaves the unit busy, so no later case would be taken and
      // the run would only end at the whole-run limit
      if (waited >= WATCHDOG) break;
    end
    $fclose(fd);

    if (cases == 0) begin
      $display("ERROR no cases read");
      errors++;
    end
    $display("ordered sums: at most 5 cycles per active element plus %0d", order_overhead);
    $display("%0d cases, %0d errors in %0d cycles", cases, errors, cycle);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
