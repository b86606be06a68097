// Load-store unit: page checker, read pipe, write pipe and the LSU copy of v0.
// The checker's index reads and the write pipe's data reads share one register
// read port.
// The pipes keep program order between loads and stores by byte-range checks,
// and a bus error of either pipe is kept with its address until cleared.
module ev_lsu
  import ev_pkg::*;
  import ev_lsu_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
           ev_mem_if.dst                  chk,
           ev_mem_if.dst                  ld,
           ev_mem_if.dst                  st,
           ev_ans_if.lsu                  ans,
           ev_sb_if.unit                  sb,
           ev_prog_if.unit                ld_prog,
           ev_prog_if.unit                st_prog,
           ev_done_if.unit                ld_done,
           ev_done_if.unit                st_done,
           ev_vrf_wr_if.src               vrf_wr,
           ev_vrf_rd_if.src               vrf_rd,
           ev_v0_if.dst                   v0,
           ev_mmu_if.lsu                  mmu,
           ev_axi_if.rd                   axi_rd,
           ev_axi_if.wr                   axi_wr,
    output logic                          bus_error_o,
    output logic            [PADDR_W-1:0] bus_error_addr_o,
    input  logic                          bus_error_clear_i,
    output logic                          wr_busy_o
);

  ev_xlat_if ld_xlat ();
  ev_xlat_if st_xlat ();
  ev_chkres_if ld_res ();
  ev_chkres_if st_res ();
  ev_vrf_rd_if idx_rd ();
  ev_vrf_rd_if data_rd ();

  // Scoreboard limits, registered at the port. A limit of a live ID only
  // grows, and the scoreboard shows zero from the cycle after an ID is freed
  // to the cycle after it is allocated again, which is never in the cycle it
  // is freed. So a limit one cycle old never allows a row that the current
  // one forbids, and the limits reach no deep logic straight from the port.
  ev_sb_if sb_q ();

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sb_q.src_lim <= '{default: '0};
      sb_q.dst_lim <= '{default: '0};
    end else begin
      sb_q.src_lim <= sb.src_lim;
      sb_q.dst_lim <= sb.dst_lim;
    end
  end

  // only the limits are carried
  assign sb_q.alloc_valid = 1'b0;
  assign sb_q.alloc_id = '0;
  assign sb_q.alloc_entry = '0;
  assign sb_q.free_valid = 1'b0;
  assign sb_q.free_id = '0;

  logic [VLEN-1:0] v0_bits;
  logic [NUM_IDS-1:0] v0_ok;
  logic ld_retire;
  logic st_retire;

  // v0 copy
  ev_lsu_v0 u_v0 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .v0     (v0),
      .sb     (sb_q),
      .v0_o   (v0_bits),
      .v0_ok_o(v0_ok)
  );

  // Element addresses of indexed accesses
  logic ld_addr_valid;
  logic [VADDR_W-1:0] ld_addr;
  logic ld_addr_ready;
  logic st_addr_valid;
  logic [VADDR_W-1:0] st_addr;
  logic st_addr_ready;

  // Page checker
  ev_lsu_chk u_chk (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .chk            (chk),
      .ans            (ans),
      .v0_i           (v0_bits),
      .mmu            (mmu),
      .ld_xlat        (ld_xlat),
      .ld_res         (ld_res),
      .st_xlat        (st_xlat),
      .st_res         (st_res),
      .ld_retire_i    (ld_retire),
      .st_retire_i    (st_retire),
      .ld_head_valid_i(ld.valid),
      .ld_head_id_i   (ld.instr.id),
      .st_head_valid_i(st.valid),
      .st_head_id_i   (st.instr.id),
      .sb             (sb_q),
      .idx_rd         (idx_rd),
      .ld_addr_valid_o(ld_addr_valid),
      .ld_addr_o      (ld_addr),
      .ld_addr_ready_i(ld_addr_ready),
      .st_addr_valid_o(st_addr_valid),
      .st_addr_o      (st_addr),
      .st_addr_ready_i(st_addr_ready)
  );

  // Register read port
  ev_lsu_rdarb u_rdarb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .idx_rd (idx_rd),
      .data_rd(data_rd),
      .vrf_rd (vrf_rd)
  );

  // Program order of loads and stores
  logic ld_ord_valid;
  logic [ORD_W-1:0] ld_ord_other;
  logic ld_ord_pop;
  logic st_ord_valid;
  logic [ORD_W-1:0] st_ord_other;
  logic st_ord_pop;

  ev_lsu_ord u_ord (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enter_i      (chk.valid && chk.ready),
      .enter_store_i(chk.instr.store),
      .ld_valid_o   (ld_ord_valid),
      .ld_other_o   (ld_ord_other),
      .ld_pop_i     (ld_ord_pop),
      .st_valid_o   (st_ord_valid),
      .st_other_o   (st_ord_other),
      .st_pop_i     (st_ord_pop)
  );

  // Pipes
  lsu_range_t ld_range[TAB_DEPTH];
  lsu_range_t st_range[TAB_DEPTH];
  logic [ORD_W-1:0] ld_taken;
  logic [ORD_W-1:0] st_taken;
  logic rd_err_valid;
  logic [PADDR_W-1:0] rd_err_addr;
  logic rd_err_pending;
  logic wr_err_valid;
  logic [PADDR_W-1:0] wr_err_addr;

  ev_lsu_rd u_rd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ld           (ld),
      .res          (ld_res),
      .xlat         (ld_xlat),
      .addr_valid_i (ld_addr_valid),
      .addr_i       (ld_addr),
      .addr_ready_o (ld_addr_ready),
      .ord_valid_i  (ld_ord_valid),
      .ord_other_i  (ld_ord_other),
      .ord_pop_o    (ld_ord_pop),
      .sb           (sb_q),
      .prog         (ld_prog),
      .done         (ld_done),
      .vrf_wr       (vrf_wr),
      .v0_i         (v0_bits),
      .v0_ok_i      (v0_ok),
      .axi          (axi_rd),
      .range_o      (ld_range),
      .taken_o      (ld_taken),
      .other_range_i(st_range),
      .other_taken_i(st_taken),
      .retire_o     (ld_retire),
      .err_valid_o  (rd_err_valid),
      .err_addr_o   (rd_err_addr),
      .err_pending_o(rd_err_pending)
  );

  ev_lsu_wr u_wr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .st           (st),
      .res          (st_res),
      .xlat         (st_xlat),
      .addr_valid_i (st_addr_valid),
      .addr_i       (st_addr),
      .addr_ready_o (st_addr_ready),
      .ord_valid_i  (st_ord_valid),
      .ord_other_i  (st_ord_other),
      .ord_pop_o    (st_ord_pop),
      .sb           (sb_q),
      .prog         (st_prog),
      .done         (st_done),
      .vrf_rd       (data_rd),
      .v0_i         (v0_bits),
      .v0_ok_i      (v0_ok),
      .axi          (axi_wr),
      .range_o      (st_range),
      .taken_o      (st_taken),
      .other_range_i(ld_range),
      .other_taken_i(ld_taken),
      .retire_o     (st_retire),
      .busy_o       (wr_busy_o),
      .err_valid_o  (wr_err_valid),
      .err_addr_o   (wr_err_addr)
  );

  // Sticky bus error, first address kept. A B error is dropped while an R
  // error that reached the port no later than it still waits to be reported.
  logic wr_err_first;

  assign wr_err_first = wr_err_valid && !rd_err_pending;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bus_error_o <= 1'b0;
      bus_error_addr_o <= '0;
    end else begin
      if (bus_error_clear_i) bus_error_o <= 1'b0;
      if ((rd_err_valid || wr_err_first) && (!bus_error_o || bus_error_clear_i)) begin
        bus_error_o <= 1'b1;
        bus_error_addr_o <= rd_err_valid ? rd_err_addr : wr_err_addr;
      end
    end
  end

endmodule
