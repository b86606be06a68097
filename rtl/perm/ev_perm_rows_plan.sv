// Plan stage of the destination-row pipeline. It works out, for every element
// of one destination row, which buffered source row and element it takes or
// which constant it gets, and holds the plan of one row for the pass stage.
module ev_perm_rows_plan
  import ev_pkg::*;
  import ev_perm_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  start_i,
    input  perm_op_e                              op_i,
    input  vsew_e                                 sew_i,
    input  logic      [STEP_CNT_W-1:0]            rows_i,
    input  logic      [    EIDX_W-1:0]            vlmax_i,
    input  logic                                  vm_i,
    input  logic      [      VL_W-1:0]            vl_i,
    input  logic      [  VSTART_W-1:0]            vstart_i,
    input  logic      [      XLEN-1:0]            scalar_i,
    input  logic      [  BUF_ROWS-1:0][ROW_W-1:0] index_buf_i,
    input  logic      [ MASK_BITS-1:0]            v0_buf_i,
    output logic                                  plan_valid_o,
    input  logic                                  plan_take_i,
    output logic      [    STEP_W-1:0]            plan_row_o,
    output plan_row_t                             plan_o,
    output logic      [ ROW_ELEMS-1:0]            plan_act_o,
    output logic                                  idle_o
);

  localparam int unsigned CNT_W = EIDX_W;
  localparam logic [EIDX_W-1:0] OFFSET_CAP = EIDX_W'(VLMAX_MAX);

  logic gen_q;
  logic [STEP_CNT_W-1:0] gen_row_q;
  logic [CNT_W-1:0] iota_base_q;
  logic p_valid_q;
  logic [STEP_W-1:0] p_row_q;
  plan_row_t p_plan_q;
  logic [ROW_ELEMS-1:0] p_act_q;

  // Offset of the slides, capped at VLMAX_MAX because every larger offset
  // moves the whole group out of range
  logic [EIDX_W-1:0] offset;

  assign offset = (scalar_i >= XLEN'(VLMAX_MAX)) ? OFFSET_CAP : EIDX_W'(scalar_i);

  // Gather index of element k of row gen_row_q
  logic [ELEM_IDX_W:0] shift;
  logic [EIDX_W-1:0] row_first;
  logic [ROW_W-1:0] index_row;
  logic [2*ROW_W-1:0] ei16_window;
  logic [BUF_IDX_W-1:0] ei16_base;
  logic [ELEM_IDX_W-1:0] ei16_skew;
  logic [ROW_ELEMS-1:0] v0_window;
  logic [ROW_ELEMS-1:0] src_window;

  assign shift = (ELEM_IDX_W + 1)'(ELEM_IDX_W) - (ELEM_IDX_W + 1)'(sew_i[1:0]);
  assign row_first = EIDX_W'(gen_row_q) << shift;
  assign index_row = index_buf_i[gen_row_q[BUF_IDX_W-1:0]];

  // 16-bit indices of one destination row sit in at most two index rows
  always_comb begin
    logic [EIDX_W-1:0] first16;
    first16 = row_first;
    ei16_base = BUF_IDX_W'(first16 >> 4);
    ei16_skew = ELEM_IDX_W'(first16[3:0]);
    ei16_window = {index_buf_i[ei16_base+1'b1], index_buf_i[ei16_base]};
    v0_window = ROW_ELEMS'(v0_buf_i >> row_first);
    src_window = ROW_ELEMS'({index_buf_i[1], index_buf_i[0]} >> row_first);
  end

  function automatic logic [ELEN-1:0] sew_elem(logic [ROW_W-1:0] row, vsew_e sew, int k);
    logic [ELEN-1:0] elem;
    unique case (sew)
      SEW_8:   elem = ELEN'(row[8*(k%32)+:8]);
      SEW_16:  elem = ELEN'(row[16*(k%16)+:16]);
      SEW_32:  elem = ELEN'(row[32*(k%8)+:32]);
      default: elem = row[64*(k%4)+:64];
    endcase
    return elem;
  endfunction

  // viota counts the set source bits of the active elements below
  logic [ROW_ELEMS-1:0] iota_bits;
  prefix_t iota_prefix;
  logic [CNT_W-1:0] iota_sum;

  always_comb begin
    for (int k = 0; k < ROW_ELEMS; k++) begin
      iota_bits[k] = (k < (ROW_ELEMS >> sew_i[1:0])) &&
          (row_first + EIDX_W'(k) < EIDX_W'(vl_i)) && (vm_i || v0_window[k]) && src_window[k];
    end
    iota_prefix = prefix_count(iota_bits);
    iota_sum = iota_base_q + CNT_W'(iota_prefix[ROW_ELEMS-1]) + CNT_W'(iota_bits[ROW_ELEMS-1]);
  end

  // Plan of one destination row
  plan_row_t plan;
  logic [ROW_ELEMS-1:0] plan_act;

  always_comb begin
    logic [EIDX_W-1:0] i;
    logic [EIDX_W-1:0] j;
    logic [ELEN-1:0] index;
    logic in_range;
    logic act;

    for (int k = 0; k < ROW_ELEMS; k++) begin
      i = row_first + EIDX_W'(k);
      act = (k < (ROW_ELEMS >> sew_i[1:0])) && (i >= EIDX_W'(vstart_i)) &&
          (i < EIDX_W'(vl_i)) && (vm_i || v0_window[k]);
      j = i;
      index = '0;
      plan[k] = '0;
      plan[k].src = ESRC_ROW;
      unique case (op_i)
        PERM_SLIDEUP: begin
          act = act && (i >= offset);
          j   = i - offset;
        end
        PERM_SLIDEDOWN: j = i + offset;
        PERM_SLIDE1UP: begin
          if (i == '0) plan[k].src = ESRC_SCALAR;
          j = i - 1'b1;
        end
        PERM_SLIDE1DOWN: begin
          if (i == EIDX_W'(vl_i) - 1'b1) plan[k].src = ESRC_SCALAR;
          j = i + 1'b1;
        end
        PERM_RGATHER: index = sew_elem(index_row, sew_i, k);
        PERM_RGATHER_X: index = scalar_i;
        PERM_RGATHEREI16: index = ELEN'(ei16_window[16*(ei16_skew+ELEM_IDX_W'(k))+:16]);
        PERM_ID: begin
          plan[k].src = ESRC_AUX;
          plan[k].aux = i;
        end
        PERM_IOTA: begin
          plan[k].src = ESRC_AUX;
          plan[k].aux = iota_base_q + CNT_W'(iota_prefix[k]);
        end
        PERM_MV_S_X, PERM_FMV_S_F: begin
          // element 0 is written whenever vstart is below vl, also when vstart is not zero
          act = (i == '0) && (EIDX_W'(vstart_i) < EIDX_W'(vl_i));
          plan[k].src = ESRC_SCALAR;
        end
        default: ;
      endcase

      if (op_i == PERM_RGATHER || op_i == PERM_RGATHER_X || op_i == PERM_RGATHEREI16) begin
        in_range = index < ELEN'(vlmax_i);
        j = EIDX_W'(index);
      end else begin
        in_range = j < vlmax_i;
      end
      if (plan[k].src == ESRC_ROW && !in_range) plan[k].src = ESRC_ZERO;
      if (!act) plan[k].src = ESRC_NONE;
      plan[k].row = BUF_IDX_W'(j >> shift);
      plan[k].pos = ELEM_IDX_W'(j & ((EIDX_W'(1) << shift) - 1'b1));
      plan_act[k] = act;
    end
  end

  // A row is planned while the pass stage takes the one before
  logic p_fill;

  assign p_fill = gen_q && (!p_valid_q || plan_take_i);

  assign plan_valid_o = p_valid_q;
  assign plan_row_o = p_row_q;
  assign plan_o = p_plan_q;
  assign plan_act_o = p_act_q;
  assign idle_o = !gen_q && !p_valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      gen_q <= 1'b0;
      gen_row_q <= '0;
      iota_base_q <= '0;
      p_valid_q <= 1'b0;
    end else begin
      if (start_i) begin
        gen_q <= 1'b1;
        gen_row_q <= '0;
        iota_base_q <= '0;
      end else if (p_fill) begin
        gen_row_q   <= gen_row_q + 1'b1;
        iota_base_q <= iota_sum;
        if (gen_row_q + 1'b1 == rows_i) gen_q <= 1'b0;
      end

      if (p_fill) p_valid_q <= 1'b1;
      else if (plan_take_i) p_valid_q <= 1'b0;
    end
  end

  // Row data needs no reset; the valid flag guards it
  always_ff @(posedge clk_i) begin
    if (p_fill) begin
      p_row_q  <= STEP_W'(gen_row_q);
      p_plan_q <= plan;
      p_act_q  <= plan_act;
    end
  end

endmodule
