// One conversion slot of ev_cvt, between integers and FP numbers of WIDTH and
// WIDTH/2 bits. We normalize integer and narrow FP sources with a leading-zero
// count and a left shift, and align every other FP source with one right shift
// taken from its exponent, so no operation needs both. The last stage rounds with
// one incrementer, packs or clamps, and its outputs are registered by ev_cvt.
module ev_cvt_conv
  import ev_pkg::*;
  import ev_cvt_pkg::*;
#(
    parameter int unsigned WIDTH = 64,
    // Slots above the first word only serve narrowing, so their wide-destination logic is dropped
    parameter bit NARROW_ONLY = 1'b0
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     in_valid_i,
    input  conv_ctl_t                in_ctl_i,
    input  logic      [   WIDTH-1:0] in_operand_i,
    output logic      [   WIDTH-1:0] out_result_o,
    output logic      [FFLAGS_W-1:0] out_flags_o
);

  localparam int unsigned HALF = WIDTH / 2;
  localparam bit HALF_FP = HALF >= 16;
  localparam int unsigned WE = fp_exp_bits(WIDTH);
  localparam int unsigned WP = fp_prec(WIDTH);
  localparam int unsigned WB = fp_bias(WIDTH);
  localparam int unsigned HE = fp_exp_bits(HALF);
  localparam int unsigned HP = fp_prec(HALF);
  localparam int unsigned HB = fp_bias(HALF);
  localparam int unsigned RS_W = $clog2(WIDTH + 2);
  localparam int unsigned CNT_W = $clog2(WIDTH + 1);
  localparam int unsigned EXT_W = 2 * WIDTH + 2;

  typedef logic signed [EXP_W-1:0] exp_t;

  localparam exp_t W_BIAS = exp_t'(WB);
  localparam exp_t H_BIAS = exp_t'(HB);
  localparam exp_t H_EMIN = exp_t'(1) - H_BIAS;
  localparam exp_t TOP_LEAD = exp_t'(WIDTH - 1);
  localparam exp_t RS_MAX = exp_t'(WIDTH + 1);

  typedef struct packed {
    conv_ctl_t        ctl;
    logic             sign;
    logic             zero;
    logic infinite;
    logic             nan;
    logic             snan;
    logic             left;
    logic [WIDTH-1:0] mag;
    exp_t             lead;
    logic [RS_W-1:0]  shift;
    logic             big;
    exp_t             biased;
    logic             over;
    logic             tiny_below;
    logic             tiny_edge;
  } stage_a_t;

  typedef struct packed {
    conv_ctl_t        ctl;
    logic             sign;
    logic             zero;
    logic infinite;
    logic             nan;
    logic             snan;
    logic [WIDTH-1:0] kept;
    logic             round_bit;
    logic             sticky;
    logic             big;
    exp_t             biased;
    logic             over;
    logic             tiny_below;
    logic             tiny_edge;
    logic             edge_ones;
    logic             edge_round;
    logic             edge_sticky;
  } stage_b_t;

  conv_ctl_t ctl;
  stage_a_t a_d;
  stage_a_t a_q;
  stage_b_t b_d;
  stage_b_t b_q;
  logic valid_a_q;
  logic valid_b_q;

  always_comb begin
    ctl = in_ctl_i;
    if (NARROW_ONLY) begin
      ctl.src_wide = 1'b1;
      ctl.dst_wide = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage A: unpack, integer magnitude, right-shift amount

  logic             w_sign;
  logic [   WE-1:0] w_exp;
  logic [   WP-2:0] w_frac;
  logic             h_sign;
  logic [   HE-1:0] h_exp;
  logic [   HP-2:0] h_frac;
  logic             fp_sign;
  logic             fp_exp_zero;
  logic             fp_exp_ones;
  logic             fp_frac_zero;
  logic             fp_quiet;
  logic [WIDTH-1:0] fp_mag;
  exp_t             fp_lead;
  logic [WIDTH-1:0] int_value;
  logic             int_neg;
  logic [WIDTH-1:0] int_mag;
  exp_t             int_shift;
  exp_t             half_shift;
  exp_t             below_min;
  exp_t             shift_raw;

  assign w_sign = in_operand_i[WIDTH-1];
  assign w_exp  = in_operand_i[WIDTH-2-:WE];
  assign w_frac = in_operand_i[WP-2:0];

  if (HALF_FP) begin : g_half_fp
    assign h_sign = in_operand_i[HALF-1];
    assign h_exp  = in_operand_i[HALF-2-:HE];
    assign h_frac = in_operand_i[HP-2:0];
  end else begin : g_no_half_fp
    assign h_sign = 1'b0;
    assign h_exp  = '0;
    assign h_frac = '0;
  end

  // FP source, with the leading bit of the significand at the top of the slot
  always_comb begin
    if (ctl.src_wide || !HALF_FP) begin
      fp_sign      = w_sign;
      fp_exp_zero  = w_exp == '0;
      fp_exp_ones  = &w_exp;
      fp_frac_zero = w_frac == '0;
      fp_quiet     = w_frac[WP-2];
      fp_mag       = {~fp_exp_zero, w_frac, {(WIDTH - WP) {1'b0}}};
      fp_lead      = fp_exp_zero ? exp_t'(1) - W_BIAS : exp_t'(w_exp) - W_BIAS;
    end else begin
      fp_sign      = h_sign;
      fp_exp_zero  = h_exp == '0;
      fp_exp_ones  = &h_exp;
      fp_frac_zero = h_frac == '0;
      fp_quiet     = h_frac[HP-2];
      fp_mag       = {~fp_exp_zero, h_frac, {(WIDTH - HP) {1'b0}}};
      fp_lead      = fp_exp_zero ? H_EMIN : exp_t'(h_exp) - H_BIAS;
    end
  end

  // Integer source
  always_comb begin
    if (ctl.src_wide) begin
      int_value = in_operand_i;
    end else begin
      int_value = {{HALF{ctl.src_signed & in_operand_i[HALF-1]}}, in_operand_i[HALF-1:0]};
    end
    int_neg = ctl.src_signed & int_value[WIDTH-1];
    int_mag = int_neg ? -int_value : int_value;
  end

  // Right shift that puts the result LSB at bit 0: the integer point, or the last
  // bit of the half format including the extra shift of a subnormal result
  assign int_shift  = TOP_LEAD - fp_lead;
  assign below_min  = H_EMIN - fp_lead;
  assign half_shift = exp_t'(WIDTH - HP) + (below_min > 0 ? below_min : exp_t'(0));
  assign shift_raw  = ctl.dst_fp ? half_shift : int_shift;

  always_comb begin
    a_d.ctl        = ctl;
    a_d.left       = !ctl.src_fp || (ctl.dst_fp && !ctl.src_wide);
    a_d.sign       = ctl.src_fp ? fp_sign : int_neg;
    a_d.mag        = ctl.src_fp ? fp_mag : int_mag;
    a_d.lead       = ctl.src_fp ? fp_lead : TOP_LEAD;
    a_d.zero       = ctl.src_fp ? fp_exp_zero && fp_frac_zero : int_value == '0;
    a_d.infinite   = ctl.src_fp && fp_exp_ones && fp_frac_zero;
    a_d.nan        = ctl.src_fp && fp_exp_ones && !fp_frac_zero;
    a_d.snan       = a_d.nan && !fp_quiet;
    a_d.big        = shift_raw < 0;
    a_d.shift      = shift_raw < 0 ? '0 : shift_raw > RS_MAX ? RS_W'(WIDTH + 1) : RS_W'(shift_raw);
    a_d.biased     = below_min > 0 ? exp_t'(0) : fp_lead + H_BIAS;
    a_d.over       = fp_lead > H_BIAS;
    a_d.tiny_below = fp_lead < H_EMIN - exp_t'(1);
    a_d.tiny_edge  = fp_lead == H_EMIN - exp_t'(1);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_a_q <= 1'b0;
    end else begin
      valid_a_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) a_q <= a_d;
  end

  // ---------------------------------------------------------------------------
  // Stage B: normalize or align

  logic [CNT_W-1:0] lz_count;
  // A zero magnitude is handled as a special value, so the count's zero flag is not needed
  logic             unused_lz_zero;
  logic [WIDTH-1:0] norm;
  exp_t             norm_lead;
  exp_t             dst_bias;
  logic [EXT_W-1:0] aligned;

  ev_lzc #(
      .WIDTH(WIDTH)
  ) u_lzc (
      .data_i (a_q.mag),
      .count_o(lz_count),
      .zero_o (unused_lz_zero)
  );

  assign norm      = a_q.mag << lz_count;
  assign norm_lead = a_q.lead - exp_t'(lz_count);
  assign dst_bias  = a_q.ctl.dst_wide ? W_BIAS : H_BIAS;
  assign aligned   = {a_q.mag, {(WIDTH + 2) {1'b0}}} >> a_q.shift;

  always_comb begin
    b_d.ctl         = a_q.ctl;
    b_d.sign        = a_q.sign;
    b_d.zero        = a_q.zero;
    b_d.infinite    = a_q.infinite;
    b_d.nan         = a_q.nan;
    b_d.snan        = a_q.snan;
    b_d.big         = !a_q.left && a_q.big;
    b_d.edge_ones   = &a_q.mag[WIDTH-1-:HP];
    b_d.edge_round  = a_q.mag[WIDTH-1-HP];
    b_d.edge_sticky = |a_q.mag[WIDTH-2-HP:0];
    if (a_q.left) begin
      // Integer and narrow FP sources are never tiny in the destination
      if (a_q.ctl.dst_wide) begin
        b_d.kept      = WIDTH'(norm[WIDTH-1:WIDTH-WP]);
        b_d.round_bit = norm[WIDTH-WP-1];
        b_d.sticky    = |norm[WIDTH-WP-2:0];
      end else begin
        b_d.kept      = WIDTH'(norm[WIDTH-1:WIDTH-HP]);
        b_d.round_bit = norm[WIDTH-HP-1];
        b_d.sticky    = |norm[WIDTH-HP-2:0];
      end
      b_d.biased     = norm_lead + dst_bias;
      b_d.over       = norm_lead > dst_bias;
      b_d.tiny_below = 1'b0;
      b_d.tiny_edge  = 1'b0;
    end else begin
      b_d.kept       = aligned[EXT_W-1:WIDTH+2];
      b_d.round_bit  = aligned[WIDTH+1];
      b_d.sticky     = |aligned[WIDTH:0];
      b_d.biased     = a_q.biased;
      b_d.over       = a_q.over;
      b_d.tiny_below = a_q.tiny_below;
      b_d.tiny_edge  = a_q.tiny_edge;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_b_q <= 1'b0;
    end else begin
      valid_b_q <= valid_a_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_a_q) b_q <= b_d;
  end

  // ---------------------------------------------------------------------------
  // Stage C: round, pack and clamp

  logic                inexact;
  logic                fp_inc;
  logic                int_inc;
  logic                edge_up;
  logic                tiny;
  logic [   WIDTH-2:0] field;
  logic                near_top;
  logic                fp_over;
  logic [   WIDTH-1:0] sum_in;
  logic                sum_cin;
  logic [   WIDTH-1:0] sum;
  logic [   WIDTH-1:0] fp_result;
  logic [   WIDTH-1:0] fp_body;
  logic [   WIDTH-1:0] fp_max;
  logic [   WIDTH-1:0] fp_inf;
  logic [   WIDTH-1:0] fp_nan;
  logic [   WIDTH-1:0] fp_zero;
  logic                int_over;
  logic                over_unsigned;
  logic                over_signed_pos;
  logic                over_signed_neg;
  logic                over_neg_unsigned;
  logic [   WIDTH-1:0] int_max;
  logic [   WIDTH-1:0] int_min;
  logic [   WIDTH-1:0] int_mask;
  logic [   WIDTH-1:0] int_result;
  logic [FFLAGS_W-1:0] fp_flags;
  logic [FFLAGS_W-1:0] int_flags;

  assign inexact = b_q.round_bit | b_q.sticky;
  assign fp_inc = !b_q.ctl.round_odd && round_up(
      b_q.ctl.rm, b_q.sign, b_q.kept[0], b_q.round_bit, b_q.sticky
  );
  assign int_inc = round_up(b_q.ctl.rm, b_q.sign, b_q.kept[0], b_q.round_bit, b_q.sticky);

  // Tininess after rounding: a result one binade below the normal range is not
  // tiny when rounding at full precision carries it up to the smallest normal
  assign edge_up = !b_q.ctl.round_odd && round_up(
      b_q.ctl.rm, b_q.sign, 1'b1, b_q.edge_round, b_q.edge_sticky
  );
  assign tiny = b_q.tiny_below || (b_q.tiny_edge && !(b_q.edge_ones && edge_up));

  // Exponent and fraction in one field, so the rounding carry moves into the exponent
  always_comb begin
    if (b_q.ctl.dst_wide) begin
      field    = {b_q.biased[WE-1:0], b_q.kept[WP-2:0]};
      near_top = b_q.biased[WE-1:0] == {{(WE - 1) {1'b1}}, 1'b0} && &b_q.kept[WP-2:0];
      fp_max   = {b_q.sign, {(WE - 1) {1'b1}}, 1'b0, {(WP - 1) {1'b1}}};
      fp_inf   = {b_q.sign, {WE{1'b1}}, {(WP - 1) {1'b0}}};
      fp_nan   = {1'b0, {WE{1'b1}}, 1'b1, {(WP - 2) {1'b0}}};
      fp_zero  = {b_q.sign, {(WIDTH - 1) {1'b0}}};
    end else begin
      field    = (WIDTH - 1)'({b_q.biased[HE-1:0], b_q.kept[HP-2:0]});
      near_top = b_q.biased[HE-1:0] == {{(HE - 1) {1'b1}}, 1'b0} && &b_q.kept[HP-2:0];
      fp_max   = WIDTH'({b_q.sign, {(HE - 1) {1'b1}}, 1'b0, {(HP - 1) {1'b1}}});
      fp_inf   = WIDTH'({b_q.sign, {HE{1'b1}}, {(HP - 1) {1'b0}}});
      fp_nan   = WIDTH'({1'b0, {HE{1'b1}}, 1'b1, {(HP - 2) {1'b0}}});
      fp_zero  = WIDTH'({b_q.sign, {(HALF - 1) {1'b0}}});
    end
  end

  assign fp_over = b_q.over || (near_top && fp_inc);

  // One incrementer for both kinds; a negative integer is formed as ~kept + !inc
  assign sum_in  = b_q.ctl.dst_fp ? {1'b0, field} : b_q.kept ^ {WIDTH{b_q.sign}};
  assign sum_cin = b_q.ctl.dst_fp ? fp_inc : b_q.sign ^ int_inc;
  assign sum     = sum_in + WIDTH'(sum_cin);

  always_comb begin
    fp_body = b_q.ctl.dst_wide ? {b_q.sign, sum[WIDTH-2:0]} : WIDTH'({b_q.sign, sum[HALF-2:0]});
    // Round to odd sets the last bit of every inexact result
    fp_body[0] = fp_body[0] | (b_q.ctl.round_odd & inexact);
    fp_flags = '0;
    if (b_q.nan) begin
      fp_result         = fp_nan;
      fp_flags[FLAG_NV] = b_q.snan;
    end else if (b_q.infinite) begin
      fp_result = fp_inf;
    end else if (b_q.zero) begin
      fp_result = fp_zero;
    end else if (fp_over) begin
      fp_result = !b_q.ctl.round_odd && overflow_to_inf(b_q.ctl.rm, b_q.sign) ? fp_inf : fp_max;
      fp_flags[FLAG_OF] = 1'b1;
      fp_flags[FLAG_NX] = 1'b1;
    end else begin
      fp_result = fp_body;
      fp_flags[FLAG_UF] = tiny & inexact;
      fp_flags[FLAG_NX] = inexact;
    end
  end

  // Integer limits of the destination width
  always_comb begin
    if (b_q.ctl.dst_wide) begin
      over_unsigned   = &b_q.kept & int_inc;
      over_signed_pos = b_q.kept[WIDTH-1] | (&b_q.kept[WIDTH-2:0] & int_inc);
      over_signed_neg = b_q.kept[WIDTH-1] & (|b_q.kept[WIDTH-2:0] | int_inc);
      int_mask        = '1;
    end else begin
      over_unsigned = |b_q.kept[WIDTH-1:HALF] | (&b_q.kept[HALF-1:0] & int_inc);
      over_signed_pos = |b_q.kept[WIDTH-1:HALF-1] | (&b_q.kept[HALF-2:0] & int_inc);
      over_signed_neg   = |b_q.kept[WIDTH-1:HALF] |
          (b_q.kept[HALF-1] & (|b_q.kept[HALF-2:0] | int_inc));
      int_mask = {{HALF{1'b0}}, {HALF{1'b1}}};
    end
    over_neg_unsigned = |b_q.kept | int_inc;
    int_max = b_q.ctl.dst_signed ? int_mask >> 1 : int_mask;
    int_min = b_q.ctl.dst_signed ? int_mask & ~(int_mask >> 1) : '0;
    if (b_q.ctl.dst_signed) begin
      int_over = b_q.big | (b_q.sign ? over_signed_neg : over_signed_pos);
    end else begin
      int_over = b_q.big | (b_q.sign ? over_neg_unsigned : over_unsigned);
    end
    int_flags = '0;
    if (b_q.nan) begin
      int_result         = int_max;
      int_flags[FLAG_NV] = 1'b1;
    end else if (b_q.infinite || (int_over && !b_q.zero)) begin
      int_result         = b_q.sign ? int_min : int_max;
      int_flags[FLAG_NV] = 1'b1;
    end else if (b_q.zero) begin
      int_result = '0;
    end else begin
      int_result         = sum & int_mask;
      int_flags[FLAG_NX] = inexact;
    end
  end

  assign out_result_o = b_q.ctl.dst_fp ? fp_result : int_result;
  assign out_flags_o  = valid_b_q ? (b_q.ctl.dst_fp ? fp_flags : int_flags) : '0;

endmodule
