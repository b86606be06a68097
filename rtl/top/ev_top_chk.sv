// Assertions on the issue and response ports of ev_top
module ev_top_chk
  import ev_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic issue_valid_i,
    input logic issue_ready_o,
    input logic resp_valid_o,
    input logic resp_ready_i,
    input logic uop_valid,
    input logic uop_ready,
    input logic [NUM_LANES-1:0] lane_uop_ready
);

  localparam int unsigned OPEN_W = $clog2(RESPQ_DEPTH + 1) + 1;

  logic accept;
  logic answer;
  logic [OPEN_W-1:0] open_q;

  assign accept = issue_valid_i && issue_ready_o;
  assign answer = resp_valid_o && resp_ready_i;

  // Instructions accepted and not yet answered
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + OPEN_W'(accept) - OPEN_W'(answer);
    end
  end

  // Every open instruction holds a place in the response queue, so behind a
  // pending value at most three younger instructions are accepted, and the
  // next one only after the value has left the port
  a_resp_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q <= OPEN_W'(RESPQ_DEPTH));

  a_resp_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_ready_o |-> open_q < OPEN_W'(RESPQ_DEPTH));

  // A response answers an accepted instruction
  a_resp_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_valid_o |-> open_q != '0);

  // The micro-op ready picked here from the lanes' unit readies is the one each
  // lane picks for itself
  a_uop_ready_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      uop_valid |-> lane_uop_ready == {NUM_LANES{uop_ready}});

endmodule

bind ev_top ev_top_chk u_ev_top_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .issue_valid_i (issue_valid_i),
    .issue_ready_o (issue_ready_o),
    .resp_valid_o  (resp_valid_o),
    .resp_ready_i  (resp_ready_i),
    .uop_valid     (seq_uop.valid),
    .uop_ready     (seq_uop.ready),
    .lane_uop_ready({lane_uop[3].ready, lane_uop[2].ready, lane_uop[1].ready, lane_uop[0].ready})
);
