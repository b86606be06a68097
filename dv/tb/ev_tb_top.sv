// Top-level testbench of ev_top
module ev_tb_top;
  import ev_tb_pkg::*;
  import ev_ref_mem_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  import "DPI-C" function void exit(input int code);
  import "DPI-C" function int ev_tb_coverage_write(input string filename);

  logic clk = 0;
  logic rst_n = 0;
  always #1.25 clk = ~clk;

  string test_name = "smoke";
  longint unsigned seed = 1;
  longint unsigned bus_seed = 0;
  longint unsigned max_cycles = 2_000_000;
  int reset_cycles = 5;
  bit finishing = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT signals
  logic        issue_valid;
  logic        issue_ready;
  logic [31:0] issue_insn;
  logic [63:0] issue_rs1;
  logic [63:0] issue_rs2;
  logic [ 2:0] issue_frm;
  logic [ 1:0] issue_vxrm;
  logic        issue_trap_taken;
  logic        resp_valid;
  logic        resp_ready;
  logic [ 2:0] resp_kind;
  logic [63:0] resp_value;
  logic [ 3:0] resp_cause;
  logic [ 8:0] resp_elem;
  logic [63:0] resp_tval;
  logic        mmu_req_valid;
  logic        mmu_req_ready;
  logic [26:0] mmu_req_vpn;
  logic        mmu_req_store;
  logic        mmu_resp_valid;
  logic [43:0] mmu_resp_ppn;
  logic [ 1:0] mmu_resp_size;
  logic        mmu_resp_read;
  logic        mmu_resp_write;
  logic        mmu_resp_page_fault;
  logic        mmu_resp_access_fault;
  logic        mmu_flush_req;
  logic        mmu_flush_ack;
  logic [ 3:0] awid;
  logic [55:0] awaddr;
  logic [ 7:0] awlen;
  logic [ 2:0] awsize;
  logic [ 1:0] awburst;
  logic        awvalid;
  logic        awready;
  logic [255:0] wdata;
  logic [31:0] wstrb;
  logic        wlast;
  logic        wvalid;
  logic        wready;
  logic [ 3:0] bid;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;
  logic [ 3:0] arid;
  logic [55:0] araddr;
  logic [ 7:0] arlen;
  logic [ 2:0] arsize;
  logic [ 1:0] arburst;
  logic        arvalid;
  logic        arready;
  logic [ 3:0] rid;
  logic [255:0] rdata;
  logic [ 1:0] rresp;
  logic        rlast;
  logic        rvalid;
  logic        rready;
  logic        fflags_valid;
  logic [ 4:0] fflags;
  logic        vxsat_valid;
  logic        drained;
  logic        mem_busy;
  logic        bus_error;
  logic [55:0] bus_error_addr;
  logic        bus_error_clear = 0;

  ev_top u_dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .issue_valid_i          (issue_valid),
      .issue_ready_o          (issue_ready),
      .issue_insn_i           (issue_insn),
      .issue_rs1_i            (issue_rs1),
      .issue_rs2_i            (issue_rs2),
      .issue_frm_i            (issue_frm),
      .issue_vxrm_i           (issue_vxrm),
      .issue_trap_taken_i     (issue_trap_taken),
      .resp_valid_o           (resp_valid),
      .resp_ready_i           (resp_ready),
      .resp_kind_o            (resp_kind),
      .resp_value_o           (resp_value),
      .resp_cause_o           (resp_cause),
      .resp_elem_o            (resp_elem),
      .resp_tval_o            (resp_tval),
      .mmu_req_valid_o        (mmu_req_valid),
      .mmu_req_ready_i        (mmu_req_ready),
      .mmu_req_vpn_o          (mmu_req_vpn),
      .mmu_req_store_o        (mmu_req_store),
      .mmu_resp_valid_i       (mmu_resp_valid),
      .mmu_resp_ppn_i         (mmu_resp_ppn),
      .mmu_resp_size_i        (mmu_resp_size),
      .mmu_resp_read_i        (mmu_resp_read),
      .mmu_resp_write_i       (mmu_resp_write),
      .mmu_resp_page_fault_i  (mmu_resp_page_fault),
      .mmu_resp_access_fault_i(mmu_resp_access_fault),
      .mmu_flush_req_i        (mmu_flush_req),
      .mmu_flush_ack_o        (mmu_flush_ack),
      .axi_awid_o             (awid),
      .axi_awaddr_o           (awaddr),
      .axi_awlen_o            (awlen),
      .axi_awsize_o           (awsize),
      .axi_awburst_o          (awburst),
      .axi_awvalid_o          (awvalid),
      .axi_awready_i          (awready),
      .axi_wdata_o            (wdata),
      .axi_wstrb_o            (wstrb),
      .axi_wlast_o            (wlast),
      .axi_wvalid_o           (wvalid),
      .axi_wready_i           (wready),
      .axi_bid_i              (bid),
      .axi_bresp_i            (bresp),
      .axi_bvalid_i           (bvalid),
      .axi_bready_o           (bready),
      .axi_arid_o             (arid),
      .axi_araddr_o           (araddr),
      .axi_arlen_o            (arlen),
      .axi_arsize_o           (arsize),
      .axi_arburst_o          (arburst),
      .axi_arvalid_o          (arvalid),
      .axi_arready_i          (arready),
      .axi_rid_i              (rid),
      .axi_rdata_i            (rdata),
      .axi_rresp_i            (rresp),
      .axi_rlast_i            (rlast),
      .axi_rvalid_i           (rvalid),
      .axi_rready_o           (rready),
      .fflags_valid_o         (fflags_valid),
      .fflags_o               (fflags),
      .vxsat_valid_o          (vxsat_valid),
      .drained_o              (drained),
      .mem_busy_o             (mem_busy),
      .bus_error_o            (bus_error),
      .bus_error_addr_o       (bus_error_addr),
      .bus_error_clear_i      (bus_error_clear)
  );

  ev_issue_bfm u_issue (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .issue_valid     (issue_valid),
      .issue_ready     (issue_ready),
      .issue_insn      (issue_insn),
      .issue_rs1       (issue_rs1),
      .issue_rs2       (issue_rs2),
      .issue_frm       (issue_frm),
      .issue_vxrm      (issue_vxrm),
      .issue_trap_taken(issue_trap_taken),
      .resp_valid      (resp_valid),
      .resp_ready      (resp_ready),
      .resp_kind       (resp_kind),
      .resp_value      (resp_value),
      .resp_cause      (resp_cause),
      .resp_elem       (resp_elem),
      .resp_tval       (resp_tval),
      .fflags_valid    (fflags_valid),
      .fflags          (fflags),
      .vxsat_valid     (vxsat_valid),
      .mem_busy        (mem_busy)
  );

  ev_mmu_bfm u_mmu (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .req_valid        (mmu_req_valid),
      .req_ready        (mmu_req_ready),
      .req_vpn          (mmu_req_vpn),
      .req_store        (mmu_req_store),
      .resp_valid       (mmu_resp_valid),
      .resp_ppn         (mmu_resp_ppn),
      .resp_size        (mmu_resp_size),
      .resp_read        (mmu_resp_read),
      .resp_write       (mmu_resp_write),
      .resp_page_fault  (mmu_resp_page_fault),
      .resp_access_fault(mmu_resp_access_fault),
      .flush_req        (mmu_flush_req),
      .flush_ack        (mmu_flush_ack)
  );

  ev_axi_slave_bfm u_axi (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  ev_tb_cov u_cov (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .resp_valid           (resp_valid),
      .resp_ready           (resp_ready),
      .resp_kind            (resp_kind),
      .resp_cause           (resp_cause),
      .resp_elem            (resp_elem),
      .rvalid               (rvalid),
      .rready               (rready),
      .rresp                (rresp),
      .bvalid               (bvalid),
      .bready               (bready),
      .bresp                (bresp),
      .mmu_resp_valid       (mmu_resp_valid),
      .mmu_resp_size        (mmu_resp_size),
      .mmu_resp_page_fault  (mmu_resp_page_fault),
      .mmu_resp_access_fault(mmu_resp_access_fault)
  );

  // Outputs in reset
  always @(posedge clk) begin
    if (!rst_n && cycle > 0) begin
      if (issue_ready || resp_valid || mmu_req_valid || mmu_flush_ack || awvalid || wvalid ||
          bready || arvalid || rready || fflags_valid || vxsat_valid)
        tb_error($sformatf({"reset: output high while rst_ni is low: issue_ready %b resp_valid %b",
                            " mmu_req_valid %b flush_ack %b awvalid %b wvalid %b bready %b",
                            " arvalid %b rready %b fflags_valid %b vxsat_valid %b"}, issue_ready,
                           resp_valid, mmu_req_valid, mmu_flush_ack, awvalid, wvalid, bready,
                           arvalid, rready, fflags_valid, vxsat_valid));
    end
  end

  // mem_busy_o and drained_o against the bus, sampled between edges
  always @(negedge clk) begin
    if (rst_n && !mem_busy && (u_axi.writes_pending() > 0 || awvalid || wvalid))
      tb_error("mem_busy_o low while a vector store has AXI writes outstanding");
    if (rst_n && drained && (u_axi.writes_pending() > 0 || awvalid || wvalid || arvalid ||
                             u_axi.reads_pending() > 0))
      tb_error("drained_o high while AXI transfers are outstanding");
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > max_cycles && !finishing) begin
      tb_error($sformatf("watchdog: test still running after %0d cycles", max_cycles));
      finish_test();
    end
  end

  // Bus error monitor
  bit bus_error_seen = 0;
  logic [55:0] bus_error_addr_seen;
  always @(posedge clk) begin
    if (rst_n && bus_error && !bus_error_seen) begin
      bus_error_seen = 1;
      bus_error_addr_seen = bus_error_addr;
    end
  end

  // Test dispatch. Every test task runs in a process of its own, which Verilator turns into a
  // coroutine of its own, so the tests compile in parallel instead of as one function.
  // run_test starts all the processes and waits until each has finished or passed.
  int test_processes = 0;
  int test_processes_done = 0;
  int tests_chosen = 0;
  int skip_counts_printed = 0;
  bit test_start = 0;

  task automatic run_test(input string name);
    test_start = 1;
    wait (test_processes_done == test_processes);
    if (tests_chosen == 0) tb_error($sformatf("unknown test %s", name));
    if (tests_chosen > 1) tb_error($sformatf("test %s runs in %0d processes", name, tests_chosen));
    if ((name.substr(0, 6) == "random_" || name == "decode_sweep") && skip_counts_printed == 0)
      tb_error($sformatf("random test %s printed no count of skipped draws", name));
  endtask

  // A process for one test task without arguments that vary by name
  `define EV_TEST(NAME, CALL) \
  initial begin \
    test_processes++; \
    wait (test_start); \
    if (test_name == NAME) begin \
      tests_chosen++; \
      CALL; \
    end \
    test_processes_done++; \
  end

  `include "ev_tb_util.svh"
  `include "ev_top_tests.svh"

  task automatic finish_test();
    string coverage_file;
    finishing = 1;
    if ($value$plusargs("COVERAGE_FILE=%s", coverage_file) &&
        ev_tb_coverage_write(coverage_file) == 0)
      tb_error("coverage: +COVERAGE_FILE given, but the testbench was built without coverage");
    $display("program checksum 0x%016h over %0d instructions and %0d scalar accesses",
             u_issue.program_checksum, u_issue.accepted,
             u_issue.scalar_loads + u_issue.scalar_stores);
    $display("test ends at cycle %0d", cycle);
    if (error_count == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %s (%0d errors)", test_name, first_error, error_count);
    $fflush();
    exit(error_count == 0 ? 0 : 2);
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 2_000_000;
    if ($test$plusargs("VERBOSE")) verbose = 1;
    // +ERROR_LINES prints more than the first 20 errors, for diagnosis
    if (!$value$plusargs("ERROR_LINES=%d", error_lines)) error_lines = 20;
    rng_seed(seed);
    // +BUS_SEED reseeds the bus models alone, so the program stays that of +SEED
    if ($value$plusargs("BUS_SEED=%d", bus_seed)) rng_seed_bus(bus_seed);
    $display("test %s seed %0d", test_name, seed);
    ev_ref_model_pkg::reset_state();
    ev_ref_model_pkg::clear_flags();
    setup_memory_map();
    // +RESET_CYCLES is the number of rising edges with rst_ni low at power-up
    if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = 5;
    if (reset_cycles < 1) begin
      tb_error($sformatf("+RESET_CYCLES=%0d, a reset lasts at least one cycle", reset_cycles));
      finish_test();
    end
    // The first edge samples power-up state before reset has acted on it, so assertions are
    // off for the first two edges in reset, and on from the first edge with rst_ni high
    // when the reset is shorter.
    $assertoff;
    repeat ((reset_cycles < 2) ? reset_cycles : 2) @(posedge clk);
    // +RTL_ASSERT_OFF is for diagnosis only and never used in a test list
    if (!$test$plusargs("RTL_ASSERT_OFF")) $asserton;
    repeat ((reset_cycles < 2) ? 0 : reset_cycles - 2) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
    run_test(test_name);
    end_of_test_checks();
    finish_test();
  end

endmodule
