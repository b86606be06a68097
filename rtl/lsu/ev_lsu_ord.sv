// Program order between loads and stores. At the page checker entry every load
// records how many stores came before it and every store how many loads, and
// each pipe takes the record with its instruction.
module ev_lsu_ord
  import ev_pkg::*;
  import ev_lsu_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             enter_i,
    input  logic             enter_store_i,
    output logic             ld_valid_o,
    output logic [ORD_W-1:0] ld_other_o,
    input  logic             ld_pop_i,
    output logic             st_valid_o,
    output logic [ORD_W-1:0] st_other_o,
    input  logic             st_pop_i
);

  logic [ORD_W-1:0] loads_q;
  logic [ORD_W-1:0] stores_q;
  logic ld_push_ready;
  logic st_push_ready;
  logic unused_push_ready;

  // the queues cover every memory instruction between entry and its pipe; a bound check asserts it
  assign unused_push_ready = ld_push_ready & st_push_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      loads_q  <= '0;
      stores_q <= '0;
    end else if (enter_i) begin
      if (enter_store_i) stores_q <= stores_q + 1'b1;
      else loads_q <= loads_q + 1'b1;
    end
  end

  logic [$clog2(ORDQ_DEPTH+1)-1:0] unused_ld_count;
  logic [$clog2(ORDQ_DEPTH+1)-1:0] unused_st_count;

  ev_fifo #(
      .DEPTH (ORDQ_DEPTH),
      .data_t(logic [ORD_W-1:0])
  ) u_ld_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(enter_i && !enter_store_i),
      .push_ready_o(ld_push_ready),
      .push_data_i (stores_q),
      .pop_valid_o (ld_valid_o),
      .pop_ready_i (ld_pop_i),
      .pop_data_o  (ld_other_o),
      .count_o     (unused_ld_count)
  );

  ev_fifo #(
      .DEPTH (ORDQ_DEPTH),
      .data_t(logic [ORD_W-1:0])
  ) u_st_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(enter_i && enter_store_i),
      .push_ready_o(st_push_ready),
      .push_data_i (loads_q),
      .pop_valid_o (st_valid_o),
      .pop_ready_i (st_pop_i),
      .pop_data_o  (st_other_o),
      .count_o     (unused_st_count)
  );

endmodule
