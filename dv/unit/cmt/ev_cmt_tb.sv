// Unit testbench of ev_cmt with a model of responses, retirement and flags
module ev_cmt_tb;
  import ev_pkg::*;

  localparam int unsigned NUM_RECORDS = 6000;
  localparam int unsigned STALL_LIMIT = 500;

  logic clk;
  logic rst_n;
  logic seq_idle;
  logic resp_valid;
  logic resp_ready;
  logic [RESP_KIND_W-1:0] resp_kind;
  logic [XLEN-1:0] resp_value;
  logic [CAUSE_W-1:0] resp_cause;
  logic [VSTART_W-1:0] resp_elem;
  logic [VADDR_W-1:0] resp_tval;
  logic fflags_valid;
  logic [FFLAGS_W-1:0] fflags;
  logic vxsat_valid;
  logic drained;
  logic mem_busy;
  logic cmt_drained;
  logic cmt_mem_busy;

  ev_resp_if resp_in ();
  ev_ans_if ans ();
  ev_sb_if sb ();
  ev_done_if lane_done ();
  ev_done_if ld_done ();
  ev_done_if st_done ();
  ev_val_if val ();

  assign val.valid = 1'b0;
  assign val.value = '0;

  // Ports this testbench does not drive
  ev_done_if quiet_done[5] ();

  for (genvar u = 0; u < 5; u++) begin : g_quiet
    assign quiet_done[u].valid = 1'b0;
    assign quiet_done[u].id = '0;
    assign quiet_done[u].last = 1'b0;
    assign quiet_done[u].fflags = '0;
    assign quiet_done[u].vxsat = 1'b0;
  end

  ev_cmt dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .resp_in       (resp_in),
      .ans           (ans),
      .val           (val),
      .sb            (sb),
      .fma_done      (lane_done),
      .ialu_done     (quiet_done[0]),
      .cvt_done      (quiet_done[1]),
      .fdiv_done     (quiet_done[2]),
      .ld_done       (ld_done),
      .st_done       (st_done),
      .perm_done     (quiet_done[3]),
      .red_done      (quiet_done[4]),
      .resp_valid_o  (resp_valid),
      .resp_ready_i  (resp_ready),
      .resp_kind_o   (resp_kind),
      .resp_value_o  (resp_value),
      .resp_cause_o  (resp_cause),
      .resp_elem_o   (resp_elem),
      .resp_tval_o   (resp_tval),
      .fflags_valid_o(fflags_valid),
      .fflags_o      (fflags),
      .vxsat_valid_o (vxsat_valid),
      .drained_o     (cmt_drained),
      .mem_busy_o    (cmt_mem_busy)
  );

  // The gates of ev_top behind the two status outputs, with no write pipe here
  assign mem_busy = cmt_mem_busy || (resp_in.valid && resp_in.ready && resp_in.entry.mem);
  assign drained  = cmt_drained && seq_idle && !mem_busy;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Model state
  resp_entry_t expect_q[$];
  int pending_pos;
  int ans_delay;
  mem_ans_t pending_ans;

  typedef struct {
    bit live;
    bit last_sent;
    int unit;
    int uops_left;
    logic [FFLAGS_W-1:0] fflags;
    bit vxsat;
  } id_t;

  id_t ids[NUM_IDS];
  int oldest;
  int next_id;
  int num_live;
  int mem_to_dispatch[$];
  int plain_to_dispatch;
  int mem_open;
  int expect_free_id[$];
  int expect_fflags[$];
  int expect_vxsat[$];
  int retire_wait;

  int pushed;
  int responded;
  int retired;
  int errors;
  int cycle;
  int last_activity;
  int answered_pos;
  int just_alloc;
  bit ans_head_same_cycle_seen;
  int answered_at_entry;

  function automatic resp_entry_t random_record(bit is_mem);
    resp_entry_t entry;
    entry = '0;
    entry.value = {$urandom, $urandom};
    entry.cause = CAUSE_W'($urandom);
    entry.elem = VSTART_W'($urandom);
    entry.tval = {$urandom, $urandom};
    entry.mem = is_mem;
    case ($urandom_range(
        0, 2
    ))
      0: entry.kind = RESP_ACCEPT;
      1: entry.kind = RESP_VALUE;
      default: entry.kind = RESP_ILLEGAL;
    endcase
    if (is_mem) entry.kind = RESP_NOFAULT;
    return entry;
  endfunction

  function automatic mem_ans_t random_answer();
    mem_ans_t answer;
    answer.vaddr = {$urandom, $urandom};
    answer.elem  = VSTART_W'($urandom);
    answer.cause = CAUSE_W'($urandom);
    case ($urandom_range(
        0, 3
    ))
      0: answer.kind = RESP_FAULT;
      1: answer.kind = RESP_TRIM;
      default: answer.kind = RESP_NOFAULT;
    endcase
    return answer;
  endfunction

  function automatic resp_entry_t apply_answer(resp_entry_t entry, mem_ans_t answer);
    entry.kind  = answer.kind;
    entry.cause = answer.cause;
    entry.elem  = answer.elem;
    entry.tval  = answer.vaddr;
    entry.value = XLEN'(answer.elem);
    entry.mem   = 1'b0;
    return entry;
  endfunction

  task automatic drive_idle();
    resp_in.valid <= 1'b0;
    resp_in.entry <= '0;
    ans.valid <= 1'b0;
    ans.ans <= '0;
    sb.alloc_valid <= 1'b0;
    sb.alloc_id <= '0;
    sb.alloc_entry <= '0;
    lane_done.valid <= 1'b0;
    ld_done.valid <= 1'b0;
    st_done.valid <= 1'b0;
    lane_done.id <= '0;
    ld_done.id <= '0;
    st_done.id <= '0;
    lane_done.last <= 1'b0;
    ld_done.last <= 1'b0;
    st_done.last <= 1'b0;
    lane_done.fflags <= '0;
    ld_done.fflags <= '0;
    st_done.fflags <= '0;
    lane_done.vxsat <= 1'b0;
    ld_done.vxsat <= 1'b0;
    st_done.vxsat <= 1'b0;
  endtask

  task automatic model_reset();
    expect_q.delete();
    mem_to_dispatch.delete();
    expect_free_id.delete();
    expect_fflags.delete();
    expect_vxsat.delete();
    for (int k = 0; k < NUM_IDS; k++) ids[k].live = 1'b0;
    pending_pos = -1;
    oldest = 0;
    next_id = 0;
    num_live = 0;
    plain_to_dispatch = 0;
    mem_open = 0;
    retire_wait = 0;
    offer_valid = 1'b0;
    mem_outstanding = 0;
    mem_last_driven = 0;
    mem_last_taken = 0;
  endtask

  // Checks on the outputs as they stand before this edge
  task automatic check_outputs();
    if (resp_valid && resp_ready) begin
      if (expect_q.size() == 0) begin
        $display("ERROR cycle %0d: response with no record", cycle);
        errors++;
      end else if (pending_pos == 0 && !ans.valid) begin
        $display("ERROR cycle %0d: response for a record still waiting for its answer", cycle);
        errors++;
      end else begin
        resp_entry_t want;
        want = expect_q[0];
        if (ans.valid && answered_pos == 0) ans_head_same_cycle_seen = 1'b1;
        if (resp_kind != want.kind || resp_value != want.value || resp_cause != want.cause ||
            resp_elem != want.elem || resp_tval != want.tval) begin
          $display("ERROR cycle %0d: response kind %0d value %h, expected kind %0d value %h",
                   cycle, resp_kind, resp_value, want.kind, want.value);
          errors++;
        end
        void'(expect_q.pop_front());
        if (pending_pos >= 0) pending_pos--;
        responded++;
        last_activity = cycle;
      end
    end

    if (sb.free_valid) begin
      if (expect_free_id.size() == 0 || int'(sb.free_id) != expect_free_id[0]) begin
        $display("ERROR cycle %0d: free of id %0d not expected", cycle, sb.free_id);
        errors++;
      end else begin
        void'(expect_free_id.pop_front());
      end
    end

  endtask

  // Flag update of a release, which may be empty
  task automatic check_flags();
    if (fflags_valid || vxsat_valid) begin
      if (expect_fflags.size() == 0) begin
        $display("ERROR cycle %0d: flag update with no retirement", cycle);
        errors++;
      end else begin
        if (fflags_valid != (expect_fflags[0] != 0) ||
            (fflags_valid && int'(fflags) != expect_fflags[0]) ||
            vxsat_valid != expect_vxsat[0][0]) begin
          $display("ERROR cycle %0d: flags %b/%0b, expected %b/%0b", cycle, fflags, vxsat_valid,
                   expect_fflags[0][FFLAGS_W-1:0], expect_vxsat[0][0]);
          errors++;
        end
        void'(expect_fflags.pop_front());
        void'(expect_vxsat.pop_front());
      end
    end
  endtask

  // The release and its flag update leave in the same cycle
  task automatic check_retire_flags(bit retiring, int id);
    if (retiring) begin
      expect_fflags.push_back(int'(ids[id].fflags));
      expect_vxsat.push_back(int'(ids[id].vxsat));
      retire_wait++;
    end
    check_flags();
    if (retire_wait > 0) begin
      if (expect_fflags.size() > 0 && !(fflags_valid || vxsat_valid)) begin
        if (expect_fflags[0] != 0 || expect_vxsat[0] != 0) begin
          $display("ERROR cycle %0d: missing flag update", cycle);
          errors++;
        end
        void'(expect_fflags.pop_front());
        void'(expect_vxsat.pop_front());
      end
      retire_wait--;
    end
  endtask

  // A record offered to entry stays offered until it is taken
  bit offer_valid;
  resp_entry_t offer_entry;

  // Memory instructions the DUT should count as busy, last dones of memory
  // instructions driven in the cycle that just ended, and those of the cycle
  // before, which the DUT has registered by now
  int mem_outstanding;
  int mem_last_driven;
  int mem_last_taken;

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    pushed = 0;
    responded = 0;
    retired = 0;
    answered_pos = -1;
    ans_head_same_cycle_seen = 1'b0;
    answered_at_entry = 0;
    model_reset();
    drive_idle();
    rst_n = 1'b0;
    seq_idle = 1'b1;
    resp_ready = 1'b0;
    repeat (3) @(posedge clk);
    if (resp_valid || resp_in.ready || sb.free_valid || fflags_valid || vxsat_valid) begin
      $display("ERROR: valid or ready output high in reset");
      errors++;
    end
    rst_n <= 1'b1;
    run_answer_at_entry();

    // the directed case leaves memory instructions counted, so reset before the random traffic
    rst_n <= 1'b0;
    @(posedge clk);
    cycle++;
    drive_idle();
    @(posedge clk);
    cycle++;
    model_reset();
    rst_n <= 1'b1;
    run(NUM_RECORDS / 2, 1);

    // reset in mid-traffic, then traffic from the first cycle after it
    rst_n <= 1'b0;
    @(posedge clk);
    cycle++;
    drive_idle();
    @(posedge clk);
    cycle++;
    if (resp_valid || resp_in.ready || sb.free_valid || fflags_valid || vxsat_valid) begin
      $display("ERROR: valid or ready output high in reset");
      errors++;
    end
    model_reset();
    rst_n <= 1'b1;
    run(NUM_RECORDS, 0);

    $display("ev_cmt_tb: %0d records, %0d responses, %0d retired, %0d cycles", pushed, responded,
             retired, cycle);
    $display("ev_cmt_tb: %0d memory records answered in their entry cycle", answered_at_entry);
    if (answered_at_entry != 12) begin
      $display("ERROR: the answer-at-entry case did not finish");
      errors++;
    end
    if (!ans_head_same_cycle_seen) begin
      $display("ERROR: no answer went out in the cycle it arrived");
      errors++;
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  // Answer in the cycle its memory record enters, with no record pending. Entry in the
  // random traffic stays closed while a memory record waits, and its answers come one or more
  // cycles after entry, so this case is driven on its own. Up to two plain records go ahead of
  // each memory record, and the port takes responses at a random rate.
  task automatic run_answer_at_entry();
    resp_entry_t want[$];
    resp_entry_t record;
    mem_ans_t answer;
    int ahead;
    int waited;
    for (int k = 0; k < 12; k++) begin
      ahead = $urandom_range(0, 2);
      for (int j = 0; j <= ahead; j++) begin
        record = random_record(j == ahead);
        direct_edge(want);
        drive_idle();
        resp_ready <= $urandom_range(0, 1);
        resp_in.valid <= 1'b1;
        resp_in.entry <= record;
        if (j == ahead) begin
          answer = random_answer();
          ans.valid <= 1'b1;
          ans.ans   <= answer;
          record = apply_answer(record, answer);
        end
        want.push_back(record);

        // the queue drains between memory records, so entry is open
        direct_edge(want);
        if (!resp_in.ready) begin
          $display("ERROR cycle %0d: entry closed in the answer-at-entry case", cycle);
          errors++;
        end
        drive_idle();
      end

      waited = 0;
      while (want.size() > 0 && waited < STALL_LIMIT) begin
        resp_ready <= $urandom_range(0, 1);
        direct_edge(want);
        waited++;
      end
      if (want.size() > 0) begin
        $display("ERROR cycle %0d: %0d answer-at-entry records never left", cycle, want.size());
        errors++;
        return;
      end
      answered_at_entry++;
    end
  endtask

  // One clock edge of the directed case, with the response taken at it
  task automatic direct_edge(ref resp_entry_t want[$]);
    @(posedge clk);
    cycle++;
    if (resp_valid && resp_ready) check_direct_response(want);
  endtask

  task automatic check_direct_response(ref resp_entry_t want[$]);
    if (want.size() == 0) begin
      $display("ERROR cycle %0d: response with no record", cycle);
      errors++;
    end else if (resp_kind != want[0].kind || resp_value != want[0].value ||
                 resp_cause != want[0].cause || resp_elem != want[0].elem ||
                 resp_tval != want[0].tval) begin
      $display("ERROR cycle %0d: response kind %0d value %h, expected kind %0d value %h", cycle,
               resp_kind, resp_value, want[0].kind, want[0].value);
      errors++;
      void'(want.pop_front());
    end else begin
      void'(want.pop_front());
    end
  endtask

  // Traffic until the record count is reached and everything has drained
  task automatic run(int records, bit stop_busy);
    last_activity = cycle;
    while (cycle - last_activity < STALL_LIMIT) begin
      @(posedge clk);
      cycle++;
      resp_ready <= $urandom_range(0, 99) < 70;
      seq_idle <= (pushed >= records) && !offer_valid && mem_open == 0 &&
          plain_to_dispatch == 0 && mem_to_dispatch.size() == 0;
      step_all(records);
      if (stop_busy && pushed >= records / 2 && num_live > 4) break;
      if (pushed >= records && !offer_valid && expect_q.size() == 0 && num_live == 0 && mem_open == 0 &&
          plain_to_dispatch == 0 && mem_to_dispatch.size() == 0) begin
        repeat (4) begin
          @(posedge clk);
          cycle++;
          resp_ready <= 1'b1;
          seq_idle   <= 1'b1;
          step_all(records);
        end
        if (!drained || mem_busy) begin
          $display("ERROR cycle %0d: idle but drained %0b mem_busy %0b", cycle, drained, mem_busy);
          errors++;
        end
        break;
      end
    end
    if (cycle - last_activity >= STALL_LIMIT) begin
      $display("ERROR cycle %0d: no progress, %0d records waiting, %0d live", cycle,
               expect_q.size(), num_live);
      errors++;
    end
  endtask

  task automatic step_all(int records);
    bit retiring;
    int retiring_id;
    bit is_mem;
    drive_idle();
    check_outputs();

    // record taken in the cycle that just ended
    if ($test$plusargs("trace")) begin
      $display("%0d: push %0b/%0b mem %0b ans %0b resp %0b/%0b open %0d", cycle, resp_in.valid,
               resp_in.ready, resp_in.entry.mem, ans.valid, resp_valid, resp_ready, mem_open);
    end
    if (offer_valid && resp_in.valid && resp_in.ready) begin
      expect_q.push_back(offer_entry);
      offer_valid   = 1'b0;
      last_activity = cycle;
      if (offer_entry.mem) begin
        mem_open = 1;
        ans_delay = $urandom_range(0, 4);
        pending_pos = expect_q.size() - 1;
        mem_to_dispatch.push_back($urandom_range(0, 1));
      end else if ($urandom_range(0, 3) != 0) begin
        plain_to_dispatch++;
      end
    end

    // mem_busy over the cycle that just ended
    if (mem_busy != (mem_outstanding != 0 || (resp_in.valid && resp_in.ready && resp_in.entry.mem)))
        begin
      $display("ERROR cycle %0d: mem_busy %0b with %0d memory instructions", cycle, mem_busy,
               mem_outstanding);
      errors++;
    end
    mem_outstanding += int'(resp_in.valid && resp_in.ready && resp_in.entry.mem) - mem_last_taken;
    mem_last_taken  = mem_last_driven;
    mem_last_driven = 0;

    if (drained && (num_live != 0 || expect_q.size() != 0)) begin
      $display("ERROR cycle %0d: drained with work left", cycle);
      errors++;
    end

    retiring = sb.free_valid && int'(sb.free_id) == oldest && ids[oldest].live;
    retiring_id = oldest;
    if (retiring && !ids[oldest].last_sent) begin
      $display("ERROR cycle %0d: id %0d retired before its last done", cycle, oldest);
      errors++;
    end
    if (retiring) begin
      ids[oldest].live = 1'b0;
      oldest = (oldest + 1) % NUM_IDS;
      num_live--;
      retired++;
      last_activity = cycle;
    end
    check_retire_flags(retiring, retiring_id);
    answered_pos = -1;

    // answer of the open memory record
    if (mem_open != 0) begin
      if (ans_delay == 0) begin
        pending_ans = random_answer();
        ans.valid <= 1'b1;
        ans.ans   <= pending_ans;
        if (pending_pos >= 0)
          expect_q[pending_pos] = apply_answer(expect_q[pending_pos], pending_ans);
        answered_pos = pending_pos;
        pending_pos = -1;
        mem_open = 0;
        last_activity = cycle;
      end else begin
        ans_delay--;
      end
    end

    // dispatch in order: one ID per cycle in circular order
    just_alloc = -1;
    if (!ids[next_id].live && !(retiring && retiring_id == next_id) &&
        (mem_to_dispatch.size() > 0 || plain_to_dispatch > 0) && $urandom_range(
            0, 1
        )) begin
      sb.alloc_valid <= 1'b1;
      sb.alloc_id <= ID_W'(next_id);
      ids[next_id].live = 1'b1;
      ids[next_id].last_sent = 1'b0;
      ids[next_id].fflags = '0;
      ids[next_id].vxsat = 1'b0;
      ids[next_id].uops_left = $urandom_range(1, 8);
      if (mem_to_dispatch.size() > 0 && (plain_to_dispatch == 0 || $urandom_range(0, 1))) begin
        ids[next_id].unit = 1 + mem_to_dispatch.pop_front();
      end else begin
        ids[next_id].unit = 0;
        plain_to_dispatch--;
      end
      expect_free_id.push_back(next_id);
      just_alloc = next_id;
      next_id = (next_id + 1) % NUM_IDS;
      num_live++;
      last_activity = cycle;
    end

    // done reports: each unit finishes its IDs in any order, one per cycle
    for (int u = 0; u < 3; u++) begin
      for (int k = 0; k < NUM_IDS; k++) begin
        int id;
        id = (oldest + k) % NUM_IDS;
        if (ids[id].live && !ids[id].last_sent && ids[id].unit == u &&
            id != just_alloc && $urandom_range(
                0, 99
            ) < 40) begin
          logic [FFLAGS_W-1:0] flags;
          bit sat;
          bit last;
          flags = ($urandom_range(0, 3) == 0) ? FFLAGS_W'($urandom) : '0;
          sat   = $urandom_range(0, 7) == 0;
          ids[id].uops_left--;
          last = ids[id].uops_left == 0;
          ids[id].fflags |= flags;
          ids[id].vxsat |= sat;
          ids[id].last_sent = last;
          if (last && u != 0) mem_last_driven++;
          case (u)
            0: begin
              lane_done.valid <= 1'b1;
              lane_done.id <= ID_W'(id);
              lane_done.last <= last;
              lane_done.fflags <= flags;
              lane_done.vxsat <= sat;
            end
            1: begin
              ld_done.valid <= 1'b1;
              ld_done.id <= ID_W'(id);
              ld_done.last <= last;
              ld_done.fflags <= flags;
              ld_done.vxsat <= sat;
            end
            default: begin
              st_done.valid <= 1'b1;
              st_done.id <= ID_W'(id);
              st_done.last <= last;
              st_done.fflags <= flags;
              st_done.vxsat <= sat;
            end
          endcase
          last_activity = cycle;
          break;
        end
      end
    end

    // records from entry; entry is closed while a memory record waits
    if (!offer_valid && mem_open == 0 && pushed < records && $urandom_range(0, 99) < 50) begin
      is_mem = $urandom_range(0, 2) == 0;
      offer_entry = random_record(is_mem);
      offer_valid = 1'b1;
      pushed++;
    end
    resp_in.valid <= offer_valid;
    resp_in.entry <= offer_entry;
  endtask

endmodule
