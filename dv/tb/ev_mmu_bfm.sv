// Sv39 MMU model: translation answers in request order, fault injection, micro-TLB flush
module ev_mmu_bfm
  import ev_tb_pkg::*;
  import ev_ref_mem_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        req_valid,
    output logic        req_ready,
    input  logic [26:0] req_vpn,
    input  logic        req_store,
    output logic        resp_valid,
    output logic [43:0] resp_ppn,
    output logic [ 1:0] resp_size,
    output logic        resp_read,
    output logic        resp_write,
    output logic        resp_page_fault,
    output logic        resp_access_fault,
    output logic        flush_req,
    input  logic        flush_ack
);

  int latency_min = 1;
  int latency_max = 6;
  int ready_pct = 100;

  // Pages whose translation changed without a flush: asking for one is an error
  bit stale_vpn[longint unsigned];

  longint unsigned requests = 0;
  longint unsigned requests_during_flush = 0;
  int request_count_of[longint unsigned];

  // Requests per page while a test counts them, keyed by page size and page number
  bit page_count_on = 0;
  int page_requests[longint unsigned];

  function automatic longint unsigned page_key(longint unsigned vpn, int size);
    if (size == 2) return (64'd2 << 40) | (vpn >> 18);
    if (size == 1) return (64'd1 << 40) | (vpn >> 9);
    return vpn;
  endfunction

  typedef struct {
    xlat_t x;
    longint ready_cycle;
  } answer_t;
  answer_t answer_q[$];

  logic req_pending;
  logic [26:0] req_vpn_q;
  logic req_store_q;
  logic flushing;
  int flush_cycles = 0;
  longint last_ack_cycle = -1;

  // First edge of the current flush request and first edge of the current translation request
  longint flush_start = 0;
  longint request_start = 0;

  initial begin
    req_ready = 0;
    resp_valid = 0;
    resp_ppn = 0;
    resp_size = 0;
    resp_read = 0;
    resp_write = 0;
    resp_page_fault = 0;
    resp_access_fault = 0;
    flush_req = 0;
    flushing = 0;
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      answer_q.delete();
      req_pending <= 0;
    end else begin
      if (req_pending && (!req_valid || req_vpn != req_vpn_q || req_store != req_store_q))
        tb_error("MMU: request dropped or changed before ready");
      if (req_valid && !req_pending) request_start = longint'(cycle);
      if (flush_req && flush_cycles == 0) flush_start = longint'(cycle);
      req_pending <= req_valid && !req_ready;
      req_vpn_q <= req_vpn;
      req_store_q <= req_store;
      if (req_valid && req_ready) begin
        answer_t a;
        a.x = lookup(64'(req_vpn), req_store);
        a.ready_cycle = longint'(cycle) + rnd_range_of(RNG_MMU, latency_min, latency_max);
        answer_q.push_back(a);
        requests++;
        if (verbose)
          tb_info($sformatf("mmu request vpn 0x%0h store %0d (%0d outstanding)", req_vpn,
                            req_store, answer_q.size()));
        if (page_count_on) begin
          automatic longint unsigned key = page_key(64'(req_vpn), a.x.found ? a.x.size : 0);
          if (page_requests.exists(key)) page_requests[key]++;
          else page_requests[key] = 1;
        end
        if (request_count_of.exists(64'(req_vpn))) request_count_of[64'(req_vpn)]++;
        else request_count_of[64'(req_vpn)] = 1;
        if (stale_vpn.exists(64'(req_vpn)))
          tb_error($sformatf("MMU: page 0x%0h asked again after its check, without a flush",
                             64'(req_vpn) << 12));
        // A check under way at the flush request may still ask. A request that starts after
        // the flush request is an error unless a memory instruction accepted before it is still
        // unanswered, because no check may start until the acknowledge.
        if (flush_req && flush_cycles > 0 && request_start > flush_start) begin
          requests_during_flush++;
          if (!ev_tb_top.u_issue.mem_open_before(flush_start))
            tb_error($sformatf({"MMU: request for page 0x%0h between flush request and",
                                " acknowledge, from a check that started after the request"},
                               64'(req_vpn) << 12));
        end
      end
      if (flush_ack && !flush_req) tb_error("MMU: flush acknowledge without a request");
      if (flush_ack) last_ack_cycle = longint'(cycle);
      flush_cycles <= (flush_req && !flush_ack) ? flush_cycles + 1 : 0;
    end
  end

  always @(negedge clk_i) begin
    if (!rst_ni) begin
      req_ready <= 0;
      resp_valid <= 0;
    end else begin
      req_ready <= rnd_pct_of(RNG_MMU, ready_pct);
      if (answer_q.size() > 0 && answer_q[0].ready_cycle <= longint'(cycle)) begin
        automatic answer_t a = answer_q.pop_front();
        automatic logic [43:0] ppn = 44'(a.x.ppn);
        if (verbose)
          tb_info($sformatf("mmu answer ppn 0x%0h size %0d pf %0d af %0d", a.x.ppn, a.x.size,
                            a.x.page_fault, a.x.access_fault));
        // low VPN bits of large pages are ignored, so they are scrambled
        if (a.x.size == 1) ppn[8:0] = rnd64_of(RNG_MMU)[8:0];
        if (a.x.size == 2) ppn[17:0] = rnd64_of(RNG_MMU)[17:0];
        resp_valid <= 1;
        resp_ppn <= a.x.found ? ppn : 44'(rnd64_of(RNG_MMU));
        resp_size <= 2'(a.x.size);
        resp_read <= a.x.read;
        resp_write <= a.x.write;
        resp_page_fault <= a.x.page_fault;
        resp_access_fault <= a.x.access_fault;
      end else begin
        resp_valid <= 0;
        resp_ppn <= 44'(rnd64_of(RNG_MMU));
        resp_page_fault <= rnd64_of(RNG_MMU)[0];
        resp_access_fault <= rnd64_of(RNG_MMU)[0];
      end
    end
  end

  // Flush the micro-TLB. The request rises at the next falling edge, or at once with now set
  // (called on a falling edge). The task returns on the falling edge after the acknowledge, in
  // the cycle the request is lowered, so a test may change the page table from there.
  task automatic flush(input int timeout = 20000, input bit now = 0);
    int waited = 0;
    if (!now) @(negedge clk_i);
    flush_req = 1;
    flushing = 1;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!flush_ack && waited < timeout);
    if (!flush_ack) begin
      tb_error("MMU: flush not acknowledged");
    end else if (answer_q.size() != 0) begin
      tb_error("MMU: flush acknowledged with translations outstanding");
    end
    stale_vpn.delete();
    @(negedge clk_i);
    flush_req = 0;
    flushing = 0;
  endtask

  function automatic void reset_state();
    answer_q.delete();
    flush_req = 0;
    flushing = 0;
  endfunction

endmodule
