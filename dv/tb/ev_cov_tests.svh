// Bus error answers of every direction and indexed segment accesses at every field count

  // Wait for bus_error_o after an access that meets an error window, check its address against
  // the first erroring transfer and clear it again
  task automatic expect_bus_error_at(input string where);
    wait_drained();
    if (!bus_error) begin
      tb_error($sformatf("%s: bus_error_o low after the access", where));
    end else if (u_axi.error_addrs.size() == 0) begin
      tb_error($sformatf("%s: bus_error_o high, but the AXI slave answered no error", where));
    end else if (bus_error_addr != 56'(u_axi.error_addrs[0]) &&
                 bus_error_addr != 56'(u_axi.error_addrs[0] & ~64'h3F)) begin
      tb_error($sformatf("%s: bus_error_addr_o 0x%0h, first erroring transfer 0x%0h", where,
                         bus_error_addr, u_axi.error_addrs[0]));
    end
    @(negedge clk);
    bus_error_clear = 1;
    @(negedge clk);
    bus_error_clear = 0;
    @(negedge clk);
    if (bus_error) tb_error($sformatf("%s: bus_error_o still high after bus_error_clear_i", where));
    u_axi.error_addrs.delete();
  endtask

  // SLVERR on writes and DECERR on reads, through the burst, single-beat and segment paths.
  // The slave still writes and returns the data, so registers and memory are compared as usual.
  task automatic test_axi_write_slverr();
    longint unsigned slverr_va = VA_DATA + 64'(5 * 4096);
    longint unsigned decerr_va = VA_DATA + 64'(6 * 4096);
    init_registers();
    bus_quiet();
    u_issue.mode = MODE_STEP;
    u_axi.err_windows.push_back('{data_pa(5) + 64'h80, data_pa(5) + 64'h200, 2'b10});
    u_axi.err_windows.push_back('{data_pa(6) + 64'h40, data_pa(6) + 64'h200, 2'b11});
    expect_bus_error = 1;
    u_axi.error_addrs.delete();

    // unit-stride store whose second block answers SLVERR
    vsetvli(64, 1, -1);
    vse(64, 16, slverr_va + 64'h60);
    expect_bus_error_at("SLVERR on a unit-stride store");

    // strided store, one single-beat write per element
    vsse(32, 17, slverr_va + 64'h84, 24);
    expect_bus_error_at("SLVERR on a strided store");

    // two-field segment store over the window
    vsetvli(32, 0, 16);
    u_issue.issue(enc_segment(1, 2, 32, 18, 1), slverr_va + 64'h100);
    expect_bus_error_at("SLVERR on a segment store");

    // ordered indexed store with offsets inside the window
    vsetvli(64, 0, -1);
    set_group(20, 1, 64, '{64'h80, 64'h98, 64'hC0, 64'h88, 64'h1F0, 64'h100, 64'hA8, 64'h80});
    u_issue.issue(enc_indexed(1, 1, 64, 19, 20), slverr_va);
    expect_bus_error_at("SLVERR on an ordered indexed store");

    // a store that stays outside the windows raises nothing
    vse(64, 21, slverr_va + 64'h400);
    wait_drained();
    if (bus_error) tb_error("store outside the error windows raised bus_error_o");

    // reads: DECERR on a unit-stride and a strided load, then the stored bytes read back
    // through the SLVERR window
    vle(64, 8, decerr_va + 64'h20);
    expect_bus_error_at("DECERR on a unit-stride load");
    vlse(16, 9, decerr_va + 64'h42, 6);
    expect_bus_error_at("DECERR on a strided load");
    vle(64, 10, slverr_va + 64'h60);
    expect_bus_error_at("SLVERR on a unit-stride load");
    dump_and_check("after the bus errors");
    compare_memory("after the bus errors");
  endtask

  // Index group v24 to v31 at one index EEW, every value inside 8 KiB of the base and a fifth of
  // them on a few repeated offsets, so that segments also meet on one address
  task automatic segidx_indices(input int index_eew);
    logic [63:0] values[$];
    int limit = (index_eew == 8) ? 255 : 8191;
    for (int k = 0; k < 8 * VLENB * 8 / index_eew; k++)
    values.push_back(rnd_pct(20) ? 64'(8 * rnd_range(0, 3)) : 64'(rnd_range(0, limit)));
    set_group(24, 8, index_eew, values);
  endtask

  // Indexed segment loads and stores, ordered and unordered, at nf 2 to 8 and every index EEW,
  // at every SEW with LMUL 1 and at LMUL 1/2, masked and unmasked, back-to-back
  task automatic test_segidx_fields();
    int lcodes[2] = '{0, 7};
    longint unsigned area = VA_DATA + 64'(20 * 4096);
    init_registers();
    set_mask(0, rnd_mask(60));
    u_issue.mode = MODE_B2B;
    for (int s = 0; s < 4; s++) begin
      int sew = 8 << s;
      foreach (lcodes[l]) begin
        int lcode = lcodes[l];
        int vlmax = lmul_eighths(lcode) * VLEN / (8 * sew);
        if (lmul_eighths(lcode) * 64 < sew * 8) continue;
        for (int e = 0; e < 4; e++) begin
          int index_eew = 8 << e;
          string where = $sformatf("SEW %0d %s index EEW %0d", sew, lmul_name(lcode), index_eew);
          if (e % 2 == 1) bus_noisy();
          else bus_quiet();
          vsetvli(sew, lcode, rnd_pct(40) ? vlmax : rnd_range(1, vlmax));
          segidx_indices(index_eew);
          for (int nf = 2; nf <= 8; nf++) begin
            for (int ordered = 0; ordered < 2; ordered++) begin
              bit vm = !rnd_pct(30);
              longint unsigned base = area + 64'(rnd_range(0, 64) * 8);
              u_issue.issue(enc_indexed(0, ordered == 1, index_eew, 8, 24, nf, vm), base);
              u_issue.issue(enc_indexed(1, ordered == 1, index_eew, 8, 24, nf, !rnd_pct(30)),
                            base + 64'(rnd_range(0, 3) * 8));
            end
          end
          dump_and_check({"indexed segments at ", where});
        end
      end
    end
    bus_quiet();
    u_issue.mode = MODE_STEP;
  endtask

  `EV_TEST("axi_write_slverr", test_axi_write_slverr())
  `EV_TEST("segidx_fields", test_segidx_fields())
