// Assertions for ev_seq_iq: the banks stay balanced, the head is filled first and
// the flags are those of one FIFO
module ev_seq_iq_chk #(
    parameter  int unsigned DEPTH      = 16,
    localparam int unsigned CNT_W      = $clog2(DEPTH + 1),
    localparam int unsigned BANK_CNT_W = $clog2(DEPTH / 2 + 1)
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             push_ready_o,
    input logic                             pop_valid_o,
    input logic [CNT_W-1:0]                 count_o,
    input logic                             wr_bank_q,
    input logic                             rd_bank_q,
    input logic [      1:0]                 bank_push_valid,
    input logic [      1:0]                 bank_push_ready,
    input logic [      1:0][BANK_CNT_W-1:0] bank_count
);

  // The bank to pop holds one entry more while the pointers differ
  a_bank_balance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_count[rd_bank_q] == bank_count[!rd_bank_q] + BANK_CNT_W'(wr_bank_q != rd_bank_q));

  a_bank_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bank_push_valid & ~bank_push_ready) == '0);

  // Entries wait in the banks only behind a filled head
  a_head_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (bank_count[0] != '0 || bank_count[1] != '0) |-> pop_valid_o);

  a_full_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_ready_o == (count_o != CNT_W'(DEPTH)));

  a_empty_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_o == (count_o != '0));

endmodule

bind ev_seq_iq ev_seq_iq_chk #(
    .DEPTH(DEPTH)
) u_ev_seq_iq_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .push_ready_o   (push_ready_o),
    .pop_valid_o    (pop_valid_o),
    .count_o        (count_o),
    .wr_bank_q      (wr_bank_q),
    .rd_bank_q      (rd_bank_q),
    .bank_push_valid(bank_push_valid),
    .bank_push_ready(bank_push_ready),
    .bank_count     (bank_count)
);
