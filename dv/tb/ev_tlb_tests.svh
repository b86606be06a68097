// Micro-TLB replacement at the 16-entry bound, counted on the MMU port

  // Requests per 4 KiB page that the micro-TLB's replacement in turn gives for pages visited in
  // this order after a flush. A page leaves once 16 other pages have been filled after it, so a
  // visit asks the MMU exactly when the page is not among the last 16 filled.
  function automatic void tlb_expected_requests(input longint unsigned vpns[$],
                                                output int expected[longint unsigned]);
    longint unsigned held[$];
    expected.delete();
    foreach (vpns[k]) begin
      bit hit = 0;
      foreach (held[h]) if (held[h] == vpns[k]) hit = 1;
      if (hit) continue;
      expected[vpns[k]] = expected.exists(vpns[k]) ? expected[vpns[k]] + 1 : 1;
      held.push_back(vpns[k]);
      if (held.size() > 16) void'(held.pop_front());
    end
  endfunction

  function automatic longint unsigned tlb_vpn(longint unsigned va);
    return (va >> 12) & 64'h7FF_FFFF;
  endfunction

  // Compare the requests counted since the flush with the rule, page by page and in total
  function automatic void tlb_check_requests(input string where,
                                             input int expected[longint unsigned]);
    int wrong = 0;
    int asked = 0;
    int wanted = 0;
    foreach (expected[vpn]) wanted += expected[vpn];
    foreach (u_mmu.page_requests[key]) begin
      asked += u_mmu.page_requests[key];
      if (!expected.exists(key)) begin
        if (wrong < 6)
          tb_error($sformatf("%s: page 0x%0h asked for %0d times, no visit asks for it", where,
                             key << 12, u_mmu.page_requests[key]));
        wrong++;
      end
    end
    foreach (expected[vpn]) begin
      int seen = u_mmu.page_requests.exists(vpn) ? u_mmu.page_requests[vpn] : 0;
      if (seen != expected[vpn]) begin
        if (wrong < 6)
          tb_error($sformatf("%s: page 0x%0h asked for %0d times, the replacement rule gives %0d",
                             where, vpn << 12, seen, expected[vpn]));
        wrong++;
      end
    end
    if (asked != wanted)
      tb_error($sformatf("%s: %0d MMU requests, the replacement rule gives %0d", where, asked,
                         wanted));
    tb_info($sformatf("%s: %0d MMU requests for %0d pages (rule %0d)", where, asked,
                      u_mmu.page_requests.size(), wanted));
  endfunction

  // Instructions run one at a time after a flush while the MMU model counts their requests
  task automatic tlb_count_start();
    wait_drained();
    u_mmu.flush();
    u_mmu.page_requests.delete();
    u_mmu.page_count_on = 1;
  endtask

  task automatic tlb_count_stop();
    wait_drained();
    u_mmu.page_count_on = 0;
  endtask

  // Page 0 of the set, then `others` other pages, then page 0 again and the first other page.
  // With 15 others both come back as hits. With 16, page 0 has left, and its new fill takes
  // the place of the first other page, so that one is asked for again as well. With 17 both
  // have left before they come back. Shape 1 hits page 0 after 15 others, then fills a 16th
  // and comes back to page 0: the hit does not keep it, because the entries are replaced in
  // the order they were filled.
  function automatic void tlb_visit_pages(input int shape, input int others, output int pages[$]);
    pages.delete();
    if (shape == 1) begin
      for (int p = 0; p <= 15; p++) pages.push_back(p);
      pages.push_back(0);
      pages.push_back(16);
      pages.push_back(0);
      return;
    end
    for (int p = 0; p <= others; p++) pages.push_back(p);
    pages.push_back(0);
    pages.push_back(1);
  endfunction

  function automatic string tlb_case_name(input int shape, input int others);
    if (shape == 1) return "page 0 hit after 15 others, then a 16th filled, then page 0";
    return $sformatf("page 0 visited again after %0d others", others);
  endfunction

  // Indexed accesses whose elements visit the pages in that order, each element at its own
  // offset inside its page
  task automatic tlb_indexed_case(input int shape, input int others, input bit noisy);
    longint unsigned base = VA_DATA + 64'(20 * 4096);
    longint unsigned offsets[$];
    longint unsigned vpns[$];
    int pages[$];
    int expected[longint unsigned];
    string timing = noisy ? "noisy MMU" : "one-cycle MMU";
    tlb_visit_pages(shape, others, pages);
    foreach (pages[k]) begin
      offsets.push_back(64'(pages[k] * 4096 + 64 + 8 * k));
      vpns.push_back(tlb_vpn(base + offsets[k]));
    end
    tlb_expected_requests(vpns, expected);
    load_indices(64, 3, INDEX_GROUP - 8, offsets);
    if (noisy) bus_noisy();
    else bus_quiet();
    vsetvli(64, 3, offsets.size());
    for (int form = 0; form < 3; form++) begin
      string name = (form == 0) ? "vluxei64" : (form == 1) ? "vsoxei64" : "vsuxei64";
      string where = $sformatf("%s, %s, %s", name, tlb_case_name(shape, others), timing);
      tlb_count_start();
      u_issue.issue(enc_indexed(form != 0, form == 1, 64, (form == 0) ? 0 : 8, INDEX_GROUP - 8,
                                1, 1), base);
      tlb_count_stop();
      tlb_check_requests(where, expected);
    end
    bus_quiet();
  endtask

  // Strided accesses over the same visits. A strided walk never comes back to a page by itself,
  // so the visits are split over instructions, and each one finds in the micro-TLB what the
  // older ones left there. Shape 0: pages 0 to `others`, then pages 0 and 1. Shape 1: pages 0
  // to 15, then pages 0 and 16 at a stride of 16 pages, then page 0.
  task automatic tlb_strided_case(input int shape, input int others, input bit noisy,
                                  input bit store);
    longint unsigned base = VA_DATA + 64'(40 * 4096);
    longint unsigned vpns[$];
    int pages[$];
    int expected[longint unsigned];
    string timing = noisy ? "noisy MMU" : "one-cycle MMU";
    string where = $sformatf("%s, %s, %s", store ? "vsse64" : "vlse64",
                             tlb_case_name(shape, others), timing);
    tlb_visit_pages(shape, others, pages);
    foreach (pages[k]) vpns.push_back(tlb_vpn(base + 64'(pages[k] * 4096)));
    tlb_expected_requests(vpns, expected);
    if (noisy) bus_noisy();
    else bus_quiet();
    tlb_count_start();
    vsetvli(64, 3, (shape == 1) ? 16 : others + 1);
    u_issue.issue(enc_mem(store, 0, 2, 1, X_STRIDE, X_BASE, 64, 8), base + 64'h30, 64'd4096);
    vsetvli(64, 3, 2);
    u_issue.issue(enc_mem(store, 0, 2, 1, X_STRIDE, X_BASE, 64, 16), base + 64'h58,
                  (shape == 1) ? 64'(16 * 4096) : 64'd4096);
    if (shape == 1) begin
      vsetvli(64, 3, 1);
      u_issue.issue(enc_mem(store, 0, 2, 1, X_STRIDE, X_BASE, 64, 24), base + 64'h80, 64'd4096);
    end
    tlb_count_stop();
    tlb_check_requests(where, expected);
    bus_quiet();
  endtask

  task automatic test_tlb_bound_indexed();
    init_registers();
    u_issue.mode = MODE_STEP;
    for (int noisy = 0; noisy < 2; noisy++) begin
      for (int others = 15; others <= 17; others++) tlb_indexed_case(0, others, noisy);
      tlb_indexed_case(1, 15, noisy);
    end
    dump_and_check("tlb_bound_indexed");
  endtask

  task automatic test_tlb_bound_strided();
    init_registers();
    u_issue.mode = MODE_STEP;
    for (int noisy = 0; noisy < 2; noisy++) begin
      for (int others = 15; others <= 17; others++) begin
        tlb_strided_case(0, others, noisy, 0);
        tlb_strided_case(0, others, noisy, 1);
      end
      tlb_strided_case(1, 15, noisy, 0);
      tlb_strided_case(1, 15, noisy, 1);
    end
    dump_and_check("tlb_bound_strided");
  endtask

  `EV_TEST("tlb_bound_indexed", test_tlb_bound_indexed())
  `EV_TEST("tlb_bound_strided", test_tlb_bound_strided())
