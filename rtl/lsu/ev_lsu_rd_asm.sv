// Row assembly of the read pipe. R beats pair with the plan in order, pass the
// 32-byte rotate and are assembled into destination rows with a one-row carry,
// so row r of a unit-stride access is complete when the beat after it arrives.
// Finished rows wait in the emit queue, which lets assembly run on while a row
// write stalls on a bank.
module ev_lsu_rd_asm
  import ev_pkg::*;
  import ev_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

          ev_lsu_plan_if.dst                 plan,
    input logic              [REL_ROW_W-1:0] rows_i[TAB_DEPTH],

    // AXI read data channel
    input  logic                  r_valid_i,
    output logic                  r_ready_o,
    input  logic [AXI_DATA_W-1:0] r_data_i,
    input  logic [           1:0] r_resp_i,
    input  logic                  r_last_i,
    output logic                  r_last_hs_o,

    ev_lsu_emit_if.src emit,

    // end of R data of an instruction, and bus errors
    output logic                 complete_valid_o,
    output logic [TAB_IDX_W-1:0] complete_tab_o,
    output logic                 err_valid_o,
    output logic [  PADDR_W-1:0] err_addr_o,
    output logic                 err_pending_o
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
      .push_valid_i(r_valid_i),
      .push_ready_o(rq_space),
      .push_data_i ('{data: r_data_i, resp: r_resp_i, last: r_last_i}),
      .pop_valid_o (rq_valid),
      .pop_ready_i (rq_pop),
      .pop_data_o  (rq_head),
      .count_o     (unused_rq_count)
  );

  assign r_ready_o   = rq_space && rst_ni;
  assign r_last_hs_o = r_valid_i && r_ready_o && r_last_i;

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

  assign plan_data = plan.xfer.kind == XFER_DATA;
  assign plan_last_beat = !plan.xfer.two_beats || beat_idx_q;
  assign beat_take = s2_free && plan.valid && (!plan_data || rq_valid);
  assign rq_pop = s2_free && plan.valid && plan_data;
  assign plan.ready = beat_take && (plan_last_beat || (plan.xfer.kind == XFER_MARKER));
  assign beat_row = plan.xfer.row + REL_ROW_W'(beat_idx_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beat_idx_q <= 1'b0;
    end else if (beat_take && (plan.xfer.kind != XFER_MARKER)) begin
      beat_idx_q <= !plan_last_beat;
    end
  end

  ev_lsu_rot u_rot (
      .data_i  (plan_data ? rq_head.data : '0),
      .mask_i  ('0),
      .amount_i(plan.xfer.rot),
      .data_o  (rot_data),
      .mask_o  (rot_unused)
  );

  always_comb begin
    lo_mask = '0;
    hi_mask = '0;
    for (int b = 0; b < ROW_BYTES; b++) begin
      if (plan.xfer.strided) begin
        lo_mask[b] = (BEAT_OFF_W'(b) >= plan.xfer.start) &&
            (PIECE_LEN_W'(b) < PIECE_LEN_W'(plan.xfer.start) + plan.xfer.len);
      end else begin
        lo_mask[b] = PIECE_LEN_W'(b) < (PIECE_LEN_W'(ROW_BYTES) - PIECE_LEN_W'(plan.xfer.rot));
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
        s2_marker_q <= plan.xfer.kind == XFER_MARKER;
        s2_last_q <= plan.xfer.last && plan_last_beat;
        s2_tab_q <= plan.xfer.tab;
        s2_row_q <= beat_row;
        s2_data_q <= rot_data;
        s2_lo_q <= lo_mask;
        s2_hi_q <= hi_mask;
        s2_beyond_q <= beat_row >= rows_i[plan.xfer.tab];
      end
    end
  end

  // bus errors and the end of R data of an instruction
  assign err_valid_o = beat_take && plan_data && rq_head.resp[1];
  assign err_addr_o = {
    plan.xfer.addr[PADDR_W-1:BEAT_OFF_W] + (PADDR_W - BEAT_OFF_W)'(beat_idx_q), BEAT_OFF_W'(0)
  };
  assign complete_valid_o = beat_take &&
      ((plan.xfer.kind == XFER_MARKER) || (plan.xfer.last && plan_last_beat));
  assign complete_tab_o = plan.xfer.tab;

  // An erroring R beat is reported only when the beat stage takes it, so we
  // flag it from its R handshake on. A B error that comes after it, or in the
  // same cycle, is then not the first bus error at the port.
  logic r_err_hs;
  logic [$clog2(RQ_DEPTH+1)-1:0] err_queued_q;

  assign r_err_hs = r_valid_i && r_ready_o && r_resp_i[1];
  assign err_pending_o = r_err_hs || (err_queued_q != '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_queued_q <= '0;
    end else begin
      err_queued_q <= err_queued_q + $bits(err_queued_q)'(r_err_hs) -
          $bits(err_queued_q)'(err_valid_o);
    end
  end

  // Row assembly with a one-row carry. The last row of an instruction waits in
  // the carry with its final flag and leaves together with the first beat of
  // the next instruction, so back-to-back loads lose no cycle.
  logic part_valid_q;
  logic part_final_q;
  logic [REL_ROW_W-1:0] part_row_q;
  logic [ROW_W-1:0] part_data_q;
  logic [ROW_BYTES-1:0] part_rcv_q;
  logic [TAB_IDX_W-1:0] part_tab_q;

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

  // Emit queue
  lsu_emit_t                             emit_in;
  logic                                  emitq_space;
  logic      [$clog2(EMITQ_DEPTH+1)-1:0] unused_emitq_count;

  ev_fifo #(
      .DEPTH (EMITQ_DEPTH),
      .data_t(lsu_emit_t)
  ) u_emitq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(asm_emit),
      .push_ready_o(emitq_space),
      .push_data_i (emit_in),
      .pop_valid_o (emit.valid),
      .pop_ready_i (emit.ready),
      .pop_data_o  (emit.head),
      .count_o     (unused_emitq_count)
  );

  assign emit_in.has_row = asm_has_row;
  assign emit_in.final_row = asm_final;
  assign emit_in.tab = asm_tab;
  assign emit_in.row = asm_row;
  assign emit_in.data = asm_data;
  assign emit_in.rcv = asm_rcv;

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

endmodule
