// Write pipe of ev_lsu. Stores are taken in order into the instruction table.
// A row reader fetches the store data rows from the register file as the
// scoreboard allows, with buffer space reserved before each request, and masks
// them (vstart, element limit, v0). The address generator builds AW bursts like
// the read pipe and records each in the W and B plans. The W stage mixes the
// current row with the carried previous row and rotates the result into place,
// so an unaligned base spreads two rows over three beats. The field rows of a
// unit-stride segment store pass through the store interleave, which gives back
// rows in memory order for the same beats. An instruction is reported done
// once its last beat has left the beat stage, which frees its ID early; its
// table entry stays, for ordering and busy_o, until its last B response is in.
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
  localparam int unsigned BURST_CNT_W = WR_CNT_W + 1;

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

  // Row reader
  logic [TAB_PTR_W-1:0] rr_ptr_q;
  logic rr_started_q;
  logic [REL_ROW_W-1:0] rr_row_q;
  logic [VL_W-1:0] rr_elem_q;
  logic [2:0] rr_field_q;
  logic [SEQ_W-1:0] rr_seq_q;
  logic [REL_ROW_W-1:0] rr_row;
  logic rr_end;
  logic [ROWBUF_CNT_W-1:0] reserved_q;
  lsu_instr_t rr_instr;
  // Only the start row, vstart and the empty flag of the next entry are used
  /* verilator lint_off UNUSEDSIGNAL */
  lsu_instr_t rr_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ROW_IDX_W-1:0] rr_abs;
  logic [ROW_BYTES-1:0] rr_mask;
  logic rr_req;
  logic rr_hs;
  logic rb_pop;
  logic pend_push_ready;
  logic pend_valid;
  // only the table index and row of a returning row are used here
  /* verilator lint_off UNUSEDSIGNAL */
  row_tag_t pend_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rb_push_ready;

  assign rr_instr = entry[rr_ptr_q[TAB_IDX_W-1:0]];
  assign rr_next  = entry[rr_ptr_q[TAB_IDX_W-1:0]+1'b1];
  assign rr_abs   = ROW_IDX_W'({rr_instr.vd, 1'b0}) + ROW_IDX_W'(rr_row);

  // A strided or indexed segment store reads the row of every field of every
  // element in turn, so the beats find their data in the order the address
  // generator walks them. A unit-stride one reads every field of a group of
  // segments, group by group, for the store interleave.
  always_comb begin
    if (rr_instr.seg && !rr_instr.strided) begin
      rr_row = rr_row_q + (REL_ROW_W'(rr_field_q) << rr_instr.field_shift);
      rr_end = (rr_row_q == rr_instr.last_row) && (rr_field_q == rr_instr.nf);
    end else if (rr_instr.seg) begin
      rr_row = REL_ROW_W'((GRP_BYTE_W'(rr_elem_q) << rr_instr.eew) >> BEAT_OFF_W) +
          (REL_ROW_W'(rr_field_q) << rr_instr.field_shift);
      rr_end = (rr_elem_q + 1'b1 == rr_instr.limit) && (rr_field_q == rr_instr.nf);
    end else begin
      rr_row = rr_row_q;
      rr_end = rr_row_q == rr_instr.last_row;
    end
  end

  ev_lsu_rowmask u_rr_mask (
      .instr_i(rr_instr),
      .v0_i   (v0_i),
      .row_i  (rr_row),
      .mask_o (rr_mask)
  );

  assign rr_req = rr_started_q && (reserved_q < ROWBUF_CNT_W'(ROWBUF_DEPTH)) &&
      (ROW_LIM_W'(rr_abs) < sb.src_lim[rr_instr.id][SRC_VD]) &&
      (rr_instr.vm || v0_ok_i[rr_instr.id]);
  assign vrf_rd.req_valid = rr_req && rst_ni;
  assign vrf_rd.req_id = rr_instr.id;
  assign vrf_rd.req_row = rr_abs;
  assign rr_hs = vrf_rd.req_valid && vrf_rd.req_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rr_ptr_q <= '0;
      rr_started_q <= 1'b0;
      rr_row_q <= '0;
      rr_elem_q <= '0;
      rr_field_q <= '0;
      rr_seq_q <= '0;
    end else if (!rr_started_q) begin
      if (rr_ptr_q != tail) begin
        if (rr_instr.empty) begin
          rr_ptr_q <= rr_ptr_q + 1'b1;
        end else begin
          rr_started_q <= 1'b1;
          rr_row_q <= first_row(rr_instr.lo_byte);
          rr_elem_q <= VL_W'(rr_instr.vstart);
          rr_field_q <= '0;
          rr_seq_q <= '0;
        end
      end
    end else if (rr_hs) begin
      // move straight on to the next store, so back-to-back stores read a row every cycle
      if (rr_end) begin
        rr_ptr_q   <= rr_ptr_q + 1'b1;
        rr_elem_q  <= VL_W'(rr_next.vstart);
        rr_field_q <= '0;
        rr_seq_q   <= '0;
        if ((rr_ptr_q + 1'b1 != tail) && !rr_next.empty) begin
          rr_row_q <= first_row(rr_next.lo_byte);
        end else begin
          rr_started_q <= 1'b0;
        end
      end else if (rr_instr.seg && !rr_instr.strided) begin
        if (rr_field_q == rr_instr.nf) begin
          rr_field_q <= '0;
          rr_row_q   <= rr_row_q + 1'b1;
        end else begin
          rr_field_q <= rr_field_q + 1'b1;
        end
      end else begin
        rr_row_q <= rr_row_q + 1'b1;
        rr_seq_q <= rr_seq_q + 1'b1;
        if (rr_field_q == rr_instr.nf) begin
          rr_field_q <= '0;
          rr_elem_q  <= rr_elem_q + 1'b1;
        end else begin
          rr_field_q <= rr_field_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + ROWBUF_CNT_W'(rr_hs) - ROWBUF_CNT_W'(rb_pop);
    end
  end

  // Row buffer. A row's tag is written when the row is requested and its data
  // when the response comes back, in the same place, so the tag is held once.
  // Space is reserved at the request, so neither write can find the place taken.
  localparam int unsigned ROWBUF_PTR_W = $clog2(ROWBUF_DEPTH);

  logic [$clog2(PLAN_DEPTH+1)-1:0] unused_wplan_count;
  logic [$clog2(PLAN_DEPTH+1)-1:0] unused_bplan_count;
  row_tag_t rb_tag_q[ROWBUF_DEPTH];
  logic [ROW_W-1:0] rb_data_q[ROWBUF_DEPTH];
  logic [ROWBUF_PTR_W-1:0] req_ptr_q;
  logic [ROWBUF_PTR_W-1:0] resp_ptr_q;
  logic [ROWBUF_PTR_W-1:0] head_ptr_q;
  logic [ROWBUF_CNT_W-1:0] arrived_q;
  logic rb_valid;
  row_buf_t rb;

  assign pend_push_ready = reserved_q < ROWBUF_CNT_W'(ROWBUF_DEPTH);
  assign pend_valid = reserved_q != arrived_q;
  assign rb_push_ready = arrived_q < ROWBUF_CNT_W'(ROWBUF_DEPTH);
  assign pend_tag = rb_tag_q[resp_ptr_q];
  assign rb_valid = arrived_q != '0;
  assign rb.tag = rb_tag_q[head_ptr_q];
  assign rb.data = rb_data_q[head_ptr_q];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_ptr_q  <= '0;
      resp_ptr_q <= '0;
      head_ptr_q <= '0;
      arrived_q  <= '0;
    end else begin
      if (rr_hs) req_ptr_q <= req_ptr_q + 1'b1;
      if (vrf_rd.resp_valid) resp_ptr_q <= resp_ptr_q + 1'b1;
      if (rb_pop) head_ptr_q <= head_ptr_q + 1'b1;
      arrived_q <= arrived_q + ROWBUF_CNT_W'(vrf_rd.resp_valid) - ROWBUF_CNT_W'(rb_pop);
    end
  end

  // tags and rows need no reset
  always_ff @(posedge clk_i) begin
    if (rr_hs) begin
      rb_tag_q[req_ptr_q] <= '{
          tab: rr_ptr_q[TAB_IDX_W-1:0],
          row: rr_row,
          seq: rr_seq_q,
          be: rr_mask
      };
    end
    if (vrf_rd.resp_valid) rb_data_q[resp_ptr_q] <= vrf_rd.resp_data;
  end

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
  logic  wp_valid;
  // Transfers and table entries are whole structs; each stage reads only its own fields.
  /* verilator lint_off UNUSEDSIGNAL */
  xfer_t wp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  wp_pop;
  logic  bp_valid;
  // Transfers and table entries are whole structs; each stage reads only its own fields.
  /* verilator lint_off UNUSEDSIGNAL */
  xfer_t bp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  bp_pop;

  ev_lsu_planq #(
      .DEPTH (PLAN_DEPTH),
      .data_t(xfer_t)
  ) u_wplan (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(cand_take),
      .push_ready_o(wplan_push_ready),
      .push_data_i (cand),
      .pop_valid_o (wp_valid),
      .pop_ready_i (wp_pop),
      .pop_data_o  (wp),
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

  // W bursts start only after their AW handshake
  logic [BURST_CNT_W-1:0] aw_sent_q;
  logic [BURST_CNT_W-1:0] w_started_q;
  logic aw_hs;

  assign aw_hs = axi.aw_valid && axi.aw_ready;

  // Beat stage: select the row and the carried row for the next beat
  logic beat_idx_q;
  logic carry_valid_q;
  logic [REL_ROW_W-1:0] carry_row_q;
  logic [ROW_W-1:0] carry_data_q;
  logic [ROW_BYTES-1:0] carry_be_q;
  logic [SEQ_W-1:0] popped_q;
  logic [TAB_DEPTH-1:0] wdone_q;

  // Transfers and table entries are whole structs; each stage reads only its own fields.
  /* verilator lint_off UNUSEDSIGNAL */
  lsu_instr_t wp_instr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [REL_ROW_W-1:0] beat_row;
  logic [REL_ROW_W-1:0] prev_row;
  logic need_lo;
  logic need_hi;
  logic carry_ok;
  logic wp_burst;
  logic src_valid;
  logic [TAB_IDX_W-1:0] src_tab;
  logic [REL_ROW_W-1:0] src_row;
  logic [ROW_W-1:0] src_data;
  logic [ROW_BYTES-1:0] src_be;
  logic rb_mine;
  logic head_mine;
  logic head_lo;
  logic head_hi;
  logic [SEQ_W-1:0] needed_rows;
  logic wb_free;
  logic w_gate;
  logic beat_go;
  logic pop_carry;
  logic pop_drop;
  logic beat_pop;
  logic marker_done;
  logic [ROW_W-1:0] mix_data;
  logic [ROW_BYTES-1:0] mix_be;
  logic last_beat;
  logic wp_data;

  assign wp_instr = entry[wp.tab];
  assign wp_data = wp.kind == XFER_DATA;
  assign beat_row = wp.row + REL_ROW_W'(beat_idx_q);
  assign prev_row = beat_row - 1'b1;
  assign last_beat = !wp.two_beats || beat_idx_q;
  // a unit-stride segment store takes its stream rows from the interleave
  assign wp_burst = wp_instr.seg && !wp_instr.strided;
  assign src_valid = wp_burst ? seg_out_valid : rb_valid;
  assign src_tab = wp_burst ? seg_out_tab : rb.tag.tab;
  assign src_row = wp_burst ? seg_out_row : rb.tag.row;
  assign src_data = wp_burst ? seg_out_data : rb.data;
  assign src_be = wp_burst ? seg_out_be : rb.tag.be;
  assign rb_mine = rb_valid && (rb.tag.tab == wp.tab);
  assign head_mine = src_valid && (src_tab == wp.tab);
  assign head_lo = head_mine && (src_row == beat_row);
  assign head_hi = head_mine && (src_row == prev_row);
  assign carry_ok = carry_valid_q && (carry_row_q == prev_row);
  // the rows of a unit-stride segment store leave the row buffer for the interleave
  assign needed_rows = wp_burst ? '0 : wp_instr.reads;
  assign w_gate = !wp_data || beat_idx_q || (aw_sent_q != w_started_q);

  always_comb begin
    need_lo = (beat_row >= wp_instr.stream_first) && (beat_row <= wp_instr.stream_last);
    need_hi = (beat_row != '0) && (prev_row >= wp_instr.stream_first) &&
        (prev_row <= wp_instr.stream_last);
    beat_go = 1'b0;
    pop_carry = 1'b0;
    pop_drop = 1'b0;
    marker_done = 1'b0;
    mix_data = '0;
    mix_be = '0;

    if (!wp_valid) begin
      beat_go = 1'b0;
    end else if (wp.kind == XFER_MARKER) begin
      // drain rows no beat used, then close the instruction
      if (rb_mine) pop_drop = 1'b1;
      else if (popped_q == needed_rows) marker_done = 1'b1;
    end else if (!wp.strided) begin
      if (need_hi && !carry_ok) begin
        pop_carry = head_hi;
      end else if (!need_lo || head_lo) begin
        beat_go   = wb_free && w_gate;
        pop_carry = beat_go && need_lo;
      end
      for (int b = 0; b < ROW_BYTES; b++) begin
        if ((wp.rot == '0) || (BEAT_OFF_W'(b) < wp.rot)) begin
          mix_data[b*8+:8] = src_data[b*8+:8];
          mix_be[b] = need_lo && src_be[b];
        end else begin
          mix_data[b*8+:8] = carry_data_q[b*8+:8];
          mix_be[b] = need_hi && carry_be_q[b];
        end
      end
    end else if (wp_instr.seg) begin
      // rows of inactive elements are read too and dropped here
      if (rb_mine && (rb.tag.seq == wp.seq)) begin
        beat_go   = wb_free && w_gate;
        pop_carry = beat_go && wp.pop_after;
      end else if (rb_mine && (rb.tag.seq < wp.seq)) begin
        pop_drop = 1'b1;
      end
      mix_data = rb.data;
      for (int b = 0; b < ROW_BYTES; b++) begin
        mix_be[b] = rb.tag.be[b] && (BEAT_OFF_W'(b) >= wp.start) &&
            (PIECE_LEN_W'(b) < PIECE_LEN_W'(wp.start) + wp.len);
      end
    end else begin
      if (rb_mine && (rb.tag.row == beat_row)) begin
        beat_go   = wb_free && w_gate;
        pop_carry = beat_go && wp.pop_after;
      end else if (rb_mine && (rb.tag.row < beat_row)) begin
        pop_drop = 1'b1;
      end
      mix_data = rb.data;
      for (int b = 0; b < ROW_BYTES; b++) begin
        mix_be[b] = rb.tag.be[b] && (BEAT_OFF_W'(b) >= wp.start) &&
            (PIECE_LEN_W'(b) < PIECE_LEN_W'(wp.start) + wp.len);
      end
    end
  end

  // the last beat of a unit-stride access closes the instruction as a marker would
  logic close;
  assign close = marker_done || (beat_go && last_beat && wp.last);
  assign beat_pop = pop_carry || pop_drop;
  assign seg_out_ready = beat_pop && wp_burst;
  assign rb_pop = (beat_pop && !wp_burst) || seg_take;
  assign wp_pop = (beat_go && last_beat) || marker_done;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beat_idx_q <= 1'b0;
      carry_valid_q <= 1'b0;
      carry_row_q <= '0;
      carry_data_q <= '0;
      carry_be_q <= '0;
      popped_q <= '0;
      wdone_q <= '0;
      aw_sent_q <= '0;
      w_started_q <= '0;
    end else begin
      if (beat_go) beat_idx_q <= !last_beat;
      if (pop_carry) begin
        carry_valid_q <= 1'b1;
        carry_row_q <= src_row;
        carry_data_q <= src_data;
        carry_be_q <= src_be;
      end
      if (beat_pop && !wp_burst) popped_q <= popped_q + 1'b1;
      if (close) begin
        carry_valid_q <= 1'b0;
        popped_q <= '0;
      end
      if (aw_hs) aw_sent_q <= aw_sent_q + 1'b1;
      if (beat_go && wp_data && !beat_idx_q) w_started_q <= w_started_q + 1'b1;
      if (close) wdone_q[wp.tab] <= 1'b1;
      if (final_go) wdone_q[bp.tab] <= 1'b0;
    end
  end

  // Rotate stage, registered on both sides
  logic wb_valid_q;
  logic [ROW_W-1:0] wb_data_q;
  logic [ROW_BYTES-1:0] wb_be_q;
  logic [BEAT_OFF_W-1:0] wb_rot_q;
  logic wb_last_q;
  logic [ROW_W-1:0] rot_data;
  logic [ROW_BYTES-1:0] rot_be;
  logic w_free;
  logic w_valid_q;

  assign w_free  = !w_valid_q || axi.w_ready;
  assign wb_free = !wb_valid_q || w_free;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
      wb_data_q <= '0;
      wb_be_q <= '0;
      wb_rot_q <= '0;
      wb_last_q <= 1'b0;
    end else if (wb_free) begin
      wb_valid_q <= beat_go && wp_data;
      if (beat_go) begin
        wb_data_q <= mix_data;
        wb_be_q   <= mix_be;
        wb_rot_q  <= wp.rot;
        wb_last_q <= last_beat;
      end
    end
  end

  ev_lsu_rot u_rot (
      .data_i  (wb_data_q),
      .mask_i  (wb_be_q),
      .amount_i(wb_rot_q),
      .data_o  (rot_data),
      .mask_o  (rot_be)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_valid_q  <= 1'b0;
      axi.w_data <= '0;
      axi.w_strb <= '0;
      axi.w_last <= 1'b0;
    end else if (w_free) begin
      w_valid_q <= wb_valid_q;
      if (wb_valid_q) begin
        axi.w_data <= rot_data;
        axi.w_strb <= rot_be;
        axi.w_last <= wb_last_q;
      end
    end
  end

  // B responses and completion

  logic bp_end;
  assign bp_end = bp_valid && (bp.kind != XFER_DATA) && wdone_q[bp.tab];
  assign axi.w_valid = w_valid_q && rst_ni;
  assign axi.b_ready = bp_valid && (bp.kind == XFER_DATA) && (!bp.last || wdone_q[bp.tab]) && rst_ni;
  assign final_go = bp_end || (b_hs && bp.last);
  assign bp_pop = b_hs || bp_end;
  assign complete_valid = final_go;
  assign complete_tab = bp.tab;
  assign err_valid_o = b_hs && axi.b_resp[1];
  assign err_addr_o = {bp.addr[PADDR_W-1:BEAT_OFF_W], BEAT_OFF_W'(0)};

  // Progress: a final report wins over a pending read report
  logic rd_pend_q;
  logic [ID_W-1:0] rd_pend_id_q;
  logic [STEP_CNT_W-1:0] rd_pend_count_q;
  // Transfers and table entries are whole structs; each stage reads only its own fields.
  /* verilator lint_off UNUSEDSIGNAL */
  lsu_instr_t resp_instr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic done_q;
  logic [ID_W-1:0] done_id_q;
  logic final_q;
  logic [ID_W-1:0] final_id_q;
  logic bfin_q;
  logic bfree_q;

  assign resp_instr = entry[pend_tag.tab];

  // Every data row of an instruction has been read when its last beat leaves
  // the beat stage, so its ID is released then and not at its B responses.
  // Ordering against younger loads still waits for the B responses through the
  // table entry, and busy_o keeps drained low meanwhile.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_pend_q <= 1'b0;
      rd_pend_id_q <= '0;
      rd_pend_count_q <= '0;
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
      prog.rd_valid <= close || rd_pend_q;
      prog.wr_valid <= close;
      if (close) begin
        prog.rd_id <= wp_instr.id;
        prog.rd_count <= STEP_CNT_W'(wp_instr.rows);
        prog.wr_id <= wp_instr.id;
        prog.wr_count <= STEP_CNT_W'(wp_instr.rows);
      end else if (rd_pend_q) begin
        prog.rd_id <= rd_pend_id_q;
        prog.rd_count <= rd_pend_count_q;
      end
      // a segment store reads its rows out of order and reports only when it closes
      if (vrf_rd.resp_valid && !resp_instr.seg) begin
        rd_pend_q <= 1'b1;
        rd_pend_id_q <= resp_instr.id;
        rd_pend_count_q <= STEP_CNT_W'(pend_tag.row + 1'b1);
      end else if (!close || (rd_pend_id_q == wp_instr.id)) begin
        rd_pend_q <= 1'b0;
      end
      // done follows the final progress report by one cycle
      final_q <= close;
      done_q  <= final_q;
      if (close) final_id_q <= wp_instr.id;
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

  // head pointer and queue readies are only read by the bound checker
  logic unused_head;
  assign unused_head = ^{pend_push_ready, rb_push_ready, pend_valid};

endmodule
