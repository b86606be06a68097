// FMA micro-op sequencer. It takes one instruction at a time from the FMA unit
// queue and sends one micro-op per destination row, in row order, to all lanes.
// A row goes out only when ev_sb allows every source row it reads and its
// destination row, and the next instruction follows its last row without a gap.
module ev_seq_fma
  import ev_pkg::*;
  import ev_seq_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         fq_valid_i,
    output logic                                         fq_ready_o,
    input  seq_uq_entry_t                                fq_entry_i,
    input  logic          [  NUM_SRC-1:0][ROW_LIM_W-1:0] src_lim_i [NUM_IDS],
    input  logic          [ROW_LIM_W-1:0]                dst_lim_i [NUM_IDS],
           ev_uop_if.seq                                 uop,
    output logic                                         busy_o
);

  logic cur_valid_q;
  seq_uq_entry_t cur_q;
  logic [STEP_W-1:0] step_q;

  // Rows of this step
  logic [ROW_IDX_W-1:0] vd_row;
  logic [ROW_IDX_W-1:0] vs1_row;
  logic [ROW_IDX_W-1:0] vs2_row;
  logic [STEP_W-1:0] narrow_step;
  logic last;

  assign narrow_step = cur_q.instr.widen ? (step_q >> 1) : step_q;
  assign vd_row = {cur_q.instr.vd, 1'b0} + ROW_IDX_W'(step_q);
  assign vs1_row = {cur_q.instr.vs1, 1'b0} + ROW_IDX_W'(narrow_step);
  assign vs2_row = {cur_q.instr.vs2, 1'b0} +
      ROW_IDX_W'(cur_q.instr.vs2_wide ? step_q : narrow_step);
  assign last = STEP_CNT_W'(step_q) == cur_q.instr.sb.steps - 1'b1;

  // Scoreboard gate
  logic [NUM_SRC-1:0][ROW_LIM_W-1:0] src_lim;
  logic [ROW_LIM_W-1:0] dst_lim;
  logic rows_ok;

  assign src_lim = src_lim_i[cur_q.id];
  assign dst_lim = dst_lim_i[cur_q.id];

  always_comb begin
    rows_ok = {1'b0, vd_row} < dst_lim;
    if (!cur_q.instr.use_scalar && !({1'b0, vs1_row} < src_lim[SRC_VS1])) rows_ok = 1'b0;
    if (!({1'b0, vs2_row} < src_lim[SRC_VS2])) rows_ok = 1'b0;
    if (cur_q.instr.reads_vd && !({1'b0, vd_row} < src_lim[SRC_VD])) rows_ok = 1'b0;
    if (!cur_q.instr.vm && !(ROW_LIM_W'(ROWS_PER_REG - 1) < src_lim[SRC_V0])) rows_ok = 1'b0;
  end

  // Micro-op
  logic fire;

  assign uop.valid = rst_ni & cur_valid_q & rows_ok;
  assign fire = uop.valid & uop.ready;
  assign fq_ready_o = !cur_valid_q | (fire & last);
  assign busy_o = cur_valid_q;

  always_comb begin
    uop.uop = '0;
    uop.uop.id = cur_q.id;
    uop.uop.last = last;
    uop.uop.unit = UNIT_FMA;
    uop.uop.op = cur_q.instr.op;
    uop.uop.sew = cur_q.instr.sew;
    uop.uop.widen = cur_q.instr.widen;
    uop.uop.vs2_wide = cur_q.instr.vs2_wide;
    uop.uop.step = step_q;
    uop.uop.vd_row = vd_row;
    uop.uop.vs1_row = vs1_row;
    uop.uop.vs2_row = vs2_row;
    uop.uop.src_half = cur_q.instr.widen & step_q[0];
    uop.uop.use_scalar = cur_q.instr.use_scalar;
    uop.uop.scalar = cur_q.instr.opnd_a;
    uop.uop.vm = cur_q.instr.vm;
    uop.uop.vl = cur_q.instr.vl;
    uop.uop.vstart = cur_q.instr.vstart;
    uop.uop.frm = cur_q.instr.frm;
    uop.uop.vxrm = cur_q.instr.vxrm;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_q <= '0;
      step_q <= '0;
    end else if (fq_ready_o) begin
      cur_valid_q <= fq_valid_i;
      cur_q <= fq_entry_i;
      step_q <= '0;
    end else if (fire) begin
      step_q <= step_q + 1'b1;
    end
  end

endmodule
