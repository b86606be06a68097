// Assertions for ev_seq_lu: every offered micro-op is allowed by the scoreboard,
// steps go out in order, an instruction leaves after its last step, and the mask
// row credits stay within the depth of the queues in ev_perm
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
