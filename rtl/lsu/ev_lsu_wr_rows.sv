// Row reader and row buffer of the write pipe. The reader walks the store data
// rows of each instruction in table order and fetches them from the register
// file as the scoreboard allows, with a buffer place reserved before each
// request, and masks them (vstart, element limit, v0). Rows wait in the buffer,
// in request order, until the beat stage or the store interleave takes them.
module ev_lsu_wr_rows
  import ev_pkg::*;
  import ev_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input lsu_instr_t                 entry_i[TAB_DEPTH],
    input logic       [TAB_PTR_W-1:0] tail_i,
    input logic       [     VLEN-1:0] v0_i,
    input logic       [  NUM_IDS-1:0] v0_ok_i,

    ev_sb_if.unit    sb,
    ev_vrf_rd_if.src vrf_rd,

    // head of the row buffer
    output logic     rb_valid_o,
    output row_buf_t rb_o,
    input  logic     rb_pop_i,

    // read progress of a store whose row read was just requested, final with
    // its last row
    output logic                  commit_valid_o,
    output logic [      ID_W-1:0] commit_id_o,
    output logic [STEP_CNT_W-1:0] commit_count_o,
    output logic                  commit_final_o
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
  logic pend_push_ready;
  logic pend_valid;
  logic rb_push_ready;

  assign rr_instr = entry_i[rr_ptr_q[TAB_IDX_W-1:0]];
  assign rr_next  = entry_i[rr_ptr_q[TAB_IDX_W-1:0]+1'b1];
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

  // A requested row is read from its bank within five cycles (see
  // ev_top_lat_chk), far sooner than a younger writer can follow the progress
  // report through ev_sb, so the read counts from its request. The last row
  // counts every row of the group, because rows above it are never read. A
  // segment store reads its rows out of order and reports only when it closes.
  assign commit_valid_o = rr_hs && !rr_instr.seg;
  assign commit_id_o = rr_instr.id;
  assign commit_count_o = rr_end ? STEP_CNT_W'(rr_instr.rows) : STEP_CNT_W'(rr_row) + 1'b1;
  assign commit_final_o = rr_end;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rr_ptr_q <= '0;
      rr_started_q <= 1'b0;
      rr_row_q <= '0;
      rr_elem_q <= '0;
      rr_field_q <= '0;
      rr_seq_q <= '0;
    end else if (!rr_started_q) begin
      if (rr_ptr_q != tail_i) begin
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
        if ((rr_ptr_q + 1'b1 != tail_i) && !rr_next.empty) begin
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
      reserved_q <= reserved_q + ROWBUF_CNT_W'(rr_hs) - ROWBUF_CNT_W'(rb_pop_i);
    end
  end

  // Row buffer. A row's tag is written when the row is requested and its data
  // when the response comes back, in the same place, so the tag is held once.
  // Space is reserved at the request, so neither write can find the place taken.
  localparam int unsigned ROWBUF_PTR_W = $clog2(ROWBUF_DEPTH);

  row_tag_t rb_tag_q[ROWBUF_DEPTH];
  logic [ROW_W-1:0] rb_data_q[ROWBUF_DEPTH];
  logic [ROWBUF_PTR_W-1:0] req_ptr_q;
  logic [ROWBUF_PTR_W-1:0] resp_ptr_q;
  logic [ROWBUF_PTR_W-1:0] head_ptr_q;
  logic [ROWBUF_CNT_W-1:0] arrived_q;

  assign pend_push_ready = reserved_q < ROWBUF_CNT_W'(ROWBUF_DEPTH);
  assign pend_valid = reserved_q != arrived_q;
  assign rb_push_ready = arrived_q < ROWBUF_CNT_W'(ROWBUF_DEPTH);
  assign rb_valid_o = arrived_q != '0;
  assign rb_o.tag = rb_tag_q[head_ptr_q];
  assign rb_o.data = rb_data_q[head_ptr_q];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_ptr_q  <= '0;
      resp_ptr_q <= '0;
      head_ptr_q <= '0;
      arrived_q  <= '0;
    end else begin
      if (rr_hs) req_ptr_q <= req_ptr_q + 1'b1;
      if (vrf_rd.resp_valid) resp_ptr_q <= resp_ptr_q + 1'b1;
      if (rb_pop_i) head_ptr_q <= head_ptr_q + 1'b1;
      arrived_q <= arrived_q + ROWBUF_CNT_W'(vrf_rd.resp_valid) - ROWBUF_CNT_W'(rb_pop_i);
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

  // queue readies are only read by the bound checker
  logic unused_ready;
  assign unused_ready = ^{pend_push_ready, rb_push_ready, pend_valid};

endmodule
