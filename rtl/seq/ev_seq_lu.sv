// Micro-op sequencer of one lane unit. It takes one instruction at a time from the
// unit's queue and offers one micro-op per step, in step order, for all lanes. A
// step is a destination row, or a source row for a mask-producing instruction. It
// is offered only when ev_sb allows every row it reads and its destination row, and
// the next instruction follows the last step without a gap. A mask-producing step
// that hands a destination mask row to ev_perm also needs one of its credits.
module ev_seq_lu
  import ev_pkg::*;
  import ev_seq_pkg::*;
#(
    parameter unit_e       UNIT         = UNIT_FMA,
    parameter int unsigned MASK_CREDITS = 2
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         q_valid_i,
    output logic                                         q_ready_o,
    input  seq_uq_entry_t                                q_entry_i,
    input  logic          [  NUM_SRC-1:0][ROW_LIM_W-1:0] src_lim_i[NUM_IDS],
    input  logic          [ROW_LIM_W-1:0]                dst_lim_i[NUM_IDS],
    input  logic                                         credit_i,
    output logic                                         valid_o,
    input  logic                                         fire_i,
    output lane_uop_t                                    uop_o,
    output logic                                         busy_o
);

  logic cur_valid_q;
  seq_uq_entry_t cur_q;
  logic [STEP_W-1:0] step_q;
  // the record also holds the memory fields and the registration, unused here
  /* verilator lint_off UNUSEDSIGNAL */
  seq_instr_t instr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign instr = cur_q.instr;

  // Rows of this step
  logic [ROW_IDX_W-1:0] vd_row;
  logic [ROW_IDX_W-1:0] vs1_row;
  logic [ROW_IDX_W-1:0] vs2_row;
  logic [ROW_IDX_W-1:0] vs2_last;
  logic [STEP_W-1:0] half_step;
  logic [STEP_W-1:0] vs2_step;
  logic last;

  assign half_step = instr.widen ? (step_q >> 1) : step_q;

  // At fractional LMUL the wide vs2 of a narrowing is one register, which step 0 reads whole.
  // The second step holds no element, so it reads the same two rows again rather than the
  // register above the group (v0 above v31).
  always_comb begin
    if (instr.narrow && instr.vlmul[2]) vs2_step = '0;
    else if (instr.narrow) vs2_step = step_q << 1;
    else if (instr.ext != 2'd0) vs2_step = step_q >> instr.ext;
    else if (instr.vs2_wide) vs2_step = step_q;
    else vs2_step = half_step;
  end

  assign vd_row = {instr.vd, 1'b0} + ROW_IDX_W'(instr.mask_dst ? '0 : step_q);
  assign vs1_row = {instr.vs1, 1'b0} + ROW_IDX_W'(half_step);
  assign vs2_row = {instr.vs2, 1'b0} + ROW_IDX_W'(vs2_step);
  assign vs2_last = vs2_row | ROW_IDX_W'(instr.narrow);
  assign last = STEP_CNT_W'(step_q) == instr.sb.steps - 1'b1;

  // Scoreboard gate; a narrowing step reads two vs2 rows
  logic [NUM_SRC-1:0][ROW_LIM_W-1:0] src_lim;
  logic [ROW_LIM_W-1:0] dst_lim;
  logic rows_ok;

  assign src_lim = src_lim_i[cur_q.id];
  assign dst_lim = dst_lim_i[cur_q.id];

  always_comb begin
    rows_ok = 1'b1;
    if (!instr.mask_dst && !({1'b0, vd_row} < dst_lim)) rows_ok = 1'b0;
    // The mask assembly cannot hold mask bits back, so a compare starts only once both
    // rows of its mask destination may be written
    if (instr.mask_dst && !({1'b0, vd_row} + ROW_LIM_W'(ROWS_PER_REG - 1) < dst_lim)) begin
      rows_ok = 1'b0;
    end
    if (instr.reads_vs1 && !({1'b0, vs1_row} < src_lim[SRC_VS1])) rows_ok = 1'b0;
    if (instr.reads_vs2 && !({1'b0, vs2_last} < src_lim[SRC_VS2])) rows_ok = 1'b0;
    if (instr.reads_vd && !({1'b0, vd_row} < src_lim[SRC_VD])) rows_ok = 1'b0;
    if (!instr.vm && !(ROW_LIM_W'(ROWS_PER_REG - 1) < src_lim[SRC_V0])) rows_ok = 1'b0;
  end

  // Mask row credits. The mask assembly hands a row over at the last step and at the
  // step that opens the second row of the mask register (step 8 at SEW 8).
  localparam int unsigned CREDIT_W = $clog2(MASK_CREDITS + 1);
  localparam int unsigned ROW_STEPS_W = STEP_W + 4;

  logic [CREDIT_W-1:0] credits_q;
  logic [ROW_STEPS_W-1:0] row_steps;
  logic hands_row;
  logic credit_ok;
  logic credit_take;

  assign row_steps   = ROW_STEPS_W'(ROW_W / ROW_BYTES) << instr.sew[1:0];
  assign hands_row   = instr.mask_dst && (last || (ROW_STEPS_W'(step_q) == row_steps));
  assign credit_ok   = !hands_row || (credits_q != '0);
  assign credit_take = fire_i && hands_row;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      credits_q <= CREDIT_W'(MASK_CREDITS);
    end else begin
      credits_q <= credits_q + CREDIT_W'(credit_i) - CREDIT_W'(credit_take);
    end
  end

  // Micro-op
  assign valid_o = rst_ni & cur_valid_q & rows_ok & credit_ok;
  assign q_ready_o = !cur_valid_q | (fire_i & last);
  assign busy_o = cur_valid_q;

  always_comb begin
    uop_o = '0;
    uop_o.id = cur_q.id;
    uop_o.last = last;
    uop_o.unit = UNIT;
    uop_o.op = instr.op;
    uop_o.sew = instr.sew;
    uop_o.widen = instr.widen;
    uop_o.vs2_wide = instr.vs2_wide;
    uop_o.narrow = instr.narrow;
    uop_o.ext = instr.ext;
    uop_o.step = step_q;
    uop_o.vd_row = vd_row;
    uop_o.vs1_row = vs1_row;
    uop_o.vs2_row = vs2_row;
    uop_o.src_half = (instr.widen | (instr.ext == 2'd1)) & step_q[0];
    uop_o.use_scalar = instr.use_scalar;
    uop_o.scalar = instr.opnd_a;
    uop_o.vm = instr.vm;
    uop_o.vl = instr.vl;
    uop_o.vstart = instr.vstart;
    uop_o.frm = instr.frm;
    uop_o.vxrm = instr.vxrm;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_q <= '0;
      step_q <= '0;
    end else if (q_ready_o) begin
      cur_valid_q <= q_valid_i;
      cur_q <= q_entry_i;
      step_q <= '0;
    end else if (fire_i) begin
      step_q <= step_q + 1'b1;
    end
  end

endmodule
