// Stage 3 of the add. It removes the carry that the truncated product may
// push into the column above it, builds the three operands A + B - C that
// are exact in every region (which the leading-one prediction needs), folds
// them with one 3:2 row and starts the segmented prefix adder.
module ev_fma_add3
  import ev_pkg::*;
  import ev_fma_pkg::*;
#(
    parameter int unsigned FIRST_LEVELS = 4
) (
    input  fp_fmt_e                  fmt_i,
    input  logic    [   FRAME_W-1:0] sum_i,
    input  logic    [   FRAME_W-1:0] carry_i,
    input  logic    [   FRAME_W-1:0] addend_i,
    input  logic    [MAX_SLICES-1:0] sub_i,
    output logic    [   FRAME_W-1:0] lop_a_o,
    output logic    [   FRAME_W-1:0] lop_b_o,
    output logic    [   FRAME_W-1:0] lop_c_o,
    output logic    [   FRAME_W-1:0] half_o,
    output logic    [   FRAME_W-1:0] gen_o,
    output logic    [   FRAME_W-1:0] prop_o,
    output logic    [   FRAME_W-1:0] stop_o
);

  // Operands of every format
  logic [NUM_FMTS-1:0][FRAME_W-1:0] a_fmt;
  logic [NUM_FMTS-1:0][FRAME_W-1:0] b_fmt;
  logic [NUM_FMTS-1:0][FRAME_W-1:0] c_fmt;

  for (genvar f = 0; f < NUM_FMTS; f++) begin : g_fmt
    localparam int unsigned PREC = fmt_prec(f);
    localparam int unsigned TOP = PROD_LSB + 2 * PREC;
    localparam int unsigned RW = region_w(f);
    localparam int unsigned HI_W = RW - TOP;

    logic [FRAME_W-1:0] low_mask;
    logic [FRAME_W-1:0] sum_low;
    logic [FRAME_W-1:0] carry_low;
    logic [FRAME_W-1:0] add_sum;
    logic [FRAME_W-1:0] add_carry;
    logic [FRAME_W-1:0] hot;
    logic [FRAME_W-1:0] addend_inc;
    logic [FRAME_W-1:0] sub_mask;

    assign low_mask = product_mask(f) & (product_mask(f) >> 1);
    assign sum_low = sum_i & low_mask;
    assign carry_low = carry_i & low_mask;

    // Effective subtraction keeps the product rows as A and B; effective
    // addition folds the addend into them exactly and leaves C = 2^TOP
    assign add_sum = sum_low ^ carry_low ^ addend_i;
    assign add_carry = (((sum_low & carry_low) | (sum_low & addend_i) | (carry_low & addend_i)) << 1)
        & region_mask(
        f
    ) & ~region_lsb_mask(
        f
    );

    for (genvar k = 0; k < MAX_SLICES; k++) begin : g_slice
      if (k < fmt_slices(f)) begin : g_used
        localparam int unsigned BASE = region_base(f, k);
        logic overflow;
        logic [HI_W-1:0] upper;

        // The low product columns sum to P + 2^TOP exactly when this is set,
        // so 2^TOP joins the subtrahend
        assign overflow = sum_i[BASE+TOP] ^ carry_i[BASE+TOP];
        assign hot[BASE+:RW] = RW'(overflow) << TOP;
        assign upper = addend_i[BASE+TOP+:HI_W] + HI_W'(overflow);
        assign addend_inc[BASE+:RW] = {upper, addend_i[BASE+:TOP]};
        assign sub_mask[BASE+:RW] = {RW{sub_i[k]}};
      end
    end

    if (fmt_slices(f) * RW < FRAME_W) begin : g_spare
      localparam int unsigned USED = fmt_slices(f) * RW;
      assign hot[FRAME_W-1:USED]        = '0;
      assign addend_inc[FRAME_W-1:USED] = '0;
      assign sub_mask[FRAME_W-1:USED]   = '0;
    end

    assign a_fmt[f] = (sub_mask & sum_low) | (~sub_mask & add_sum);
    assign b_fmt[f] = (sub_mask & carry_low) | (~sub_mask & add_carry);
    assign c_fmt[f] = (sub_mask & addend_inc) | (~sub_mask & hot);
  end

  logic [FRAME_W-1:0] in_region;
  logic [FRAME_W-1:0] region_lsb;
  logic [FRAME_W-1:0] region_msb;

  always_comb begin
    lop_a_o    = '0;
    lop_b_o    = '0;
    lop_c_o    = '0;
    in_region  = '0;
    region_lsb = '0;
    region_msb = '0;
    for (int unsigned f = 0; f < NUM_FMTS; f++) begin
      if (fmt_i == fp_fmt_e'(f)) begin
        lop_a_o    = a_fmt[f];
        lop_b_o    = b_fmt[f];
        lop_c_o    = c_fmt[f];
        in_region  = region_mask(f);
        region_lsb = region_lsb_mask(f);
        region_msb = region_msb_mask(f);
      end
    end
  end

  // A + B + ~C + 1 as sum and carry rows
  logic [FRAME_W-1:0] c_inv;
  logic [FRAME_W-1:0] row_sum;
  logic [FRAME_W-1:0] row_carry;

  assign c_inv = ~lop_c_o & in_region;
  assign row_sum = lop_a_o ^ lop_b_o ^ c_inv;
  assign row_carry = (((lop_a_o & lop_b_o) | (lop_a_o & c_inv) | (lop_b_o & c_inv)) << 1)
      & in_region & ~region_lsb;

  // Prefix leaves; the top column of every region stops the carry chain
  logic [FRAME_W-1:0] stop_leaf;
  logic [FRAME_W-1:0] gen_leaf;
  logic [FRAME_W-1:0] prop_leaf;

  assign half_o    = row_sum ^ row_carry;
  assign stop_leaf = region_msb | ~in_region;
  assign gen_leaf  = row_sum & row_carry & ~stop_leaf;
  assign prop_leaf = (row_sum | row_carry) | stop_leaf;

  ev_fma_prefix #(
      .FIRST(0),
      .LAST (FIRST_LEVELS)
  ) u_prefix (
      .gen_i (gen_leaf),
      .prop_i(prop_leaf),
      .stop_i(stop_leaf),
      .gen_o (gen_o),
      .prop_o(prop_o),
      .stop_o(stop_o)
  );

endmodule
