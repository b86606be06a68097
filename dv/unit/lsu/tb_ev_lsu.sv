// Unit testbench of ev_lsu with AXI memory, MMU, register file and scoreboard models
`timescale 1ns / 1ps
module tb_ev_lsu;
  import ev_pkg::*;
  import ev_lsu_tb_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  ev_mem_if chk ();
  ev_mem_if ld ();
  ev_mem_if st ();
  ev_ans_if ans ();
  ev_sb_if sb ();
  ev_prog_if ld_prog ();
  ev_prog_if st_prog ();
  ev_done_if ld_done ();
  ev_done_if st_done ();
  ev_vrf_wr_if vrf_wr ();
  ev_vrf_rd_if vrf_rd ();
  ev_v0_if v0 ();
  ev_mmu_if mmu ();
  ev_axi_if axi ();
  logic bus_error;
  logic [PADDR_W-1:0] bus_error_addr;
  logic bus_error_clear;
  logic wr_busy;

  ev_lsu dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .chk              (chk),
      .ld               (ld),
      .st               (st),
      .ans              (ans),
      .sb               (sb),
      .ld_prog          (ld_prog),
      .st_prog          (st_prog),
      .ld_done          (ld_done),
      .st_done          (st_done),
      .vrf_wr           (vrf_wr),
      .vrf_rd           (vrf_rd),
      .v0               (v0),
      .mmu              (mmu),
      .axi_rd           (axi),
      .axi_wr           (axi),
      .bus_error_o      (bus_error),
      .bus_error_addr_o (bus_error_addr),
      .bus_error_clear_i(bus_error_clear),
      .wr_busy_o        (wr_busy)
  );

  // Settings
  int errors = 0;
  int seed = 1;
  int strict_raw = 1;  // 1: reads sample at AR, writes land at B; 0: reads at R, writes at W
  int bp_pct = 30;  // backpressure percentage on every channel
  int max_lat = 40;
  int min_lat = 2;
  int perf_kind = 0;
  int perf_iters = 24;
  int verbose = 0;
  string only;
  int n_overlap = 200;

  task automatic fail(string msg);
    errors++;
    if (errors < 20) $display("ERROR %0t: %s", $time, msg);
  endtask

  // Memory images: DUT-side and reference, physical byte addressed
  byte unsigned mem[longint unsigned];
  byte unsigned ref_mem[longint unsigned];
  byte unsigned vrf[NUM_ROWS][ROW_BYTES];
  byte unsigned ref_vrf[NUM_ROWS][ROW_BYTES];

  function automatic byte unsigned mem_rd(longint unsigned pa);
    return mem.exists(pa) ? mem[pa] : init_byte(pa);
  endfunction

  function automatic byte unsigned ref_rd(longint unsigned pa);
    return ref_mem.exists(pa) ? ref_mem[pa] : init_byte(pa);
  endfunction

  // In-flight instructions for the scoreboard model and the checks
  typedef struct {
    ins_t ins;
    int   id;
    bit   done;
    int   wr_count;
    int   rd_count;
    int   rows;
    int   grant;
    // index rows: no instruction of the indexed tests writes them, so they open
    // on their own, a row every one to four cycles
    int   index_grant;
  } live_t;

  live_t live[$];
  int next_id = 0;

  function automatic int group_regs(ins_t ins);
    return ins.regs * (ins.nf + 1);
  endfunction

  function automatic int rows_of(ins_t ins);
    return 2 * group_regs(ins);
  endfunction

  function automatic bit regs_overlap(ins_t a, ins_t b);
    return (a.vd < b.vd + group_regs(b)) && (b.vd < a.vd + group_regs(a));
  endfunction

  // Scoreboard model: a row limit opens gradually once no older conflicting
  // instruction is live (whole-group granularity)
  always @(posedge clk) begin
    for (int i = 0; i < NUM_IDS; i++) begin
      sb.dst_lim[i] <= '0;
      sb.src_lim[i] <= '0;
    end
    for (int k = 0; k < live.size(); k++) begin
      automatic bit blocked = 0;
      for (int j = 0; j < k; j++) begin
        if (!live[j].done && regs_overlap(
                live[j].ins, live[k].ins
            ) && (!live[j].ins.store || !live[k].ins.store))
          blocked = 1;
      end
      if (blocked) live[k].grant = 0;
      else if (live[k].grant < NUM_ROWS) live[k].grant = live[k].grant + 1 + $urandom_range(0, 3);
      if (live[k].grant > NUM_ROWS) live[k].grant = NUM_ROWS;
      if (!live[k].done) begin
        automatic int lim = live[k].grant == 0 ? 0 : 2 * live[k].ins.vd + live[k].grant;
        if (lim > NUM_ROWS || live[k].grant == NUM_ROWS) lim = NUM_ROWS;
        sb.dst_lim[live[k].id] <= ROW_LIM_W'(live[k].ins.store ? 0 : lim);
        sb.src_lim[live[k].id][SRC_VD] <= ROW_LIM_W'(live[k].ins.store ? lim : 0);
        sb.src_lim[live[k].id][SRC_V0] <= ROW_LIM_W'(NUM_ROWS);
        // index rows open at their own pace, starting a few rows into the group
        if (live[k].ins.indexed) begin
          automatic int ilim;
          if ($urandom_range(0, 3) == 0 || bp_pct == 0) live[k].index_grant++;
          ilim = 2 * live[k].ins.vs2 + live[k].index_grant;
          if (ilim > NUM_ROWS) ilim = NUM_ROWS;
          sb.src_lim[live[k].id][SRC_VS2] <= ROW_LIM_W'(ilim);
        end
      end
    end
  end

  function automatic int find_live(int id);
    for (int k = 0; k < live.size(); k++) if (!live[k].done && live[k].id == id) return k;
    return -1;
  endfunction

  // Register file model
  logic [2:0] vrd_pipe_valid;
  logic [2:0][ROW_W-1:0] vrd_pipe_data;
  always @(posedge clk) begin
    vrf_wr.ready <= ($urandom_range(0, 99) >= bp_pct);
    vrf_rd.req_ready <= ($urandom_range(0, 99) >= bp_pct);
    if (!rst_n) begin
      vrf_wr.ready <= 1'b0;
      vrf_rd.req_ready <= 1'b0;
      vrd_pipe_valid <= '0;
    end else begin
      if (vrf_wr.valid && vrf_wr.ready) begin
        automatic int k = find_live(vrf_wr.id);
        if (k < 0 || live[k].ins.store)
          fail($sformatf("VRF write for id %0d not a live load", vrf_wr.id));
        else begin
          automatic int rel = int'(vrf_wr.row) - 2 * live[k].ins.vd;
          if (rel < 0 || rel >= rows_of(live[k].ins)) fail("VRF write outside the group");
          if (ROW_LIM_W'(vrf_wr.row) >= sb.dst_lim[vrf_wr.id]) fail("VRF write above dst_lim");
        end
        for (int b = 0; b < ROW_BYTES; b++)
        if (vrf_wr.be[b]) vrf[vrf_wr.row][b] = vrf_wr.data[b*8+:8];
      end
      vrd_pipe_valid <= {vrd_pipe_valid[1:0], vrf_rd.req_valid && vrf_rd.req_ready};
      vrd_pipe_data[2:1] <= vrd_pipe_data[1:0];
      if (vrf_rd.req_valid && vrf_rd.req_ready) begin
        automatic int k = find_live(vrf_rd.req_id);
        // index groups sit above every data group in the indexed tests
        automatic bit index_read = k >= 0 && live[k].ins.indexed &&
            int'(vrf_rd.req_row) >= 2 * live[k].ins.vs2;
        if (k < 0 || !(live[k].ins.store || index_read))
          fail("VRF read for an id that is not a live store or indexed access");
        else if (index_read) begin
          if (ROW_LIM_W'(vrf_rd.req_row) >= sb.src_lim[vrf_rd.req_id][SRC_VS2])
            fail("index read above src_lim");
        end else if (ROW_LIM_W'(vrf_rd.req_row) >= sb.src_lim[vrf_rd.req_id][SRC_VD])
          fail("VRF read above src_lim");
        for (int b = 0; b < ROW_BYTES; b++) vrd_pipe_data[0][b*8+:8] <= vrf[vrf_rd.req_row][b];
      end
    end
  end
  assign vrf_rd.resp_valid = vrd_pipe_valid[2];
  assign vrf_rd.resp_data  = vrd_pipe_data[2];

  // Progress and completion checks
  always @(posedge clk) begin
    if (rst_n) begin
      if (ld_prog.wr_valid) begin
        automatic int k = find_live(ld_prog.wr_id);
        if (k < 0) fail("load progress for a dead id");
        else begin
          if (int'(ld_prog.wr_count) < live[k].wr_count)
            fail($sformatf(
                 "load wr_count went down id %0d %0d -> %0d",
                 ld_prog.wr_id,
                 live[k].wr_count,
                 ld_prog.wr_count
                 ));
          if (int'(ld_prog.wr_count) > live[k].rows) fail("load wr_count above rows");
          live[k].wr_count = int'(ld_prog.wr_count);
        end
      end
      if (ld_prog.rd_valid) begin
        automatic int k = find_live(ld_prog.rd_id);
        if (k >= 0) live[k].rd_count = int'(ld_prog.rd_count);
      end
      if (st_prog.rd_valid) begin
        automatic int k = find_live(st_prog.rd_id);
        if (k < 0) fail("store progress for a dead id");
        else begin
          if (int'(st_prog.rd_count) < live[k].rd_count) fail("store rd_count went down");
          live[k].rd_count = int'(st_prog.rd_count);
        end
      end
      if (st_prog.wr_valid) begin
        automatic int k = find_live(st_prog.wr_id);
        if (k >= 0) live[k].wr_count = int'(st_prog.wr_count);
      end
      if (ld_done.valid) begin
        automatic int k = find_live(ld_done.id);
        if (k < 0 || live[k].ins.store) fail("ld_done for an id that is not a live load");
        else begin
          if (live[k].wr_count != live[k].rows || live[k].rd_count != live[k].rows)
            fail($sformatf(
                 "ld_done before final progress (wr %0d rd %0d rows %0d)",
                 live[k].wr_count,
                 live[k].rd_count,
                 live[k].rows
                 ));
          live[k].done = 1;
          if (verbose > 0) $display("%0t ld_done id %0d", $time, ld_done.id);
        end
      end
      if (st_done.valid) begin
        automatic int k = find_live(st_done.id);
        if (k < 0 || !live[k].ins.store) fail("st_done for an id that is not a live store");
        else begin
          if (live[k].rd_count != live[k].rows) fail("st_done before final read progress");
          live[k].done = 1;
          if (verbose > 0) $display("%0t st_done id %0d", $time, st_done.id);
        end
      end
      while (live.size() > 0 && live[0].done) void'(live.pop_front());
    end
  end

  always @(posedge clk) begin
    if (verbose > 1 && rst_n) begin
      if (chk.valid && chk.ready) $display("%0t CHK hs", $time);
      if (mmu.req_valid && mmu.req_ready)
        $display("%0t MMU req vpn %h store %0d", $time, mmu.req_vpn, mmu.req_store);
      if (ans.valid) $display("%0t ANS kind %0d elem %0d", $time, ans.ans.kind, ans.ans.elem);
      if (ld.valid && ld.ready)
        $display("%0t LD take id %0d limit %0d", $time, ld.instr.id, dut.ld_res.res.elem_limit);
      if (st.valid && st.ready)
        $display("%0t ST take id %0d limit %0d", $time, st.instr.id, dut.st_res.res.elem_limit);
      if (axi.ar_valid && axi.ar_ready)
        $display("%0t AR %h len %0d", $time, axi.ar_addr, axi.ar_len);
      if (axi.r_valid && axi.r_ready) $display("%0t R last %0d", $time, axi.r_last);
      if (axi.aw_valid && axi.aw_ready)
        $display("%0t AW %h len %0d", $time, axi.aw_addr, axi.aw_len);
      if (axi.w_valid && axi.w_ready)
        $display("%0t W strb %h last %0d", $time, axi.w_strb, axi.w_last);
      if (vrf_wr.valid && vrf_wr.ready)
        $display("%0t VRF wr id %0d row %0d be %h", $time, vrf_wr.id, vrf_wr.row, vrf_wr.be);
      if (ld_prog.wr_valid)
        $display("%0t ld prog id %0d wr %0d", $time, ld_prog.wr_id, ld_prog.wr_count);
    end
  end



  // MMU model: responses in order after a random latency
  typedef struct {
    int due;
    logic [VPN_W-1:0] vpn;
    logic store;
  } mmu_req_t;
  mmu_req_t mmu_q[$];
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    mmu.req_ready  <= $urandom_range(0, 99) >= bp_pct;
    mmu.resp_valid <= 1'b0;
    if (!rst_n) begin
      mmu.req_ready <= 1'b0;
      mmu_q.delete();
    end else begin
      if (mmu.req_valid && mmu.req_ready)
        mmu_q.push_back('{cycle + $urandom_range(1, 6), mmu.req_vpn, mmu.req_store});
      if (mmu_q.size() > 0 && cycle >= mmu_q[0].due) begin
        pte_t p;
        longint unsigned pa;
        automatic bit ok = lookup(longint'(mmu_q[0].vpn) << 12, p, pa);
        mmu.resp_valid <= 1'b1;
        mmu.resp_ppn <= PPN_W'(ok ? (p.size == int'(PGSIZE_2M) ? (pa >> 21) << 9 : pa >> 12) : 0);
        mmu.resp_size <= PGSIZE_W'(ok ? p.size : 0);
        mmu.resp_read <= ok && p.r;
        mmu.resp_write <= ok && p.w;
        // the walk reports a page fault when the requested access is not permitted
        mmu.resp_page_fault <= !ok || (mmu_q[0].store ? !p.w : !p.r);
        mmu.resp_access_fault <= ok && p.afault;
        void'(mmu_q.pop_front());
      end
    end
  end
  assign mmu.flush_req = 1'b0;

  // AXI memory model
  typedef struct {
    int due;
    longint unsigned addr;
    int beats;
    logic [1:0][ROW_W-1:0] data;
    logic [1:0] resp_err;
    logic [1:0][1:0] resp;
  } rd_burst_t;
  typedef struct {
    longint unsigned addr;
    int beats;
    int got;
    logic [1:0][ROW_W-1:0] data;
    logic [1:0][ROW_BYTES-1:0] strb;
    int due;
  } wr_burst_t;

  rd_burst_t ar_q[$];
  wr_burst_t aw_q[$];
  wr_burst_t b_q[$];
  int r_beat = 0;
  int reads_out = 0;
  int max_reads_seen = 0;
  logic first_err_seen;
  logic [PADDR_W-1:0] first_err_addr;
  int ar_count = 0;
  int aw_count = 0;
  // frames that the access under test must not touch (pages of inactive elements only)
  bit quiet_frame[longint unsigned];

  function automatic logic [1:0] resp_of(longint unsigned pa);
    return err_frame.exists(pa >> 12) ? 2'(err_frame[pa>>12]) : AXI_RESP_OKAY;
  endfunction

  function automatic logic [ROW_W-1:0] sample_beat(longint unsigned pa);
    logic [ROW_W-1:0] d;
    for (int b = 0; b < ROW_BYTES; b++) d[b*8+:8] = mem_rd(pa + longint'(b));
    return d;
  endfunction

  task automatic land_write(wr_burst_t w);
    for (int bt = 0; bt < w.beats; bt++) begin
      automatic longint unsigned pa = w.addr + longint'(32 * bt);
      if (resp_of(pa) != AXI_RESP_OKAY) continue;
      for (int b = 0; b < ROW_BYTES; b++)
      if (w.strb[bt][b]) mem[pa+longint'(b)] = w.data[bt][b*8+:8];
    end
  endtask

  task automatic check_addr(string ch, logic [AXI_ADDR_W-1:0] addr, logic [7:0] len,
                            logic [2:0] size, logic [1:0] burst);
    if (size != 3'd5) fail($sformatf("%s size %0d", ch, size));
    if (burst != AXI_BURST_INCR) fail($sformatf("%s burst type", ch));
    if (len > 1) fail($sformatf("%s len %0d", ch, len));
    if (addr[4:0] != 0) fail($sformatf("%s address %h not beat aligned", ch, addr));
    if (len == 1 && addr[5] != 0) fail($sformatf("%s two-beat burst at %h", ch, addr));
    for (int bt = 0; bt <= int'(len); bt++) begin
      pte_t p;
      longint unsigned pa;
      automatic bit mapped = 0;
      automatic longint unsigned frame = (longint'(addr) + 32 * bt) >> 12;
      foreach (pt4k[v]) if (pt4k[v].valid && pt4k[v].frame == frame) mapped = 1;
      foreach (pt2m[v]) if (pt2m[v].valid && (pt2m[v].frame >> 9) == (frame >> 9)) mapped = 1;
      if (!mapped) fail($sformatf("%s to unmapped frame %h", ch, frame));
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      axi.ar_ready <= 1'b0;
      axi.aw_ready <= 1'b0;
      axi.w_ready <= 1'b0;
      axi.r_valid <= 1'b0;
      axi.b_valid <= 1'b0;
      axi.r_id <= '0;
      axi.b_id <= '0;
      axi.r_last <= 1'b0;
      axi.r_resp <= '0;
      axi.b_resp <= '0;
      axi.r_data <= '0;
      ar_q.delete();
      aw_q.delete();
      b_q.delete();
      r_beat = 0;
      reads_out = 0;
      first_err_seen <= 1'b0;
      first_err_addr <= '0;
    end else begin
      // address channels
      if (axi.ar_valid && axi.ar_ready) begin
        rd_burst_t r;
        check_addr("AR", axi.ar_addr, axi.ar_len, axi.ar_size, axi.ar_burst);
        if (quiet_frame.exists(longint'(axi.ar_addr) >> 12))
          fail($sformatf("AR %h on a page without an active element", axi.ar_addr));
        r.due   = cycle + $urandom_range(min_lat, max_lat);
        r.addr  = longint'(axi.ar_addr);
        r.beats = int'(axi.ar_len) + 1;
        for (int bt = 0; bt < r.beats; bt++) begin
          r.data[bt] = sample_beat(r.addr + longint'(32 * bt));
          r.resp[bt] = resp_of(r.addr + longint'(32 * bt));
        end
        ar_q.push_back(r);
        reads_out++;
        ar_count++;
        if (reads_out > max_reads_seen) max_reads_seen = reads_out;
        if (reads_out > MAX_READS) fail("more than MAX_READS reads outstanding");
      end
      if (axi.aw_valid && axi.aw_ready) begin
        wr_burst_t w;
        check_addr("AW", axi.aw_addr, axi.aw_len, axi.aw_size, axi.aw_burst);
        // W beats follow their AW, so this covers W as well
        if (quiet_frame.exists(longint'(axi.aw_addr) >> 12))
          fail($sformatf("AW %h on a page without an active element", axi.aw_addr));
        w.addr  = longint'(axi.aw_addr);
        w.beats = int'(axi.aw_len) + 1;
        w.got   = 0;
        aw_q.push_back(w);
        aw_count++;
      end
      axi.ar_ready <= $urandom_range(0, 99) >= bp_pct;
      axi.aw_ready <= $urandom_range(0, 99) >= bp_pct;

      // W beats follow the AW order
      if (axi.w_valid && axi.w_ready) begin
        automatic int k = -1;
        foreach (aw_q[i]) if (k < 0 && aw_q[i].got < aw_q[i].beats) k = i;
        if (k < 0) fail("W beat without an AW");
        else begin
          aw_q[k].data[aw_q[k].got] = axi.w_data;
          aw_q[k].strb[aw_q[k].got] = axi.w_strb;
          aw_q[k].got++;
          if (axi.w_last != (aw_q[k].got == aw_q[k].beats)) fail("WLAST misplaced");
          if (aw_q[k].got == aw_q[k].beats) begin
            automatic wr_burst_t w = aw_q[k];
            if (!strict_raw) land_write(w);
            w.due = cycle + $urandom_range(min_lat / 2, max_lat / 2);
            b_q.push_back(w);
            aw_q.delete(k);
          end
        end
      end
      axi.w_ready <= $urandom_range(0, 99) >= bp_pct;

      // R beats in order
      if (axi.r_valid && axi.r_ready) begin
        if (axi.r_resp != AXI_RESP_OKAY && !first_err_seen) begin
          first_err_seen <= 1'b1;
          first_err_addr <= PADDR_W'(ar_q[0].addr + longint'(32 * r_beat));
        end
        r_beat++;
        if (r_beat == ar_q[0].beats) begin
          void'(ar_q.pop_front());
          r_beat = 0;
          reads_out--;
        end
        axi.r_valid <= 1'b0;
      end
      if ((!axi.r_valid || axi.r_ready) && ar_q.size() > 0 && cycle >= ar_q[0].due &&
          ($urandom_range(
              0, 99
          ) >= bp_pct)) begin
        axi.r_valid <= 1'b1;
        axi.r_data <= strict_raw ? ar_q[0].data[r_beat] : sample_beat(
            ar_q[0].addr + longint'(32 * r_beat)
        );
        axi.r_resp <= ar_q[0].resp[r_beat];
        axi.r_last <= (r_beat == ar_q[0].beats - 1);
      end

      // B responses in order
      if (axi.b_valid && axi.b_ready) begin
        if (axi.b_resp != AXI_RESP_OKAY && !first_err_seen &&
            !(axi.r_valid && axi.r_ready && axi.r_resp != AXI_RESP_OKAY)) begin
          first_err_seen <= 1'b1;
          first_err_addr <= PADDR_W'(b_q[0].addr);
        end
        if (strict_raw) land_write(b_q[0]);
        void'(b_q.pop_front());
        axi.b_valid <= 1'b0;
      end
      if ((!axi.b_valid || axi.b_ready) && b_q.size() > 0) begin
        automatic int k = 0;
        if (cycle >= b_q[k].due && $urandom_range(0, 99) >= bp_pct) begin
          automatic logic [1:0] resp = AXI_RESP_OKAY;
          for (int bt = 0; bt < b_q[k].beats; bt++)
          if (resp_of(b_q[k].addr + longint'(32 * bt)) != AXI_RESP_OKAY)
            resp = resp_of(b_q[k].addr + longint'(32 * bt));
          axi.b_valid <= 1'b1;
          axi.b_resp  <= resp;
        end
      end
    end
  end

  // Issue side: entry channel, then the dispatch queue of the pipe
  mem_instr_t ldq[$];
  mem_instr_t stq[$];

  assign ld.v0_busy  = 1'b0;
  assign st.v0_busy  = 1'b0;
  assign chk.v0_busy = 1'b0;

  // queue heads are registered, because continuous assignments do not follow queue contents
  mem_instr_t ld_push[$];
  mem_instr_t st_push[$];
  mem_instr_t chk_push[$];
  mem_instr_t chkq[$];
  always @(posedge clk) begin
    if (!rst_n) begin
      // an entry queued during reset is offered in the first cycle after it
      while (chk_push.size() > 0) chkq.push_back(chk_push.pop_front());
      chk.valid <= chkq.size() > 0;
      chk.instr <= chkq.size() > 0 ? chkq[0] : '0;
      chk.instr.id <= '0;
      ld.valid <= 1'b0;
      st.valid <= 1'b0;
      ld.instr <= '0;
      st.instr <= '0;
    end else begin
      if (ld.valid && ld.ready) void'(ldq.pop_front());
      if (st.valid && st.ready) void'(stq.pop_front());
      if (chk.valid && chk.ready) begin
        automatic mem_instr_t m = chkq.pop_front();
        if (m.store) stq.push_back(m);
        else ldq.push_back(m);
      end
      while (chk_push.size() > 0) chkq.push_back(chk_push.pop_front());
      chk.valid <= chkq.size() > 0;
      if (chkq.size() > 0) begin
        chk.instr <= chkq[0];
        chk.instr.id <= '0;
      end
      while (ld_push.size() > 0) ldq.push_back(ld_push.pop_front());
      while (st_push.size() > 0) stq.push_back(st_push.pop_front());
      ld.valid <= ldq.size() > 0;
      st.valid <= stq.size() > 0;
      if (ldq.size() > 0) ld.instr <= ldq[0];
      if (stq.size() > 0) st.instr <= stq[0];
    end
  end

  function automatic mem_instr_t encode(ins_t ins, int id);
    mem_instr_t m = '0;
    m.id = ID_W'(id);
    m.store = ins.store;
    m.mode = ins.mode;
    m.eew = ins.indexed ? ins.ieew : ins.eew;
    m.sew = ins.eew;
    m.vs2 = REG_IDX_W'(ins.vs2);
    m.vlmul = vlmul_e'($clog2(ins.regs));
    m.nf = (ins.mode == MEM_WHOLE) ? 3'(ins.regs - 1) : 3'(ins.nf);
    m.vd = REG_IDX_W'(ins.vd);
    m.vm = ins.vm;
    m.evl = VL_W'(ins.evl);
    m.vstart = VSTART_W'(ins.vstart);
    m.base = ins.base;
    m.stride = ins.stride;
    return m;
  endfunction

  // reference execution in program order
  task automatic ref_exec(ref ins_t ins);
    ins.limit = calc_limit(ins);
    for (int e = ins.vstart; e < ins.limit; e++) begin
      if (!active(ins, e)) continue;
      for (int i = 0; i < seg_bytes(ins); i++) begin
        pte_t p;
        longint unsigned pa;
        automatic int f = i / ew(ins);
        automatic int g = e * ew(ins) + i % ew(ins);
        automatic int row = 2 * (ins.vd + f * ins.regs) + g / 32;
        void'(lookup(elem_addr(ins, e) + longint'(i), p, pa));
        if (ins.store) begin
          if (resp_of(pa) == AXI_RESP_OKAY) ref_mem[pa] = ref_vrf[row][g%32];
        end else begin
          ref_vrf[row][g%32] = ref_rd(pa);
        end
      end
    end
  endtask

  int issued = 0;

  task automatic issue(ins_t ins);
    mem_instr_t m;
    live_t l;
    while (live.size() >= 12) @(posedge clk);
    ref_exec(ins);
    m = encode(ins, next_id);
    l.ins = ins;
    l.id = next_id;
    l.done = 0;
    l.wr_count = 0;
    l.rd_count = 0;
    l.rows = rows_of(ins);
    l.grant = 0;
    l.index_grant = 0;
    live.push_back(l);
    if (verbose > 0)
      $display(
          "%0t issue id %0d store %0d mode %0d eew %0d regs %0d nf %0d vd %0d vm %0d evl %0d vstart %0d limit %0d base %h stride %0d",
          $time,
          l.id,
          ins.store,
          ins.mode,
          ins.eew,
          ins.regs,
          ins.nf,
          ins.vd,
          ins.vm,
          ins.evl,
          ins.vstart,
          ins.limit,
          ins.base,
          ins.stride
      );
    next_id = (next_id + 1) % NUM_IDS;
    chk_push.push_back(m);
    while (chk_push.size() > 0 || chkq.size() > 0) @(posedge clk);
    issued++;
    if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 4)) @(posedge clk);
  endtask

  task automatic drain();
    automatic int t = 0;
    // a store is done before its B responses, which wr_busy covers
    while ((live.size() > 0 || ldq.size() > 0 || stq.size() > 0 || ld_push.size() > 0 ||
            st_push.size() > 0 || wr_busy) && t < 200000) begin
      @(posedge clk);
      t++;
    end
    if (t >= 200000) begin
      fail($sformatf("time-out with %0d instructions live", live.size()));
      foreach (live[k])
      $display("  live id %0d store %0d done %0d", live[k].id, live[k].ins.store, live[k].done);
    end
    repeat (5) @(posedge clk);
  endtask

  task automatic compare(string what);
    automatic int bad = 0;
    for (int r = 0; r < NUM_ROWS; r++)
      for (int b = 0; b < ROW_BYTES; b++)
        if (vrf[r][b] != ref_vrf[r][b]) begin
          if (bad < 5)
            fail($sformatf(
                 "%s: vrf row %0d byte %0d %h expected %h", what, r, b, vrf[r][b], ref_vrf[r][b]));
          bad++;
        end
    foreach (ref_mem[a])
      if (mem_rd(a) != ref_mem[a]) begin
        if (bad < 5)
          fail($sformatf("%s: memory %h = %h expected %h", what, a, mem_rd(a), ref_mem[a]));
        bad++;
      end
    foreach (mem[a])
      if (mem[a] != ref_rd(a)) begin
        if (bad < 5) fail($sformatf("%s: memory %h = %h expected %h", what, a, mem[a], ref_rd(a)));
        bad++;
      end
    if (bad > 0) $display("%s: %0d mismatches", what, bad);
  endtask

  task automatic set_v0(logic [VLEN-1:0] bits);
    v0_ref = bits;
    for (int r = 0; r < ROWS_PER_REG; r++) begin
      v0.valid <= 1'b1;
      v0.row <= ROW_IDX_W'(r);
      v0.data <= bits[r*ROW_W+:ROW_W];
      v0.be <= '1;
      @(posedge clk);
    end
    v0.valid <= 1'b0;
    for (int b = 0; b < ROW_BYTES; b++) begin
      ref_vrf[0][b] = bits[b*8+:8];
      ref_vrf[1][b] = bits[ROW_W+b*8+:8];
      vrf[0][b] = bits[b*8+:8];
      vrf[1][b] = bits[ROW_W+b*8+:8];
    end
    @(posedge clk);
  endtask

  // Memory layout: virtual pages 0x100.. map to frames 0x800.., one alias
  localparam longint unsigned VBASE = 64'h0010_0000;
  localparam int NPAGES = 8;

  task automatic map_pages();
    pt4k.delete();
    pt2m.delete();
    err_frame.delete();
    for (int i = 0; i < NPAGES; i++) begin
      pt4k[(VBASE>>12)+i] = '{
          valid: 1,
          r: 1,
          w: 1,
          afault: 0,
          frame: 64'h800 + 64'(i ^ 3),
          size: int'(PGSIZE_4K)
      };
    end
    // alias: virtual page 8 maps onto the frame of virtual page 1
    pt4k[(VBASE>>12)+NPAGES] = pt4k[(VBASE>>12)+1];
    // unmapped page 10, read-only page 11, error frame behind page 12
    pt4k[(VBASE>>12)+11] = '{
        valid: 1,
        r: 1,
        w: 0,
        afault: 0,
        frame: 64'h900,
        size: int'(PGSIZE_4K)
    };
    pt4k[(VBASE>>12)+12] = '{
        valid: 1,
        r: 1,
        w: 1,
        afault: 0,
        frame: 64'h901,
        size: int'(PGSIZE_4K)
    };
    err_frame[64'h901] = 2;
    pt4k[(VBASE>>12)+13] = '{
        valid: 1,
        r: 1,
        w: 1,
        afault: 0,
        frame: 64'h902,
        size: int'(PGSIZE_4K)
    };
    err_frame[64'h902] = 3;
    // one 2 MiB page
    pt2m[64'h0040_0000>>21] = '{
        valid: 1,
        r: 1,
        w: 1,
        afault: 0,
        frame: 64'h1000,
        size: int'(PGSIZE_2M)
    };
  endtask

  function automatic ins_t mk(bit store, mem_mode_e mode, vsew_e eew, int regs, int vd,
                              longint unsigned base, longint signed stride, int vstart, bit vm);
    ins_t ins;
    ins.store = store;
    ins.mode = mode;
    ins.eew = eew;
    ins.regs = regs;
    ins.nf = 0;
    ins.vd = vd;
    ins.vm = vm;
    ins.evl = regs * VLENB / (1 << int'(eew));
    ins.vstart = vstart;
    ins.base = base;
    ins.stride = stride;
    ins.limit = 0;
    return ins;
  endfunction

  task automatic randomize_vrf();
    for (int r = 2; r < NUM_ROWS; r++)
      for (int b = 0; b < ROW_BYTES; b++) begin
        vrf[r][b] = byte'($urandom);
        ref_vrf[r][b] = vrf[r][b];
      end
  endtask

  // Tests
  task automatic test_offsets(bit store);
    for (int e = 0; e < 4; e++) begin
      for (int off = 0; off < 32; off++) begin
        ins_t ins;
        automatic int regs = 1 << $urandom_range(0, 3);
        automatic int vd = regs * $urandom_range(1, 32 / regs - 1);
        ins = mk(
            store,
            MEM_UNIT,
            vsew_e'(e),
            regs,
            vd,
            VBASE + 64'h1000 * $urandom_range(
                0, 6
            ) + 64'(32 * $urandom_range(
                0, 100
            )) + 64'(off),
            0,
            0,
            1'b1
        );
        ins.evl = $urandom_range(1, ins.evl);
        if ($urandom_range(0, 3) == 0) ins.vstart = $urandom_range(0, ins.evl - 1);
        issue(ins);
      end
    end
  endtask

  task automatic test_strided(bit store);
    for (int n = 0; n < 64; n++) begin
      ins_t ins;
      automatic int e = $urandom_range(0, 3);
      automatic int regs = 1 << $urandom_range(0, 2);
      automatic int vd = regs * $urandom_range(1, 32 / regs - 1);
      longint signed stride;
      unique case ($urandom_range(
          0, 4
      ))
        0: stride = 0;
        1: stride = -longint'($urandom_range(1, 300));
        2: stride = longint'($urandom_range(1, 40));
        3: stride = longint'($urandom_range(1, 3)) * 4096 + longint'($urandom_range(0, 31));
        default: stride = longint'(1 << e);
      endcase
      ins = mk(
          store,
          MEM_STRIDED,
          vsew_e'(e),
          regs,
          vd,
          VBASE + 64'h3000 + 64'($urandom_range(
              0, 4095
          )),
          stride,
          0,
          1'b1
      );
      ins.evl = $urandom_range(1, ins.evl);
      if (stride > 1000) ins.evl = $urandom_range(1, 3);
      if (stride < 0) ins.base = ins.base + 64'h1000;
      if ($urandom_range(0, 3) == 0) ins.vstart = $urandom_range(0, ins.evl - 1);
      issue(ins);
    end
  endtask

  task automatic test_masked();
    logic [VLEN-1:0] bits;
    for (int i = 0; i < VLEN / 32; i++) bits[i*32+:32] = $urandom;
    drain();
    set_v0(bits);
    for (int n = 0; n < 48; n++) begin
      ins_t ins;
      automatic int e = $urandom_range(0, 3);
      automatic int regs = 1 << $urandom_range(0, 3);
      automatic int vd = regs * $urandom_range(1, 32 / regs - 1);
      automatic bit strided = $urandom_range(0, 2) == 0;
      ins = mk(
          $urandom_range(
              0, 1
          ),
          strided ? MEM_STRIDED : MEM_UNIT,
          vsew_e'(e),
          regs,
          vd,
          VBASE + 64'h1000 * $urandom_range(
              0, 6
          ) + 64'($urandom_range(
              0, 4095
          )),
          strided ? longint'($urandom_range(
              0, 70
          )) - 20 : 0,
          0,
          1'b0
      );
      if ($urandom_range(0, 2) == 0) ins.vstart = $urandom_range(0, ins.evl - 1);
      issue(ins);
    end
    drain();
  endtask

  // Segment loads and stores, unit-stride and strided, nf 1 to 7, with
  // misaligned bases, pages that fault in the middle, vstart and masks
  task automatic test_segment(bit masked, int count);
    logic [VLEN-1:0] bits;
    if (masked) begin
      for (int i = 0; i < VLEN / 32; i++) bits[i*32+:32] = $urandom;
      drain();
      set_v0(bits);
    end
    for (int n = 0; n < count; n++) begin
      ins_t ins;
      automatic int e = $urandom_range(0, 3);
      automatic int nf = $urandom_range(1, 7);
      automatic
      int
      regs = (nf >= 4) ? 1 : (nf >= 2) ? 1 << $urandom_range(
          0, 1
      ) : 1 << $urandom_range(
          0, 2
      );
      automatic int vd = regs * $urandom_range(1, (32 - regs * (nf + 1)) / regs);
      automatic bit strided = $urandom_range(0, 2) == 0;
      automatic int where = $urandom_range(0, 3);
      longint unsigned base;
      unique case (where)
        0: base = VBASE + 64'h1000 * $urandom_range(0, 6) + 64'($urandom_range(0, 4095));
        // just below a page boundary
        1: base = VBASE + 64'h1000 * $urandom_range(1, 6) - 64'($urandom_range(1, 90));
        // below the faulting pages 9 and 12
        2: base = VBASE + 64'h1000 * ($urandom_range(0, 1) ? 9 : 12) - 64'($urandom_range(1, 600));
        default: base = VBASE + 64'h3000 + 64'($urandom_range(0, 63));
      endcase
      ins = mk(
          $urandom_range(
              0, 1
          ),
          strided ? MEM_STRIDED : MEM_UNIT,
          vsew_e'(e),
          regs,
          vd,
          base,
          strided ? longint'($urandom_range(
              0, 90
          )) - 10 : 0,
          0,
          !masked
      );
      ins.nf = nf;
      ins.evl = $urandom_range(1, ins.evl);
      if (!ins.store && !strided && $urandom_range(0, 3) == 0) ins.mode = MEM_FOF;
      if ($urandom_range(0, 3) == 0) ins.vstart = $urandom_range(0, ins.evl - 1);
      issue(ins);
    end
    drain();
  endtask


  // Indexed accesses. Index groups sit at v24 and v28 (v24 alone when eight
  // registers wide) and are written into the register model before issue, once
  // no live instruction reads them; data groups stay below v24.
  task automatic wait_index_free(int vs2, int iregs);
    automatic bit busy = 1;
    while (busy) begin
      busy = 0;
      foreach (live[k])
      if (!live[k].done && live[k].ins.indexed && live[k].ins.vs2 < vs2 + iregs &&
          vs2 < live[k].ins.vs2 + 8)
        busy = 1;
      if (busy) @(posedge clk);
    end
  endtask

  task automatic test_indexed(bit masked, int count);
    logic [VLEN-1:0] bits;
    automatic int slot = 0;
    drain();
    if (masked) begin
      for (int i = 0; i < VLEN / 32; i++) bits[i*32+:32] = $urandom;
      set_v0(bits);
    end
    for (int n = 0; n < count; n++) begin
      ins_t ins;
      int sew;
      int iw;
      int regs;
      int nf;
      int iregs;
      int vlmax;
      int vs2;
      longint unsigned base;
      longint unsigned lo;
      longint unsigned hi;
      longint unsigned bias;
      int fault_at;
      // data width, index width, LMUL and fields with the index group at most 8 registers
      do begin
        sew = $urandom_range(0, 3);
        iw = $urandom_range(0, 3);
        regs = 1 << $urandom_range(0, 3);
        nf = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(0, 8 / regs - 1);
      end while ((regs << iw) > (8 << sew) || regs * (nf + 1) > 8);
      iregs = (regs << iw) >> sew;
      if (iregs == 0) iregs = 1;
      vs2 = (iregs == 8) ? 24 : (slot ? 28 : 24);
      slot = !slot;
      ins = mk($urandom_range(0, 1), MEM_UNIT, vsew_e'(sew), regs,
               regs * $urandom_range(1, (24 - regs * (nf + 1)) / regs), 0, 0, 0, !masked);
      ins.mode = $urandom_range(0, 1) ? MEM_IDX_ORD : MEM_IDX_UNO;
      ins.indexed = 1'b1;
      ins.ieew = vsew_e'(iw);
      ins.vs2 = vs2;
      ins.nf = nf;
      vlmax = regs * VLENB >> sew;
      ins.evl = $urandom_range(1, vlmax);
      if ($urandom_range(0, 3) == 0) ins.vstart = $urandom_range(0, ins.evl - 1);
      // element addresses: random over the mapped pages, some just below a page
      // boundary, and now and then one on the unmapped page 9 or the read-only page 11
      if (iw == 0) begin
        lo = VBASE + 64'h1000 * $urandom_range(0, 6) + 64'($urandom_range(0, 4095));
        if ($urandom_range(0, 5) == 0) lo = VBASE + 64'h9000 - 64'($urandom_range(100, 200));
        hi = lo + 64'd200;
        base = lo;
      end else begin
        lo = VBASE;
        hi = VBASE + 64'h7000;
        base = (iw == 3 && $urandom_range(0, 1)) ? VBASE + 64'h8000_0000_0000_0000 :
            (iw >= 2 && $urandom_range(0, 1)) ? 64'd0 : VBASE;
      end
      bias = (iw == 3) ? 64'h0 - base + VBASE : (base == 0 ? VBASE : 64'd0);
      fault_at = ($urandom_range(0, 3) == 0) ? $urandom_range(0, vlmax - 1) : -1;
      ins.base = base;
      for (int e = 0; e < vlmax; e++) begin
        automatic longint unsigned a = lo + 64'($urandom_range(0, int'(hi - lo)));
        if (iw != 0 && $urandom_range(0, 15) == 0)
          a = VBASE + 64'h1000 * $urandom_range(1, 7) - 64'($urandom_range(1, 12));
        if (iw != 0 && e == fault_at)
          a = VBASE + 64'h1000 * ($urandom_range(0, 1) ? 9 : 11) + 64'($urandom_range(0, 4000));
        ins.offs[e] = (iw == 0) ? a - lo : a - VBASE + bias;
        if (iw == 1) ins.offs[e] &= 64'hffff;
        if (iw == 2) ins.offs[e] &= 64'hffff_ffff;
      end
      wait_index_free(vs2, iregs);
      for (int e = 0; e < vlmax; e++)
        for (int b = 0; b < (1 << iw); b++) begin
          automatic int g = (e << iw) + b;
          automatic byte unsigned v = byte'(ins.offs[e] >> (8 * b));
          vrf[2*vs2+g/32][g%32] = v;
          ref_vrf[2*vs2+g/32][g%32] = v;
        end
      issue(ins);
    end
    drain();
  endtask

  // masked accesses whose inactive tail reaches the unmapped page 9: the
  // checker ignores the fault there, and the pipes must not touch that page
  task automatic test_masked_tail();
    logic [VLEN-1:0] bits;
    for (int n = 0; n < 16; n++) begin
      ins_t ins;
      int   e = $urandom_range(0, 3);
      int   active_n = $urandom_range(1, 20);
      bit   strided = n % 4 == 3;
      drain();
      bits = '0;
      for (int i = 0; i < active_n; i++) bits[i] = 1'b1;
      set_v0(bits);
      ins = mk(
          n % 2,
          strided ? MEM_STRIDED : MEM_UNIT,
          vsew_e'(e),
          4,
          8,
          VBASE + 64'h9000 - 64'(active_n * (1 << e)) - 64'($urandom_range(
              0, 40
          )),
          strided ? longint'(1 << e) : 0,
          0,
          1'b0
      );
      issue(ins);
    end
    drain();
    set_v0('1);
  endtask

  // Masked unit-stride and segment accesses over the boundary of virtual pages
  // 2 and 3 (4 and 5 for a straddling element or segment 0). Cases: v0 = 0,
  // only element 0 active with the rest on the next page, only the last element
  // (on the second page) active, and only element 1 active behind a straddling
  // inactive element 0. No AR or AW may reach a page without an active element.
  task automatic test_masked_pages();
    for (int n = 0; n < 32; n++) begin
      ins_t ins;
      automatic bit store = n % 2;
      automatic int nf = (n / 2) % 2 == 0 ? 0 : 2;
      automatic vsew_e e = ((n / 4) % 2 == 0) ? SEW_32 : SEW_8;
      automatic int shape = n / 8;
      automatic int seg = (nf + 1) * (1 << int'(e));
      automatic int lo_page = (shape == 3) ? 4 : 2;
      automatic longint unsigned boundary = VBASE + 64'h1000 * (lo_page + 1);
      // shape 3 puts element (segment) 0 across the boundary, or just below it for one byte
      automatic int below = (shape != 3) ? seg : (seg > 1) ? seg / 2 : 1;
      logic [VLEN-1:0] bits;
      drain();
      ins = mk(store, MEM_UNIT, e, 1, 8, boundary - 64'(below), 0, 0, 1'b0);
      ins.nf = nf;
      bits = '0;
      quiet_frame.delete();
      unique case (shape)
        0: begin
          quiet_frame[pt4k[(VBASE>>12)+lo_page].frame] = 1;
          quiet_frame[pt4k[(VBASE>>12)+lo_page+1].frame] = 1;
        end
        1: begin
          bits[0] = 1'b1;
          quiet_frame[pt4k[(VBASE>>12)+lo_page+1].frame] = 1;
        end
        2: begin
          bits[ins.evl-1] = 1'b1;
          quiet_frame[pt4k[(VBASE>>12)+lo_page].frame] = 1;
        end
        default: begin
          bits[1] = 1'b1;
          quiet_frame[pt4k[(VBASE>>12)+lo_page].frame] = 1;
        end
      endcase
      set_v0(bits);
      issue(ins);
      drain();
      quiet_frame.delete();
    end
    set_v0('1);
  endtask

  // more stores than the write pipe holds, then a load of the last store's
  // bytes: the load must wait for a store that is not in the pipe yet
  task automatic test_table_full();
    for (int n = 0; n < 6; n++) begin
      longint unsigned a = VBASE + 64'h1000 * $urandom_range(0, 6) + 64'($urandom_range(0, 3000));
      drain();
      for (int k = 0; k < 10; k++) begin
        issue(mk(1, MEM_UNIT, SEW_64, 1, 2 + k, VBASE + 64'h7000 + 64'(64 * k), 0, 0, 1'b1));
      end
      issue(mk(1, MEM_UNIT, SEW_32, 1, 20, a, 0, 0, 1'b1));
      issue(mk(0, MEM_UNIT, SEW_8, 1, 24, a + 64'($urandom_range(0, 40)), 0, 0, 1'b1));
    end
    drain();
  endtask

  // loads and stores over a small window with an aliased page
  task automatic test_overlap(int count);
    for (int n = 0; n < count; n++) begin
      ins_t ins;
      automatic int e = $urandom_range(0, 3);
      automatic int regs = 1 << $urandom_range(0, 2);
      automatic int vd = regs * $urandom_range(1, 32 / regs - 1);
      automatic bit strided = $urandom_range(0, 4) == 0;
      automatic int page = ($urandom_range(0, 1) == 0) ? 1 : NPAGES;
      automatic longint unsigned base = VBASE + 64'h1000 * page + 64'($urandom_range(0, 300));
      if ($urandom_range(0, 3) == 0) base = VBASE + 64'h1000 * page - 64'($urandom_range(1, 200));
      ins = mk(
          $urandom_range(
              0, 1
          ),
          strided ? MEM_STRIDED : MEM_UNIT,
          vsew_e'(e),
          regs,
          vd,
          base,
          strided ? longint'($urandom_range(
              0, 40
          )) : 0,
          0,
          1'b1
      );
      ins.evl = $urandom_range(1, ins.evl);
      issue(ins);
    end
  endtask

  task automatic test_faults();
    // unmapped page 10 and a read-only page 11 in the middle of accesses
    for (int n = 0; n < 24; n++) begin
      ins_t ins;
      automatic int e = $urandom_range(0, 3);
      automatic int regs = 1 << $urandom_range(0, 3);
      automatic int vd = regs * $urandom_range(1, 32 / regs - 1);
      automatic bit strided = $urandom_range(0, 2) == 0;
      automatic
      longint unsigned
      base = VBASE + 64'h1000 * ($urandom_range(
          0, 1
      ) ? 9 : 12) - 64'($urandom_range(
          1, 400
      ));
      ins = mk(
          $urandom_range(
              0, 1
          ),
          strided ? MEM_STRIDED : (n % 5 == 0 ? MEM_FOF : MEM_UNIT),
          vsew_e'(e),
          regs,
          vd,
          base,
          strided ? longint'($urandom_range(
              1, 64
          )) : 0,
          0,
          1'b1
      );
      if (ins.mode == MEM_FOF) ins.store = 1'b0;
      issue(ins);
    end
  endtask

  task automatic test_bus_errors();
    for (int n = 0; n < 16; n++) begin
      ins_t ins;
      automatic int e = $urandom_range(0, 3);
      automatic int vd = 2 * $urandom_range(1, 15);
      ins = mk(
          $urandom_range(
              0, 1
          ),
          MEM_UNIT,
          vsew_e'(e),
          2,
          vd,
          VBASE + 64'h1000 * (12 + $urandom_range(
              0, 1
          )) + 64'($urandom_range(
              0, 100
          )),
          0,
          0,
          1'b1
      );
      issue(ins);
    end
  endtask

  task automatic test_misc();
    ins_t ins;
    // whole-register, mask load and a 2 MiB page crossing 4 KiB boundaries
    ins = mk(0, MEM_WHOLE, SEW_64, 8, 8, VBASE + 64'h2010, 0, 0, 1'b1);
    issue(ins);
    ins = mk(1, MEM_WHOLE, SEW_8, 4, 8, VBASE + 64'h4005, 0, 0, 1'b1);
    issue(ins);
    ins = mk(0, MEM_MASK, SEW_8, 1, 4, VBASE + 64'h5003, 0, 0, 1'b1);
    ins.evl = 13;
    issue(ins);
    ins = mk(1, MEM_UNIT, SEW_32, 8, 16, 64'h0040_0FF0 - 64'h100, 0, 0, 1'b1);
    issue(ins);
    ins = mk(0, MEM_UNIT, SEW_16, 8, 24, 64'h0040_0FE1, 0, 0, 1'b1);
    issue(ins);
    ins = mk(0, MEM_STRIDED, SEW_64, 4, 8, 64'h0040_1FFD, 4093, 0, 1'b1);
    issue(ins);
  endtask

  // Streaming loads and stores of 512 bytes at SEW 64, LMUL 8 as in the FMA loop
  int r_beats = 0;
  int w_beats = 0;
  int r_first = 0;
  int r_last = 0;
  bit r_arm = 0;
  int w_first = 0;
  int w_last = 0;
  bit w_arm = 0;
  always @(posedge clk) begin
    if (axi.r_valid && axi.r_ready) begin
      if (r_arm) r_first = cycle;
      r_arm = 0;
      r_beats++;
      r_last = cycle;
    end
    if (axi.w_valid && axi.w_ready) begin
      if (w_arm) w_first = cycle;
      w_arm = 0;
      w_beats++;
      w_last = cycle;
    end
  end

  task automatic test_perf(int offset);
    int t0;
    int r0;
    int w0;
    int iters = perf_iters;
    drain();
    t0 = cycle;
    r0 = r_beats;
    w0 = w_beats;
    for (int n = 0; n < iters; n++) begin
      if (perf_kind != 2)
        issue(mk(
              0,
              MEM_UNIT,
              SEW_64,
              8,
              (perf_kind == 1) ? 8 * (n % 4) : 8 + 8 * (n % 2),
              VBASE + 64'h4000 + 64'(512 * (n % 8)) + 64'(offset),
              0,
              0,
              1'b1
              ));
      if (perf_kind != 1)
        issue(mk(
              1,
              MEM_UNIT,
              SEW_64,
              8,
              24,
              VBASE + 64'h6000 + 64'(512 * (n % 8)) + 64'(offset),
              0,
              0,
              1'b1
              ));
    end
    drain();
    $display(
        "perf offset %0d: %0d cycles for %0d loads and %0d stores of 512 bytes (%0d R beats, %0d W beats), %0.1f cycles per load",
        offset, cycle - t0, iters, iters, r_beats - r0, w_beats - w0, real'(cycle - t0) / iters);
  endtask

  // Unit-stride segment loads or stores back to back, 64-byte aligned and 1 KiB apart, at
  // the largest LMUL with fields * LMUL of at most 8. The rate counts the bytes of the ranges
  // from the first R or W beat to the last, so the first memory latency is left out.
  task automatic test_seg_perf(bit store, int fields, vsew_e eew, int count);
    int regs = (fields == 2) ? 4 : (fields <= 4) ? 2 : 1;
    int bytes = regs * VLENB * fields;
    int r0;
    int w0;
    drain();
    r0 = r_beats;
    w0 = w_beats;
    r_arm = !store;
    w_arm = store;
    for (int n = 0; n < count; n++) begin
      ins_t ins;
      ins = mk(store, MEM_UNIT, eew, regs, (n % 2) ? 16 : 8,
               VBASE + 64'h4000 + 64'(1024 * (n % 8)), 0, 0, 1'b1);
      ins.nf = fields - 1;
      issue(ins);
    end
    drain();
    if (store)
      $display("perf vsseg%0de%0d: %0d stores of %0d bytes, %0d W beats, %0.1f bytes per cycle",
               fields, 8 << int'(eew), count, bytes, w_beats - w0,
               real'(count * bytes) / real'(w_last - w_first + 1));
    else
      $display("perf vlseg%0de%0d: %0d loads of %0d bytes, %0d R beats, %0.1f bytes per cycle",
               fields, 8 << int'(eew), count, bytes, r_beats - r0,
               real'(count * bytes) / real'(r_last - r_first + 1));
  endtask

  // vluxei64 at SEW 64 and LMUL 8 with random indices over a 64 KiB table in
  // sixteen 4 KiB pages. The rate counts from the first to the last load done.
  task automatic test_gather_perf(int count);
    ins_t ins;
    int t0;
    int t1;
    int seen;
    longint unsigned table_va = 64'h0020_0000;
    drain();
    for (int i = 0; i < 16; i++)
      pt4k[(table_va>>12)+i] = '{valid: 1, r: 1, w: 1, afault: 0, frame: 64'ha00 + 64'(i),
                                 size: int'(PGSIZE_4K)};
    ins = mk(0, MEM_IDX_UNO, SEW_64, 8, 8, table_va, 0, 0, 1'b1);
    ins.indexed = 1'b1;
    ins.ieew = SEW_64;
    ins.vs2 = 24;
    for (int e = 0; e < 64; e++) begin
      ins.offs[e] = 64'($urandom_range(0, 8191) * 8);
      for (int b = 0; b < 8; b++) begin
        vrf[48+e/4][(e%4)*8+b] = byte'(ins.offs[e] >> (8 * b));
        ref_vrf[48+e/4][(e%4)*8+b] = byte'(ins.offs[e] >> (8 * b));
      end
    end
    t0 = 0;
    t1 = 0;
    seen = 0;
    fork
      begin
        while (seen < count) begin
          @(posedge clk);
          if (ld_done.valid) begin
            seen++;
            if (seen == 4) t0 = cycle;
            if (seen == count) t1 = cycle;
          end
        end
      end
      begin
        for (int n = 0; n < count; n++) begin
          ins.vd = 8 + 8 * (n % 2);
          issue(ins);
        end
      end
    join
    drain();
    $display("gather perf: %0d vluxei64 of 64 elements, %0.3f elements per cycle after the fourth",
             count, 64.0 * (count - 4) / real'(t1 - t0));
  endtask

  // Reset in mid-traffic with every model reset alongside, then an access in the
  // first cycle after reset; the images at reset become the new reference
  task automatic test_reset();
    longint unsigned store_base;
    fork
      test_overlap(30);
    join_none
    repeat ($urandom_range(20, 120)) @(posedge clk);
    disable fork;
    rst_n <= 1'b0;
    chk_push.delete();
    repeat (3) @(posedge clk);
    live.delete();
    ldq.delete();
    stq.delete();
    chkq.delete();
    ld_push.delete();
    st_push.delete();
    ref_mem = mem;
    ref_vrf = vrf;
    fork
      begin
        @(posedge clk);
        rst_n <= 1'b1;
      end
    join_none
    issue(mk(0, MEM_UNIT, SEW_32, 2, 6, VBASE + 64'h1000 + 64'($urandom_range(0, 200)), 0, 0, 1'b1
          ));
    // first store: element 3 sits in row 0 but in the second beat
    store_base = VBASE + 64'h6000 + 64'(32 * $urandom_range(0, 20)) + 64'd24;
    issue(mk(1, MEM_UNIT, SEW_32, 1, 10, store_base, 0, 3, 1'b1));
    issue(mk(1, MEM_UNIT, SEW_16, 2, 6, VBASE + 64'h8000 + 64'($urandom_range(0, 200)), 0, 0, 1'b1
          ));
    drain();
  endtask

  initial begin
    // the seed drives the instruction stream of this process, the models keep their own
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    else void'($urandom(1));
    void'($value$plusargs("strict_raw=%d", strict_raw));
    void'($value$plusargs("bp=%d", bp_pct));
    void'($value$plusargs("verbose=%d", verbose));
    void'($value$plusargs("n=%d", n_overlap));
    void'($value$plusargs("perf_kind=%d", perf_kind));
    void'($value$plusargs("iters=%d", perf_iters));
    $display("tb_ev_lsu: seed %0d strict_raw %0d backpressure %0d%%", seed, strict_raw, bp_pct);
    v0.valid = 1'b0;
    v0.row = '0;
    v0.data = '0;
    v0.be = '0;
    bus_error_clear = 1'b0;
    v0_ref = '1;
    map_pages();
    randomize_vrf();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    set_v0('1);

    if (!$value$plusargs("test=%s", only)) only = "all";
    if (only == "all" || only == "unit") begin
      test_offsets(0);
      drain();
      compare("unit-stride loads");
      test_offsets(1);
      drain();
      compare("unit-stride stores");
    end
    if (only == "all" || only == "strided") begin
      test_strided(0);
      test_strided(1);
      drain();
      compare("strided");
    end
    if (only == "all" || only == "masked") begin
      test_masked();
      compare("masked");
    end
    if (only == "all" || only == "segment") begin
      test_segment(0, 120);
      compare("segment");
      test_segment(1, 60);
      compare("masked segment");
    end
    if (only == "all" || only == "indexed") begin
      test_indexed(0, 150);
      compare("indexed");
      test_indexed(1, 80);
      compare("masked indexed");
    end
    if (only == "all" || only == "masktail") begin
      test_masked_tail();
      compare("masked tail on an unmapped page");
    end
    if (only == "all" || only == "maskpage") begin
      test_masked_pages();
      compare("masked pages without an active element");
    end
    if (only == "all" || only == "tabfull") begin
      test_table_full();
      compare("stores beyond the write table");
    end
    if (only == "all" || only == "overlap") begin
      test_overlap(only == "overlap" ? n_overlap : 200);
      drain();
      compare("overlap");
    end
    if (only == "all" || only == "misc") begin
      test_misc();
      drain();
      compare("whole, mask and 2 MiB");
    end
    if (only == "all" || only == "faults") begin
      test_faults();
      drain();
      compare("faults");
    end
    if (only == "all" || only == "reset") begin
      test_reset();
      compare("reset in mid-traffic");
    end
    if (only == "perf") begin
      bp_pct  = 0;
      min_lat = 40;
      max_lat = 40;
      test_perf(0);
      compare("stream aligned");
      test_perf(16);
      compare("stream 16-byte aligned");
      test_gather_perf(16);
      compare("gather stream");
      for (int fields = 2; fields <= 8; fields++) begin
        test_seg_perf(0, fields, SEW_8, 24);
        test_seg_perf(0, fields, SEW_64, 24);
      end
      compare("segment load stream");
      for (int fields = 2; fields <= 8; fields++) begin
        test_seg_perf(1, fields, SEW_8, 24);
        test_seg_perf(1, fields, SEW_64, 24);
      end
      compare("segment store stream");
    end
    if (only == "all" || only == "buserr") begin
      bus_error_clear <= 1'b1;
      @(posedge clk);
      bus_error_clear <= 1'b0;
      @(posedge clk);
      first_err_seen <= 1'b0;
      @(posedge clk);
      test_bus_errors();
      drain();
      compare("bus errors");
      if (!bus_error) fail("no bus error reported");
      else if (bus_error_addr != first_err_addr)
        fail($sformatf("bus error address %h expected %h", bus_error_addr, first_err_addr));
      bus_error_clear <= 1'b1;
      @(posedge clk);
      bus_error_clear <= 1'b0;
      @(posedge clk);
      if (bus_error) fail("bus error not cleared");
    end

    $display("tb_ev_lsu: %0d instructions, %0d AR, %0d AW, peak %0d reads outstanding", issued,
             ar_count, aw_count, max_reads_seen);
    if (errors == 0) $display("PASS tb_ev_lsu");
    else $display("FAIL tb_ev_lsu: %0d errors", errors);
    $finish;
  end

  // Progress watchdog
  // With work outstanding, some instruction must finish, or a register file or AXI
  // transfer must happen, within the bound. The slowest legal gap is a read at the
  // longest memory latency under backpressure, well below it.
  localparam int WATCHDOG_CYCLES = 4000;
  int quiet_cycles = 0;
  always @(posedge clk) begin
    automatic bit outstanding = live.size() > 0 || chkq.size() > 0 || ldq.size() > 0 ||
        stq.size() > 0 || wr_busy;
    automatic bit moved = ld_done.valid || st_done.valid || ans.valid ||
        (vrf_wr.valid && vrf_wr.ready) || (vrf_rd.req_valid && vrf_rd.req_ready) ||
        (axi.ar_valid && axi.ar_ready) || (axi.r_valid && axi.r_ready) ||
        (axi.aw_valid && axi.aw_ready) || (axi.w_valid && axi.w_ready) ||
        (axi.b_valid && axi.b_ready);
    if (!rst_n || !outstanding || moved) quiet_cycles <= 0;
    else quiet_cycles <= quiet_cycles + 1;
    if (quiet_cycles == WATCHDOG_CYCLES) begin
      errors++;
      $display("ERROR %0t: watchdog, no progress for %0d cycles with %0d instructions live",
               $time, WATCHDOG_CYCLES, live.size());
      foreach (live[k])
      $display("  live id %0d store %0d wr %0d rd %0d rows %0d", live[k].id, live[k].ins.store,
               live[k].wr_count, live[k].rd_count, live[k].rows);
      $display("FAIL tb_ev_lsu: %0d errors", errors);
      $finish;
    end
  end

  initial begin
    #4000000;
    $display("FAIL tb_ev_lsu: global time-out");
    $finish;
  end

endmodule
