// Assertions on the fixed latencies behind ev_sb's early progress: the FMA
// writes every step a fixed time after its read report, and an LSU register
// read is read from its bank within a bound of its request
module ev_top_lat_chk
  import ev_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  fma_rd_valid,
    input logic [      ID_W-1:0] fma_rd_id,
    input logic [STEP_CNT_W-1:0] fma_rd_count,
    input logic                  fma_wr_valid,
    input logic [      ID_W-1:0] fma_wr_id,
    input logic [STEP_CNT_W-1:0] fma_wr_count,
    input logic                  lsu_rd_push,
    input logic                  lsu_rd_bank
);

  // Grant to write is WR_SLOT_FMA, and both reports are registered once more
  localparam int unsigned FMA_RD_TO_WR = ev_lane_pkg::WR_SLOT_FMA - 1;

  // Two requests in the read port queue, each taken within two cycles, and a
  // taken read that waits one cycle for a bank port
  localparam int unsigned LSU_READ_BOUND = 5;

  // ev_sb counts an FMA row as written from the read report, so the write
  // must follow every read report at this distance, with nothing in between
  a_fma_write_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fma_rd_valid |-> ##FMA_RD_TO_WR (fma_wr_valid &&
      fma_wr_id == $past(
      fma_rd_id, FMA_RD_TO_WR
  ) && fma_wr_count == $past(
      fma_rd_count, FMA_RD_TO_WR
  )));

  // Cycles out of reset, so that the look-back never reads a cycle before it
  logic [FMA_RD_TO_WR:1] reset_free;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_free <= '0;
    end else begin
      reset_free <= {reset_free[FMA_RD_TO_WR-1:1], 1'b1};
    end
  end

  a_fma_write_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fma_wr_valid |-> reset_free[FMA_RD_TO_WR] && $past(
      fma_rd_valid, FMA_RD_TO_WR
  ));

  // LSU reads from the read port queue to the bank read of lane 0, in order
  localparam int unsigned PEND_DEPTH = 4;
  localparam int unsigned PEND_PTR_W = $clog2(PEND_DEPTH);

  logic [31:0] now_q;
  logic [PEND_DEPTH-1:0][31:0] stamp_q;
  logic [PEND_PTR_W-1:0] push_ptr_q;
  logic [PEND_PTR_W-1:0] read_ptr_q;
  logic [PEND_PTR_W:0] pend_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      now_q <= '0;
      push_ptr_q <= '0;
      read_ptr_q <= '0;
      pend_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      if (lsu_rd_push) push_ptr_q <= push_ptr_q + 1'b1;
      if (lsu_rd_bank) read_ptr_q <= read_ptr_q + 1'b1;
      pend_q <= pend_q + (PEND_PTR_W + 1)'(lsu_rd_push) - (PEND_PTR_W + 1)'(lsu_rd_bank);
    end
  end

  always_ff @(posedge clk_i) begin
    if (lsu_rd_push) stamp_q[push_ptr_q] <= now_q;
  end

  // ev_lsu_wr reports store data as read from the request, so a later writer
  // relies on this bound
  a_lsu_read_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pend_q != '0 |-> now_q - stamp_q[read_ptr_q] <= LSU_READ_BOUND);

  a_lsu_read_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lsu_rd_bank |-> pend_q != '0);

  a_lsu_read_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lsu_rd_push |-> pend_q < (PEND_PTR_W + 1)'(PEND_DEPTH));

endmodule

bind ev_top ev_top_lat_chk u_ev_top_lat_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .fma_rd_valid(fma_prog[0].rd_valid),
    .fma_rd_id   (fma_prog[0].rd_id),
    .fma_rd_count(fma_prog[0].rd_count),
    .fma_wr_valid(fma_prog[0].wr_valid),
    .fma_wr_id   (fma_prog[0].wr_id),
    .fma_wr_count(fma_prog[0].wr_count),
    .lsu_rd_push (u_lsu.u_rdarb.take),
    .lsu_rd_bank (g_lane[0].u_lane.u_vrf.u_opc.lsu_fire)
);
