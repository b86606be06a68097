// Assertions on the beat stage of the write pipe: instruction close
module ev_lsu_wr_beat_chk
  import ev_pkg::*;
  import ev_lsu_pkg::*;
#(
    parameter int unsigned COUNT_W = REL_ROW_W
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               close,
    input logic               marker_done,
    input logic               rb_pop,
    input logic [COUNT_W-1:0] popped_q,
    input logic [COUNT_W-1:0] needed_rows
);

  // an instruction closes only once every row it read has been used or dropped
  a_close_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (close && !marker_done) |-> ((popped_q + COUNT_W'(rb_pop)) == needed_rows));

endmodule

bind ev_lsu_wr_beat ev_lsu_wr_beat_chk #(
    .COUNT_W($bits(popped_q))
) u_ev_lsu_wr_beat_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .close      (close),
    .marker_done(marker_done),
    .rb_pop     (beat_pop && !wp_burst),
    .popped_q   (popped_q),
    .needed_rows(needed_rows)
);
