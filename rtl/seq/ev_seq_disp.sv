// Instruction queue and dispatch. The head of the 16-entry queue takes the next
// of 16 in-flight IDs in circular order, is registered with ev_sb and moves into
// the four-deep queue of its unit, so a busy unit holds up only its own work.
// Loads and stores leave their unit queues as whole instructions for ev_lsu.
module ev_seq_disp
  import ev_pkg::*;
  import ev_seq_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     iq_valid_i,
    output logic                     iq_ready_o,
    input  seq_instr_t               iq_instr_i,
    output logic                     sb_alloc_valid_o,
    output logic          [ID_W-1:0] sb_alloc_id_o,
    output sb_entry_t                sb_alloc_entry_o,
    input  logic                     sb_free_valid_i,
    input  logic          [ID_W-1:0] sb_free_id_i,
           ev_mem_if.src             ld,
           ev_mem_if.src             st,
    output logic                     fq_valid_o,
    input  logic                     fq_ready_i,
    output seq_uq_entry_t            fq_entry_o,
    output logic                     v0_busy_o,
    output logic                     busy_o
);

  localparam int unsigned IQ_CNT_W = $clog2(IQ_DEPTH + 1);
  localparam int unsigned UQ_CNT_W = $clog2(UQ_DEPTH + 1);
  localparam int unsigned LIVE_W = $clog2(NUM_IDS + 1);

  // Instruction queue
  logic iq_pop_valid;
  logic iq_pop_ready;
  seq_instr_t iq_head;
  logic [IQ_CNT_W-1:0] iq_count;

  ev_fifo #(
      .DEPTH (IQ_DEPTH),
      .data_t(seq_instr_t)
  ) u_iq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(iq_valid_i),
      .push_ready_o(iq_ready_o),
      .push_data_i (iq_instr_i),
      .pop_valid_o (iq_pop_valid),
      .pop_ready_i (iq_pop_ready),
      .pop_data_o  (iq_head),
      .count_o     (iq_count)
  );

  // ID allocation
  logic [ID_W-1:0] next_id_q;
  logic [LIVE_W-1:0] live_q;
  logic [NUM_IDS-1:0] id_wr_v0_q;
  logic [IQ_CNT_W-1:0] iq_wr_v0_q;
  logic id_free;
  logic unit_ready;
  logic dispatch;

  logic ld_push_ready;
  logic st_push_ready;
  logic fq_push_ready;

  always_comb begin
    unique case (iq_head.unit)
      UNIT_LOAD: unit_ready = ld_push_ready;
      UNIT_STORE: unit_ready = st_push_ready;
      UNIT_FMA: unit_ready = fq_push_ready;
      default: unit_ready = 1'b0;
    endcase
  end

  assign id_free = live_q != LIVE_W'(NUM_IDS);
  assign dispatch = iq_pop_valid & id_free & unit_ready;
  assign iq_pop_ready = dispatch;

  assign sb_alloc_valid_o = rst_ni & dispatch;
  assign sb_alloc_id_o = next_id_q;
  assign sb_alloc_entry_o = iq_head.sb;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      next_id_q <= '0;
      live_q <= '0;
    end else begin
      if (dispatch) next_id_q <= next_id_q + 1'b1;
      live_q <= live_q + LIVE_W'(dispatch) - LIVE_W'(sb_free_valid_i);
    end
  end

  // v0 writers from the queue to release, for the page checker's mask reads
  logic iq_push_wr_v0;
  logic iq_pop_wr_v0;

  assign iq_push_wr_v0 = iq_valid_i & iq_ready_o & iq_instr_i.wr_v0;
  assign iq_pop_wr_v0  = dispatch & iq_head.wr_v0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      id_wr_v0_q <= '0;
      iq_wr_v0_q <= '0;
    end else begin
      for (int i = 0; i < NUM_IDS; i++) begin
        if (dispatch && next_id_q == ID_W'(i)) id_wr_v0_q[i] <= iq_head.wr_v0;
        else if (sb_free_valid_i && sb_free_id_i == ID_W'(i)) id_wr_v0_q[i] <= 1'b0;
      end
      iq_wr_v0_q <= iq_wr_v0_q + IQ_CNT_W'(iq_push_wr_v0) - IQ_CNT_W'(iq_pop_wr_v0);
    end
  end

  assign v0_busy_o = (iq_wr_v0_q != '0) | (|id_wr_v0_q);

  // Unit queues
  seq_uq_entry_t uq_entry;
  logic ld_pop_valid;
  seq_uq_entry_t ld_head;
  logic [UQ_CNT_W-1:0] ld_count;
  logic st_pop_valid;
  seq_uq_entry_t st_head;
  logic [UQ_CNT_W-1:0] st_count;
  logic [UQ_CNT_W-1:0] fq_count;

  assign uq_entry.id = next_id_q;
  assign uq_entry.instr = iq_head;

  ev_fifo #(
      .DEPTH (UQ_DEPTH),
      .data_t(seq_uq_entry_t)
  ) u_ldq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(dispatch && iq_head.unit == UNIT_LOAD),
      .push_ready_o(ld_push_ready),
      .push_data_i (uq_entry),
      .pop_valid_o (ld_pop_valid),
      .pop_ready_i (ld.ready),
      .pop_data_o  (ld_head),
      .count_o     (ld_count)
  );

  ev_fifo #(
      .DEPTH (UQ_DEPTH),
      .data_t(seq_uq_entry_t)
  ) u_stq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(dispatch && iq_head.unit == UNIT_STORE),
      .push_ready_o(st_push_ready),
      .push_data_i (uq_entry),
      .pop_valid_o (st_pop_valid),
      .pop_ready_i (st.ready),
      .pop_data_o  (st_head),
      .count_o     (st_count)
  );

  ev_fifo #(
      .DEPTH (UQ_DEPTH),
      .data_t(seq_uq_entry_t)
  ) u_fq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(dispatch && iq_head.unit == UNIT_FMA),
      .push_ready_o(fq_push_ready),
      .push_data_i (uq_entry),
      .pop_valid_o (fq_valid_o),
      .pop_ready_i (fq_ready_i),
      .pop_data_o  (fq_entry_o),
      .count_o     (fq_count)
  );

  assign ld.valid = rst_ni & ld_pop_valid;
  assign ld.instr = seq_mem_instr(ld_head.instr, ld_head.id);
  assign ld.v0_busy = 1'b0;
  assign st.valid = rst_ni & st_pop_valid;
  assign st.instr = seq_mem_instr(st_head.instr, st_head.id);
  assign st.v0_busy = 1'b0;

  assign busy_o = (iq_count != '0) | (ld_count != '0) | (st_count != '0) | (fq_count != '0);

endmodule
