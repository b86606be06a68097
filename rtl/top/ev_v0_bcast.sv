// Registered broadcast of v0 row writes to every copy of v0
module ev_v0_bcast
  import ev_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    ev_v0_if.dst lane_wr[NUM_LANES],
    ev_v0_if.src bcast
);

  logic [NUM_LANES-1:0] lane_valid;
  logic [NUM_LANES-1:0][ROW_IDX_W-1:0] lane_row;
  logic [NUM_LANES-1:0][ROW_W-1:0] lane_data;
  logic [NUM_LANES-1:0][ROW_BYTES-1:0] lane_be;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_collect
    assign lane_valid[l] = lane_wr[l].valid;
    assign lane_row[l] = lane_wr[l].row;
    assign lane_data[l] = lane_wr[l].data;
    assign lane_be[l] = lane_wr[l].be;
  end

  // merge lane slices
  logic next_valid;
  logic [ROW_IDX_W-1:0] next_row;
  logic [ROW_W-1:0] next_data;
  logic [ROW_BYTES-1:0] next_be;

  always_comb begin
    next_valid = |lane_valid;
    next_row = '0;
    next_data = '0;
    next_be = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane_valid[l]) begin
        next_row = lane_row[l];
        next_data[l*LANE_W+:LANE_W] = lane_data[l][l*LANE_W+:LANE_W];
        next_be[l*LANE_BYTES+:LANE_BYTES] = lane_be[l][l*LANE_BYTES+:LANE_BYTES];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bcast.valid <= 1'b0;
      bcast.row <= '0;
      bcast.data <= '0;
      bcast.be <= '0;
    end else begin
      bcast.valid <= next_valid;
      bcast.row <= next_row;
      bcast.data <= next_data;
      bcast.be <= next_be;
    end
  end

endmodule
