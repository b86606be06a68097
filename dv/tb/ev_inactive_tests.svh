// Masked accesses with pages that only inactive elements touch

  // AR and AW bursts and W beats while a case runs. A W beat is placed by the AW bursts in
  // order, which holds because the AXI model takes no W beat ahead of its AW.
  typedef struct {
    string channel;
    longint unsigned addr;
    int beats;
    logic [31:0] strobe;
    longint at;
  } port_access_t;

  bit port_log_on = 0;
  port_access_t port_log[$];
  longint unsigned port_aw_addr_q[$];
  int port_aw_beats_q[$];
  int port_w_beat = 0;

  function automatic void port_note(string channel, longint unsigned addr, int beats,
                                    logic [31:0] strobe);
    port_access_t a;
    a.channel = channel;
    a.addr = addr;
    a.beats = beats;
    a.strobe = strobe;
    a.at = longint'(cycle);
    port_log.push_back(a);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      port_aw_addr_q.delete();
      port_aw_beats_q.delete();
      port_w_beat = 0;
    end else begin
      if (port_log_on && arvalid && arready) port_note("AR", 64'(araddr), int'(arlen) + 1, 0);
      if (awvalid && awready) begin
        port_aw_addr_q.push_back(64'(awaddr));
        port_aw_beats_q.push_back(int'(awlen) + 1);
        if (port_log_on) port_note("AW", 64'(awaddr), int'(awlen) + 1, 0);
      end
      if (wvalid && wready && port_aw_addr_q.size() > 0) begin
        if (port_log_on)
          port_note("W", (port_aw_addr_q[0] & ~64'h1F) + 64'(32 * port_w_beat), 1, wstrb);
        port_w_beat++;
        if (port_w_beat == port_aw_beats_q[0]) begin
          void'(port_aw_addr_q.pop_front());
          void'(port_aw_beats_q.pop_front());
          port_w_beat = 0;
        end
      end
    end
  end

  // Every logged access must lie on a physical page of an active element
  function automatic void check_port_pages(string where, longint unsigned pages[$]);
    int count_ar = 0;
    int count_aw = 0;
    int count_w = 0;
    int outside = 0;
    foreach (port_log[k]) begin
      longint unsigned page = port_log[k].addr & ~64'hFFF;
      string beats = (port_log[k].beats == 1) ? "beat" : "beats";
      bit allowed = 0;
      foreach (pages[p]) if (pages[p] == page) allowed = 1;
      if (port_log[k].channel == "AR") count_ar++;
      else if (port_log[k].channel == "AW") count_aw++;
      else count_w++;
      if (allowed) continue;
      outside++;
      if (outside > 4) continue;
      if (port_log[k].channel == "W")
        tb_error($sformatf("%s: W beat at 0x%0h with WSTRB 0x%08h, on a page no active element touches",
                           where, port_log[k].addr, port_log[k].strobe));
      else
        tb_error($sformatf("%s: %s burst at 0x%0h of %0d %s, on a page no active element touches",
                           where, port_log[k].channel, port_log[k].addr, port_log[k].beats,
                           beats));
    end
    if (outside > 4)
      tb_error($sformatf("%s: %0d transfers on pages no active element touches", where, outside));
    tb_info($sformatf("%s: AR %0d, AW %0d, W beats %0d, off the active pages %0d", where,
                      count_ar, count_aw, count_w, outside));
  endfunction

  // One masked instruction alone on the port, answered no-fault, with the memory compared after
  task automatic inactive_case(input string where, input logic [31:0] insn,
                               input longint unsigned va, input longint unsigned stride,
                               input longint unsigned pages[$]);
    wait_drained();
    port_log.delete();
    port_log_on = 1;
    u_issue.issue(insn, va, stride);
    expect_response(where, RESP_NOFAULT);
    wait_drained();
    port_log_on = 0;
    check_port_pages(where, pages);
    compare_memory_now(where);
  endtask

  // v0 from a 64-byte block at the given address, through vl1r.v
  task automatic load_v0(input longint unsigned va, input int set_bit = -1);
    for (int b = 0; b < VLENB; b++) preload_va(va + 64'(b), 8'h00);
    if (set_bit >= 0) preload_va(va + 64'(set_bit / 8), 8'(1 << (set_bit % 8)));
    u_issue.issue(enc_vlr(1, 8, 0, X_BASE), va);
  endtask

  // Masked unit-stride, segment, fault-only-first, strided and indexed accesses on pages that
  // only inactive elements touch: no AR, AW or W may reach such a page, readable, unmapped or
  // not. Pages that hold an active element may also carry beats of inactive bytes.
  task automatic test_mask_noaccess();
    longint unsigned none[$];
    longint unsigned pages[$];
    longint unsigned indices[$];
    longint unsigned mask_area = VA_INIT + 64'h3800;
    longint unsigned small_page = 64'h1000_5000;
    longint unsigned page_of[int];
    for (int p = 2; p <= 10; p++) page_of[p] = VA_DATA + 64'(p * 4096);
    init_registers();
    bus_quiet();
    u_issue.mode = MODE_STEP;
    map_4k(small_page, PA_INIT + 64'h5000);

    // v0 = 0, e16 m1, vl 2, at 0x10005100
    load_v0(mask_area);
    vsetvli(16, 0, 2);
    inactive_case("vle16.v v8, v0.t with v0 = 0 and vl 2", enc_vle(16, 8, X_BASE, 0),
                  small_page + 64'h100, 0, none);
    inactive_case("vse16.v v8, v0.t with v0 = 0 and vl 2", enc_vse(16, 8, X_BASE, 0),
                  small_page + 64'h100, 0, none);

    // e8 m8 vl 512 from 64 bytes below the end of page 2: element 0 active, 64 to 511 on page 3
    load_v0(mask_area + 64'h40, 0);
    vsetvli(8, 3, 512);
    pages.delete();
    pages.push_back(data_pa(2));
    inactive_case("vle8.v v8, v0.t, elements 64 to 511 inactive on the next page",
                  enc_vle(8, 8, X_BASE, 0), page_of[3] - 64'd64, 0, pages);
    inactive_case("vse8.v v8, v0.t, elements 64 to 511 inactive on the next page",
                  enc_vse(8, 8, X_BASE, 0), page_of[3] - 64'd64, 0, pages);

    // the active element on the second page: e8 m2 vl 128, element 100 active
    load_v0(mask_area + 64'h80, 100);
    vsetvli(8, 1, 128);
    pages.delete();
    pages.push_back(data_pa(3));
    inactive_case("vle8.v v8, v0.t, elements 0 to 63 inactive on the page before",
                  enc_vle(8, 8, X_BASE, 0), page_of[3] - 64'd64, 0, pages);
    inactive_case("vse8.v v8, v0.t, elements 0 to 63 inactive on the page before",
                  enc_vse(8, 8, X_BASE, 0), page_of[3] - 64'd64, 0, pages);

    // segments and fault-only-first with v0 = 0, e16 m1, vl 4
    load_v0(mask_area);
    vsetvli(16, 0, 4);
    inactive_case("vlseg2e16.v v8, v0.t with v0 = 0", enc_segment(0, 2, 16, 8, 0),
                  page_of[4] + 64'h100, 0, none);
    inactive_case("vsseg3e16.v v8, v0.t with v0 = 0", enc_segment(1, 3, 16, 8, 0),
                  page_of[4] + 64'h200, 0, none);
    inactive_case("vle16ff.v v8, v0.t with v0 = 0", enc_vleff(16, 8, X_BASE, 0),
                  page_of[5] + 64'h100, 0, none);
    inactive_case("vlseg2e16ff.v v8, v0.t with v0 = 0", enc_segment_ff(2, 16, 8, 0),
                  page_of[5] + 64'h200, 0, none);

    // strided and indexed with v0 = 0
    inactive_case("vlse16.v v8, v0.t with v0 = 0", enc_vlse(16, 8, X_BASE, X_STRIDE, 0),
                  page_of[4] + 64'h300, 100, none);
    inactive_case("vsse16.v v8, v0.t with v0 = 0", enc_vsse(16, 8, X_BASE, X_STRIDE, 0),
                  page_of[4] + 64'h300, 100, none);
    for (int k = 0; k < 4; k++) indices.push_back(64'(6 * k));
    load_indices(16, 0, INDEX_GROUP, indices);
    load_v0(mask_area);
    vsetvli(16, 0, 4);
    inactive_case("vluxei16.v v8, v0.t with v0 = 0", enc_indexed(0, 0, 16, 8, INDEX_GROUP, 1, 0),
                  page_of[4] + 64'h400, 0, none);
    inactive_case("vsoxei16.v v8, v0.t with v0 = 0", enc_indexed(1, 1, 16, 8, INDEX_GROUP, 1, 0),
                  page_of[4] + 64'h400, 0, none);
    dump_and_check("after the accesses without an active element");

    // element 0 active 8 bytes below an unmapped page, elements 2 to 15 on it, then the same
    // with the page mapped but page-faulting
    load_v0(mask_area + 64'h40, 0);
    pages.delete();
    pages.push_back(data_pa(6));
    for (int variant = 0; variant < 2; variant++) begin
      string what = variant ? "page-faulting" : "unmapped";
      if (variant == 0) unmap_4k(page_of[7]);
      else begin
        map_4k(page_of[7], data_pa(7));
        set_fault_4k(page_of[7], 1, 0);
        wait_drained();
        u_mmu.flush();
      end
      vsetvli(32, 0, 16);
      inactive_case({"vle32.v v8, v0.t, elements 2 to 15 inactive on the ", what, " page"},
                    enc_vle(32, 8, X_BASE, 0), page_of[7] - 64'd8, 0, pages);
      inactive_case({"vse32.v v8, v0.t, elements 2 to 15 inactive on the ", what, " page"},
                    enc_vse(32, 8, X_BASE, 0), page_of[7] - 64'd8, 0, pages);
      inactive_case({"vle32ff.v v8, v0.t, elements 2 to 15 inactive on the ", what, " page"},
                    enc_vleff(32, 8, X_BASE, 0), page_of[7] - 64'd8, 0, pages);
      inactive_case({"vlseg2e32.v v8, v0.t, segments 1 to 15 inactive on the ", what, " page"},
                    enc_segment(0, 2, 32, 8, 0), page_of[7] - 64'd8, 0, pages);
      inactive_case({"vsseg2e32.v v8, v0.t, segments 1 to 15 inactive on the ", what, " page"},
                    enc_segment(1, 2, 32, 8, 0), page_of[7] - 64'd8, 0, pages);
      inactive_case({"vlse32.v v8, v0.t, elements 2 to 15 inactive on the ", what, " page"},
                    enc_vlse(32, 8, X_BASE, X_STRIDE, 0), page_of[7] - 64'd8, 4, pages);
      dump_and_check({"after the accesses beside the ", what, " page"});
    end
    map_4k(page_of[7], data_pa(7));
    wait_drained();
    u_mmu.flush();
  endtask

  `EV_TEST("mask_noaccess", test_mask_noaccess())
