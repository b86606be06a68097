// Translation buffer between the page checker and one pipe. Entries are kept
// in a 1R1W RAM and read ahead into a small flop FIFO, so the pipe sees a
// plain valid/ready queue. A read is started only while the FIFO has room for
// every word already on its way.
module ev_lsu_chk_buf
  import ev_pkg::*;
#(
    parameter int unsigned DEPTH = XLAT_DEPTH,
    parameter type data_t = xlat_t,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  push_valid_i,
    output logic  push_ready_o,
    input  data_t push_data_i,
    output logic  pop_valid_o,
    input  logic  pop_ready_i,
    output data_t pop_data_o,
    output logic  empty_o
);

  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  logic  [    PTR_W-1:0] wr_ptr_q;
  logic  [    PTR_W-1:0] rd_ptr_q;
  logic  [    CNT_W-1:0] ram_count_q;
  logic                  read_pending_q;
  logic  [OUT_CNT_W-1:0] out_count;

  logic                  push;
  logic                  read;
  data_t                 ram_rdata;

  assign push_ready_o = (ram_count_q != CNT_W'(DEPTH));
  assign push = push_valid_i & push_ready_o;
  assign read = (ram_count_q != '0) &
      ((out_count + OUT_CNT_W'(read_pending_q)) < OUT_CNT_W'(OUT_DEPTH));
  assign empty_o = (ram_count_q == '0) & !read_pending_q & (out_count == '0);

  // Pointers and count
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_count_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (push) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (read) rd_ptr_q <= rd_ptr_q + 1'b1;
      ram_count_q <= ram_count_q + CNT_W'(push) - CNT_W'(read);
      read_pending_q <= read;
    end
  end

  ev_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(data_t))
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (push),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_data_i),
      .re_i   (read),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  // Read-ahead FIFO. Reads are started only with room for them, so its push
  // side is always ready; the bound checker asserts it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  ev_fifo #(
      .DEPTH (OUT_DEPTH),
      .data_t(data_t)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(read_pending_q),
      .push_ready_o(out_push_ready),
      .push_data_i (ram_rdata),
      .pop_valid_o (pop_valid_o),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data_o),
      .count_o     (out_count)
  );

endmodule
