// Assertions on the issue and response ports of ev_top
module ev_top_chk
  import ev_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic issue_valid_i,
    input logic issue_ready_o,
    input logic resp_valid_o,
    input logic resp_ready_i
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

endmodule

bind ev_top ev_top_chk u_ev_top_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .issue_valid_i(issue_valid_i),
    .issue_ready_o(issue_ready_o),
    .resp_valid_o (resp_valid_o),
    .resp_ready_i (resp_ready_i)
);
