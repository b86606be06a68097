// Flop-based FIFO with registered full and empty
module ev_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter type data_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic push_valid_i,
    output logic push_ready_o,
    input data_t push_data_i,
    output logic pop_valid_o,
    input logic pop_ready_i,
    output data_t pop_data_o,
    output logic [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  data_t storage[DEPTH];
  logic [PTR_W-1:0] rd_ptr;
  logic [PTR_W-1:0] wr_ptr;
  logic [CNT_W-1:0] count;

  logic push;
  logic pop;

  assign push_ready_o = (count != CNT_W'(DEPTH));
  assign pop_valid_o = (count != '0);
  assign pop_data_o = storage[rd_ptr];
  assign count_o = count;

  assign push = push_valid_i & push_ready_o;
  assign pop = pop_valid_o & pop_ready_i;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // pointers and count
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) wr_ptr <= next_ptr(wr_ptr);
      if (pop) rd_ptr <= next_ptr(rd_ptr);
      count <= count + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // storage needs no reset
  always_ff @(posedge clk_i) begin
    if (push) storage[wr_ptr] <= push_data_i;
  end

endmodule
