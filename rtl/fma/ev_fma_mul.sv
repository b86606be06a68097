// Partial products and their carry-save reduction. Every Booth row is placed
// straight into the frame region of its slice, so the two outputs line up
// with the aligned addend. Columns above the product are cut per region,
// which also stops every carry at the region boundary.
module ev_fma_mul
  import ev_pkg::*;
  import ev_fma_pkg::*;
(
    input  fp_fmt_e                  fmt_i,
    input  logic    [BOOTH_ROWS-1:0] neg_i,
    input  logic    [BOOTH_ROWS-1:0] one_i,
    input  logic    [BOOTH_ROWS-1:0] two_i,
    // The top bits of the word hold no mantissa in any format
    // verilator lint_off UNUSEDSIGNAL
    input  logic    [    LANE_W-1:0] man_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic    [   FRAME_W-1:0] sum_o,
    output logic    [   FRAME_W-1:0] carry_o
);

  localparam int unsigned TREE_ROWS = BOOTH_ROWS + 1;

  function automatic int unsigned rows_after(int unsigned levels);
    int unsigned n;
    n = TREE_ROWS;
    for (int unsigned l = 0; l < levels; l++) n = 2 * (n / 3) + n % 3;
    return n;
  endfunction

  function automatic int unsigned tree_levels();
    int unsigned l;
    l = 0;
    while (rows_after(l) > 2) l++;
    return l;
  endfunction

  localparam int unsigned LEVELS = tree_levels();

  // Rows of every format
  logic [NUM_FMTS-1:0][TREE_ROWS-1:0][FRAME_W-1:0] rows_fmt;
  logic [TREE_ROWS-1:0][FRAME_W-1:0] rows;
  logic [FRAME_W-1:0] keep;

  for (genvar f = 0; f < NUM_FMTS; f++) begin : g_fmt
    localparam int unsigned PREC = fmt_prec(f);
    localparam int unsigned SLOT = fmt_slot_w(f);
    localparam int unsigned SROWS = slice_rows(f);

    for (genvar r = 0; r < BOOTH_ROWS; r++) begin : g_row
      localparam int unsigned K = r / SROWS;
      localparam int unsigned J = r % SROWS;
      localparam int unsigned COL = region_base(f, K) + PROD_LSB + 2 * J;

      if (K < fmt_slices(f)) begin : g_used
        logic [PREC-1:0] multiplicand;
        logic [PREC:0] magnitude;
        logic [PREC+1:0] field;
        logic [FRAME_W-1:0] row;

        assign multiplicand = man_i[K*SLOT+:PREC];
        assign magnitude = one_i[r] ? {1'b0, multiplicand} : two_i[r] ? {multiplicand, 1'b0} : '0;
        assign field = {1'b0, magnitude} ^ {(PREC + 2) {neg_i[r]}};

        // Negation +1 of the row below
        logic carry_in;
        if (J > 0) begin : g_carry
          assign carry_in = neg_i[r-1];
        end else begin : g_first
          assign carry_in = 1'b0;
        end

        always_comb begin
          row = FRAME_W'(field) << COL;
          if (2 * J + 2 <= PREC) row[COL+PREC+2] = ~neg_i[r];
          if (J > 0) row[COL-2] = carry_in;
          rows_fmt[f][r] = row & product_mask(f);
        end
      end else begin : g_unused
        assign rows_fmt[f][r] = '0;
      end
    end

    assign rows_fmt[f][BOOTH_ROWS] = booth_constant(f);
  end

  always_comb begin
    rows = '0;
    keep = '0;
    for (int unsigned f = 0; f < NUM_FMTS; f++) begin
      if (fmt_i == fp_fmt_e'(f)) begin
        rows = rows_fmt[f];
        keep = product_mask(f);
      end
    end
  end

  // 3:2 reduction tree
  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    localparam int unsigned N = rows_after(l);
    logic [N-1:0][FRAME_W-1:0] level_rows;

    if (l == 0) begin : g_first
      assign level_rows = rows;
    end else begin : g_csa
      localparam int unsigned NP = rows_after(l - 1);
      localparam int unsigned GROUPS = NP / 3;

      for (genvar g = 0; g < GROUPS; g++) begin : g_group
        logic [FRAME_W-1:0] x;
        logic [FRAME_W-1:0] y;
        logic [FRAME_W-1:0] z;

        assign x                 = g_level[l-1].level_rows[3*g];
        assign y                 = g_level[l-1].level_rows[3*g+1];
        assign z                 = g_level[l-1].level_rows[3*g+2];
        assign level_rows[2*g]   = x ^ y ^ z;
        assign level_rows[2*g+1] = (((x & y) | (x & z) | (y & z)) << 1) & keep;
      end

      for (genvar g = 0; g < NP % 3; g++) begin : g_pass
        assign level_rows[2*GROUPS+g] = g_level[l-1].level_rows[3*GROUPS+g];
      end
    end
  end

  assign sum_o   = g_level[LEVELS].level_rows[0];
  assign carry_o = g_level[LEVELS].level_rows[1];

endmodule
