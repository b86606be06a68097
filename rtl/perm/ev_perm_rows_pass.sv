// Pass stage of the destination-row pipeline. It reads one buffered source row
// per cycle, the lowest one that elements of the row still wait for, and moves
// those elements through the crossbar into the output row. A row whose active
// elements all come from one source row takes one cycle.
module ev_perm_rows_pass
  import ev_pkg::*;
  import ev_perm_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  vsew_e                                sew_i,
    input  logic      [     XLEN-1:0]            scalar_i,
    input  logic      [ BUF_ROWS-1:0][ROW_W-1:0] data_buf_i,
    input  logic                                 plan_valid_i,
    output logic                                 plan_take_o,
    input  logic      [   STEP_W-1:0]            plan_row_i,
    input  plan_row_t                            plan_i,
    input  logic      [ROW_ELEMS-1:0]            plan_act_i,
    output logic                                 out_valid_o,
    input  logic                                 out_ready_i,
    output logic      [   STEP_W-1:0]            out_row_o,
    output logic      [    ROW_W-1:0]            out_data_o,
    output logic      [ROW_BYTES-1:0]            out_be_o,
    output logic                                 idle_o
);

  logic s_valid_q;
  logic [STEP_W-1:0] s_row_q;
  plan_row_t s_plan_q;
  logic [ROW_ELEMS-1:0] s_act_q;
  logic [ROW_ELEMS-1:0] s_pend_q;
  logic s_first_q;
  logic [ROW_W-1:0] s_acc_q;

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

  assign s_advance = s_valid_q && (!last_pass || out_ready_i);
  assign s_finish = s_advance && last_pass;
  assign s_take = !s_valid_q || s_finish;

  assign plan_take_o = s_take;
  assign out_valid_o = rst_ni && s_valid_q && last_pass;
  assign out_row_o = s_row_q;
  assign out_data_o = acc_next;
  assign out_be_o = elem_be(sew_i, s_act_q);
  assign idle_o = !s_valid_q;

  function automatic logic [ROW_ELEMS-1:0] row_pending(plan_row_t row_plan);
    logic [ROW_ELEMS-1:0] pend;
    for (int k = 0; k < ROW_ELEMS; k++) pend[k] = row_plan[k].src == ESRC_ROW;
    return pend;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s_valid_q <= 1'b0;
      s_first_q <= 1'b0;
      s_pend_q  <= '0;
    end else begin
      if (s_take) begin
        s_valid_q <= plan_valid_i;
        s_first_q <= 1'b1;
        s_pend_q  <= row_pending(plan_i);
      end else if (s_advance) begin
        s_first_q <= 1'b0;
        s_pend_q  <= s_pend_q & ~served;
      end
    end
  end

  // Row data needs no reset; the valid flag guards it
  always_ff @(posedge clk_i) begin
    if (s_take) begin
      s_row_q  <= plan_row_i;
      s_plan_q <= plan_i;
      s_act_q  <= plan_act_i;
    end else if (s_advance) begin
      s_acc_q <= acc_next;
    end
  end

endmodule
