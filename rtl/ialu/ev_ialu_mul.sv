// Shared SIMD multiplier: one 64 x 64, two 32 x 32, four 16 x 16 or eight
// 8 x 8 products, signed or unsigned per operand, in three stages. We keep
// the diagonal blocks of one unsigned 64 x 64 AND array, so every slice's
// product lands in its own 2w-bit field, and add the two signed corrections
// as extra rows. Carries never cross a field boundary in the carry-save tree
// or the final adder, so each field holds its product modulo 2^2w.
module ev_ialu_mul
  import ev_pkg::*;
  import ev_ialu_pkg::*;
(
    input  logic               clk_i,
    input  vsew_e              width_i,
    input  logic  [LANE_W-1:0] a_i,
    input  logic  [LANE_W-1:0] b_i,
    input  logic               signed_a_i,
    input  logic               signed_b_i,
    output logic  [PROD_W-1:0] prod_o
);

  localparam int unsigned PP_ROWS = LANE_W + 3;
  localparam int unsigned BLOCKS = LANE_W / CHUNK_W;

  function automatic int unsigned rows_at(int unsigned level);
    int unsigned rows;
    rows = PP_ROWS;
    for (int unsigned l = 0; l < level; l++) rows = (rows / 3) * 2 + rows % 3;
    return rows;
  endfunction

  function automatic int unsigned tree_levels();
    int unsigned levels;
    levels = 0;
    while (rows_at(levels) > 2) levels++;
    return levels;
  endfunction

  localparam int unsigned LEVELS = tree_levels();
  // The first SPLIT carry-save levels sit in stage 1, the rest in stage 2
  localparam int unsigned SPLIT = 6;

  // Stage 1: partial products
  logic [ BLOCKS-1:0][BLOCKS-1:0] block_on;
  logic [PP_ROWS-1:0][PROD_W-1:0] pp;

  always_comb begin
    for (int unsigned bi = 0; bi < BLOCKS; bi++) begin
      for (int unsigned bj = 0; bj < BLOCKS; bj++) begin
        block_on[bi][bj] = (bi >> width_i) == (bj >> width_i);
      end
    end
  end

  // Row i holds a * b[i] limited to the slice of b[i]
  logic [LANE_W-1:0][PROD_W-1:0] and_rows;

  for (genvar i = 0; i < LANE_W; i++) begin : g_row
    logic [LANE_W-1:0] a_slice;
    for (genvar bj = 0; bj < BLOCKS; bj++) begin : g_block
      assign a_slice[bj*CHUNK_W+:CHUNK_W] = a_i[bj*CHUNK_W+:CHUNK_W]
          & {CHUNK_W{block_on[i/CHUNK_W][bj] & b_i[i]}};
    end
    assign and_rows[i] = {{LANE_W{1'b0}}, a_slice} << i;
  end

  // The inverted corrections -2^w * b and -2^w * a of a negative a or b,
  // and the two +1 that complete both negations
  logic [PROD_W-1:0] fix_a;
  logic [PROD_W-1:0] fix_b;
  logic [PROD_W-1:0] fix_one;

  always_comb begin
    fix_a   = '0;
    fix_b   = '0;
    fix_one = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (width_i == vsew_e'(w)) begin
        for (int unsigned s = 0; s < (BLOCKS >> w); s++) begin
          for (int unsigned t = 0; t < (CHUNK_W << w); t++) begin
            fix_a[(2*s+1)*(CHUNK_W<<w)+t] =
                ~(signed_a_i & a_i[(s+1)*(CHUNK_W<<w)-1] & b_i[s*(CHUNK_W<<w)+t]);
            fix_b[(2*s+1)*(CHUNK_W<<w)+t] =
                ~(signed_b_i & b_i[(s+1)*(CHUNK_W<<w)-1] & a_i[s*(CHUNK_W<<w)+t]);
          end
          fix_one[(2*s+1)*(CHUNK_W<<w)+1] = 1'b1;
        end
      end
    end
  end

  assign pp = {fix_one, fix_b, fix_a, and_rows};

  // Carries into the first bit of a field are dropped
  function automatic logic [PROD_W-1:0] carry_keep(vsew_e width);
    logic [PROD_W-1:0] keep;
    keep = '1;
    for (int unsigned w = 0; w < 4; w++) begin
      if (width == vsew_e'(w)) begin
        for (int unsigned p = 0; p < PROD_W; p++) keep[p] = (p % (2 * (CHUNK_W << w))) != 0;
      end
    end
    return keep;
  endfunction

  vsew_e width_q2;
  vsew_e width_q3;
  logic [PROD_W-1:0] keep_s1;
  logic [PROD_W-1:0] keep_s2;

  assign keep_s1 = carry_keep(width_i);
  assign keep_s2 = carry_keep(width_q2);

  always_ff @(posedge clk_i) begin
    width_q2 <= width_i;
    width_q3 <= width_q2;
  end

  // Carry-save tree, registered after level SPLIT
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int unsigned NIN = rows_at(l);
    localparam int unsigned NOUT = rows_at(l + 1);
    localparam int unsigned GROUPS = NIN / 3;
    logic [NIN-1:0][PROD_W-1:0] rows_in;
    logic [NOUT-1:0][PROD_W-1:0] rows_out;
    logic [PROD_W-1:0] keep;

    if (l == 0) begin : g_first
      assign rows_in = pp;
    end else if (l == SPLIT) begin : g_reg
      always_ff @(posedge clk_i) rows_in <= g_level[l-1].rows_out;
    end else begin : g_next
      assign rows_in = g_level[l-1].rows_out;
    end

    assign keep = (l < SPLIT) ? keep_s1 : keep_s2;

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      logic [PROD_W-1:0] x;
      logic [PROD_W-1:0] y;
      logic [PROD_W-1:0] z;
      assign x = rows_in[3*g];
      assign y = rows_in[3*g+1];
      assign z = rows_in[3*g+2];
      assign rows_out[2*g] = x ^ y ^ z;
      assign rows_out[2*g+1] = {
        (x[PROD_W-2:0] & y[PROD_W-2:0]) | (x[PROD_W-2:0] & z[PROD_W-2:0])
            | (y[PROD_W-2:0] & z[PROD_W-2:0]),
        1'b0
      } & keep;
    end

    for (genvar r = 0; r < NIN - 3 * GROUPS; r++) begin : g_pass
      assign rows_out[2*GROUPS+r] = rows_in[3*GROUPS+r];
    end
  end

  logic [PROD_W-1:0] sum_q3;
  logic [PROD_W-1:0] carry_q3;

  always_ff @(posedge clk_i) begin
    sum_q3   <= g_level[LEVELS-1].rows_out[0];
    carry_q3 <= g_level[LEVELS-1].rows_out[1];
  end

  // Stage 3: carry-propagate add per field
  logic [PROD_W/CHUNK_W-1:0] field_start;
  logic [PROD_W-1:0] prod;
  logic [PROD_W/CHUNK_W-1:0] carry_unused;

  always_comb begin
    field_start = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (width_q3 == vsew_e'(w)) begin
        for (int unsigned c = 0; c < PROD_W / CHUNK_W; c++) field_start[c] = (c % (2 << w)) == 0;
      end
    end
  end

  ev_ialu_add #(
      .WIDTH(PROD_W)
  ) u_add (
      .a_i    (sum_q3),
      .b_i    (carry_q3),
      .start_i(field_start),
      .cin_i  ('0),
      .sum_o  (prod),
      .cout_o (carry_unused)
  );

  always_ff @(posedge clk_i) prod_o <= prod;

endmodule
