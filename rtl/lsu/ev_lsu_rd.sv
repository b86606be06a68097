// Read pipe of ev_lsu. Loads are taken in order into the instruction table and
// the address generator turns them into AR bursts, each recorded in the plan
// queue. R beats pair with the plan in order, pass the 32-byte rotate and are
// assembled into destination rows with a one-row carry, so row r of a
// unit-stride access is complete when the beat after it arrives. Rows are
// masked (vstart, element limit, v0) and written in increasing order once the
// scoreboard allows them.
module ev_lsu_rd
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
           ev_sb_if.unit                  sb,
           ev_prog_if.unit                prog,
           ev_done_if.unit                done,
           ev_vrf_wr_if.src               vrf_wr,
    input  logic            [   VLEN-1:0] v0_i,
    input  logic            [NUM_IDS-1:0] v0_ok_i,
           ev_axi_if.rd                   axi,

    // ranges for the write pipe and the older stores to check against
    output lsu_range_t             range_o      [TAB_DEPTH],
    output logic       [ORD_W-1:0] taken_o,
    input  lsu_range_t             other_range_i[TAB_DEPTH],
    input  logic       [ORD_W-1:0] other_taken_i,

    output logic               retire_o,
    output logic               err_valid_o,
    output logic [PADDR_W-1:0] err_addr_o
);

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
      .mem             (ld),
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
  logic r_last_hs;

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

  assign r_last_hs = axi.r_valid && axi.r_ready && axi.r_last;
  // A slot is used again in the cycle its last R beat arrives
  assign slot_free = (outstanding_q < OUT_CNT_W'(MAX_READS)) || r_last_hs;
  assign cand_data = cand.kind == XFER_DATA;
  assign cand_ready = plan_push_ready && (!cand_data || (ar_free && slot_free && !blocked));
  assign ar_load = cand_valid && cand_ready && cand_data;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OUT_CNT_W'(ar_load) - OUT_CNT_W'(r_last_hs);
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
      .pop_ready_i (axi.ar_ready),
      .pop_data_o  (arq_head),
      .count_o     (unused_arq_count)
  );

  // handshake outputs are held low in every reset cycle, the first one included
  assign axi.ar_valid = arq_valid && rst_ni;
  assign axi.ar_addr = arq_head.addr;
  assign axi.ar_len = arq_head.len;
  assign axi.ar_id = AXI_RD_ID;
  assign axi.ar_size = 3'(BEAT_OFF_W);
  assign axi.ar_burst = AXI_BURST_INCR;

  // Plan queue
  logic plan_valid;
  // Transfers and table entries are whole structs; each stage reads only its own fields.
  /* verilator lint_off UNUSEDSIGNAL */
  xfer_t plan;
  /* verilator lint_on UNUSEDSIGNAL */
  logic plan_pop;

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
      .pop_valid_o (plan_valid),
      .pop_ready_i (plan_pop),
      .pop_data_o  (plan),
      .count_o     (unused_plan_count)
  );

  // R queue. r_ready comes from its registered count only, so no AXI output
  // waits on the lanes' write ready, and two entries keep one beat per cycle.
  typedef struct packed {
    logic [ROW_W-1:0] data;
    logic [1:0]       resp;
    logic             last;
  } r_beat_t;

  logic                             rq_space;
  logic                             rq_valid;
  // RLAST is kept for the bound checker, the plan already frames the bursts
  /* verilator lint_off UNUSEDSIGNAL */
  r_beat_t                          rq_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             rq_pop;
  logic    [$clog2(RQ_DEPTH+1)-1:0] unused_rq_count;

  ev_fifo #(
      .DEPTH (RQ_DEPTH),
      .data_t(r_beat_t)
  ) u_rq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(axi.r_valid),
      .push_ready_o(rq_space),
      .push_data_i ('{data: axi.r_data, resp: axi.r_resp, last: axi.r_last}),
      .pop_valid_o (rq_valid),
      .pop_ready_i (rq_pop),
      .pop_data_o  (rq_head),
      .count_o     (unused_rq_count)
  );

  assign axi.r_ready = rq_space && rst_ni;

  // Beat stage: an R beat or a plan-only step, rotated into row position on its
  // way in, so the beat is held once
  logic beat_idx_q;
  logic plan_data;
  logic plan_last_beat;
  logic beat_take;
  logic [REL_ROW_W-1:0] beat_row;
  logic [ROW_W-1:0] rot_data;
  logic [ROW_BYTES-1:0] rot_unused;
  logic [ROW_BYTES-1:0] lo_mask;
  logic [ROW_BYTES-1:0] hi_mask;

  logic s2_valid_q;
  logic s2_marker_q;
  logic s2_last_q;
  logic [TAB_IDX_W-1:0] s2_tab_q;
  logic [REL_ROW_W-1:0] s2_row_q;
  logic [ROW_W-1:0] s2_data_q;
  logic [ROW_BYTES-1:0] s2_lo_q;
  logic [ROW_BYTES-1:0] s2_hi_q;
  logic s2_beyond_q;
  logic s2_free;
  logic s2_consume;

  assign plan_data = plan.kind == XFER_DATA;
  assign plan_last_beat = !plan.two_beats || beat_idx_q;
  assign beat_take = s2_free && plan_valid && (!plan_data || rq_valid);
  assign rq_pop = s2_free && plan_valid && plan_data;
  assign plan_pop = beat_take && (plan_last_beat || (plan.kind == XFER_MARKER));
  assign beat_row = plan.row + REL_ROW_W'(beat_idx_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beat_idx_q <= 1'b0;
    end else if (beat_take && (plan.kind != XFER_MARKER)) begin
      beat_idx_q <= !plan_last_beat;
    end
  end

  ev_lsu_rot u_rot (
      .data_i  (plan_data ? rq_head.data : '0),
      .mask_i  ('0),
      .amount_i(plan.rot),
      .data_o  (rot_data),
      .mask_o  (rot_unused)
  );

  always_comb begin
    lo_mask = '0;
    hi_mask = '0;
    for (int b = 0; b < ROW_BYTES; b++) begin
      if (plan.strided) begin
        lo_mask[b] = (BEAT_OFF_W'(b) >= plan.start) &&
            (PIECE_LEN_W'(b) < PIECE_LEN_W'(plan.start) + plan.len);
      end else begin
        lo_mask[b] = PIECE_LEN_W'(b) < (PIECE_LEN_W'(ROW_BYTES) - PIECE_LEN_W'(plan.rot));
        hi_mask[b] = !lo_mask[b] && (beat_row != '0);
      end
    end
    if (!plan_data) begin
      lo_mask = '0;
      hi_mask = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_marker_q <= 1'b0;
      s2_last_q <= 1'b0;
      s2_tab_q <= '0;
      s2_row_q <= '0;
      s2_data_q <= '0;
      s2_lo_q <= '0;
      s2_hi_q <= '0;
      s2_beyond_q <= 1'b0;
    end else if (s2_free) begin
      s2_valid_q <= beat_take;
      if (beat_take) begin
        s2_marker_q <= plan.kind == XFER_MARKER;
        s2_last_q <= plan.last && plan_last_beat;
        s2_tab_q <= plan.tab;
        s2_row_q <= beat_row;
        s2_data_q <= rot_data;
        s2_lo_q <= lo_mask;
        s2_hi_q <= hi_mask;
        s2_beyond_q <= beat_row >= entry[plan.tab].rows;
      end
    end
  end

  // bus errors and the end of R data of an instruction
  assign err_valid_o = beat_take && plan_data && rq_head.resp[1];
  assign err_addr_o = {
    plan.addr[PADDR_W-1:BEAT_OFF_W] + (PADDR_W - BEAT_OFF_W)'(beat_idx_q), BEAT_OFF_W'(0)
  };
  assign complete_valid = beat_take && ((plan.kind == XFER_MARKER) || (plan.last && plan_last_beat));
  assign complete_tab = plan.tab;

  // Row assembly with a one-row carry. The last row of an instruction waits in
  // the carry with its final flag and leaves together with the first beat of
  // the next instruction, so back-to-back loads lose no cycle.
  logic part_valid_q;
  logic part_final_q;
  logic [REL_ROW_W-1:0] part_row_q;
  logic [ROW_W-1:0] part_data_q;
  logic [ROW_BYTES-1:0] part_rcv_q;
  logic [TAB_IDX_W-1:0] part_tab_q;
  logic e2_free;

  logic asm_emit;
  logic asm_has_row;
  logic asm_final;
  logic asm_consume;
  logic asm_merge;
  logic asm_start;
  logic asm_clear;
  logic [TAB_IDX_W-1:0] asm_tab;
  logic [REL_ROW_W-1:0] asm_row;
  logic [ROW_W-1:0] asm_data;
  logic [ROW_BYTES-1:0] asm_rcv;

  function automatic logic [ROW_W-1:0] byte_sel(logic [ROW_BYTES-1:0] mask, logic [ROW_W-1:0] a,
                                                logic [ROW_W-1:0] b);
    logic [ROW_W-1:0] r;
    for (int i = 0; i < ROW_BYTES; i++) r[i*8+:8] = mask[i] ? a[i*8+:8] : b[i*8+:8];
    return r;
  endfunction

  always_comb begin
    asm_emit = 1'b0;
    asm_has_row = part_valid_q;
    asm_final = 1'b0;
    asm_consume = 1'b0;
    asm_merge = 1'b0;
    asm_start = 1'b0;
    asm_clear = 1'b0;
    asm_tab = part_tab_q;
    asm_row = part_row_q;
    asm_data = part_data_q;
    asm_rcv = part_rcv_q;

    if (part_valid_q && part_final_q) begin
      // close the previous instruction, and start the next one if its beat needs no emission
      asm_emit  = 1'b1;
      asm_final = 1'b1;
      if (s2_valid_q && !s2_marker_q && (s2_hi_q == '0)) begin
        asm_consume = 1'b1;
        asm_start   = 1'b1;
      end else begin
        asm_clear = 1'b1;
      end
    end else if (s2_valid_q && s2_marker_q) begin
      asm_emit = 1'b1;
      asm_final = 1'b1;
      asm_consume = 1'b1;
      asm_clear = 1'b1;
      asm_tab = s2_tab_q;
    end else if (s2_valid_q) begin
      asm_consume = 1'b1;
      if (part_valid_q && (part_row_q == s2_row_q)) begin
        asm_merge = 1'b1;
      end else if (part_valid_q && (part_row_q == s2_row_q - 1'b1)) begin
        asm_emit  = 1'b1;
        asm_start = 1'b1;
        asm_data  = byte_sel(s2_hi_q, s2_data_q, part_data_q);
        asm_rcv   = part_rcv_q | s2_hi_q;
        // The last beat of a misaligned full-group access holds nothing for the
        // row above the group, so this row closes the instruction. That saves
        // the write stage one cycle per instruction, which absorbs a bank conflict.
        if (s2_last_q && s2_beyond_q) begin
          asm_start = 1'b0;
          asm_clear = 1'b1;
          asm_final = 1'b1;
        end
      end else if (part_valid_q) begin
        asm_emit  = 1'b1;
        asm_start = 1'b1;
      end else if (s2_hi_q != '0) begin
        asm_emit = 1'b1;
        asm_start = 1'b1;
        asm_has_row = 1'b1;
        asm_tab = s2_tab_q;
        asm_row = s2_row_q - 1'b1;
        asm_data = s2_data_q;
        asm_rcv = s2_hi_q;
      end else begin
        asm_start = 1'b1;
      end
    end
  end

  // Emit queue. Row writes can stall on a bank the lanes reserved, and the
  // queue lets assembly run on meanwhile, so R beats keep flowing.
  typedef struct packed {
    logic                 has_row;
    logic                 final_row;
    logic [TAB_IDX_W-1:0] tab;
    logic [REL_ROW_W-1:0] row;
    logic [ROW_W-1:0]     data;
    logic [ROW_BYTES-1:0] rcv;
  } emit_t;

  emit_t                             emit_in;
  logic                              emitq_space;
  logic                              emitq_valid;
  logic                              emitq_pop;
  emit_t                             emitq_head;
  logic  [$clog2(EMITQ_DEPTH+1)-1:0] unused_emitq_count;
  logic                              emit_has_row;
  logic                              emit_final;
  logic  [            TAB_IDX_W-1:0] emit_tab;
  logic  [            REL_ROW_W-1:0] emit_row;
  logic  [                ROW_W-1:0] emit_data;
  logic  [            ROW_BYTES-1:0] emit_rcv;

  ev_fifo #(
      .DEPTH (EMITQ_DEPTH),
      .data_t(emit_t)
  ) u_emitq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(asm_emit),
      .push_ready_o(emitq_space),
      .push_data_i (emit_in),
      .pop_valid_o (emitq_valid),
      .pop_ready_i (emitq_pop),
      .pop_data_o  (emitq_head),
      .count_o     (unused_emitq_count)
  );

  assign emit_in.has_row = asm_has_row;
  assign emit_in.final_row = asm_final;
  assign emit_in.tab = asm_tab;
  assign emit_in.row = asm_row;
  assign emit_in.data = asm_data;
  assign emit_in.rcv = asm_rcv;

  assign emit_has_row = emitq_head.has_row;
  assign emit_final = emitq_head.final_row;
  assign emit_tab = emitq_head.tab;
  assign emit_row = emitq_head.row;
  assign emit_data = emitq_head.data;
  assign emit_rcv = emitq_head.rcv;

  logic asm_go;
  assign asm_go = !asm_emit || emitq_space;
  assign s2_consume = asm_consume && asm_go;
  assign s2_free = !s2_valid_q || s2_consume;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      part_valid_q <= 1'b0;
      part_final_q <= 1'b0;
      part_row_q   <= '0;
      part_data_q  <= '0;
      part_rcv_q   <= '0;
      part_tab_q   <= '0;
    end else if (asm_go) begin
      if (asm_clear) begin
        part_valid_q <= 1'b0;
        part_final_q <= 1'b0;
      end
      if (asm_merge) begin
        part_data_q  <= byte_sel(s2_lo_q, s2_data_q, part_data_q);
        part_rcv_q   <= part_rcv_q | s2_lo_q;
        part_final_q <= s2_last_q;
      end
      if (asm_start) begin
        part_valid_q <= 1'b1;
        part_final_q <= s2_last_q;
        part_tab_q   <= s2_tab_q;
        part_row_q   <= s2_row_q;
        part_data_q  <= byte_sel(s2_lo_q, s2_data_q, '0);
        part_rcv_q   <= s2_lo_q;
      end
    end
  end

  // Segment buffer. The stream rows of a unit-stride segment load go from the
  // head of the emit queue into the buffer, which gives back field rows. Rows of
  // other loads wait until the buffer is empty, so rows leave in order.
  /* verilator lint_off UNUSEDSIGNAL */
  lsu_instr_t head_instr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic head_seg;
  logic seg_in_ready;
  logic seg_out_valid;
  logic seg_out_has_row;
  logic seg_out_final;
  logic [TAB_IDX_W-1:0] seg_out_tab;
  logic [REL_ROW_W-1:0] seg_out_row;
  logic [ROW_W-1:0] seg_out_data;
  logic seg_empty;
  logic e2_load;

  assign head_instr = entry[emit_tab];
  assign head_seg = head_instr.seg && !head_instr.strided;

  ev_lsu_segbuf u_segbuf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_valid_i      (emitq_valid && head_seg),
      .in_has_row_i    (emit_has_row),
      .in_final_i      (emit_final),
      .in_tab_i        (emit_tab),
      .in_row_i        (emit_row),
      .in_data_i       (emit_data),
      .in_nf_i         (head_instr.nf),
      .in_eew_i        (head_instr.eew[1:0]),
      .in_field_shift_i(head_instr.field_shift),
      .in_rows_i       (head_instr.rows),
      .in_ready_o      (seg_in_ready),
      .out_valid_o     (seg_out_valid),
      .out_has_row_o   (seg_out_has_row),
      .out_final_o     (seg_out_final),
      .out_tab_o       (seg_out_tab),
      .out_row_o       (seg_out_row),
      .out_data_o      (seg_out_data),
      .out_ready_i     (e2_free),
      .empty_o         (seg_empty)
  );

  assign emitq_pop = emitq_valid && (head_seg ? seg_in_ready : (e2_free && seg_empty));
  assign e2_load = seg_out_valid || (emitq_valid && !head_seg && seg_empty);

  // Row mask and write, from the segment buffer or the head of the emit queue
  logic sel_has_row;
  logic sel_final;
  logic [TAB_IDX_W-1:0] sel_tab;
  logic [REL_ROW_W-1:0] sel_row;
  logic [ROW_W-1:0] sel_data;
  logic [ROW_BYTES-1:0] sel_rcv;
  lsu_instr_t emit_instr;
  logic [ROW_BYTES-1:0] row_mask;
  logic sel_field0;

  // every byte of the range has arrived in a field row, so only the row mask applies
  assign sel_has_row = seg_out_valid ? seg_out_has_row : emit_has_row;
  assign sel_final = seg_out_valid ? seg_out_final : emit_final;
  assign sel_tab = seg_out_valid ? seg_out_tab : emit_tab;
  assign sel_row = seg_out_valid ? seg_out_row : emit_row;
  assign sel_data = seg_out_valid ? seg_out_data : emit_data;
  assign sel_rcv = seg_out_valid ? '1 : emit_rcv;
  assign emit_instr = entry[sel_tab];
  assign sel_field0 = (sel_row >> emit_instr.field_shift) == '0;

  ev_lsu_rowmask u_rowmask (
      .instr_i(emit_instr),
      .v0_i   (v0_i),
      .row_i  (sel_row),
      .mask_o (row_mask)
  );

  logic e2_valid_q;
  logic e2_has_row_q;
  logic e2_final_q;
  // kept for the bound checker, which lets segment rows leave row order
  /* verilator lint_off UNUSEDSIGNAL */
  logic e2_seg_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic e2_report_q;
  logic [ID_W-1:0] e2_id_q;
  logic [REL_ROW_W-1:0] e2_row_q;
  logic [REL_ROW_W-1:0] e2_rows_q;
  logic [ROW_IDX_W-1:0] e2_abs_q;
  logic [ROW_W-1:0] e2_data_q;
  logic [ROW_BYTES-1:0] e2_be_q;
  logic e2_write;
  logic e2_done;
  logic lim_ok;

  assign e2_write = e2_valid_q && e2_has_row_q && (e2_be_q != '0);
  assign lim_ok = ROW_LIM_W'(e2_abs_q) < sb.dst_lim[e2_id_q];
  assign vrf_wr.valid = e2_write && lim_ok && rst_ni;
  assign vrf_wr.id = e2_id_q;
  assign vrf_wr.row = e2_abs_q;
  assign vrf_wr.data = e2_data_q;
  assign vrf_wr.be = e2_be_q;
  assign e2_done = e2_valid_q && (!e2_write || (lim_ok && vrf_wr.ready));
  assign e2_free = !e2_valid_q || e2_done;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      e2_valid_q <= 1'b0;
      e2_has_row_q <= 1'b0;
      e2_final_q <= 1'b0;
      e2_seg_q <= 1'b0;
      e2_report_q <= 1'b0;
      e2_id_q <= '0;
      e2_row_q <= '0;
      e2_rows_q <= '0;
      e2_abs_q <= '0;
      e2_data_q <= '0;
      e2_be_q <= '0;
    end else if (e2_free) begin
      e2_valid_q <= e2_load;
      if (e2_load) begin
        e2_has_row_q <= sel_has_row;
        e2_final_q <= sel_final;
        e2_seg_q <= emit_instr.seg;
        // Rows of field 0 are written in order ahead of the other fields, so a burst
        // segment load reports them. Other segment loads report only at the end.
        e2_report_q <= sel_has_row && (sel_row < emit_instr.rows) &&
            (emit_instr.seg ? (!emit_instr.strided && sel_field0) : 1'b1);
        e2_id_q <= emit_instr.id;
        e2_row_q <= sel_row;
        e2_rows_q <= emit_instr.rows;
        e2_abs_q <= ROW_IDX_W'({emit_instr.vd, 1'b0}) + ROW_IDX_W'(sel_row);
        e2_data_q <= sel_data;
        e2_be_q <= (sel_row < emit_instr.rows) ? (sel_rcv & row_mask) : '0;
      end
    end
  end

  // Progress and completion
  logic done_q;
  logic [ID_W-1:0] done_id_q;
  logic final_q;
  logic [ID_W-1:0] final_id_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prog.wr_valid <= 1'b0;
      prog.wr_id <= '0;
      prog.wr_count <= '0;
      prog.rd_valid <= 1'b0;
      prog.rd_id <= '0;
      prog.rd_count <= '0;
      done_q <= 1'b0;
      done_id_q <= '0;
      final_q <= 1'b0;
      final_id_q <= '0;
    end else begin
      prog.wr_valid <= e2_done && (e2_final_q || e2_report_q);
      prog.rd_valid <= e2_done && e2_final_q;
      if (e2_done) begin
        prog.wr_id <= e2_id_q;
        prog.rd_id <= e2_id_q;
        prog.wr_count <= e2_final_q ? STEP_CNT_W'(e2_rows_q) : STEP_CNT_W'(e2_row_q + 1'b1);
        prog.rd_count <= STEP_CNT_W'(e2_rows_q);
      end
      // done follows the final progress report by one cycle
      final_q <= e2_done && e2_final_q;
      done_q  <= final_q;
      if (e2_done && e2_final_q) final_id_q <= e2_id_q;
      if (final_q) done_id_q <= final_id_q;
    end
  end

  assign done.valid = done_q;
  assign done.id = done_id_q;
  assign done.last = 1'b1;
  assign done.fflags = '0;
  assign done.vxsat = 1'b0;
  assign free = done_q;
  assign retire_o = done_q;

  // completions come in table order, so the head pointer is not needed here
  logic unused_head;
  assign unused_head = ^head;

endmodule
