// Beat stage of the write pipe. Each W beat of the plan mixes the current row
// with the carried previous row, and the rotate stage turns the result into
// place, so an unaligned base spreads two rows over three beats. Rows come from
// the row buffer, or from the store interleave for a unit-stride segment
// store. A beat waits for its burst's AW handshake, and the last beat or the
// marker of an instruction closes it.
module ev_lsu_wr_beat
  import ev_pkg::*;
  import ev_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

          ev_lsu_plan_if.dst plan,
    input lsu_instr_t        entry_i[TAB_DEPTH],

    // head of the row buffer and of the store interleave
    input  logic                     rb_valid_i,
    input  row_buf_t                 rb_i,
    output logic                     rb_pop_o,
    input  logic                     seg_valid_i,
    input  logic     [TAB_IDX_W-1:0] seg_tab_i,
    input  logic     [REL_ROW_W-1:0] seg_row_i,
    input  logic     [    ROW_W-1:0] seg_data_i,
    input  logic     [ROW_BYTES-1:0] seg_be_i,
    output logic                     seg_ready_o,

    // AW handshakes, and B completions that clear the written flag of an entry
    input logic                 aw_hs_i,
    input logic                 final_go_i,
    input logic [TAB_IDX_W-1:0] final_tab_i,

    // AXI write data channel
    output logic                  w_valid_o,
    input  logic                  w_ready_i,
    output logic [AXI_DATA_W-1:0] w_data_o,
    output logic [AXI_STRB_W-1:0] w_strb_o,
    output logic                  w_last_o,

    // instruction close, and entries whose beats have all left
    output logic                 close_o,
    output logic [     ID_W-1:0] close_id_o,
    output logic [REL_ROW_W-1:0] close_rows_o,
    output logic [TAB_DEPTH-1:0] wdone_o
);

  localparam int unsigned WR_CNT_W = $clog2(MAX_WRITES + 1);
  localparam int unsigned BURST_CNT_W = WR_CNT_W + 1;

  // W bursts start only after their AW handshake
  logic [BURST_CNT_W-1:0] aw_sent_q;
  logic [BURST_CNT_W-1:0] w_started_q;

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
  logic wp_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  xfer_t wp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic wp_pop;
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

  assign wp_valid = plan.valid;
  assign wp = plan.xfer;
  assign plan.ready = wp_pop;

  assign wp_instr = entry_i[wp.tab];
  assign wp_data = wp.kind == XFER_DATA;
  assign beat_row = wp.row + REL_ROW_W'(beat_idx_q);
  assign prev_row = beat_row - 1'b1;
  assign last_beat = !wp.two_beats || beat_idx_q;
  // a unit-stride segment store takes its stream rows from the interleave
  assign wp_burst = wp_instr.seg && !wp_instr.strided;
  assign src_valid = wp_burst ? seg_valid_i : rb_valid_i;
  assign src_tab = wp_burst ? seg_tab_i : rb_i.tag.tab;
  assign src_row = wp_burst ? seg_row_i : rb_i.tag.row;
  assign src_data = wp_burst ? seg_data_i : rb_i.data;
  assign src_be = wp_burst ? seg_be_i : rb_i.tag.be;
  assign rb_mine = rb_valid_i && (rb_i.tag.tab == wp.tab);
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
      if (rb_mine && (rb_i.tag.seq == wp.seq)) begin
        beat_go   = wb_free && w_gate;
        pop_carry = beat_go && wp.pop_after;
      end else if (rb_mine && (rb_i.tag.seq < wp.seq)) begin
        pop_drop = 1'b1;
      end
      mix_data = rb_i.data;
      for (int b = 0; b < ROW_BYTES; b++) begin
        mix_be[b] = rb_i.tag.be[b] && (BEAT_OFF_W'(b) >= wp.start) &&
            (PIECE_LEN_W'(b) < PIECE_LEN_W'(wp.start) + wp.len);
      end
    end else begin
      if (rb_mine && (rb_i.tag.row == beat_row)) begin
        beat_go   = wb_free && w_gate;
        pop_carry = beat_go && wp.pop_after;
      end else if (rb_mine && (rb_i.tag.row < beat_row)) begin
        pop_drop = 1'b1;
      end
      mix_data = rb_i.data;
      for (int b = 0; b < ROW_BYTES; b++) begin
        mix_be[b] = rb_i.tag.be[b] && (BEAT_OFF_W'(b) >= wp.start) &&
            (PIECE_LEN_W'(b) < PIECE_LEN_W'(wp.start) + wp.len);
      end
    end
  end

  // the last beat of a unit-stride access closes the instruction as a marker would
  logic close;
  assign close = marker_done || (beat_go && last_beat && wp.last);
  assign beat_pop = pop_carry || pop_drop;
  assign seg_ready_o = beat_pop && wp_burst;
  assign rb_pop_o = beat_pop && !wp_burst;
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
      if (aw_hs_i) aw_sent_q <= aw_sent_q + 1'b1;
      if (beat_go && wp_data && !beat_idx_q) w_started_q <= w_started_q + 1'b1;
      if (close) wdone_q[wp.tab] <= 1'b1;
      if (final_go_i) wdone_q[final_tab_i] <= 1'b0;
    end
  end

  assign close_o = close;
  assign close_id_o = wp_instr.id;
  assign close_rows_o = wp_instr.rows;
  assign wdone_o = wdone_q;

  // Rotate stage, registered on both sides
  logic wb_valid_q;
  logic [ROW_W-1:0] wb_data_q;
  logic [ROW_BYTES-1:0] wb_be_q;
  logic [BEAT_OFF_W-1:0] wb_rot_q;
  logic wb_last_q;
  logic [ROW_W-1:0] rot_data;
  logic [ROW_BYTES-1:0] rot_be;
  logic w_space;

  assign wb_free = !wb_valid_q || w_space;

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

  // W queue. Two entries in place of one W register keep a beat a cycle while
  // w_ready stays high, and w_ready reaches only this queue.
  localparam int unsigned W_DEPTH = 2;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_beat_t;

  w_beat_t w_in;
  w_beat_t w_head;
  logic w_valid;
  logic [$clog2(W_DEPTH+1)-1:0] unused_w_count;

  assign w_in = '{data: rot_data, strb: rot_be, last: wb_last_q};

  ev_fifo #(
      .DEPTH (W_DEPTH),
      .data_t(w_beat_t)
  ) u_w (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(wb_valid_q),
      .push_ready_o(w_space),
      .push_data_i (w_in),
      .pop_valid_o (w_valid),
      .pop_ready_i (w_ready_i),
      .pop_data_o  (w_head),
      .count_o     (unused_w_count)
  );

  // handshake outputs are held low in every reset cycle, the first one included
  assign w_valid_o = w_valid && rst_ni;
  assign w_data_o  = w_head.data;
  assign w_strb_o  = w_head.strb;
  assign w_last_o  = w_head.last;

endmodule
