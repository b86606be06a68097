// Request side of the read pipe. Loads are taken in order into the instruction
// table and the address generator turns them into transfers. A data transfer
// leaves as an AR burst once no older overlapping store blocks it and a read
// slot is free, and every transfer is recorded in the plan queue, which the
// row assembly walks in the same order.
module ev_lsu_rd_req
  import ev_pkg::*;
  import ev_lsu_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
           ev_mem_if.dst                  ld,
           ev_chkres_if.dst               res,
           ev_xlat_if.dst                 xlat,
    input  logic                          addr_valid_i,
    input  logic            [VADDR_W-1:0] addr_i,
    output logic                          addr_ready_o,
    input  logic                          ord_valid_i,
    input  logic            [  ORD_W-1:0] ord_other_i,
    output logic                          ord_pop_o,
    input  logic            [   VLEN-1:0] v0_i,
    input  logic            [NUM_IDS-1:0] v0_ok_i,

    // instruction table for the later stages
    output lsu_instr_t                 entry_o         [TAB_DEPTH],
    input  logic                       complete_valid_i,
    input  logic       [TAB_IDX_W-1:0] complete_tab_i,
    input  logic                       free_i,

    // AXI read address channel and the last beats of the bursts
    output logic                  ar_valid_o,
    input  logic                  ar_ready_i,
    output logic [  AXI_ID_W-1:0] ar_id_o,
    output logic [AXI_ADDR_W-1:0] ar_addr_o,
    output logic [           7:0] ar_len_o,
    output logic [           2:0] ar_size_o,
    output logic [           1:0] ar_burst_o,
    input  logic                  r_last_hs_i,

    ev_lsu_plan_if.src plan,

    // ranges for the write pipe and the older stores to check against
    output lsu_range_t             range_o      [TAB_DEPTH],
    output logic       [ORD_W-1:0] taken_o,
    input  lsu_range_t             other_range_i[TAB_DEPTH],
    input  logic       [ORD_W-1:0] other_taken_i
);

  // Instruction table
  lsu_instr_t entry[TAB_DEPTH];
  logic [TAB_PTR_W-1:0] head;
  logic [TAB_PTR_W-1:0] tail;
  logic frame_valid;
  logic [TAB_IDX_W-1:0] frame_tab;
  logic frame_seg;
  logic frame_unused;
  logic [FRAME_W-1:0] frame;

  ev_lsu_itab #(
      .SEG_BURST(1'b1)
  ) u_itab (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .mem             (ld),
      .res             (res),
      .ord_valid_i     (ord_valid_i),
      .ord_other_i     (ord_other_i),
      .ord_pop_o       (ord_pop_o),
      .entry_o         (entry),
      .head_o          (head),
      .tail_o          (tail),
      .taken_o         (taken_o),
      .free_i          (free_i),
      .complete_valid_i(complete_valid_i),
      .complete_tab_i  (complete_tab_i),
      .frame_valid_i   (frame_valid),
      .frame_tab_i     (frame_tab),
      .frame_seg_i     (frame_seg),
      .frame_unused_i  (frame_unused),
      .frame_i         (frame),
      .range_o         (range_o)
  );

  assign entry_o = entry;

  // Address generator
  logic  cand_valid;
  xfer_t cand;
  logic  cand_ready;

  ev_lsu_ag #(
      .STORE(1'b0)
  ) u_ag (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .entry_i       (entry),
      .tail_i        (tail),
      .v0_i          (v0_i),
      .v0_ok_i       (v0_ok_i),
      .xlat          (xlat),
      .addr_valid_i  (addr_valid_i),
      .addr_i        (addr_i),
      .addr_ready_o  (addr_ready_o),
      .frame_valid_o (frame_valid),
      .frame_tab_o   (frame_tab),
      .frame_seg_o   (frame_seg),
      .frame_unused_o(frame_unused),
      .frame_o       (frame),
      .out_valid_o   (cand_valid),
      .out_o         (cand),
      .out_ready_i   (cand_ready)
  );

  // Issue: older overlapping stores, read slots, AR register and plan space
  logic blocked;
  logic [OUT_CNT_W-1:0] outstanding_q;
  logic slot_free;
  logic ar_free;
  logic plan_push_ready;
  logic cand_data;
  logic ar_load;

  ev_lsu_ovl u_ovl (
      .addr_i       (cand.addr[PADDR_W-1:0]),
      .two_beats_i  (cand.two_beats),
      .clip_lo_i    (!cand.strided && cand.first),
      .clip_hi_i    (!cand.strided && cand.last),
      .first_byte_i (entry[cand.tab].first_va[PAGE_OFFSET_W-1:0]),
      .last_byte_i  (entry[cand.tab].last_off[PAGE_OFFSET_W-1:0]),
      .before_i     (entry[cand.tab].other_before),
      .other_taken_i(other_taken_i),
      .range_i      (other_range_i),
      .block_o      (blocked)
  );

  // Read slots are counted from the AR handshake, and the AR queue holds two
  // transfers ready behind them. The last R beat of a burst is registered and
  // frees its slot for the next AR in the following cycle, so the R channel
  // reaches only that flop.
  logic ar_hs;
  logic r_last_q;

  assign cand_data = cand.kind == XFER_DATA;
  assign cand_ready = plan_push_ready && (!cand_data || (ar_free && !blocked));
  assign ar_load = cand_valid && cand_ready && cand_data;
  assign slot_free = (outstanding_q < OUT_CNT_W'(MAX_READS)) || r_last_q;
  assign ar_hs = ar_valid_o && ar_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      r_last_q <= 1'b0;
      outstanding_q <= '0;
    end else begin
      r_last_q <= r_last_hs_i;
      outstanding_q <= outstanding_q + OUT_CNT_W'(ar_hs) - OUT_CNT_W'(r_last_q);
    end
  end

  // AR queue. Its space comes from its own count, so neither ar_ready nor the R
  // channel reaches the address generator in the same cycle.
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
  } ar_req_t;

  logic                             arq_valid;
  ar_req_t                          arq_head;
  logic    [$clog2(AR_DEPTH+1)-1:0] unused_arq_count;

  ev_fifo #(
      .DEPTH (AR_DEPTH),
      .data_t(ar_req_t)
  ) u_arq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(ar_load),
      .push_ready_o(ar_free),
      .push_data_i ('{addr: cand.addr[AXI_ADDR_W-1:0], len: cand.two_beats ? 8'd1 : 8'd0}),
      .pop_valid_o (arq_valid),
      .pop_ready_i (ar_ready_i && slot_free),
      .pop_data_o  (arq_head),
      .count_o     (unused_arq_count)
  );

  // handshake outputs are held low in every reset cycle, the first one included
  assign ar_valid_o = arq_valid && slot_free && rst_ni;
  assign ar_addr_o = arq_head.addr;
  assign ar_len_o = arq_head.len;
  assign ar_id_o = AXI_RD_ID;
  assign ar_size_o = 3'(BEAT_OFF_W);
  assign ar_burst_o = AXI_BURST_INCR;

  // Plan queue
  logic [$clog2(PLAN_DEPTH+1)-1:0] unused_plan_count;

  ev_lsu_planq #(
      .DEPTH (PLAN_DEPTH),
      .data_t(xfer_t)
  ) u_plan (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(cand_valid && cand_ready),
      .push_ready_o(plan_push_ready),
      .push_data_i (cand),
      .pop_valid_o (plan.valid),
      .pop_ready_i (plan.ready),
      .pop_data_o  (plan.xfer),
      .count_o     (unused_plan_count)
  );

  // completions come in table order, so the head pointer is not needed here
  logic unused_head;
  assign unused_head = ^head;

endmodule
