// Class sweep over every legal SEW and LMUL, and translation faults on 2 MiB and 1 GiB pages

  localparam int SWEEP_VD = 16;
  localparam int SWEEP_VS1 = 24;
  localparam int SWEEP_VS2 = 8;

  function automatic logic [31:0] enc_opv(logic [5:0] funct6, logic [2:0] funct3, int vd,
                                          int vs1, int vs2, bit vm = 1);
    return {funct6, vm, 5'(vs2), 5'(vs1), funct3, 5'(vd), OPC_OPV};
  endfunction

  // Index registers v8 to v15 hold byte offsets below 256 at every EEW, so every indexed access
  // of the sweep stays inside one data page
  task automatic load_sweep_indices();
    longint unsigned area = VA_INIT + 64'h2000;
    for (int b = 0; b < 8 * VLENB; b++) preload_va(area + 64'(b), (b % 8 == 0) ? 8'(rnd_range(0, 255)) : 8'd0);
    u_issue.issue(enc_vlr(8, 8, SWEEP_VS2, X_BASE), area);
  endtask

  // Memory classes at EEW = SEW, each on its own data page
  task automatic sweep_memory(input int sew);
    int eb = sew / 8;
    longint unsigned page[16];
    for (int k = 0; k < 16; k++) page[k] = VA_DATA + 64'((2 + k) * 4096);

    u_issue.issue(enc_mem(0, 0, 0, 1, 5'b00000, X_BASE, sew, SWEEP_VD), page[0]);
    u_issue.issue(enc_mem(1, 0, 0, 1, 5'b00000, X_BASE, sew, SWEEP_VD), page[1]);
    u_issue.issue(enc_mem(0, 0, 2, 1, X_STRIDE, X_BASE, sew, SWEEP_VD), page[2], 64'(3 * eb));
    u_issue.issue(enc_mem(1, 0, 2, 1, X_STRIDE, X_BASE, sew, SWEEP_VD), page[3], 64'(3 * eb));
    u_issue.issue(enc_vlr(1, sew, SWEEP_VD, X_BASE), page[4]);
    u_issue.issue(enc_vsr(1, SWEEP_VD, X_BASE), page[5]);
    u_issue.issue(enc_vlm(SWEEP_VD, X_BASE), page[4]);
    u_issue.issue(enc_vsm(SWEEP_VD, X_BASE), page[6]);
    u_issue.issue(enc_vleff(sew, SWEEP_VD, X_BASE, 1), page[0]);

    // indexed, unordered and ordered
    u_issue.issue(enc_mem(0, 0, 1, 1, SWEEP_VS2, X_BASE, sew, SWEEP_VD), page[7]);
    u_issue.issue(enc_mem(0, 0, 3, 1, SWEEP_VS2, X_BASE, sew, SWEEP_VD), page[7]);
    u_issue.issue(enc_mem(1, 0, 1, 1, SWEEP_VS2, X_BASE, sew, SWEEP_VD), page[8]);
    u_issue.issue(enc_mem(1, 0, 3, 1, SWEEP_VS2, X_BASE, sew, SWEEP_VD), page[9]);

    // segments of two fields
    u_issue.issue(enc_mem(0, 1, 0, 1, 5'b00000, X_BASE, sew, SWEEP_VD), page[10]);
    u_issue.issue(enc_mem(1, 1, 0, 1, 5'b00000, X_BASE, sew, SWEEP_VD), page[11]);
    u_issue.issue(enc_mem(0, 1, 2, 1, X_STRIDE, X_BASE, sew, SWEEP_VD), page[10], 64'(3 * eb));
    u_issue.issue(enc_mem(1, 1, 2, 1, X_STRIDE, X_BASE, sew, SWEEP_VD), page[12], 64'(3 * eb));
    u_issue.issue(enc_mem(0, 1, 0, 1, 5'b10000, X_BASE, sew, SWEEP_VD), page[10]);
    u_issue.issue(enc_mem(0, 1, 3, 1, SWEEP_VS2, X_BASE, sew, SWEEP_VD), page[7]);
    u_issue.issue(enc_mem(1, 1, 1, 1, SWEEP_VS2, X_BASE, sew, SWEEP_VD), page[13]);

    // indexed segments of five fields, which fit the register file at LMUL 1 and below only
    u_issue.issue(enc_mem(0, 4, 1, 1, SWEEP_VS2, X_BASE, sew, SWEEP_VD), page[7]);
    u_issue.issue(enc_mem(1, 4, 1, 1, SWEEP_VS2, X_BASE, sew, SWEEP_VD), page[14]);
    u_issue.issue(enc_mem(1, 4, 3, 1, SWEEP_VS2, X_BASE, sew, SWEEP_VD), page[15]);
  endtask

  // Arithmetic, permutation, mask and scalar classes
  task automatic sweep_arithmetic();
    fma_vv(OP_FMACC, SWEEP_VD, SWEEP_VS1, SWEEP_VS2);
    fma_vv(OP_FWMACC, SWEEP_VD, SWEEP_VS1, SWEEP_VS2);
    fma_vv(OP_FADD, SWEEP_VD, SWEEP_VS1, SWEEP_VS2);
    fma_vv(OP_FWADD, SWEEP_VD, SWEEP_VS1, SWEEP_VS2);

    // vadd.vv, vwaddu.vv, vsaddu.vv, vfcvt.xu.f.v, vdivu.vv
    u_issue.issue(enc_opv(6'b000000, 3'b000, SWEEP_VD, SWEEP_VS1, SWEEP_VS2));
    u_issue.issue(enc_opv(6'b110000, 3'b010, SWEEP_VD, SWEEP_VS1, SWEEP_VS2));
    u_issue.issue(enc_opv(6'b100000, 3'b000, SWEEP_VD, SWEEP_VS1, SWEEP_VS2));
    u_issue.issue(enc_opv(6'b010010, 3'b001, SWEEP_VD, 0, SWEEP_VS2));
    u_issue.issue(enc_opv(6'b100000, 3'b010, SWEEP_VD, SWEEP_VS1, SWEEP_VS2));

    // vslideup.vx, vmand.mm, vmv.x.s
    u_issue.issue(enc_opv(6'b001110, 3'b100, SWEEP_VD, X_AVL, SWEEP_VS2), 64'(3));
    u_issue.issue(enc_opv(6'b011001, 3'b010, SWEEP_VD, SWEEP_VS1, SWEEP_VS2));
    u_issue.issue(enc_opv(6'b010000, 3'b010, X_RD, 0, SWEEP_VD));

    // a reserved OPIVV funct6 and a scalar opcode
    u_issue.issue(enc_opv(6'b000001, 3'b000, SWEEP_VD, SWEEP_VS1, SWEEP_VS2));
    u_issue.issue(32'h0000_0013);
  endtask

  // One instruction of every class at every SEW and LMUL that sets no vill. Classes that the
  // vtype makes illegal (widening at SEW 64, FP at SEW 8, groups past v31) are sent as well and
  // answered illegal, as the model predicts.
  task automatic test_class_sweep();
    int lcodes[7] = '{5, 6, 7, 0, 1, 2, 3};
    init_registers();
    load_sweep_indices();
    u_issue.mode = MODE_STEP;
    for (int s = 0; s < 4; s++) begin
      int sew = 8 << s;
      foreach (lcodes[l]) begin
        int lcode = lcodes[l];
        if (lmul_eighths(lcode) * 64 < sew * 8) continue;
        vsetvli(sew, lcode, -1);
        // the second vsetvli is counted at this vtype
        vsetvli(sew, lcode, -1);
        u_issue.issue(enc_csrr(X_RD, CSR_VL));
        sweep_arithmetic();
        sweep_memory(sew);
        check_flags($sformatf("sweep at SEW %0d LMUL %s", sew, lmul_name(lcode)));
        dump_and_check($sformatf("sweep at SEW %0d LMUL %s", sew, lmul_name(lcode)));
      end
    end
    tb_info($sformatf("class sweep: %0d answers compared with the model, %0d of them illegal",
                      u_issue.responses, u_issue.illegal_expected));
  endtask

  // Page and access faults on 2 MiB and 1 GiB pages, each placed just above a good page of its
  // size so that an access also faults at a later element
  task automatic test_large_page_faults();
    longint unsigned va_2m[3];
    longint unsigned va_1g[3];
    for (int k = 0; k < 3; k++) begin
      va_2m[k] = VA_2M + 64'((k + 1) * 64'h20_0000);
      va_1g[k] = VA_1G + 64'((k + 1) * 64'h4000_0000);
    end

    // read-only, access fault, page fault
    map_2m(va_2m[0], PA_2M + 64'h20_0000, 1, 0);
    map_2m(va_2m[1], PA_2M + 64'h40_0000);
    map_2m(va_2m[2], PA_2M + 64'h60_0000);
    pt2m[(va_2m[1] >> 21) & 64'h3FFFF].access_fault = 1;
    pt2m[(va_2m[2] >> 21) & 64'h3FFFF].page_fault = 1;
    map_1g(va_1g[0], PA_1G + 64'h4000_0000, 1, 0);
    map_1g(va_1g[1], PA_1G + 64'h8000_0000);
    map_1g(va_1g[2], PA_1G + 64'hC000_0000);
    pt1g[(va_1g[1] >> 30) & 64'h1FF].access_fault = 1;
    pt1g[(va_1g[2] >> 30) & 64'h1FF].page_fault = 1;

    init_registers();
    u_issue.mode = MODE_STEP;
    for (int eew = 8; eew <= 64; eew *= 2) begin
      int eb = eew / 8;
      vsetvli(eew, 1, -1, 0, 0);
      for (int k = 0; k < 3; k++) begin
        foreach (va_2m[p]) begin
          longint unsigned va = (k == 0) ? va_2m[p] : va_1g[p];
          if (k == 2) va = va_1g[p] + 64'h1234_5000;
          vle(eew, 8, va);
          vse(eew, 8, va);
          vle(eew, 10, va - 64'(5 * eb));
          vse(eew, 10, va - 64'(5 * eb));
          vlse(eew, 12, va - 64'(3 * 100), 100);
          vsse(eew, 12, va - 64'(3 * 100), 100);
          u_issue.issue(enc_csrwi(0, CSR_VSTART));
        end
      end
      dump_and_check($sformatf("large page faults at EEW %0d", eew));
    end
  endtask
