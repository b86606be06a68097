// Assertions for ev_seq
module ev_seq_chk
  import ev_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             issue_valid_i,
    input logic                             issue_ready_o,
    input logic                             issue_trap_taken_i,
    input logic                             accept_mem,
    input logic                             resp_valid,
    input logic                             resp_ready,
    input resp_entry_t                      resp_entry,
    input logic                             ans_valid,
    input resp_kind_e                       ans_kind,
    input logic                             chk_valid,
    input logic                             chk_ready,
    input mem_instr_t                       chk_instr,
    input logic                             ld_valid,
    input logic                             ld_ready,
    input mem_instr_t                       ld_instr,
    input logic                             st_valid,
    input logic                             st_ready,
    input mem_instr_t                       st_instr,
    input logic                             alloc_valid,
    input logic        [          ID_W-1:0] alloc_id,
    input sb_entry_t                        alloc_entry,
    input logic                             free_valid,
    input logic        [          ID_W-1:0] free_id,
    input logic                             uop_valid,
    input logic                             uop_ready,
    input lane_uop_t                        uop,
    input logic        [NUM_LANE_UNITS-1:0] uop_unit_ready,
    input logic                             idle_o,
    input logic                             entry_valid,
    input logic                             entry_done
);

  logic accept;
  logic resp_fire;
  logic chk_fire;

  assign accept = issue_valid_i & issue_ready_o;
  assign resp_fire = resp_valid & resp_ready;
  assign chk_fire = chk_valid & chk_ready;

  // Reference state
  logic answer_due_q;
  logic chk_out_q;
  logic trap_due_q;
  logic [ID_W-1:0] next_alloc_q;
  logic [ID_W-1:0] oldest_q;
  localparam int unsigned LIVE_W = $clog2(NUM_IDS + 1);

  logic [LIVE_W-1:0] live_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      answer_due_q <= 1'b0;
      chk_out_q <= 1'b0;
      trap_due_q <= 1'b0;
      next_alloc_q <= '0;
      oldest_q <= '0;
      live_q <= '0;
    end else begin
      if (accept && accept_mem) answer_due_q <= 1'b1;
      else if (ans_valid) answer_due_q <= 1'b0;
      if (chk_fire) chk_out_q <= 1'b1;
      else if (ans_valid) chk_out_q <= 1'b0;
      if (resp_fire && resp_entry.kind == RESP_ILLEGAL) trap_due_q <= 1'b1;
      else if (ans_valid && ans_kind == RESP_FAULT) trap_due_q <= 1'b1;
      else if (issue_trap_taken_i) trap_due_q <= 1'b0;
      if (alloc_valid) next_alloc_q <= next_alloc_q + 1'b1;
      if (free_valid) oldest_q <= oldest_q + 1'b1;
      live_q <= live_q + LIVE_W'(alloc_valid) - LIVE_W'(free_valid);
    end
  end

  // Nothing moves in reset
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !issue_ready_o && !resp_valid && !chk_valid &&
                   !ld_valid && !st_valid && !uop_valid && !alloc_valid);

  // Handshakes hold until taken
  a_resp_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_valid && !resp_ready |=>
                   resp_valid && $stable(
      resp_entry
  ));
  a_chk_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_valid && !chk_ready |=>
                   chk_valid && $stable(
      chk_instr
  ));
  a_ld_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ld_valid && !ld_ready |=>
                   ld_valid && $stable(
      ld_instr
  ));
  a_st_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) st_valid && !st_ready |=>
                   st_valid && $stable(
      st_instr
  ));
  // A micro-op offer that is turned away may give way only once its unit has
  // no room in some lane
  a_uop_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) uop_valid && !uop_ready &&
                   uop_unit_ready[LANE_UNIT_W'(uop.unit-UNIT_FMA)] |=> uop_valid && $stable(
      uop
  ));

  // Entry stays closed behind a memory instruction and behind a trap
  a_no_accept_unanswered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer_due_q && !(ans_valid && ans_kind == RESP_NOFAULT) |-> !accept);
  a_no_accept_trap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trap_due_q |-> !accept);
  a_no_accept_with_illegal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   resp_fire && resp_entry.kind == RESP_ILLEGAL |-> !accept);
  // The check goes without waiting on resp.ready and issue_ready_o leaves out the
  // check's handshake, which holds only while these do
  a_resp_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_valid |-> resp_ready);
  a_closed_for_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_valid |-> !issue_ready_o);
  a_accept_frees_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_ready_o && entry_valid |-> entry_done);
  a_one_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_fire |-> !chk_out_q);
  a_answer_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ans_valid |-> chk_out_q);
  a_illegal_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   resp_valid && resp_entry.kind == RESP_ILLEGAL |-> resp_entry.cause == CAUSE_ILLEGAL);

  // IDs are allocated and freed in circular order, at most NUM_IDS live
  a_alloc_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid |-> alloc_id == next_alloc_q);
  a_alloc_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_valid |-> live_q < LIVE_W'(NUM_IDS) || free_valid);
  a_free_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_valid |-> live_q != 0 && free_id == oldest_q);
  a_ld_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ld_valid |-> LIVE_W'(ID_W'(ld_instr.id - oldest_q)) < live_q);
  a_st_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   st_valid |-> LIVE_W'(ID_W'(st_instr.id - oldest_q)) < live_q);

  // Every registered range ends inside the register file, so no range wraps to v0
  logic alloc_in_file;

  always_comb begin
    alloc_in_file = !alloc_entry.dst.valid ||
        (ROW_LIM_W + 1)'(alloc_entry.dst.base) + (ROW_LIM_W + 1)'(alloc_entry.dst.rows) <=
        (ROW_LIM_W + 1)'(NUM_ROWS);
    for (int s = 0; s < NUM_SRC; s++) begin
      if (alloc_entry.src[s].valid && (ROW_LIM_W + 1)'(alloc_entry.src[s].base) +
              (ROW_LIM_W + 1)'(alloc_entry.src[s].rows) > (ROW_LIM_W + 1)'(NUM_ROWS)) begin
        alloc_in_file = 1'b0;
      end
    end
  end

  a_alloc_in_file :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid |-> alloc_in_file);

  // Micro-ops belong to live instructions; each sequencer's own checker holds it to
  // the scoreboard and to row order
  a_uop_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   uop_valid |-> LIVE_W'(ID_W'(uop.id - oldest_q)) < live_q);

  // Idle means nothing is offered
  a_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   idle_o |-> !resp_valid && !chk_valid && !ld_valid && !st_valid && !uop_valid);

