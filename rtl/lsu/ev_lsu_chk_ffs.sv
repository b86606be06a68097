// First active element of a range of elements, from the v0 mask. The first
// stage registers a find-first per 64-bit chunk and the second picks the
// lowest chunk, so the result comes one cycle after the range is presented.
module ev_lsu_chk_ffs
  import ev_pkg::*;
(
    input  logic                clk_i,
    input  logic [    VLEN-1:0] v0_i,
    input  logic [VSTART_W-1:0] lo_i,
    input  logic [VSTART_W-1:0] hi_i,
    output logic                any_o,
    output logic [VSTART_W-1:0] first_o
);

  localparam int unsigned CHUNK_W = 64;
  localparam int unsigned CHUNKS = VLEN / CHUNK_W;
  localparam int unsigned CHUNK_IDX_W = $clog2(CHUNK_W);

  logic [VLEN-1:0] range_mask;
  logic [VLEN-1:0] active;

  assign range_mask = ({VLEN{1'b1}} << lo_i) & ({VLEN{1'b1}} >> (VSTART_W'(VLEN - 1) - hi_i));
  assign active = v0_i & range_mask;

  // Per-chunk find-first
  logic [CHUNKS-1:0]                  chunk_any;
  logic [CHUNKS-1:0][CHUNK_IDX_W-1:0] chunk_first;

  always_comb begin
    for (int c = 0; c < CHUNKS; c++) begin
      chunk_any[c]   = |active[c*CHUNK_W+:CHUNK_W];
      chunk_first[c] = '0;
      for (int b = CHUNK_W - 1; b >= 0; b--) begin
        if (active[c*CHUNK_W+b]) chunk_first[c] = CHUNK_IDX_W'(b);
      end
    end
  end

  logic [CHUNKS-1:0]                  chunk_any_q;
  logic [CHUNKS-1:0][CHUNK_IDX_W-1:0] chunk_first_q;

  always_ff @(posedge clk_i) begin
    chunk_any_q   <= chunk_any;
    chunk_first_q <= chunk_first;
  end

  // Lowest chunk
  always_comb begin
    any_o   = |chunk_any_q;
    first_o = '0;
    for (int c = CHUNKS - 1; c >= 0; c--) begin
      if (chunk_any_q[c]) first_o = {($clog2(CHUNKS))'(c), chunk_first_q[c]};
    end
  end

endmodule
