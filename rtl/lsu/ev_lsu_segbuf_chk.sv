// Assertions on the segment buffer: bank order, stream row order and field order
module ev_lsu_segbuf_chk
  import ev_lsu_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 in_fire,
    input logic                 use_row,
    input logic                 need_new,
    input logic                 target,
    input logic [          2:0] in_pos,
    input logic [          2:0] in_nf,
    input logic [          1:0] full_q,
    input logic                 open_q,
    input logic                 fill_q,
    input logic                 read_q,
    input logic [          2:0] field_q,
    input logic [          2:0] read_nf,
    input logic                 out_valid,
    input logic                 out_ready,
    input logic [TAB_IDX_W-1:0] out_tab
);

  // a reset leaves no bank open or full and the read-out at field 0 of bank 0
  a_reset_empty :
  assert property (@(posedge clk_i) !rst_ni |=> (full_q == '0) && !open_q && !fill_q && !read_q &&
                   (field_q == '0));

  // a bank that is full or open takes no stream row
  a_write_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (in_fire && use_row) |-> !full_q[target]);

  // The stream rows of a segment load come without a gap, so the last row of a group or the
  // final entry has closed the open bank before a row of the next group arrives.
  // ev_lsu_segbuf has no close for an open bank when a new group starts.
  a_open_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (in_fire && need_new) |-> !open_q);

  // a stream row has its place inside the group
  a_pos_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (in_fire && use_row) |-> (in_pos <= in_nf));

  // the open bank is the one before the fill pointer, and never full
  a_open_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q |-> !full_q[!fill_q]);

  // banks are read in the order they closed
  a_read_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_q[!read_q] |-> full_q[read_q]);

  // rows of one bank rise
  logic [2:0] last_pos_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) last_pos_q <= '0;
    else if (in_fire && use_row) last_pos_q <= in_pos;
  end

  a_pos_rises :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (in_fire && use_row && !need_new) |-> (in_pos > last_pos_q));

  // the read-out stays inside the fields and holds its row while not taken
  a_field_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> (field_q <= read_nf));

  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (out_valid && !out_ready) |=> (out_valid && $stable(
      field_q
  ) && $stable(
      out_tab
  )));

endmodule

bind ev_lsu_segbuf ev_lsu_segbuf_chk u_ev_lsu_segbuf_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .in_fire  (in_fire),
    .use_row  (use_row),
    .need_new (need_new),
    .target   (target),
    .in_pos   (in_pos),
    .in_nf    (in_nf_i),
    .full_q   (full_q),
    .open_q   (open_q),
    .fill_q   (fill_q),
    .read_q   (read_q),
    .field_q  (field_q),
    .read_nf  (nf_q[read_q]),
    .out_valid(out_valid_o),
    .out_ready(out_ready_i),
    .out_tab  (out_tab_o)
);
