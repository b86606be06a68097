// Assertions for ev_seq_lu: every offered micro-op is allowed by the scoreboard and
// names only rows inside its instruction's register groups, steps go out in order, an
// instruction leaves after its last step, and the mask row credits stay within the
// depth of the queues in ev_perm
module ev_seq_lu_chk
  import ev_pkg::*;
  import ev_seq_pkg::*;
#(
    parameter int unsigned MASK_CREDITS = 2,
    localparam int unsigned CREDIT_W = $clog2(MASK_CREDITS + 1)
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      valid_o,
    input logic                                      fire_i,
    input lane_uop_t                                 uop_o,
    input seq_instr_t                                instr,
    input logic       [  NUM_SRC-1:0][ROW_LIM_W-1:0] src_lim,
    input logic       [ROW_LIM_W-1:0]                dst_lim,
    input logic                                      q_ready_o,
    input logic                                      credit_i,
    input logic                                      credit_take,
    input logic       [ CREDIT_W-1:0]                credits_q
);

  // Only the row fields and flags are checked here
  logic unused_chk;
  assign unused_chk = ^{uop_o, instr};

  logic in_instr_q;
  logic [ID_W-1:0] id_q;
  logic [STEP_W-1:0] step_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_instr_q <= 1'b0;
      id_q <= '0;
      step_q <= '0;
    end else if (fire_i) begin
      in_instr_q <= !uop_o.last;
      id_q <= uop_o.id;
      step_q <= uop_o.step;
    end
  end

  a_fire_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire_i |-> valid_o);

  a_dst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_o && !instr.mask_dst |-> {1'b0, uop_o.vd_row} < dst_lim);
  a_vs1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_o && instr.reads_vs1 |-> {1'b0, uop_o.vs1_row} < src_lim[SRC_VS1]);
  a_vs2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_o && instr.reads_vs2 |-> {1'b0, uop_o.vs2_row} < src_lim[SRC_VS2]);
  a_vd :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_o && instr.reads_vd |-> {1'b0, uop_o.vd_row} < src_lim[SRC_VD]);
  a_v0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_o && !uop_o.vm |-> ROW_LIM_W'(ROWS_PER_REG) <= src_lim[SRC_V0]);

  // Every row a micro-op reads or asks ev_sb about lies inside its operand's register group
  // and inside the range that ev_seq registered for that operand
  localparam int unsigned SPAN_W = ROW_LIM_W + 1;

  typedef logic [SPAN_W-1:0] span_t;

  function automatic span_t group_rows(int emul_log);
    return (emul_log > 0) ? span_t'(ROWS_PER_REG) << emul_log : span_t'(ROWS_PER_REG);
  endfunction

  function automatic logic in_rows(logic [ROW_IDX_W-1:0] row, span_t base, span_t rows);
    return span_t'(row) >= base && span_t'(row) < base + rows;
  endfunction

  function automatic logic in_group(logic [ROW_IDX_W-1:0] row, logic [REG_IDX_W-1:0] vreg,
                                    int emul_log);
    return in_rows(row, span_t'(vreg) * span_t'(ROWS_PER_REG), group_rows(emul_log));
  endfunction

  function automatic logic in_opnd(logic [ROW_IDX_W-1:0] row, sb_opnd_t range);
    return range.valid && in_rows(row, span_t'(range.base), span_t'(range.rows));
  endfunction

  // a registered range that does not run past its group
  function automatic logic opnd_in_group(sb_opnd_t range, logic [REG_IDX_W-1:0] vreg, int emul_log);
    span_t base;
    base = span_t'(vreg) * span_t'(ROWS_PER_REG);
    return span_t'(range.base) == base && span_t'(range.rows) <= group_rows(emul_log);
  endfunction

  int lmul_l;
  int vs1_log;
  int vs2_log;
  int vd_log;
  logic [ROW_IDX_W-1:0] vs2_pair;
  logic [ROW_IDX_W-1:0] mask_high;
  logic vs1_ok;
  logic vs2_ok;
  logic vd_src_ok;
  logic vd_ok;
  logic v0_ok;
  logic sb_ok;

  always_comb begin
    lmul_l  = instr.vlmul[2] ? int'(instr.vlmul) - 8 : int'(instr.vlmul);
    vs1_log = lmul_l;
    if (instr.narrow || instr.vs2_wide) vs2_log = lmul_l + 1;
    else vs2_log = lmul_l - int'(instr.ext);
    if (instr.mask_dst) vd_log = 0;
    else if (instr.widen) vd_log = lmul_l + 1;
    else vd_log = lmul_l;

    vs2_pair = uop_o.vs2_row | ROW_IDX_W'(instr.narrow);
    mask_high = uop_o.vd_row + ROW_IDX_W'(ROWS_PER_REG - 1);

    vs1_ok = in_group(uop_o.vs1_row, instr.vs1, vs1_log) &&
        in_opnd(uop_o.vs1_row, instr.sb.src[SRC_VS1]);
    vs2_ok = in_group(uop_o.vs2_row, instr.vs2, vs2_log) &&
        in_group(vs2_pair, instr.vs2, vs2_log) && in_opnd(uop_o.vs2_row, instr.sb.src[SRC_VS2]) &&
        in_opnd(vs2_pair, instr.sb.src[SRC_VS2]);
    vd_src_ok = in_group(uop_o.vd_row, instr.vd, vd_log) &&
        in_opnd(uop_o.vd_row, instr.sb.src[SRC_VD]);
    vd_ok = in_group(uop_o.vd_row, instr.vd, vd_log) && in_opnd(uop_o.vd_row, instr.sb.dst);
    if (instr.mask_dst) begin
      vd_ok = vd_ok && in_group(mask_high, instr.vd, vd_log) && in_opnd(mask_high, instr.sb.dst);
    end
    v0_ok = in_opnd(ROW_IDX_W'(ROWS_PER_REG - 1), instr.sb.src[SRC_V0]) &&
        opnd_in_group(instr.sb.src[SRC_V0], '0, 0);

    // registered ranges of the operands that are read
    sb_ok = opnd_in_group(instr.sb.dst, instr.vd, vd_log);
    if (instr.reads_vs1 && !opnd_in_group(instr.sb.src[SRC_VS1], instr.vs1, vs1_log)) sb_ok = 1'b0;
    if (instr.reads_vs2 && !opnd_in_group(instr.sb.src[SRC_VS2], instr.vs2, vs2_log)) sb_ok = 1'b0;
    if (instr.reads_vd && !opnd_in_group(instr.sb.src[SRC_VD], instr.vd, vd_log)) sb_ok = 1'b0;
  end

  a_vs1_in_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && instr.reads_vs1 |-> vs1_ok)
  else $error("vs1 row %0d outside the group of v%0d", uop_o.vs1_row, instr.vs1);
  a_vs2_in_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && instr.reads_vs2 |-> vs2_ok)
  else $error("vs2 rows %0d and %0d outside the group of v%0d", uop_o.vs2_row, vs2_pair, instr.vs2);
  a_vd_src_in_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && instr.reads_vd |-> vd_src_ok)
  else $error("vd source row %0d outside the group of v%0d", uop_o.vd_row, instr.vd);
  a_vd_in_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> vd_ok)
  else $error("vd row %0d outside the group of v%0d", uop_o.vd_row, instr.vd);
  a_v0_in_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && !instr.vm |-> v0_ok);
  a_sb_in_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> sb_ok);

  a_next_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fire_i && in_instr_q |-> uop_o.id == id_q && uop_o.step == step_q + 1'b1);
  a_first_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire_i && !in_instr_q |-> uop_o.step == 0);
  a_leave_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_instr_q && q_ready_o |-> fire_i && uop_o.last);

  a_credit_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_take |-> credits_q != '0);
  a_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credits_q <= CREDIT_W'(MASK_CREDITS));
  a_credit_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   credit_i |-> credits_q < CREDIT_W'(MASK_CREDITS));

endmodule

bind ev_seq_lu ev_seq_lu_chk #(
    .MASK_CREDITS(MASK_CREDITS)
) u_ev_seq_lu_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .valid_o    (valid_o),
    .fire_i     (fire_i),
    .uop_o      (uop_o),
    .instr      (instr),
    .src_lim    (src_lim),
    .dst_lim    (dst_lim),
    .q_ready_o  (q_ready_o),
    .credit_i   (credit_i),
    .credit_take(credit_take),
    .credits_q  (credits_q)
);
