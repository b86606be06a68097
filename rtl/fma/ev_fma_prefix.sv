// Levels FIRST to LAST-1 of a Kogge-Stone carry tree with segment stops. A
// stop leaf ends a segment: generate and propagate of a group never reach
// past the first stop below its top, so one tree serves every region.
module ev_fma_prefix
  import ev_fma_pkg::*;
#(
    parameter int unsigned FIRST = 0,
    parameter int unsigned LAST  = 8
) (
    input  logic [FRAME_W-1:0] gen_i,
    input  logic [FRAME_W-1:0] prop_i,
    input  logic [FRAME_W-1:0] stop_i,
    output logic [FRAME_W-1:0] gen_o,
    output logic [FRAME_W-1:0] prop_o,
    output logic [FRAME_W-1:0] stop_o
);

  logic [FRAME_W-1:0] gen [LAST-FIRST+1];
  logic [FRAME_W-1:0] prop[LAST-FIRST+1];
  logic [FRAME_W-1:0] stop[LAST-FIRST+1];

  assign gen[0]  = gen_i;
  assign prop[0] = prop_i;
  assign stop[0] = stop_i;

  for (genvar l = FIRST; l < LAST; l++) begin : g_level
    localparam int unsigned SPAN = 1 << l;
    localparam int unsigned N = l - FIRST;

    for (genvar i = 0; i < FRAME_W; i++) begin : g_bit
      if (i >= SPAN) begin : g_merge
        assign gen[N+1][i]  = gen[N][i] | (~stop[N][i] & prop[N][i] & gen[N][i-SPAN]);
        assign prop[N+1][i] = prop[N][i] & (stop[N][i] | prop[N][i-SPAN]);
        assign stop[N+1][i] = stop[N][i] | stop[N][i-SPAN];
      end else begin : g_keep
        assign gen[N+1][i]  = gen[N][i];
        assign prop[N+1][i] = prop[N][i];
        assign stop[N+1][i] = stop[N][i];
      end
    end
  end

  assign gen_o  = gen[LAST-FIRST];
  assign prop_o = prop[LAST-FIRST];
  assign stop_o = stop[LAST-FIRST];

endmodule
