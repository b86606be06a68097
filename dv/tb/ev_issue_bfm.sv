// Issue side of the core: sends instructions, takes responses and traps, collects flags
module ev_issue_bfm
  import ev_tb_pkg::*;
  import ev_ref_mem_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        issue_valid,
    input  logic        issue_ready,
    output logic [31:0] issue_insn,
    output logic [63:0] issue_rs1,
    output logic [63:0] issue_rs2,
    output logic [ 2:0] issue_frm,
    output logic [ 1:0] issue_vxrm,
    output logic        issue_trap_taken,
    input  logic        resp_valid,
    output logic        resp_ready,
    input  logic [ 2:0] resp_kind,
    input  logic [63:0] resp_value,
    input  logic [ 3:0] resp_cause,
    input  logic [ 8:0] resp_elem,
    input  logic [63:0] resp_tval,
    input  logic        fflags_valid,
    input  logic [ 4:0] fflags,
    input  logic        vxsat_valid,
    input  logic        mem_busy
);

  issue_mode_e mode = MODE_STEP;
  logic [2:0] frm = FRM_RNE;
  logic [1:0] vxrm = 0;
  int resp_ready_pct = 100;
  int withdraw_pct = 50;
  int trap_delay_max = 2;
  int issue_timeout = 20000;
  bit offer_in_reset = 0;
  // With no_gap set, an instruction is offered in the cycle after the last acceptance
  bit no_gap = 0;

  // With skip_unknown set, issue() drops an instruction whose address, activity or scalar
  // answer rests on register bytes the model does not know, and counts it
  bit skip_unknown = 0;
  int skipped_unknown = 0;

  typedef struct {
    resp_t expected;
    logic [31:0] insn;
    longint accept_cycle;
    int number;
    bit is_mem;
    logic [63:0] vtype;
    int unsigned vl;
    int unsigned vstart;
    logic [2:0] frm;
  } pending_t;
  pending_t pending_q[$];

  // Counters and measurements
  int accepted = 0;
  int responses = 0;
  int traps_seen = 0;
  int traps_taken = 0;
  bit trap_open = 0;
  logic [4:0] fflags_seen = 0;
  int vxsat_seen = 0;
  longint last_accept_cycle = -1;
  longint last_resp_cycle = -1;
  longint last_answer_latency = -1;
  resp_t last_resp;
  resp_t last_expected;

  // Illegal answers of the model, and the instructions whose legality the model and the
  // design answer differently
  int illegal_expected = 0;
  string legality_log[$];
  int accept_cycles[$];
  bit record_accepts = 0;

  // Acceptance and first offer of every response while record_answers is set
  typedef struct {
    int number;
    logic [31:0] insn;
    bit is_mem;
    longint accept_cycle;
    longint offer_cycle;
  } answer_time_t;
  answer_time_t answer_log[$];
  bit record_answers = 0;

  // Program as accepted, scalar accesses included, so that runs of one seed can be compared
  longint unsigned program_checksum = 0;
  int scalar_loads = 0;
  int scalar_stores = 0;
  int scalar_busy_cycles = 0;

  logic resp_pending;
  resp_t resp_q;

  initial begin
    issue_valid = 0;
    issue_insn = 0;
    issue_rs1 = 0;
    issue_rs2 = 0;
    issue_frm = 0;
    issue_vxrm = 0;
    issue_trap_taken = 0;
    resp_ready = 0;
  end

  function automatic void reset_state();
    pending_q.delete();
    request_q.delete();
    requests_done = requests_posted;
    responses = accepted;
    trap_open = 0;
    traps_seen = 0;
    traps_taken = 0;
  endfunction

  // Handshakes at the rising edge
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      resp_pending <= 0;
    end else begin
      if (issue_valid && issue_ready) begin
        pending_t p;
        if (trap_open)
          tb_error($sformatf("issue: 0x%08h accepted behind a trap before issue_trap_taken_i",
                             issue_insn));
        ev_tb_top.u_cov.sample_insn(issue_insn, issue_frm);
        p.vtype = ev_ref_model_pkg::vtype;
        p.vl = ev_ref_model_pkg::vl;
        p.vstart = ev_ref_model_pkg::vstart;
        p.frm = issue_frm;
        p.expected = ev_ref_model_pkg::execute(issue_insn, issue_rs1, issue_rs2, issue_frm,
                                               issue_vxrm);
        p.insn = issue_insn;
        p.accept_cycle = longint'(cycle);
        p.number = accepted;
        p.is_mem = ev_ref_model_pkg::last_is_mem;
        pending_q.push_back(p);
        program_checksum = checksum_add(program_checksum, {32'(issue_insn), 24'd0, issue_vxrm,
                                                           3'(issue_frm), 3'd0});
        program_checksum = checksum_add(program_checksum, issue_rs1);
        program_checksum = checksum_add(program_checksum, issue_rs2);
        accepted++;
        last_accept_cycle = longint'(cycle);
        if (record_accepts) accept_cycles.push_back(int'(cycle));
        if (verbose)
          tb_info($sformatf("issue #%0d 0x%08h rs1=0x%0h rs2=0x%0h frm=%0d -> %s", p.number,
                            issue_insn, issue_rs1, issue_rs2, issue_frm, resp_str(p.expected)));
        if (p.expected.kind == RESP_FAULT || p.expected.kind == RESP_ILLEGAL) trap_open = 1;
      end
      if (issue_trap_taken) trap_open = 0;

      // response stability
      if (resp_pending && (!resp_valid || resp_kind != resp_q.kind || resp_value != resp_q.value ||
                           resp_cause != resp_q.cause || resp_elem != resp_q.elem ||
                           resp_tval != resp_q.tval))
        tb_error("response: fields changed or valid dropped before ready");
      resp_pending <= resp_valid && !resp_ready;
      resp_q.kind <= resp_kind;
      resp_q.value <= resp_value;
      resp_q.cause <= resp_cause;
      resp_q.elem <= resp_elem;
      resp_q.tval <= resp_tval;

      if (resp_valid && pending_q.size() > 0 && !resp_pending) begin
        if (pending_q[0].is_mem) last_answer_latency = longint'(cycle) - pending_q[0].accept_cycle;
        if (record_answers) begin
          answer_time_t a;
          a.number = pending_q[0].number;
          a.insn = pending_q[0].insn;
          a.is_mem = pending_q[0].is_mem;
          a.accept_cycle = pending_q[0].accept_cycle;
          a.offer_cycle = longint'(cycle);
          answer_log.push_back(a);
        end
      end

      if (resp_valid && resp_ready) check_response();

      if (fflags_valid) fflags_seen |= fflags;
      if (vxsat_valid) vxsat_seen++;
    end
  end

  function automatic void check_response();
    pending_t p;
    resp_t seen;
    resp_t e;
    bit bad = 0;
    seen.kind = resp_kind;
    seen.value = resp_value;
    seen.cause = resp_cause;
    seen.elem = resp_elem;
    seen.tval = resp_tval;
    last_resp = seen;
    last_resp_cycle = longint'(cycle);
    responses++;
    if (pending_q.size() == 0) begin
      tb_error($sformatf("response %s without an accepted instruction", resp_str(seen)));
      return;
    end
    p = pending_q.pop_front();
    e = p.expected;
    last_expected = e;
    if (e.kind == RESP_ILLEGAL) illegal_expected++;
    if ((seen.kind == RESP_ILLEGAL) != (e.kind == RESP_ILLEGAL))
      legality_log.push_back($sformatf({"#%0d 0x%08h at vtype 0x%0h vl %0d vstart %0d frm %0d:",
                                        " model %s, design %s"}, p.number, p.insn, p.vtype, p.vl,
                                       p.vstart, p.frm, resp_str(e), resp_str(seen)));
    if (seen.kind != e.kind) bad = 1;
    else if ((e.kind == RESP_VALUE || e.kind == RESP_TRIM) && seen.value != e.value) bad = 1;
    else if (e.kind == RESP_FAULT &&
             (seen.cause != e.cause || seen.elem != e.elem || seen.tval != e.tval))
      bad = 1;
    else if (e.kind == RESP_ILLEGAL && (seen.cause != e.cause || seen.tval != e.tval)) bad = 1;
    if (bad)
      tb_error($sformatf("response of #%0d 0x%08h: expected %s, seen %s", p.number, p.insn,
                         resp_str(e), resp_str(seen)));
    if (seen.kind == RESP_FAULT || seen.kind == RESP_ILLEGAL) traps_seen++;
  endfunction

  // Core side: take the trap some cycles after a fault or illegal response
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      issue_trap_taken <= 0;
      resp_ready <= 0;
    end else begin
      resp_ready <= rnd_pct_of(RNG_CORE, resp_ready_pct);
      issue_trap_taken <= 0;
      if (traps_taken < traps_seen && !issue_trap_taken &&
          rnd_range_of(RNG_CORE, 0, trap_delay_max) == 0) begin
        issue_trap_taken <= 1;
        traps_taken++;
      end
    end
  end

  // A memory instruction accepted before the given cycle still waits for its response, so its
  // page check may still be under way
  function automatic bit mem_open_before(longint start);
    foreach (pending_q[k]) if (pending_q[k].is_mem && pending_q[k].accept_cycle < start) return 1;
    return 0;
  endfunction

  // Number of the oldest instruction without its response, -1 when there is none
  function automatic int oldest_unanswered();
    return (pending_q.size() > 0) ? pending_q[0].number : -1;
  endfunction

  function automatic bit trap_owed();
    return traps_taken < traps_seen || issue_trap_taken;
  endfunction

  // Offer one instruction; returns when it is accepted (and answered, by mode). The driving
  // runs in one process so that the simulator does not copy it into every caller.
  typedef enum int {
    REQUEST_INSN,
    REQUEST_LOAD,
    REQUEST_STORE
  } request_kind_e;

  typedef struct {
    request_kind_e kind;
    logic [31:0] insn;
    logic [63:0] rs1;
    logic [63:0] rs2;
    int size;
  } request_t;
  request_t request_q[$];
  int requests_posted = 0;
  int requests_done = 0;
  logic [63:0] scalar_load_value;

  task automatic issue(input logic [31:0] insn, input logic [63:0] rs1 = 0,
                       input logic [63:0] rs2 = 0);
    int id;
    request_t r;
    if (skip_unknown && ev_ref_model_pkg::unknown_operand(insn)) begin
      skipped_unknown++;
      return;
    end
    id = requests_posted;
    r.kind = REQUEST_INSN;
    r.insn = insn;
    r.rs1 = rs1;
    r.rs2 = rs2;
    r.size = 0;
    request_q.push_back(r);
    requests_posted++;
    wait (requests_done > id);
  endtask

  // A scalar load or store of the core between two instructions, of 1 to 8 bytes at a virtual
  // address; a load returns its value in data
  task automatic scalar_access(input bit store, input longint unsigned va, input int size,
                               inout logic [63:0] data);
    int id = requests_posted;
    request_t r;
    r.kind = store ? REQUEST_STORE : REQUEST_LOAD;
    r.insn = 0;
    r.rs1 = va;
    r.rs2 = data;
    r.size = size;
    request_q.push_back(r);
    requests_posted++;
    wait (requests_done > id);
    if (!store) data = scalar_load_value;
  endtask

  initial begin
    forever begin
      wait (request_q.size() > 0);
      if (request_q[0].kind == REQUEST_INSN)
        drive(request_q[0].insn, request_q[0].rs1, request_q[0].rs2);
      else perform_scalar(request_q[0].kind == REQUEST_STORE, request_q[0].rs1, request_q[0].size,
                          request_q[0].rs2);
      void'(request_q.pop_front());
      requests_done++;
    end
  end

  // The core holds a scalar access while mem_busy_o is high and behind an untaken trap. Once
  // both are clear it acts on the testbench memory at once. The DUT changes its outputs at the
  // rising edge only, so mem_busy_o is sampled whenever the clock is low.
  task automatic perform_scalar(input bit store, input longint unsigned va, input int size,
                                input logic [63:0] data);
    int waited = 0;
    if (clk_i !== 1'b0) @(negedge clk_i);
    while (!rst_ni || mem_busy || trap_owed()) begin
      @(negedge clk_i);
      waited++;
      if (waited > issue_timeout) begin
        tb_error($sformatf("watchdog: scalar %s at 0x%0h held by mem_busy_o for %0d cycles",
                           string'(store ? "store" : "load"), va, waited));
        fatal_stop();
      end
    end
    scalar_busy_cycles += waited;
    scalar_load_value = 0;
    for (int k = 0; k < size; k++) begin
      logic [3:0] cause;
      longint unsigned pa = translate(va + 64'(k), store, cause);
      byte unsigned seen;
      if (cause != 0) begin
        tb_error($sformatf("scalar %s: byte 0x%0h faults (cause %0d), the test picks mapped bytes",
                           string'(store ? "store" : "load"), va + 64'(k), cause));
        continue;
      end
      if (store) begin
        scalar_write(pa, data[8*k+:8]);
        ev_ref_model_pkg::wild_bytes.delete(pa);
        ev_ref_model_pkg::wild_writes.delete(pa);
        continue;
      end
      seen = bus_read(pa);
      scalar_load_value[8*k+:8] = seen;
      if (!ev_ref_model_pkg::wild_bytes.exists(pa) && !bus_byte_allowed(pa, seen))
        tb_error($sformatf({"scalar load at 0x%0h: byte 0x%0h reads 0x%02h with mem_busy_o low,",
                            " the vector stores before it leave 0x%02h"}, va, pa, seen,
                           model_read(pa)));
    end
    if (store) scalar_stores++;
    else scalar_loads++;
    if (verbose)
      tb_info($sformatf("scalar %s 0x%0h size %0d value 0x%0h after %0d cycles of mem_busy_o",
                        string'(store ? "store" : "load"), va, size,
                        store ? data : scalar_load_value,
                        waited));
    program_checksum = checksum_add(program_checksum, {va[61:0], store, 1'b1});
    program_checksum = checksum_add(program_checksum, store ? data : 64'(size));
  endtask

  task automatic drive(input logic [31:0] insn, input logic [63:0] rs1,
                       input logic [63:0] rs2);
    int waited = 0;
    int traps_at_offer;
    int number;
    if (!offer_in_reset && !no_gap) begin
      @(negedge clk_i);
      while (!rst_ni) @(negedge clk_i);
    end
    issue_valid = 1;
    issue_insn = insn;
    issue_rs1 = rs1;
    issue_rs2 = rs2;
    issue_frm = frm;
    issue_vxrm = vxrm;
    traps_at_offer = traps_seen;
    number = accepted;
    forever begin
      @(posedge clk_i);
      if (issue_valid && issue_ready) break;
      waited++;
      if (waited > issue_timeout) begin
        tb_error($sformatf("watchdog: 0x%08h held off the issue port for %0d cycles", insn,
                           waited));
        fatal_stop();
      end
      // a trap came back while this one waits: withdraw it for a while
      if (traps_seen != traps_at_offer && rnd_pct_of(RNG_CORE, withdraw_pct)) begin
        @(negedge clk_i);
        issue_valid = 0;
        issue_insn = rnd64_of(RNG_CORE)[31:0];
        repeat (rnd_range_of(RNG_CORE, 1, 3)) @(negedge clk_i);
        while (trap_owed()) @(negedge clk_i);
        issue_valid = 1;
        issue_insn = insn;
        traps_at_offer = traps_seen;
        @(posedge clk_i);
        if (issue_valid && issue_ready) break;
      end
      traps_at_offer = traps_seen;
    end
    @(negedge clk_i);
    issue_valid = 0;
    issue_insn = rnd64_of(RNG_CORE)[31:0];
    issue_rs1 = rnd64_of(RNG_CORE);
    issue_rs2 = rnd64_of(RNG_CORE);
    if (mode == MODE_STEP || (mode == MODE_MEMWAIT && ev_ref_model_pkg::last_is_mem))
      wait_response(number);
  endtask

  // Offer an instruction behind a trap: withdrawn in the cycle after the trap is taken. With
  // no_gap it is offered in the cycle after the last acceptance.
  task automatic offer_until_trap(input logic [31:0] insn, input logic [63:0] rs1,
                                  input logic [63:0] rs2, output bit was_accepted);
    int taken_at_offer = traps_taken;
    int waited = 0;
    if (!no_gap || clk_i !== 1'b0) @(negedge clk_i);
    issue_valid = 1;
    issue_insn = insn;
    issue_rs1 = rs1;
    issue_rs2 = rs2;
    issue_frm = frm;
    issue_vxrm = vxrm;
    was_accepted = 0;
    forever begin
      @(posedge clk_i);
      if (issue_valid && issue_ready) begin
        was_accepted = 1;
        break;
      end
      if (issue_trap_taken || traps_taken != taken_at_offer) break;
      waited++;
      if (waited > issue_timeout) begin
        tb_error("watchdog: no trap while an instruction waits behind it");
        fatal_stop();
      end
    end
    @(negedge clk_i);
    issue_valid = 0;
    issue_insn = rnd64_of(RNG_CORE)[31:0];
    while (trap_owed()) @(negedge clk_i);
  endtask

  // Wait until instruction number has its response and any trap is taken
  task automatic wait_response(input int number, input int timeout = 20000);
    int waited = 0;
    while ((responses <= number || trap_owed()) && waited < timeout) begin
      @(negedge clk_i);
      waited++;
    end
    if (waited >= timeout) begin
      tb_error($sformatf("watchdog: no response for instruction #%0d after %0d cycles", number,
                         timeout));
      fatal_stop();
    end
  endtask

  task automatic wait_all_responses(input int timeout = 50000);
    if (accepted > 0) wait_response(accepted - 1, timeout);
  endtask

  task automatic fatal_stop();
    ev_tb_top.finish_test();
  endtask

endmodule
