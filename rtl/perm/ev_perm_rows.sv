// Destination-row pipeline of slides, gathers, whole-register moves, vid,
// viota and the scalar-to-element moves. The plan stage works out, for every
// element of one destination row, which source row and element it takes or
// which constant it gets. The pass stage then reads one buffered source row
// per cycle, the lowest one that elements of the row still wait for, and
// moves those elements through the crossbar into the output row. A row whose
// active elements all come from one source row takes one cycle.
module ev_perm_rows
  import ev_pkg::*;
  import ev_perm_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 start_i,
    input  perm_op_e                             op_i,
    input  vsew_e                                sew_i,
    input  logic     [STEP_CNT_W-1:0]            rows_i,
    input  logic     [    EIDX_W-1:0]            vlmax_i,
    input  logic                                 vm_i,
    input  logic     [      VL_W-1:0]            vl_i,
    input  logic     [  VSTART_W-1:0]            vstart_i,
    input  logic     [      XLEN-1:0]            scalar_i,
    input  logic     [  BUF_ROWS-1:0][ROW_W-1:0] data_buf_i,
    input  logic     [  BUF_ROWS-1:0][ROW_W-1:0] index_buf_i,
    input  logic     [ MASK_BITS-1:0]            v0_buf_i,
    output logic                                 out_valid_o,
    input  logic                                 out_ready_i,
    output logic     [    STEP_W-1:0]            out_row_o,
    output logic     [     ROW_W-1:0]            out_data_o,
    output logic     [ ROW_BYTES-1:0]            out_be_o,
    output logic                                 done_o
);

  localparam int unsigned CNT_W = EIDX_W;
  localparam logic [EIDX_W-1:0] OFFSET_CAP = EIDX_W'(VLMAX_MAX);

  // Plan stage
  logic gen_q;
  logic [STEP_CNT_W-1:0] gen_row_q;
  logic [CNT_W-1:0] iota_base_q;
  logic p_valid_q;
  logic [STEP_W-1:0] p_row_q;
  plan_row_t p_plan_q;
  logic [ROW_ELEMS-1:0] p_act_q;

  // Pass stage
  logic s_valid_q;
  logic [STEP_W-1:0] s_row_q;
  plan_row_t s_plan_q;
  logic [ROW_ELEMS-1:0] s_act_q;
  logic [ROW_ELEMS-1:0] s_pend_q;
  logic s_first_q;
  logic [ROW_W-1:0] s_acc_q;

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
    unique case (sew)
      SEW_8:   return ELEN'(row[8*(k%32)+:8]);
      SEW_16:  return ELEN'(row[16*(k%16)+:16]);
      SEW_32:  return ELEN'(row[32*(k%8)+:32]);
      default: return row[64*(k%4)+:64];
    endcase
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

  // Lowest source row still needed by the row in the pass stage
  logic any_pend;
  logic [BUF_IDX_W-1:0] min_row;
  logic [ROW_ELEMS-1:0] served;
  logic last_pass;

  // The minimum is a tree of five compare levels
  always_comb begin
    logic [ROW_ELEMS-1:0][BUF_IDX_W-1:0] level;
    any_pend = |s_pend_q;
    for (int k = 0; k < ROW_ELEMS; k++) level[k] = s_pend_q[k] ? s_plan_q[k].row : '1;
    for (int width = ROW_ELEMS / 2; width >= 1; width = width / 2) begin
      for (int k = 0; k < width; k++) begin
        level[k] = (level[2*k] < level[2*k+1]) ? level[2*k] : level[2*k+1];
      end
    end
    min_row = level[0];
    for (int k = 0; k < ROW_ELEMS; k++) served[k] = s_pend_q[k] && (s_plan_q[k].row == min_row);
    last_pass = (s_pend_q & ~served) == '0;
  end

  // Crossbar: each output byte takes a byte of the selected source row, or of
  // its element's constant in the first pass
  logic [ROW_W-1:0] src_row;
  logic [ROW_W-1:0] acc_next;

  assign src_row = data_buf_i[min_row];

  always_comb begin
    logic [ELEM_IDX_W-1:0] k;
    logic [ELEM_IDX_W-1:0] sub;
    logic [ELEM_IDX_W-1:0] from;
    logic [ELEN-1:0] constant;
    acc_next = s_acc_q;
    for (int b = 0; b < ROW_BYTES; b++) begin
      k = ELEM_IDX_W'(b) >> sew_i[1:0];
      sub = ELEM_IDX_W'(b) & ((ELEM_IDX_W'(1) << sew_i[1:0]) - 1'b1);
      from = (s_plan_q[k].pos << sew_i[1:0]) | sub;
      unique case (s_plan_q[k].src)
        ESRC_SCALAR: constant = scalar_i;
        ESRC_AUX: constant = ELEN'(s_plan_q[k].aux);
        default: constant = '0;
      endcase
      if (any_pend && served[k]) begin
        acc_next[8*b+:8] = src_row[8*from+:8];
      end else if (s_first_q && s_plan_q[k].src != ESRC_ROW) begin
        acc_next[8*b+:8] = constant[8*sub[2:0]+:8];
      end
    end
  end

  // Stage handshakes
  logic s_advance;
  logic s_finish;
  logic s_take;
  logic p_fill;

  assign s_advance = s_valid_q && (!last_pass || out_ready_i);
  assign s_finish = s_advance && last_pass;
  assign s_take = !s_valid_q || s_finish;
  assign p_fill = gen_q && (!p_valid_q || s_take);

  assign out_valid_o = rst_ni && s_valid_q && last_pass;
  assign out_row_o = s_row_q;
  assign out_data_o = acc_next;
  assign out_be_o = elem_be(sew_i, s_act_q);
  assign done_o = !gen_q && !p_valid_q && !s_valid_q;

  function automatic logic [ROW_ELEMS-1:0] row_pending(plan_row_t row_plan);
    logic [ROW_ELEMS-1:0] pend;
    for (int k = 0; k < ROW_ELEMS; k++) pend[k] = row_plan[k].src == ESRC_ROW;
    return pend;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      gen_q <= 1'b0;
      gen_row_q <= '0;
      iota_base_q <= '0;
      p_valid_q <= 1'b0;
      s_valid_q <= 1'b0;
      s_first_q <= 1'b0;
      s_pend_q <= '0;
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
      else if (s_take) p_valid_q <= 1'b0;

      if (s_take) begin
        s_valid_q <= p_valid_q;
        s_first_q <= 1'b1;
        s_pend_q  <= row_pending(p_plan_q);
      end else if (s_advance) begin
        s_first_q <= 1'b0;
        s_pend_q  <= s_pend_q & ~served;
      end
    end
  end

  // Row data needs no reset; the valid flags guard it
  always_ff @(posedge clk_i) begin
    if (p_fill) begin
      p_row_q  <= STEP_W'(gen_row_q);
      p_plan_q <= plan;
      p_act_q  <= plan_act;
    end
    if (s_take) begin
      s_row_q  <= p_row_q;
      s_plan_q <= p_plan_q;
      s_act_q  <= p_act_q;
    end else if (s_advance) begin
      s_acc_q <= acc_next;
    end
  end

endmodule
