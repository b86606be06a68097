// Sequencer of the vector unit. Entry decodes each issued instruction against
// vtype, vl and vstart and answers it on the response channel, the dispatcher
// gives queued instructions their IDs and unit queues, and the FMA sequencer
// splits them into row micro-ops as the scoreboard allows.
module ev_seq
  import ev_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     issue_valid_i,
    output logic                     issue_ready_o,
    input  logic          [    31:0] issue_insn_i,
    input  logic          [XLEN-1:0] issue_rs1_i,
    input  logic          [XLEN-1:0] issue_rs2_i,
    input  logic          [     2:0] issue_frm_i,
    input  logic          [     1:0] issue_vxrm_i,
    input  logic                     issue_trap_taken_i,
           ev_resp_if.seq            resp,
           ev_ans_if.dst             ans,
           ev_mem_if.src             chk,
           ev_mem_if.src             ld,
           ev_mem_if.src             st,
           ev_sb_if.seq              sb,
           ev_uop_if.seq             uop,
    output logic                     idle_o
);
  import ev_seq_pkg::*;

  logic iq_valid;
  logic iq_ready;
  seq_instr_t iq_instr;
  logic v0_busy;
  logic fq_valid;
  logic fq_ready;
  seq_uq_entry_t fq_entry;
  logic entry_busy;
  logic disp_busy;
  logic fma_busy;

  // Decode, entry state and responses
  ev_seq_entry u_entry (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .issue_valid_i     (issue_valid_i),
      .issue_ready_o     (issue_ready_o),
      .issue_insn_i      (issue_insn_i),
      .issue_rs1_i       (issue_rs1_i),
      .issue_rs2_i       (issue_rs2_i),
      .issue_frm_i       (issue_frm_i),
      .issue_vxrm_i      (issue_vxrm_i),
      .issue_trap_taken_i(issue_trap_taken_i),
      .resp              (resp),
      .ans               (ans),
      .chk               (chk),
      .v0_busy_i         (v0_busy),
      .iq_valid_o        (iq_valid),
      .iq_ready_i        (iq_ready),
      .iq_instr_o        (iq_instr),
      .busy_o            (entry_busy)
  );

  // Queue, IDs and unit queues
  ev_seq_disp u_disp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .iq_valid_i      (iq_valid),
      .iq_ready_o      (iq_ready),
      .iq_instr_i      (iq_instr),
      .sb_alloc_valid_o(sb.alloc_valid),
      .sb_alloc_id_o   (sb.alloc_id),
      .sb_alloc_entry_o(sb.alloc_entry),
      .sb_free_valid_i (sb.free_valid),
      .sb_free_id_i    (sb.free_id),
      .ld              (ld),
      .st              (st),
      .fq_valid_o      (fq_valid),
      .fq_ready_i      (fq_ready),
      .fq_entry_o      (fq_entry),
      .v0_busy_o       (v0_busy),
      .busy_o          (disp_busy)
  );

  // FMA micro-ops
  ev_seq_fma u_fma (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .fq_valid_i(fq_valid),
      .fq_ready_o(fq_ready),
      .fq_entry_i(fq_entry),
      .src_lim_i (sb.src_lim),
      .dst_lim_i (sb.dst_lim),
      .uop       (uop),
      .busy_o    (fma_busy)
  );

  assign idle_o = !entry_busy & !disp_busy & !fma_busy;

endmodule
