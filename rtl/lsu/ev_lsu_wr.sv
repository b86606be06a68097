// Write pipe of ev_lsu. Stores are taken in order into the instruction table.
// The row reader fetches their data rows from the register file into the row
// buffer, and the address generator builds AW bursts like the read pipe and
// records each in the W and B plans. The beat stage turns buffered rows into W
// beats, the field rows of a unit-stride segment store passing through the
// store interleave first. An instruction is reported done once its last beat
// has left the beat stage, which frees its ID early, and its table entry stays,
// for ordering and busy_o, until its last B response is in.
module ev_lsu_wr
  import ev_pkg::*;
  import ev_lsu_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
           ev_mem_if.dst                  st,
           ev_chkres_if.dst               res,
           ev_xlat_if.dst                 xlat,
    input  logic                          addr_valid_i,
    input  logic            [VADDR_W-1:0] addr_i,
    output logic                          addr_ready_o,
    input  logic                          ord_valid_i,
    input  logic            [  ORD_W-1:0] ord_other_i,
    output logic                          ord_pop_o,
           ev_sb_if.unit                  sb,
           ev_prog_if.unit                prog,
           ev_done_if.unit                done,
           ev_vrf_rd_if.src               vrf_rd,
    input  logic            [   VLEN-1:0] v0_i,
    input  logic            [NUM_IDS-1:0] v0_ok_i,
           ev_axi_if.wr                   axi,

    // ranges for the read pipe and the older loads to check against
    output lsu_range_t             range_o      [TAB_DEPTH],
    output logic       [ORD_W-1:0] taken_o,
    input  lsu_range_t             other_range_i[TAB_DEPTH],
    input  logic       [ORD_W-1:0] other_taken_i,

    output logic               retire_o,
    output logic               busy_o,
    output logic               err_valid_o,
    output logic [PADDR_W-1:0] err_addr_o
);

  localparam int unsigned WR_CNT_W = $clog2(MAX_WRITES + 1);

  // Instruction table
  lsu_instr_t entry[TAB_DEPTH];
  logic [TAB_PTR_W-1:0] head;
  logic [TAB_PTR_W-1:0] tail;
  logic free;
  logic complete_valid;
  logic [TAB_IDX_W-1:0] complete_tab;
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
      .mem             (st),
      .res             (res),
      .ord_valid_i     (ord_valid_i),
      .ord_other_i     (ord_other_i),
      .ord_pop_o       (ord_pop_o),
      .entry_o         (entry),
      .head_o          (head),
      .tail_o          (tail),
      .taken_o         (taken_o),
      .free_i          (free),
      .complete_valid_i(complete_valid),
      .complete_tab_i  (complete_tab),
      .frame_valid_i   (frame_valid),
      .frame_tab_i     (frame_tab),
      .frame_seg_i     (frame_seg),
      .frame_unused_i  (frame_unused),
      .frame_i         (frame),
      .range_o         (range_o)
  );

  // Row reader and row buffer
  logic rb_valid;
  row_buf_t rb;
  logic rb_pop;
  logic commit_valid;
  logic [ID_W-1:0] commit_id;
  logic [STEP_CNT_W-1:0] commit_count;
  logic commit_final;

  ev_lsu_wr_rows u_rows (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .entry_i       (entry),
      .tail_i        (tail),
      .v0_i          (v0_i),
      .v0_ok_i       (v0_ok_i),
      .sb            (sb),
      .vrf_rd        (vrf_rd),
      .rb_valid_o    (rb_valid),
      .rb_o          (rb),
      .rb_pop_i      (rb_pop),
      .commit_valid_o(commit_valid),
      .commit_id_o   (commit_id),
      .commit_count_o(commit_count),
      .commit_final_o(commit_final)
  );

  // Address generator
  logic  cand_valid;
  xfer_t cand;
  logic  cand_ready;

  ev_lsu_ag #(
      .STORE(1'b1)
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

  // Issue: older overlapping loads, write slots, AW register and plan space
  logic blocked;
  logic [WR_CNT_W-1:0] outstanding_q;
  logic b_hs;
  logic slot_free;
  logic aw_free;
  logic wplan_push_ready;
  logic bplan_push_ready;
  logic cand_data;
  logic aw_load;
  logic cand_take;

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

  assign b_hs = axi.b_valid && axi.b_ready;
  assign slot_free = outstanding_q < WR_CNT_W'(MAX_WRITES);
  assign cand_data = cand.kind == XFER_DATA;
  assign cand_ready = wplan_push_ready && bplan_push_ready &&
      (!cand_data || (aw_free && slot_free && !blocked));
  assign cand_take = cand_valid && cand_ready;
  assign aw_load = cand_take && cand_data;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + WR_CNT_W'(aw_load) - WR_CNT_W'(b_hs);
    end
  end

  // AW queue. Its space comes from its own count, so neither aw_ready nor the B
  // channel reaches the address generator in the same cycle.
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
  } aw_req_t;

  logic                             awq_valid;
  aw_req_t                          awq_head;
  logic    [$clog2(AW_DEPTH+1)-1:0] unused_awq_count;

  ev_fifo #(
      .DEPTH (AW_DEPTH),
      .data_t(aw_req_t)
  ) u_awq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(aw_load),
      .push_ready_o(aw_free),
      .push_data_i ('{addr: cand.addr[AXI_ADDR_W-1:0], len: cand.two_beats ? 8'd1 : 8'd0}),
      .pop_valid_o (awq_valid),
      .pop_ready_i (axi.aw_ready),
      .pop_data_o  (awq_head),
      .count_o     (unused_awq_count)
  );

  // handshake outputs are held low in every reset cycle, the first one included
  assign axi.aw_valid = awq_valid && rst_ni;
  assign axi.aw_addr = awq_head.addr;
  assign axi.aw_len = awq_head.len;
  assign axi.aw_id = AXI_WR_ID;
  assign axi.aw_size = 3'(BEAT_OFF_W);
  assign axi.aw_burst = AXI_BURST_INCR;

  // W and B plans
  logic [$clog2(PLAN_DEPTH+1)-1:0] unused_wplan_count;
  logic [$clog2(PLAN_DEPTH+1)-1:0] unused_bplan_count;
  logic bp_valid;
  // Transfers and table entries are whole structs; each stage reads only its own fields.
  /* verilator lint_off UNUSEDSIGNAL */
  xfer_t bp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic bp_pop;

  ev_lsu_plan_if wplan ();

  ev_lsu_planq #(
      .DEPTH (PLAN_DEPTH),
      .data_t(xfer_t)
  ) u_wplan (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(cand_take),
      .push_ready_o(wplan_push_ready),
      .push_data_i (cand),
      .pop_valid_o (wplan.valid),
      .pop_ready_i (wplan.ready),
      .pop_data_o  (wplan.xfer),
      .count_o     (unused_wplan_count)
  );

  ev_lsu_planq #(
      .DEPTH (PLAN_DEPTH),
      .data_t(xfer_t)
  ) u_bplan (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(cand_take && ((cand.kind != XFER_PHANTOM) || cand.last)),
      .push_ready_o(bplan_push_ready),
      .push_data_i (cand),
      .pop_valid_o (bp_valid),
      .pop_ready_i (bp_pop),
      .pop_data_o  (bp),
      .count_o     (unused_bplan_count)
  );

  logic final_go;

  // Store interleave. Field rows of a unit-stride segment store leave the head
  // of the row buffer for the interleave, which gives back stream rows.
  // Transfers and table entries are whole structs; each stage reads only its own fields.
  /* verilator lint_off UNUSEDSIGNAL */
  lsu_instr_t rb_instr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rb_burst;
  logic seg_in_ready;
  logic seg_take;
  logic seg_out_valid;
  logic [TAB_IDX_W-1:0] seg_out_tab;
  logic [REL_ROW_W-1:0] seg_out_row;
  logic [ROW_W-1:0] seg_out_data;
  logic [ROW_BYTES-1:0] seg_out_be;
  logic seg_out_ready;

  assign rb_instr = entry[rb.tag.tab];
  assign rb_burst = rb_valid && rb_instr.seg && !rb_instr.strided;
  assign seg_take = rb_burst && seg_in_ready;

  ev_lsu_segst u_segst (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_valid_i      (rb_burst),
      .in_tab_i        (rb.tag.tab),
      .in_row_i        (rb.tag.row),
      .in_data_i       (rb.data),
      .in_be_i         (rb.tag.be),
      .in_nf_i         (rb_instr.nf),
      .in_eew_i        (rb_instr.eew[1:0]),
      .in_field_shift_i(rb_instr.field_shift),
      .in_first_i      (rb_instr.stream_first),
      .in_last_i       (rb_instr.stream_last),
      .in_ready_o      (seg_in_ready),
      .out_valid_o     (seg_out_valid),
      .out_tab_o       (seg_out_tab),
      .out_row_o       (seg_out_row),
      .out_data_o      (seg_out_data),
      .out_be_o        (seg_out_be),
      .out_ready_i     (seg_out_ready)
  );

  // Beat stage
  logic aw_hs;
  logic close;
  logic [ID_W-1:0] close_id;
  logic [REL_ROW_W-1:0] close_rows;
  logic [TAB_DEPTH-1:0] wdone_q;
  logic beat_rb_pop;

  assign aw_hs  = axi.aw_valid && axi.aw_ready;
  assign rb_pop = beat_rb_pop || seg_take;

  ev_lsu_wr_beat u_beat (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .plan        (wplan),
      .entry_i     (entry),
      .rb_valid_i  (rb_valid),
      .rb_i        (rb),
      .rb_pop_o    (beat_rb_pop),
      .seg_valid_i (seg_out_valid),
      .seg_tab_i   (seg_out_tab),
      .seg_row_i   (seg_out_row),
      .seg_data_i  (seg_out_data),
      .seg_be_i    (seg_out_be),
      .seg_ready_o (seg_out_ready),
      .aw_hs_i     (aw_hs),
      .final_go_i  (final_go),
      .final_tab_i (bp.tab),
      .w_valid_o   (axi.w_valid),
      .w_ready_i   (axi.w_ready),
      .w_data_o    (axi.w_data),
      .w_strb_o    (axi.w_strb),
      .w_last_o    (axi.w_last),
      .close_o     (close),
      .close_id_o  (close_id),
      .close_rows_o(close_rows),
      .wdone_o     (wdone_q)
  );

  // B responses and completion

  logic bp_end;
  assign bp_end = bp_valid && (bp.kind != XFER_DATA) && wdone_q[bp.tab];
  assign axi.b_ready = bp_valid && (bp.kind == XFER_DATA) && (!bp.last || wdone_q[bp.tab]) && rst_ni;
  assign final_go = bp_end || (b_hs && bp.last);
  assign bp_pop = b_hs || bp_end;
  assign complete_valid = final_go;
  assign complete_tab = bp.tab;
  assign err_valid_o = b_hs && axi.b_resp[1];
  assign err_addr_o = {bp.addr[PADDR_W-1:BEAT_OFF_W], BEAT_OFF_W'(0)};

  // Read progress. A store reports the rows it has requested, and its close
  // reports them all again unless its last row was reported already, so that
  // a close rarely takes the port from the next store's rows. A report that
  // finds the port taken waits in a register, where a newer report of the
  // same store replaces it. One that is lost this way only holds progress
  // back, because the close then reports every row.
  logic rd_pend_q;
  logic [ID_W-1:0] rd_pend_id_q;
  logic [STEP_CNT_W-1:0] rd_pend_count_q;
  logic rd_pend_final_q;
  logic [NUM_IDS-1:0] rd_final_q;
  logic close_rd;
  logic pend_replaced;
  logic send_pend;
  logic send_commit;
  logic done_q;
  logic [ID_W-1:0] done_id_q;
  logic final_q;
  logic [ID_W-1:0] final_id_q;
  logic bfin_q;
  logic bfree_q;

  assign close_rd = close && !rd_final_q[close_id];
  assign pend_replaced = rd_pend_q && commit_valid && (commit_id == rd_pend_id_q);
  assign send_pend = !close_rd && rd_pend_q && !pend_replaced;
  assign send_commit = !close_rd && !send_pend && commit_valid;

  // Every data row of an instruction has been read when its last beat leaves
  // the beat stage, so its ID is released then and not at its B responses.
  // Ordering against younger loads still waits for the B responses through the
  // table entry, and busy_o keeps drained low meanwhile.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_pend_q <= 1'b0;
      rd_pend_id_q <= '0;
      rd_pend_count_q <= '0;
      rd_pend_final_q <= 1'b0;
      rd_final_q <= '0;
      prog.rd_valid <= 1'b0;
      prog.rd_id <= '0;
      prog.rd_count <= '0;
      prog.wr_valid <= 1'b0;
      prog.wr_id <= '0;
      prog.wr_count <= '0;
      done_q <= 1'b0;
      done_id_q <= '0;
      final_q <= 1'b0;
      final_id_q <= '0;
      bfin_q <= 1'b0;
      bfree_q <= 1'b0;
    end else begin
      prog.rd_valid <= close_rd || send_pend || send_commit;
      prog.wr_valid <= close;
      if (close) begin
        prog.wr_id <= close_id;
        prog.wr_count <= STEP_CNT_W'(close_rows);
      end
      if (close_rd) begin
        prog.rd_id <= close_id;
        prog.rd_count <= STEP_CNT_W'(close_rows);
      end else if (send_pend) begin
        prog.rd_id <= rd_pend_id_q;
        prog.rd_count <= rd_pend_count_q;
      end else if (send_commit) begin
        prog.rd_id <= commit_id;
        prog.rd_count <= commit_count;
      end
      if (commit_valid && !send_commit) begin
        rd_pend_q <= !close || (commit_id != close_id);
        rd_pend_id_q <= commit_id;
        rd_pend_count_q <= commit_count;
        rd_pend_final_q <= commit_final;
      end else if (send_pend || pend_replaced || (close && (rd_pend_id_q == close_id))) begin
        rd_pend_q <= 1'b0;
      end
      // the last row of a store was reported, which its close then need not repeat
      if (send_pend && rd_pend_final_q) rd_final_q[rd_pend_id_q] <= 1'b1;
      if (send_commit && commit_final) rd_final_q[commit_id] <= 1'b1;
      if (close) rd_final_q[close_id] <= 1'b0;
      // done follows the final progress report by one cycle
      final_q <= close;
      done_q  <= final_q;
      if (close) final_id_q <= close_id;
      if (final_q) done_id_q <= final_id_q;
      // the table entry leaves two cycles after its last B response
      bfin_q  <= final_go;
      bfree_q <= bfin_q;
    end
  end

  assign done.valid = done_q;
  assign done.id = done_id_q;
  assign done.last = 1'b1;
  assign done.fflags = '0;
  assign done.vxsat = 1'b0;
  assign free = bfree_q;
  assign retire_o = bfree_q;
  assign busy_o = (head != tail);

endmodule
