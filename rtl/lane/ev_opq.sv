// Operand queue of one lane unit. The push side sees a registered ready that is
// computed from next cycle's fill level, so ready never looks at valid and is low
// in reset and in the first cycle after it.
module ev_opq #(
    parameter int unsigned DEPTH = 4,
    parameter type entry_t = logic
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   push_valid_i,
    output logic   push_ready_o,
    input  entry_t push_entry_i,
    output logic   head_valid_o,
    output entry_t head_entry_o,
    input  logic   pop_i
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  entry_t             storage    [DEPTH];
  logic   [PTR_W-1:0] rd_ptr;
  logic   [PTR_W-1:0] wr_ptr;
  logic   [CNT_W-1:0] count;
  logic   [CNT_W-1:0] count_next;
  logic               ready_q;
  logic               push;
  logic               pop;

  assign push = push_valid_i & ready_q;
  assign pop = pop_i & head_valid_o;
  assign count_next = count + CNT_W'(push) - CNT_W'(pop);

  assign push_ready_o = ready_q;
  assign head_valid_o = (count != '0);
  assign head_entry_o = storage[rd_ptr];

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Pointers, fill level and ready
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_ptr  <= '0;
      wr_ptr  <= '0;
      count   <= '0;
      ready_q <= 1'b0;
    end else begin
      if (push) wr_ptr <= next_ptr(wr_ptr);
      if (pop) rd_ptr <= next_ptr(rd_ptr);
      count   <= count_next;
      ready_q <= (count_next != CNT_W'(DEPTH));
    end
  end

  // Entries
  always_ff @(posedge clk_i) begin
    if (push) storage[wr_ptr] <= push_entry_i;
  end

endmodule
