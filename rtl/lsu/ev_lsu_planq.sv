// Transfer plan queue of an LSU pipe, a FIFO kept in a 1R1W RAM. Entries are
// read ahead into a three-entry flop queue that feeds the pop side. A push goes
// straight to the flop queue while the RAM holds nothing, so an entry is seen
// one cycle after its push, as in a flop FIFO, and the RAM read latency shows
// only once the queue has backed up.
module ev_lsu_planq #(
    parameter int unsigned DEPTH = 40,
    parameter type data_t = logic,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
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

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  logic [CNT_W-1:0] count_q;
  logic [CNT_W-1:0] ram_count_q;
  logic [PTR_W-1:0] ram_wr_ptr_q;
  logic [PTR_W-1:0] ram_rd_ptr_q;
  logic read_pending_q;
  logic [OUT_CNT_W-1:0] out_count_q;
  logic [OUT_PTR_W-1:0] out_wr_ptr_q;
  logic [OUT_PTR_W-1:0] out_rd_ptr_q;
  data_t out_q[OUT_DEPTH];

  logic push;
  logic pop;
  logic out_room;
  logic direct;
  logic ram_write;
  logic read;
  data_t ram_rdata;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  function automatic logic [OUT_PTR_W-1:0] next_out(logic [OUT_PTR_W-1:0] ptr);
    return (ptr == OUT_PTR_W'(OUT_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign push_ready_o = count_q != CNT_W'(DEPTH);
  assign push = push_valid_i && push_ready_o;
  assign pop_valid_o = out_count_q != '0;
  assign pop = pop_valid_o && pop_ready_i;
  assign pop_data_o = out_q[out_rd_ptr_q];
  assign count_o = count_q;

  // Route and read ahead. A word read now lands behind everything in the flop
  // queue and the word in flight, and a direct push lands behind both as well.
  assign out_room = (out_count_q + OUT_CNT_W'(read_pending_q)) < OUT_CNT_W'(OUT_DEPTH);
  assign direct = push && (ram_count_q == '0) && out_room;
  assign ram_write = push && !direct;
  assign read = (ram_count_q != '0) && out_room;

  // Counts and pointers
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
      ram_count_q <= '0;
      ram_wr_ptr_q <= '0;
      ram_rd_ptr_q <= '0;
      read_pending_q <= 1'b0;
      out_count_q <= '0;
      out_wr_ptr_q <= '0;
      out_rd_ptr_q <= '0;
    end else begin
      count_q <= count_q + CNT_W'(push) - CNT_W'(pop);
      ram_count_q <= ram_count_q + CNT_W'(ram_write) - CNT_W'(read);
      if (ram_write) ram_wr_ptr_q <= next_ptr(ram_wr_ptr_q);
      if (read) ram_rd_ptr_q <= next_ptr(ram_rd_ptr_q);
      read_pending_q <= read;
      out_count_q <= out_count_q + OUT_CNT_W'(read_pending_q) + OUT_CNT_W'(direct) -
          OUT_CNT_W'(pop);
      if (read_pending_q && direct) begin
        out_wr_ptr_q <= next_out(next_out(out_wr_ptr_q));
      end else if (read_pending_q || direct) begin
        out_wr_ptr_q <= next_out(out_wr_ptr_q);
      end
      if (pop) out_rd_ptr_q <= next_out(out_rd_ptr_q);
    end
  end

  ev_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(data_t))
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_write),
      .waddr_i(ram_wr_ptr_q),
      .wdata_i(push_data_i),
      .re_i   (read),
      .raddr_i(ram_rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  // Flop queue, the word from the RAM first when both arrive; needs no reset
  always_ff @(posedge clk_i) begin
    if (read_pending_q) out_q[out_wr_ptr_q] <= ram_rdata;
    if (direct) begin
      if (read_pending_q) out_q[next_out(out_wr_ptr_q)] <= push_data_i;
      else out_q[out_wr_ptr_q] <= push_data_i;
    end
  end

endmodule