endmodule

bind ev_seq ev_seq_chk u_ev_seq_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .issue_valid_i     (issue_valid_i),
    .issue_ready_o     (issue_ready_o),
    .issue_trap_taken_i(issue_trap_taken_i),
    .accept_mem        (u_entry.dec.mem),
    .resp_valid        (resp.valid),
    .resp_ready        (resp.ready),
    .resp_entry        (resp.entry),
    .ans_valid         (ans.valid),
    .ans_kind          (ans.ans.kind),
    .chk_valid         (chk.valid),
    .chk_ready         (chk.ready),
    .chk_instr         (chk.instr),
    .ld_valid          (ld.valid),
    .ld_ready          (ld.ready),
    .ld_instr          (ld.instr),
    .st_valid          (st.valid),
    .st_ready          (st.ready),
    .st_instr          (st.instr),
    .alloc_valid       (sb.alloc_valid),
    .alloc_id          (sb.alloc_id),
    .alloc_entry       (sb.alloc_entry),
    .free_valid        (sb.free_valid),
    .free_id           (sb.free_id),
    .uop_valid         (uop.valid),
    .uop_ready         (uop.ready),
    .uop               (uop.uop),
    .uop_unit_ready    (uop.unit_ready),
    .idle_o            (idle_o),
    .entry_valid       (u_entry.e_valid_q),
    .entry_done        (u_entry.e_done)
);
