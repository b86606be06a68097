// Instruction queue as a head register with two ev_fifo banks behind it that take
// alternate entries. The head leaves from a flop, so dispatch and the registration
// sent to ev_sb start at flops. An entry that finds the banks empty and the head
// free goes straight into the head and can leave in the next cycle, as from one
// FIFO. We bank the queue because one array of all its entries is over the layout
// flow's limit for flip-flop arrays, and a RAM macro would add a read cycle at the
// head for a queue this shallow.
module ev_seq_iq #(
    parameter  int unsigned DEPTH  = 16,
    parameter  type         data_t = logic,
    localparam int unsigned CNT_W  = $clog2(DEPTH + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_valid_i,
    output logic              push_ready_o,
    input  data_t             push_data_i,
    output logic              pop_valid_o,
    input  logic              pop_ready_i,
    output data_t             pop_data_o,
    output logic  [CNT_W-1:0] count_o
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_DEPTH = DEPTH / BANKS;
  localparam int unsigned BANK_CNT_W = $clog2(BANK_DEPTH + 1);

  if (DEPTH % BANKS != 0) begin : g_depth_check
    $error("ev_seq_iq needs an even DEPTH");
  end

  logic head_valid_q;
  data_t head_q;
  logic [CNT_W-1:0] count_q;
  logic wr_bank_q;
  logic rd_bank_q;
  logic [BANKS-1:0] bank_push_valid;
  logic [BANKS-1:0] bank_pop_valid;
  logic [BANKS-1:0] bank_pop_ready;
  data_t [BANKS-1:0] bank_data;
  // the banks' readies and counts are read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BANKS-1:0] bank_push_ready;
  logic [BANKS-1:0][BANK_CNT_W-1:0] bank_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic push;
  logic pop;
  logic head_free;
  logic banks_valid;
  logic bypass;

  assign push_ready_o = count_q != CNT_W'(DEPTH);
  assign push = push_valid_i & push_ready_o;
  assign pop = head_valid_q & pop_ready_i;
  assign head_free = !head_valid_q | pop_ready_i;
  assign banks_valid = bank_pop_valid[rd_bank_q];
  assign bypass = head_free & !banks_valid;

  assign pop_valid_o = head_valid_q;
  assign pop_data_o = head_q;
  assign count_o = count_q;

  // Banks. The head holds one entry, so the banks never hold more than DEPTH - 1.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign bank_push_valid[b] = push && !bypass && (wr_bank_q == 1'(b));
    assign bank_pop_ready[b]  = head_free && (rd_bank_q == 1'(b));

    ev_fifo #(
        .DEPTH (BANK_DEPTH),
        .data_t(data_t)
    ) u_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (1'b0),
        .push_valid_i(bank_push_valid[b]),
        .push_ready_o(bank_push_ready[b]),
        .push_data_i (push_data_i),
        .pop_valid_o (bank_pop_valid[b]),
        .pop_ready_i (bank_pop_ready[b]),
        .pop_data_o  (bank_data[b]),
        .count_o     (bank_count[b])
    );
  end

  // Head, count and bank pointers
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      count_q <= '0;
      wr_bank_q <= 1'b0;
      rd_bank_q <= 1'b0;
    end else begin
      if (head_free) head_valid_q <= banks_valid | push;
      count_q <= count_q + CNT_W'(push) - CNT_W'(pop);
      if (|bank_push_valid) wr_bank_q <= !wr_bank_q;
      if (head_free && banks_valid) rd_bank_q <= !rd_bank_q;
    end
  end

  // the head's data needs no reset
  always_ff @(posedge clk_i) begin
    if (head_free) head_q <= banks_valid ? bank_data[rd_bank_q] : push_data_i;
  end

endmodule
