// vcompress. The first stage packs the selected elements of one buffered
// source row to its bottom, the second appends them to a two-row accumulator
// and sends the lower row out whenever it is full. The partly filled last row
// goes out at the end with enables for its packed elements only, so the tail
// of the destination stays as it was.
module ev_perm_cmp
  import ev_pkg::*;
  import ev_perm_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              start_i,
    input  vsew_e                             sew_i,
    input  logic  [STEP_CNT_W-1:0]            rows_i,
    input  logic  [      VL_W-1:0]            vl_i,
    input  logic  [  BUF_ROWS-1:0][ROW_W-1:0] data_buf_i,
    input  logic  [ MASK_BITS-1:0]            mask_i,
    output logic                              out_valid_o,
    input  logic                              out_ready_i,
    output logic  [    STEP_W-1:0]            out_row_o,
    output logic  [     ROW_W-1:0]            out_data_o,
    output logic  [ ROW_BYTES-1:0]            out_be_o,
    output logic                              done_o
);

  localparam int unsigned CNT_W = ELEM_IDX_W + 1;

  logic [ELEM_IDX_W:0] shift;
  logic [CNT_W-1:0] per_row;

  assign shift   = (ELEM_IDX_W + 1)'(ELEM_IDX_W) - (ELEM_IDX_W + 1)'(sew_i[1:0]);
  assign per_row = CNT_W'(ROW_ELEMS) >> sew_i[1:0];

  // Pack stage
  logic gen_q;
  logic [STEP_CNT_W-1:0] gen_row_q;
  logic c_valid_q;
  logic c_end_q;
  logic [ROW_W-1:0] c_data_q;
  logic [CNT_W-1:0] c_count_q;

  logic [EIDX_W-1:0] row_first;
  logic [ROW_ELEMS-1:0] mask_window;
  logic [ROW_ELEMS-1:0] sel;
  logic [ROW_W-1:0] src_row;
  logic [ROW_W-1:0] packed_row;
  logic [CNT_W-1:0] packed_count;

  assign row_first = EIDX_W'(gen_row_q) << shift;
  assign mask_window = ROW_ELEMS'(mask_i >> row_first);
  assign src_row = data_buf_i[gen_row_q[BUF_IDX_W-1:0]];

  always_comb begin
    prefix_t place;
    logic [ELEM_IDX_W-1:0] elem;
    logic [ELEM_IDX_W-1:0] sub;
    logic [ELEM_IDX_W-1:0] from;

    // Selected elements and their packed places
    for (int k = 0; k < ROW_ELEMS; k++) begin
      sel[k] = (CNT_W'(k) < per_row) && (row_first + EIDX_W'(k) < EIDX_W'(vl_i)) && mask_window[k];
    end
    place = prefix_count(sel);
    packed_count = place[ROW_ELEMS-1] + CNT_W'(sel[ROW_ELEMS-1]);

    // Each output byte ORs in the byte of the one element packed to its place
    packed_row = '0;
    for (int b = 0; b < ROW_BYTES; b++) begin
      elem = ELEM_IDX_W'(b) >> sew_i[1:0];
      sub  = ELEM_IDX_W'(b) & ((ELEM_IDX_W'(1) << sew_i[1:0]) - 1'b1);
      for (int k = 0; k < ROW_ELEMS; k++) begin
        from = (ELEM_IDX_W'(k) << sew_i[1:0]) | sub;
        if (sel[k] && place[k] == CNT_W'(elem)) packed_row[8*b+:8] |= src_row[8*from+:8];
      end
    end
  end

  // Append stage
  logic [2*ROW_W-1:0] acc_q;
  logic [CNT_W-1:0] fill_q;
  logic [STEP_CNT_W-1:0] out_row_q;

  logic [2*ROW_W-1:0] joined;
  logic [CNT_W:0] total;
  logic full;
  logic flush;
  logic c_advance;
  logic c_take;
  logic [ROW_ELEMS-1:0] fill_act;

  always_comb begin
    joined = acc_q | ((2 * ROW_W)'(c_data_q) << ({fill_q, 3'b000} << sew_i[1:0]));
    total  = {1'b0, fill_q} + {1'b0, c_count_q};
    full   = c_valid_q && (total >= {1'b0, per_row});
    flush  = c_valid_q && c_end_q && !full && (fill_q != '0);
    for (int k = 0; k < ROW_ELEMS; k++) fill_act[k] = CNT_W'(k) < fill_q;
  end

  // The end marker follows the last row, so a last row that fills the
  // accumulator still gets its partial remainder flushed in the next step
  assign out_valid_o = rst_ni && (full || flush);
  assign out_row_o = STEP_W'(out_row_q);
  assign out_data_o = full ? joined[ROW_W-1:0] : acc_q[ROW_W-1:0];
  assign out_be_o = full ? '1 : elem_be(sew_i, fill_act);
  assign c_advance = c_valid_q && (!(full || flush) || out_ready_i);
  assign c_take = !c_valid_q || c_advance;
  assign done_o = !gen_q && !c_valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      gen_q <= 1'b0;
      gen_row_q <= '0;
      c_valid_q <= 1'b0;
      c_end_q <= 1'b0;
      c_count_q <= '0;
      fill_q <= '0;
      out_row_q <= '0;
    end else begin
      if (start_i) begin
        gen_q <= 1'b1;
        gen_row_q <= '0;
        fill_q <= '0;
        out_row_q <= '0;
      end else begin
        if (c_take) begin
          c_valid_q <= gen_q;
          c_end_q   <= gen_row_q == rows_i;
          c_count_q <= (gen_row_q == rows_i) ? '0 : packed_count;
          if (gen_q) gen_row_q <= gen_row_q + 1'b1;
          if (gen_q && gen_row_q == rows_i) gen_q <= 1'b0;
        end
        if (c_advance) begin
          if (full) begin
            fill_q <= CNT_W'(total - {1'b0, per_row});
            out_row_q <= out_row_q + 1'b1;
          end else begin
            fill_q <= CNT_W'(total);
          end
        end
      end
    end
  end

  // Data needs no reset; fill_q tells which part of the accumulator counts
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      acc_q <= '0;
    end else if (c_advance) begin
      acc_q <= full ? (joined >> ROW_W) : joined;
    end
    if (c_take && gen_q) c_data_q <= packed_row;
  end

endmodule
