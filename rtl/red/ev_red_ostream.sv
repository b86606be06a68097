// Element stream of the ordered FP sums. vs2 rows wait in a buffer of two rows
// with their active bits. A picker takes the lowest active bit of the oldest
// row each cycle and clears it, and the next stage extracts that element and
// widens it for the widening form, so the elements leave one at a time in
// element order and inactive elements take no cycle of their own.
module ev_red_ostream
  import ev_pkg::*;
  import ev_red_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  vsew_e                   sew_i,
    input  logic                    widen_i,
    input  logic                    reserve_i,
    output logic                    room_o,
    input  logic                    row_valid_i,
    input  logic  [      ROW_W-1:0] row_data_i,
    input  logic  [ORDER_ELEMS-1:0] row_active_i,
    output logic                    elem_valid_o,
    output logic  [     LANE_W-1:0] elem_o,
    input  logic                    elem_ready_i,
    output logic                    empty_o
);

  localparam int unsigned PTR_W = $clog2(ORDER_ROWS);

  // Row buffer
  logic [ORDER_ROWS-1:0][ROW_W-1:0] data_q;
  logic [ORDER_ROWS-1:0][ORDER_ELEMS-1:0] left_q;
  logic [ORDER_ROWS-1:0] full_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [ORDER_CNT_W-1:0] count_q;

  // Pick and extract stages
  logic pick_valid_q;
  logic [PTR_W-1:0] pick_row_q;
  logic [ORDER_IDX_W-1:0] pick_idx_q;
  logic pick_last_q;
  logic elem_valid_q;
  logic [LANE_W-1:0] elem_q;

  logic extract;
  logic pick_free;
  logic head_ready;
  logic head_empty;
  logic pick;
  logic skip;
  logic [ORDER_ELEMS-1:0] head_left;
  logic [ORDER_ELEMS-1:0] lowest;
  logic [ORDER_IDX_W-1:0] lowest_idx;

  assign extract = pick_valid_q && (!elem_valid_q || elem_ready_i);
  assign pick_free = !pick_valid_q || extract;

  // An empty row also waits for a free pick stage, so rows are released in order
  // and the next response never lands on a row whose last element is still held
  assign head_ready = full_q[rd_ptr_q] && pick_free;
  assign head_left = left_q[rd_ptr_q];
  assign head_empty = head_left == '0;
  assign pick = head_ready && !head_empty;
  assign skip = head_ready && head_empty;

  // Lowest active bit of the oldest row
  assign lowest = head_left & (~head_left + ORDER_ELEMS'(1));

  always_comb begin
    lowest_idx = '0;
    for (int k = 0; k < ORDER_ELEMS; k++) begin
      if (lowest[k]) lowest_idx |= ORDER_IDX_W'(k);
    end
  end

  // Element at the result width
  logic [ ROW_W-1:0] pick_row;
  logic [LANE_W-1:0] element;

  assign pick_row = data_q[pick_row_q];

  always_comb begin
    unique case (sew_i)
      SEW_16: begin
        element = LANE_W'(pick_row[pick_idx_q*16+:16]);
        if (widen_i) element = LANE_W'(widen16(element[15:0]));
      end
      SEW_32: begin
        element = LANE_W'(pick_row[pick_idx_q[ORDER_IDX_W-2:0]*32+:32]);
        if (widen_i) element = widen32(element[31:0]);
      end
      default: element = pick_row[pick_idx_q[ORDER_IDX_W-3:0]*64+:64];
    endcase
  end

  // Releases: an empty row at the picker, or a row whose last element is extracted
  logic release_skip;
  logic release_last;

  assign release_skip = skip;
  assign release_last = extract && pick_last_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      data_q <= '0;
      left_q <= '0;
      full_q <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
      pick_valid_q <= 1'b0;
      pick_row_q <= '0;
      pick_idx_q <= '0;
      pick_last_q <= 1'b0;
      elem_valid_q <= 1'b0;
      elem_q <= '0;
    end else begin
      count_q <= count_q + ORDER_CNT_W'(reserve_i) - ORDER_CNT_W'(release_skip) -
          ORDER_CNT_W'(release_last);

      if (row_valid_i) begin
        data_q[wr_ptr_q] <= row_data_i;
        left_q[wr_ptr_q] <= row_active_i;
        full_q[wr_ptr_q] <= 1'b1;
        wr_ptr_q <= wr_ptr_q + PTR_W'(1);
      end

      if (pick) begin
        left_q[rd_ptr_q] <= head_left & ~lowest;
        pick_row_q <= rd_ptr_q;
        pick_idx_q <= lowest_idx;
        pick_last_q <= (head_left & ~lowest) == '0;
        if ((head_left & ~lowest) == '0) rd_ptr_q <= rd_ptr_q + PTR_W'(1);
      end
      if (skip) begin
        full_q[rd_ptr_q] <= 1'b0;
        rd_ptr_q <= rd_ptr_q + PTR_W'(1);
      end
      if (release_last) full_q[pick_row_q] <= 1'b0;

      if (pick) pick_valid_q <= 1'b1;
      else if (extract) pick_valid_q <= 1'b0;

      if (extract) begin
        elem_valid_q <= 1'b1;
        elem_q <= element;
      end else if (elem_ready_i) begin
        elem_valid_q <= 1'b0;
      end
    end
  end

  assign room_o = count_q != ORDER_CNT_W'(ORDER_ROWS);
  assign elem_valid_o = elem_valid_q;
  assign elem_o = elem_q;
  assign empty_o = count_q == '0 && !pick_valid_q && !elem_valid_q;

endmodule
