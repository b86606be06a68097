// Instruction queue as two ev_fifo banks that take alternate entries. Pushes and
// pops each toggle their own bank pointer, so the pair keeps the order, depth,
// flags and latency of one FIFO. We bank the queue because one array of all its
// entries is over the layout flow's limit for flip-flop arrays, and a RAM macro
// would add a read cycle at the head for a queue this shallow.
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

  logic wr_bank_q;
  logic rd_bank_q;
  logic [BANKS-1:0] bank_push_valid;
  logic [BANKS-1:0] bank_push_ready;
  logic [BANKS-1:0] bank_pop_valid;
  logic [BANKS-1:0] bank_pop_ready;
  data_t [BANKS-1:0] bank_data;
  logic [BANKS-1:0][BANK_CNT_W-1:0] bank_count;

  // Banks
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign bank_push_valid[b] = push_valid_i && (wr_bank_q == 1'(b));
    assign bank_pop_ready[b]  = pop_ready_i && (rd_bank_q == 1'(b));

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

  assign push_ready_o = bank_push_ready[wr_bank_q];
  assign pop_valid_o = bank_pop_valid[rd_bank_q];
  assign pop_data_o = bank_data[rd_bank_q];
  assign count_o = CNT_W'(bank_count[0]) + CNT_W'(bank_count[1]);

  // Bank pointers
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_bank_q <= 1'b0;
      rd_bank_q <= 1'b0;
    end else begin
      if (push_valid_i && push_ready_o) wr_bank_q <= !wr_bank_q;
      if (pop_valid_o && pop_ready_i) rd_bank_q <= !rd_bank_q;
    end
  end

endmodule
