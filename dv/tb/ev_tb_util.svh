// Testbench helpers: memory map, register set-up, dumps and end-of-test checks

  // Virtual memory map
  localparam longint unsigned VA_INIT = 64'h1000_0000;
  localparam longint unsigned VA_DUMP = 64'h1010_0000;
  localparam longint unsigned VA_DATA = 64'h4000_0000;
  localparam int DATA_PAGES = 64;
  localparam longint unsigned VA_ALIAS = 64'h5000_0000;
  localparam longint unsigned VA_2M = 64'h6000_0000;
  // Sv39 addresses above bit 37 must be sign-extended from bit 38
  localparam longint unsigned VA_1G = 64'h20_0000_0000;
  localparam longint unsigned PA_INIT = 64'h8_0000_0000;
  localparam longint unsigned PA_DUMP = 64'h8_0010_0000;
  localparam longint unsigned PA_DATA = 64'h20_0000_0000;
  localparam longint unsigned PA_2M = 64'h30_0020_0000;
  localparam longint unsigned PA_1G = 64'h40_0000_0000;

  // Scalar register numbers used in encodings; their values travel on rs1/rs2
  localparam int X_AVL = 10;
  localparam int X_BASE = 11;
  localparam int X_STRIDE = 12;
  localparam int X_RD = 13;
  localparam int F_SCALAR = 1;

  bit expect_bus_error = 0;
  bit skip_final_dump = 0;

  function automatic longint unsigned data_pa(int page);
    return PA_DATA + 64'(((page * 37) % DATA_PAGES) * 4096);
  endfunction

  function automatic void setup_memory_map();
    clear_all();
    for (int p = 0; p < 4; p++) map_4k(VA_INIT + 64'(p * 4096), PA_INIT + 64'(p * 4096));
    map_4k(VA_DUMP, PA_DUMP);
    for (int p = 0; p < DATA_PAGES; p++) map_4k(VA_DATA + 64'(p * 4096), data_pa(p));
    map_4k(VA_ALIAS, data_pa(0));
    map_2m(VA_2M, PA_2M);
    map_1g(VA_1G, PA_1G);
  endfunction

  function automatic longint unsigned va_to_pa(longint unsigned va);
    logic [3:0] cause;
    longint unsigned pa = translate(va, 0, cause);
    if (cause != 0) pa = translate(va, 1, cause);
    return pa;
  endfunction

  // Fill memory at a virtual address in both images
  function automatic void preload_va(longint unsigned va, byte unsigned value);
    preload(va_to_pa(va), value);
  endfunction

  function automatic void preload_elem(longint unsigned va, int eew_bytes, logic [63:0] value);
    for (int k = 0; k < eew_bytes; k++) preload_va(va + 64'(k), value[8*k+:8]);
  endfunction

  // Wait for every response and for drained_o
  task automatic wait_drained(input int timeout = 100000);
    int waited = 0;
    u_issue.wait_all_responses(timeout);
    @(negedge clk);
    while (!drained && waited < timeout) begin
      @(negedge clk);
      waited++;
    end
    if (!drained) begin
      tb_error($sformatf("watchdog: drained_o still low %0d cycles after the last response",
                         timeout));
      finish_test();
    end
  endtask

  // Instruction helpers
  task automatic vsetvli(input int sew, input int lmul_code, input int avl, input bit ta = 0,
                         input bit ma = 0);
    if (avl < 0) u_issue.issue(enc_vsetvli(X_RD, 0, vtypei(sew, lmul_code, ta, ma)));
    else u_issue.issue(enc_vsetvli(X_RD, X_AVL, vtypei(sew, lmul_code, ta, ma)), 64'(avl));
  endtask

  task automatic csr_read(input logic [11:0] csr, output logic [63:0] value);
    issue_mode_e saved = u_issue.mode;
    u_issue.mode = MODE_STEP;
    u_issue.issue(enc_csrr(X_RD, csr));
    value = u_issue.last_resp.value;
    u_issue.mode = saved;
  endtask

  task automatic csr_write_vstart(input int value);
    u_issue.issue(enc_csrw(X_AVL, CSR_VSTART), 64'(value));
  endtask

  task automatic fma_vv(input fma_op_e op, input int vd, input int vs1, input int vs2,
                        input bit vm = 1);
    u_issue.issue(enc_fma_vv(op, vd, vs1, vs2, vm));
  endtask

  task automatic fma_vf(input fma_op_e op, input int vd, input logic [63:0] f, input int vs2,
                        input bit vm = 1);
    u_issue.issue(enc_fma_vf(op, vd, F_SCALAR, vs2, vm), f);
  endtask

  task automatic vle(input int eew, input int vd, input longint unsigned va, input bit vm = 1);
    u_issue.issue(enc_vle(eew, vd, X_BASE, vm), va);
  endtask

  task automatic vse(input int eew, input int vs3, input longint unsigned va, input bit vm = 1);
    u_issue.issue(enc_vse(eew, vs3, X_BASE, vm), va);
  endtask

  task automatic vlse(input int eew, input int vd, input longint unsigned va,
                      input longint signed stride, input bit vm = 1);
    u_issue.issue(enc_vlse(eew, vd, X_BASE, X_STRIDE, vm), va, stride);
  endtask

  task automatic vsse(input int eew, input int vs3, input longint unsigned va,
                      input longint signed stride, input bit vm = 1);
    u_issue.issue(enc_vsse(eew, vs3, X_BASE, X_STRIDE, vm), va, stride);
  endtask

  task automatic vleff(input int eew, input int vd, input longint unsigned va,
                       input bit vm = 1);
    u_issue.issue(enc_vleff(eew, vd, X_BASE, vm), va);
  endtask

  // Every random stream leaves out a draw whose address, mask or scalar answer rests on
  // register bytes the model does not know, and prints how many it left out
  function automatic void skip_unknown_start();
    u_issue.skipped_unknown = 0;
    u_issue.skip_unknown = 1;
  endfunction

  function automatic void skip_unknown_stop(string stream);
    u_issue.skip_unknown = 0;
    skip_counts_printed++;
    tb_info($sformatf({"%s: %0d drawn instructions skipped, their address, mask or scalar",
                       " answer rests on register bytes the model does not know"}, stream,
                      u_issue.skipped_unknown));
  endfunction

  // Random register contents through whole-register loads
  task automatic init_registers(input int fp_pct = 90);
    for (int r = 0; r < 32; r++) begin
      int sew = 16 << rnd_range(0, 2);
      for (int b = 0; b < VLENB; b += sew / 8) begin
        logic [63:0] value = (r == 0 || !rnd_pct(fp_pct)) ? rnd64() : rnd_fp(sew);
        preload_elem(VA_INIT + 64'(r * VLENB + b), sew / 8, value);
      end
    end
    for (int g = 0; g < 4; g++) u_issue.issue(enc_vlr(8, 8, 8 * g, X_BASE), VA_INIT + 64'(512 * g));
  endtask

  // Store all 32 registers to the dump area and compare with the model; one process does the
  // work for every caller
  string dump_where_q[$];
  int dumps_posted = 0;
  int dumps_done = 0;

  task automatic dump_and_check(input string where);
    int id = dumps_posted;
    dump_where_q.push_back(where);
    dumps_posted++;
    wait (dumps_done > id);
  endtask

  initial begin
    forever begin
      wait (dump_where_q.size() > 0);
      dump_work(dump_where_q[0]);
      void'(dump_where_q.pop_front());
      dumps_done++;
    end
  end

  task automatic dump_work(input string where);
    issue_mode_e saved = u_issue.mode;
    logic [63:0] saved_vstart;
    int mismatches = 0;
    csr_read(CSR_VSTART, saved_vstart);
    u_issue.mode = MODE_STEP;
    if (saved_vstart != 0) u_issue.issue(enc_csrwi(0, CSR_VSTART));
    for (int g = 0; g < 4; g++)
    u_issue.issue(enc_vsr(8, 8 * g, X_BASE), VA_DUMP + 64'(512 * g));
    if (saved_vstart != 0) csr_write_vstart(int'(saved_vstart));
    u_issue.mode = saved;
    wait_drained();
    for (int r = 0; r < 32; r++) begin
      for (int b = 0; b < VLENB; b++) begin
        byte unsigned seen = bus_read(PA_DUMP + 64'(r * VLENB + b));
        if (ev_ref_model_pkg::vrf_known[r][b] && seen != ev_ref_model_pkg::vrf[r][b]) begin
          if (mismatches < 4)
            tb_error($sformatf("%s: v%0d byte %0d expected 0x%02h, seen 0x%02h", where, r, b,
                               ev_ref_model_pkg::vrf[r][b], seen));
          mismatches++;
        end
      end
    end
    if (mismatches > 4) tb_error($sformatf("%s: %0d register bytes differ", where, mismatches));
  endtask

  task automatic check_flags(input string where);
    if (!ev_ref_model_pkg::fflags_unknown && u_issue.fflags_seen != ev_ref_model_pkg::fflags)
      tb_error($sformatf("%s: fflags expected 0x%02h, seen 0x%02h", where,
                         ev_ref_model_pkg::fflags, u_issue.fflags_seen));
    if (!ev_ref_model_pkg::fflags_unknown && (u_issue.vxsat_seen != 0) != ev_ref_model_pkg::vxsat)
      tb_error($sformatf("%s: vxsat expected %0d, seen %0d pulses", where,
                         ev_ref_model_pkg::vxsat, u_issue.vxsat_seen));
  endtask

  // The core, the MMU and the memory are reset with the unit. What reached memory before the
  // reset stands and the model takes it over, so a byte written after it must come from a store
  // accepted after it.
  function automatic void models_after_reset();
    u_issue.reset_state();
    u_mmu.reset_state();
    ev_ref_model_pkg::reset_state();
    ev_ref_model_pkg::clear_wild();
    memory_after_reset();
    u_issue.fflags_seen = 0;
    u_issue.vxsat_seen = 0;
    ev_ref_model_pkg::clear_flags();
  endfunction

  // The core clears its fflags after drained
  task automatic clear_flags_after_drained();
    wait_drained();
    u_issue.fflags_seen = 0;
    u_issue.vxsat_seen = 0;
    ev_ref_model_pkg::clear_flags();
  endtask

  function automatic void compare_memory(string where);
    int mismatches = 0;
    longint unsigned keys[$];
    foreach (model_mem[pa]) keys.push_back(pa);
    foreach (bus_mem[pa]) if (!model_mem.exists(pa)) keys.push_back(pa);
    foreach (keys[k]) begin
      longint unsigned pa = keys[k];
      if (ev_ref_model_pkg::wild_bytes.exists(pa)) continue;
      if (!bus_byte_allowed(pa, bus_read(pa))) begin
        if (mismatches < 4)
          tb_error($sformatf("%s: memory byte 0x%0h expected 0x%02h, seen 0x%02h", where, pa,
                             model_read(pa), bus_read(pa)));
        mismatches++;
      end
    end
    if (mismatches > 4) tb_error($sformatf("%s: %0d memory bytes differ", where, mismatches));
  endfunction

  // Every instruction whose legality the model and the design answer differently, in full.
  // The issue model has already failed the test on each; this gives the whole list.
  function automatic void report_legality(string where);
    foreach (u_issue.legality_log[k])
    tb_info({where, ": legality differs, ", u_issue.legality_log[k]});
    if (u_issue.legality_log.size() > 0)
      tb_error($sformatf("%s: the model and the design differ on the legality of %0d instructions",
                         where, u_issue.legality_log.size()));
  endfunction

  task automatic end_of_test_checks();
    wait_drained();
    report_legality("end of test");
    check_flags("end of test");
    if (!skip_final_dump) dump_and_check("end of test");
    compare_memory("end of test");
    if (bus_error_seen && !expect_bus_error)
      tb_error($sformatf("bus_error_o rose without an injected error (address 0x%0h)",
                         bus_error_addr_seen));
  endtask

  // Switch the bus models to quiet, fast settings
  function automatic void bus_quiet();
    u_axi.latency_min = 1;
    u_axi.latency_max = 1;
    u_axi.ar_ready_pct = 100;
    u_axi.aw_ready_pct = 100;
    u_axi.w_ready_pct = 100;
    u_axi.r_valid_pct = 100;
    u_axi.b_valid_pct = 100;
    u_mmu.latency_min = 1;
    u_mmu.latency_max = 1;
    u_mmu.ready_pct = 100;
    u_issue.resp_ready_pct = 100;
  endfunction

  function automatic void bus_noisy();
    u_axi.latency_min = 1;
    u_axi.latency_max = 30;
    u_axi.ar_ready_pct = 60;
    u_axi.aw_ready_pct = 60;
    u_axi.w_ready_pct = 60;
    u_axi.r_valid_pct = 70;
    u_axi.b_valid_pct = 70;
    u_mmu.latency_min = 1;
    u_mmu.latency_max = 20;
    u_mmu.ready_pct = 60;
    u_issue.resp_ready_pct = 70;
  endfunction
