// Exact FP arithmetic of the reference model
//
// Every function works on raw IEEE 754 encodings in the low bits of a 64-bit word
// and returns the result encoding with its flags (NV DZ OF UF NX as in fflags).
// We form the exact product and sum as wide integers and round once, with
// tininess after rounding and the RISC-V canonical NaN.
//   fp_fma    (-1)^neg_prod * a * b + (-1)^neg_addend * c
//   fp_add    a + b
//   fp_sub    a - b
//   fp_mul    a * b
//   fp_widen  exact FP16 to FP32 or FP32 to FP64 conversion (fmt names the narrow format)
//   fp_slot   one slot of ev_fma, with narrow operands, b_one and mul_only
//   fp_word   one 64-bit ev_fma word, every slot of in_fmt_i
package ev_fp_ref_pkg;
  import ev_pkg::*;

  typedef struct packed {
    logic [63:0]         bits;
    logic [FFLAGS_W-1:0] flags;
  } fp_result_t;

  typedef struct packed {
    logic [63:0]                 bits;
    logic [3:0][FFLAGS_W-1:0]    flags;
  } fp_word_result_t;

  // Unpacked operand: value = (-1)^sign * sig * 2^exp for finite numbers
  typedef struct packed {
    logic               sign;
    logic               zero;
    logic               inf;
    logic               nan;
    logic               snan;
    logic signed [31:0] exp;
    logic [127:0]       sig;
  } fp_unpacked_t;

  localparam int unsigned WORK_W = 384;
  localparam int FRAME_BITS = 300;

  typedef logic [WORK_W-1:0] work_t;

  // Round to odd, a mode of the model only (vfncvt.rod.f.f.w)
  localparam logic [2:0] RM_ROD = 3'd7;

  // Format parameters
  function automatic int fmt_width(fp_fmt_e fmt);
    case (fmt)
      FMT_FP16: return 16;
      FMT_FP32: return 32;
      default:  return 64;
    endcase
  endfunction

  function automatic int fmt_exp_bits(fp_fmt_e fmt);
    case (fmt)
      FMT_FP16: return 5;
      FMT_FP32: return 8;
      default:  return 11;
    endcase
  endfunction

  function automatic int fmt_precision(fp_fmt_e fmt);
    return fmt_width(fmt) - fmt_exp_bits(fmt);
  endfunction

  function automatic int fmt_bias(fp_fmt_e fmt);
    return (1 << (fmt_exp_bits(fmt) - 1)) - 1;
  endfunction

  function automatic fp_fmt_e fmt_narrow(fp_fmt_e fmt);
    return (fmt == FMT_FP64) ? FMT_FP32 : FMT_FP16;
  endfunction

  function automatic logic [63:0] canonical_nan(fp_fmt_e fmt);
    case (fmt)
      FMT_FP16: return 64'h7e00;
      FMT_FP32: return 64'h7fc0_0000;
      default:  return 64'h7ff8_0000_0000_0000;
    endcase
  endfunction

  function automatic logic [63:0] pack(fp_fmt_e fmt, logic sign, int biased, logic [63:0] frac);
    int p = fmt_precision(fmt);
    int w = fmt_width(fmt);
    logic [63:0] bits;
    bits = frac & ((64'd1 << (p - 1)) - 1);
    bits |= 64'(biased) << (p - 1);
    bits |= 64'(sign) << (w - 1);
    return bits;
  endfunction

  function automatic logic [63:0] one(fp_fmt_e fmt);
    return pack(fmt, 1'b0, fmt_bias(fmt), 64'd0);
  endfunction

  function automatic fp_unpacked_t unpack(fp_fmt_e fmt, logic [63:0] bits);
    int p = fmt_precision(fmt);
    int e = fmt_exp_bits(fmt);
    int bias = fmt_bias(fmt);
    int biased;
    logic [63:0] frac;
    fp_unpacked_t u;
    u = '0;
    frac = bits & ((64'd1 << (p - 1)) - 1);
    biased = int'((bits >> (p - 1)) & ((64'd1 << e) - 1));
    u.sign = bits[fmt_width(fmt)-1];
    if (biased == (1 << e) - 1) begin
      u.inf  = (frac == 0);
      u.nan  = (frac != 0);
      u.snan = (frac != 0) && !frac[p-2];
    end else if (biased == 0) begin
      u.zero = (frac == 0);
      u.sig  = 128'(frac);
      u.exp  = 1 - bias - (p - 1);
    end else begin
      u.sig = 128'(frac) | (128'd1 << (p - 1));
      u.exp = biased - bias - (p - 1);
    end
    return u;
  endfunction

  function automatic int msb_index(work_t value);
    for (int i = WORK_W - 1; i >= 0; i--) begin
      if (value[i]) return i;
    end
    return -1;
  endfunction

  // Round value * 2^shift to an integer (shift <= 0 drops -shift bits) under rm
  function automatic work_t round_shift(work_t value, int drop, logic sign, logic [2:0] rm,
                                        output logic inexact);
    work_t kept;
    work_t rest;
    logic  round_bit;
    logic  sticky;
    logic  increment;
    inexact = 1'b0;
    if (drop <= 0) return value << (-drop);
    if (drop > WORK_W) begin
      kept = '0;
      round_bit = 1'b0;
      sticky = |value;
    end else begin
      kept = value >> drop;
      rest = value & ~({WORK_W{1'b1}} << drop);
      round_bit = rest[drop-1];
      rest[drop-1] = 1'b0;
      sticky = |rest;
    end
    inexact = round_bit | sticky;
    case (rm)
      RM_RTZ, RM_ROD: increment = 1'b0;
      RM_RDN:  increment = sign & inexact;
      RM_RUP:  increment = !sign & inexact;
      RM_RMM:  increment = round_bit;
      default: increment = round_bit & (sticky | kept[0]);
    endcase
    if (rm == RM_ROD) return kept | work_t'(inexact);
    return kept + work_t'(increment);
  endfunction

  // Round (-1)^sign * magnitude * 2^lsb_exp to fmt; magnitude is nonzero
  function automatic fp_result_t round_pack(fp_fmt_e fmt, logic sign, work_t magnitude,
                                            int lsb_exp, logic [2:0] rm);
    int p = fmt_precision(fmt);
    int bias = fmt_bias(fmt);
    int emin = 1 - bias;
    int emax = bias;
    int lead;
    int lead_exp;
    int res_exp;
    work_t q;
    logic inexact;
    logic unused_inexact;
    logic tiny;
    logic to_inf;
    fp_result_t r;
    r = '0;

    lead = msb_index(magnitude);
    lead_exp = lsb_exp + lead;

    // tininess after rounding, with an unbounded exponent range
    q = round_shift(magnitude, lead - (p - 1), sign, rm, unused_inexact);
    tiny = (lead_exp + ((q >> p) != 0 ? 1 : 0)) < emin;

    res_exp = (lead_exp < emin) ? emin : lead_exp;
    q = round_shift(magnitude, res_exp - (p - 1) - lsb_exp, sign, rm, inexact);
    if ((q >> p) != 0) begin
      q = q >> 1;
      res_exp++;
    end

    if (res_exp > emax) begin
      case (rm)
        RM_RTZ, RM_ROD: to_inf = 1'b0;
        RM_RDN:  to_inf = sign;
        RM_RUP:  to_inf = !sign;
        default: to_inf = 1'b1;
      endcase
      r.bits = to_inf ? pack(fmt, sign, 2 * bias + 1, 64'd0) :
                        pack(fmt, sign, 2 * bias, {64{1'b1}});
      r.flags[FLAG_OF] = 1'b1;
      r.flags[FLAG_NX] = 1'b1;
      return r;
    end

    if (q[p-1]) r.bits = pack(fmt, sign, res_exp + bias, q[63:0]);
    else r.bits = pack(fmt, sign, 0, q[63:0]);
    r.flags[FLAG_NX] = inexact;
    r.flags[FLAG_UF] = tiny & inexact;
    return r;
  endfunction

  // Place sig * 2^exp on a grid of 2^lsb_exp; bits below the grid fold into a
  // sticky half step, which rounds the same as the exact value because every
  // rounding boundary of the result lies on the grid
  function automatic work_t to_grid(logic [127:0] sig, int exp, int lsb_exp);
    int up = exp - lsb_exp;
    int down;
    logic [127:0] kept;
    logic lost;
    if (up >= 1) return work_t'(sig) << up;
    down = 1 - up;
    if (down >= 128) begin
      kept = '0;
      lost = |sig;
    end else begin
      kept = sig >> down;
      lost = (sig & ~({128{1'b1}} << down)) != 0;
    end
    return (work_t'(kept) << 1) | work_t'(lost);
  endfunction

  // Exact signed sum of two finite values, rounded once
  function automatic fp_result_t round_sum(fp_fmt_e fmt, logic sign_x, logic [127:0] sig_x,
                                           int exp_x, logic sign_y, logic [127:0] sig_y,
                                           int exp_y, logic [2:0] rm);
    int top;
    int lsb_exp;
    work_t grid_x;
    work_t grid_y;
    work_t magnitude;
    logic sign;
    fp_result_t r;
    r = '0;

    // exact zero sum
    if (sig_x == 0 && sig_y == 0) begin
      r.bits = pack(fmt, (sign_x == sign_y) ? sign_x : (rm == RM_RDN), 0, 64'd0);
      return r;
    end

    top = -100000;
    if (sig_x != 0) top = exp_x + msb_index(work_t'(sig_x));
    if (sig_y != 0 && exp_y + msb_index(work_t'(sig_y)) > top) begin
      top = exp_y + msb_index(work_t'(sig_y));
    end
    lsb_exp = top - FRAME_BITS - 1;

    grid_x = (sig_x == 0) ? '0 : to_grid(sig_x, exp_x, lsb_exp);
    grid_y = (sig_y == 0) ? '0 : to_grid(sig_y, exp_y, lsb_exp);

    if (sign_x == sign_y) begin
      magnitude = grid_x + grid_y;
      sign = sign_x;
    end else if (grid_x >= grid_y) begin
      magnitude = grid_x - grid_y;
      sign = sign_x;
    end else begin
      magnitude = grid_y - grid_x;
      sign = sign_y;
    end

    if (magnitude == 0) begin
      r.bits = pack(fmt, rm == RM_RDN, 0, 64'd0);
      return r;
    end
    return round_pack(fmt, sign, magnitude, lsb_exp, rm);
  endfunction

  // Operand of an operation, read from the slot in its own or the narrow format
  function automatic fp_unpacked_t operand(fp_fmt_e fmt, logic narrow, logic [63:0] bits);
    return narrow ? unpack(fmt_narrow(fmt), bits) : unpack(fmt, bits);
  endfunction

  // Core of every operation: a * b, plus c unless mul_only
  function automatic fp_result_t fma_core(fp_fmt_e fmt, fp_unpacked_t a, fp_unpacked_t b,
                                          fp_unpacked_t c, logic mul_only, logic neg_prod,
                                          logic neg_addend, logic [2:0] rm);
    logic sign_p;
    logic sign_c;
    logic prod_inf;
    logic prod_invalid;
    logic [127:0] sig_p;
    fp_result_t r;
    r = '0;
    sign_p = a.sign ^ b.sign ^ neg_prod;
    sign_c = c.sign ^ neg_addend;
    prod_invalid = (a.inf && b.zero) || (a.zero && b.inf);
    prod_inf = a.inf || b.inf;

    // NaN operands and invalid operations
    if (a.nan || b.nan || (!mul_only && c.nan) || prod_invalid) begin
      r.bits = canonical_nan(fmt);
      r.flags[FLAG_NV] = a.snan || b.snan || (!mul_only && c.snan) ||
                         (prod_invalid && !a.nan && !b.nan);
      return r;
    end

    // infinities
    if (prod_inf) begin
      if (!mul_only && c.inf && sign_c != sign_p) begin
        r.bits = canonical_nan(fmt);
        r.flags[FLAG_NV] = 1'b1;
      end else begin
        r.bits = pack(fmt, sign_p, 2 * fmt_bias(fmt) + 1, 64'd0);
      end
      return r;
    end
    if (!mul_only && c.inf) begin
      r.bits = pack(fmt, sign_c, 2 * fmt_bias(fmt) + 1, 64'd0);
      return r;
    end

    // finite: exact product, exact sum, one rounding
    sig_p = a.sig * b.sig;
    if (mul_only) begin
      if (sig_p == 0) begin
        r.bits = pack(fmt, sign_p, 0, 64'd0);
        return r;
      end
      return round_pack(fmt, sign_p, work_t'(sig_p), a.exp + b.exp, rm);
    end
    return round_sum(fmt, sign_p, sig_p, a.exp + b.exp, sign_c, c.sig, c.exp, rm);
  endfunction

  function automatic fp_result_t fp_fma(fp_fmt_e fmt, logic [63:0] a, logic [63:0] b,
                                        logic [63:0] c, logic neg_prod, logic neg_addend,
                                        logic [2:0] rm);
    return fma_core(fmt, unpack(fmt, a), unpack(fmt, b), unpack(fmt, c), 1'b0, neg_prod,
                    neg_addend, rm);
  endfunction

  function automatic fp_result_t fp_add(fp_fmt_e fmt, logic [63:0] a, logic [63:0] b,
                                        logic [2:0] rm);
    fp_unpacked_t x = unpack(fmt, a);
    fp_unpacked_t y = unpack(fmt, b);
    fp_result_t r;
    r = '0;
    if (x.nan || y.nan) begin
      r.bits = canonical_nan(fmt);
      r.flags[FLAG_NV] = x.snan || y.snan;
      return r;
    end
    if (x.inf || y.inf) begin
      if (x.inf && y.inf && x.sign != y.sign) begin
        r.bits = canonical_nan(fmt);
        r.flags[FLAG_NV] = 1'b1;
      end else begin
        r.bits = pack(fmt, x.inf ? x.sign : y.sign, 2 * fmt_bias(fmt) + 1, 64'd0);
      end
      return r;
    end
    return round_sum(fmt, x.sign, x.sig, x.exp, y.sign, y.sig, y.exp, rm);
  endfunction

  function automatic fp_result_t fp_sub(fp_fmt_e fmt, logic [63:0] a, logic [63:0] b,
                                        logic [2:0] rm);
    logic [63:0] negated = b ^ (64'd1 << (fmt_width(fmt) - 1));
    fp_result_t r;
    // a NaN b stays a NaN of the same kind, so flags are unchanged by the flip
    r = fp_add(fmt, a, negated, rm);
    return r;
  endfunction

  function automatic fp_result_t fp_mul(fp_fmt_e fmt, logic [63:0] a, logic [63:0] b,
                                        logic [2:0] rm);
    return fma_core(fmt, unpack(fmt, a), unpack(fmt, b), '0, 1'b1, 1'b0, 1'b0, rm);
  endfunction

  // fmt is the narrow format; the result is in the format of twice its width
  function automatic fp_result_t fp_widen(fp_fmt_e fmt, logic [63:0] a);
    fp_fmt_e wide = (fmt == FMT_FP16) ? FMT_FP32 : FMT_FP64;
    fp_unpacked_t x = unpack(fmt, a);
    fp_result_t r;
    r = '0;
    if (x.nan) begin
      r.bits = canonical_nan(wide);
      r.flags[FLAG_NV] = x.snan;
    end else if (x.inf) begin
      r.bits = pack(wide, x.sign, 2 * fmt_bias(wide) + 1, 64'd0);
    end else if (x.zero) begin
      r.bits = pack(wide, x.sign, 0, 64'd0);
    end else begin
      r = round_pack(wide, x.sign, work_t'(x.sig), x.exp, RM_RNE);
    end
    return r;
  endfunction

  // One slot of ev_fma: operands in the low bits, narrow ones in the low half
  function automatic fp_result_t fp_slot(fp_fmt_e fmt, logic [63:0] a, logic [63:0] b,
                                         logic [63:0] c, logic a_narrow, logic b_narrow,
                                         logic c_narrow, logic b_one, logic mul_only,
                                         logic neg_prod, logic neg_addend, logic [2:0] rm);
    fp_unpacked_t ua = operand(fmt, a_narrow, a);
    fp_unpacked_t ub = b_one ? unpack(fmt, one(fmt)) : operand(fmt, b_narrow, b);
    fp_unpacked_t uc = operand(fmt, c_narrow, c);
    return fma_core(fmt, ua, ub, uc, mul_only, neg_prod, neg_addend, rm);
  endfunction

  // One ev_fma operation on a 64-bit word; flags of unused slots are zero
  function automatic fp_word_result_t fp_word(fp_fmt_e fmt, logic [63:0] a, logic [63:0] b,
                                              logic [63:0] c, logic a_narrow, logic b_narrow,
                                              logic c_narrow, logic b_one, logic mul_only,
                                              logic neg_prod, logic neg_addend,
                                              logic [2:0] rm);
    int w = fmt_width(fmt);
    int slots = 64 / w;
    logic [63:0] mask = (w == 64) ? {64{1'b1}} : ((64'd1 << w) - 1);
    fp_result_t s;
    fp_word_result_t r;
    r = '0;
    for (int k = 0; k < slots; k++) begin
      s = fp_slot(fmt, (a >> (k * w)) & mask, (b >> (k * w)) & mask, (c >> (k * w)) & mask,
                  a_narrow, b_narrow, c_narrow, b_one, mul_only, neg_prod, neg_addend, rm);
      r.bits |= (s.bits & mask) << (k * w);
      r.flags[k] = s.flags;
    end
    return r;
  endfunction

  // Compares, min/max, classify, conversions, divide, square root and the estimates

  localparam int CMP_EQ = 0;
  localparam int CMP_NE = 1;
  localparam int CMP_LT = 2;
  localparam int CMP_LE = 3;
  localparam int CMP_GT = 4;
  localparam int CMP_GE = 5;

  function automatic logic [63:0] fmt_mask(fp_fmt_e fmt); /*verilator no_inline_task*/
    return (fmt == FMT_FP64) ? {64{1'b1}} : ((64'd1 << fmt_width(fmt)) - 1);
  endfunction

  // Order key of a non-NaN value; both zeros map to 0
  function automatic longint signed order_key(fp_fmt_e fmt, logic [63:0] bits); /*verilator no_inline_task*/
    int w = fmt_width(fmt);
    longint signed magnitude = longint'(bits & ((64'd1 << (w - 1)) - 1));
    return bits[w-1] ? -magnitude : magnitude;
  endfunction

  // Result in bits[0]; EQ and NE are quiet, the others signal on every NaN
  function automatic fp_result_t fp_compare(fp_fmt_e fmt, logic [63:0] a, logic [63:0] b,
                                            int kind); /*verilator no_inline_task*/
    fp_unpacked_t x = unpack(fmt, a);
    fp_unpacked_t y = unpack(fmt, b);
    longint signed ka;
    longint signed kb;
    bit result;
    fp_result_t r;
    r = '0;
    if (x.nan || y.nan) begin
      r.flags[FLAG_NV] = (kind == CMP_EQ || kind == CMP_NE) ? (x.snan || y.snan) : 1'b1;
      r.bits = 64'(kind == CMP_NE);
      return r;
    end
    ka = order_key(fmt, a);
    kb = order_key(fmt, b);
    case (kind)
      CMP_EQ:  result = ka == kb;
      CMP_NE:  result = ka != kb;
      CMP_LT:  result = ka < kb;
      CMP_LE:  result = ka <= kb;
      CMP_GT:  result = ka > kb;
      default: result = ka >= kb;
    endcase
    r.bits = 64'(result);
    return r;
  endfunction

  // minimumNumber and maximumNumber; -0 is below +0
  function automatic fp_result_t fp_minmax(fp_fmt_e fmt, logic [63:0] a, logic [63:0] b,
                                           bit is_max); /*verilator no_inline_task*/
    fp_unpacked_t x = unpack(fmt, a);
    fp_unpacked_t y = unpack(fmt, b);
    int w = fmt_width(fmt);
    bit pick_a;
    fp_result_t r;
    r = '0;
    r.flags[FLAG_NV] = x.snan || y.snan;
    if (x.nan && y.nan) begin
      r.bits = canonical_nan(fmt);
      return r;
    end
    if (x.nan) begin
      r.bits = b & fmt_mask(fmt);
      return r;
    end
    if (y.nan) begin
      r.bits = a & fmt_mask(fmt);
      return r;
    end
    if (x.zero && y.zero) pick_a = is_max ? !a[w-1] : a[w-1];
    else if (is_max) pick_a = order_key(fmt, a) > order_key(fmt, b);
    else pick_a = order_key(fmt, a) < order_key(fmt, b);
    r.bits = (pick_a ? a : b) & fmt_mask(fmt);
    return r;
  endfunction

  function automatic logic [9:0] fp_class(fp_fmt_e fmt, logic [63:0] bits); /*verilator no_inline_task*/
    fp_unpacked_t x = unpack(fmt, bits);
    logic [9:0] c = '0;
    bit subnormal = !x.zero && !x.inf && !x.nan && x.sig[fmt_precision(fmt)-1] == 1'b0;
    if (x.nan) c[x.snan ? 8 : 9] = 1'b1;
    else if (x.inf) c[x.sign ? 0 : 7] = 1'b1;
    else if (x.zero) c[x.sign ? 3 : 4] = 1'b1;
    else if (subnormal) c[x.sign ? 2 : 5] = 1'b1;
    else c[x.sign ? 1 : 6] = 1'b1;
    return c;
  endfunction

  // FP to an integer of int_bits; NaN and overflow clamp and raise NV alone
  function automatic fp_result_t fp_to_int(fp_fmt_e fmt, logic [63:0] bits, int int_bits,
                                           bit is_signed, logic [2:0] rm); /*verilator no_inline_task*/
    fp_unpacked_t x = unpack(fmt, bits);
    logic [127:0] max_pos = is_signed ? (128'd1 << (int_bits - 1)) - 1 : (128'd1 << int_bits) - 1;
    logic [127:0] max_neg = is_signed ? (128'd1 << (int_bits - 1)) : 128'd0;
    logic [127:0] value;
    logic [63:0] out_mask = (int_bits >= 64) ? {64{1'b1}} : ((64'd1 << int_bits) - 1);
    work_t magnitude;
    logic inexact = 1'b0;
    fp_result_t r;
    r = '0;
    if (x.nan || (x.inf && !x.sign)) begin
      r.bits = 64'(max_pos);
      r.flags[FLAG_NV] = 1'b1;
      return r;
    end
    if (x.inf) begin
      r.bits = 64'(-max_neg) & out_mask;
      r.flags[FLAG_NV] = 1'b1;
      return r;
    end
    if (x.zero) return r;
    if (x.exp + msb_index(work_t'(x.sig)) > 130) begin
      magnitude = work_t'(1) << 140;
    end else if (x.exp >= 0) begin
      magnitude = work_t'(x.sig) << x.exp;
    end else begin
      magnitude = round_shift(work_t'(x.sig), -x.exp, x.sign, rm, inexact);
    end
    if ((!x.sign && magnitude > work_t'(max_pos)) || (x.sign && magnitude > work_t'(max_neg))) begin
      r.bits = x.sign ? (64'(-max_neg) & out_mask) : 64'(max_pos);
      r.flags[FLAG_NV] = 1'b1;
      return r;
    end
    value = x.sign ? -magnitude[127:0] : magnitude[127:0];
    r.bits = 64'(value) & out_mask;
    r.flags[FLAG_NX] = inexact;
    return r;
  endfunction

  function automatic fp_result_t int_to_fp(fp_fmt_e fmt, logic [63:0] value, int int_bits,
                                           bit is_signed, logic [2:0] rm); /*verilator no_inline_task*/
    logic [63:0] v = (int_bits >= 64) ? value : value & ((64'd1 << int_bits) - 1);
    bit sign = is_signed && v[int_bits-1];
    logic [63:0] magnitude;
    fp_result_t r;
    r = '0;
    magnitude = sign ? ((~v + 64'd1) & ((int_bits >= 64) ? {64{1'b1}} : ((64'd1 << int_bits) - 1))) : v;
    if (sign && int_bits == 64 && v == 64'h8000_0000_0000_0000) magnitude = v;
    if (magnitude == 0) return r;
    return round_pack(fmt, sign, work_t'(magnitude), 0, rm);
  endfunction

  // Any FP format to any other, rounded once
  function automatic fp_result_t fp_convert(fp_fmt_e from, fp_fmt_e to, logic [63:0] bits,
                                            logic [2:0] rm); /*verilator no_inline_task*/
    fp_unpacked_t x = unpack(from, bits);
    fp_result_t r;
    r = '0;
    if (x.nan) begin
      r.bits = canonical_nan(to);
      r.flags[FLAG_NV] = x.snan;
    end else if (x.inf) begin
      r.bits = pack(to, x.sign, 2 * fmt_bias(to) + 1, 64'd0);
    end else if (x.zero) begin
      r.bits = pack(to, x.sign, 0, 64'd0);
    end else begin
      r = round_pack(to, x.sign, work_t'(x.sig), x.exp, rm);
    end
    return r;
  endfunction

  function automatic fp_result_t fp_div(fp_fmt_e fmt, logic [63:0] a, logic [63:0] b,
                                        logic [2:0] rm); /*verilator no_inline_task*/
    fp_unpacked_t x = unpack(fmt, a);
    fp_unpacked_t y = unpack(fmt, b);
    logic sign = x.sign ^ y.sign;
    work_t dividend;
    work_t quotient;
    work_t remainder;
    fp_result_t r;
    r = '0;
    if (x.nan || y.nan || (x.inf && y.inf) || (x.zero && y.zero)) begin
      r.bits = canonical_nan(fmt);
      r.flags[FLAG_NV] = x.snan || y.snan || !(x.nan || y.nan);
      return r;
    end
    if (x.inf || y.zero) begin
      r.bits = pack(fmt, sign, 2 * fmt_bias(fmt) + 1, 64'd0);
      r.flags[FLAG_DZ] = y.zero && !x.inf;
      return r;
    end
    if (x.zero || y.inf) begin
      r.bits = pack(fmt, sign, 0, 64'd0);
      return r;
    end
    dividend = work_t'(x.sig) << 130;
    quotient = dividend / work_t'(y.sig);
    remainder = dividend - quotient * work_t'(y.sig);
    return round_pack(fmt, sign, (quotient << 1) | work_t'(remainder != 0), x.exp - y.exp - 131,
                      rm);
  endfunction

  function automatic work_t isqrt(work_t value, output bit exact); /*verilator no_inline_task*/
    work_t root = '0;
    work_t rest = value;
    work_t bit_value = work_t'(1) << (WORK_W - 2);
    while (bit_value > value) bit_value >>= 2;
    while (bit_value != 0) begin
      if (rest >= root + bit_value) begin
        rest -= root + bit_value;
        root = (root >> 1) + bit_value;
      end else begin
        root >>= 1;
      end
      bit_value >>= 2;
    end
    exact = (rest == 0);
    return root;
  endfunction

  function automatic fp_result_t fp_sqrt(fp_fmt_e fmt, logic [63:0] a, logic [2:0] rm); /*verilator no_inline_task*/
    fp_unpacked_t x = unpack(fmt, a);
    work_t root;
    bit exact;
    logic [127:0] sig;
    int exp;
    fp_result_t r;
    r = '0;
    if (x.nan || (x.sign && !x.zero)) begin
      r.bits = canonical_nan(fmt);
      r.flags[FLAG_NV] = x.snan || !x.nan;
      return r;
    end
    if (x.zero || x.inf) begin
      r.bits = a & fmt_mask(fmt);
      return r;
    end
    sig = x.sig;
    exp = x.exp;
    if (exp % 2 != 0) begin
      sig = sig << 1;
      exp = exp - 1;
    end
    root = isqrt(work_t'(sig) << 200, exact);
    return round_pack(fmt, 1'b0, (root << 1) | work_t'(!exact), (exp - 200) / 2 - 1, rm);
  endfunction

  // Seven-bit estimate tables of the specification, from the midpoint of each input interval
  function automatic int rec7_entry(int index); /*verilator no_inline_task*/
    int den = 257 + 2 * index;
    int num = 65536 - 128 * den;
    return (2 * num + den) / (2 * den);
  endfunction

  function automatic int rsqrt7_entry(int exp_lsb, int index); /*verilator no_inline_task*/
    real m = (exp_lsb != 0 ? 0.25 : 0.5) * (1.0 + (real'(index) + 0.5) / 64.0);
    return int'($floor(128.0 * (1.0 / $sqrt(m) - 1.0) + 0.5));
  endfunction

  // Normalized exponent and fraction of a finite nonzero input, as the estimates define them
  function automatic void estimate_input(fp_fmt_e fmt, logic [63:0] bits, output int exp,
                                         output logic [63:0] frac); /*verilator no_inline_task*/
    int p = fmt_precision(fmt);
    logic [63:0] field = bits & ((64'd1 << (p - 1)) - 1);
    int biased = int'((bits >> (p - 1)) & ((64'd1 << fmt_exp_bits(fmt)) - 1));
    int zeros = 0;
    if (biased != 0) begin
      exp = biased;
      frac = field;
      return;
    end
    while (!field[p-2-zeros]) zeros++;
    exp = -zeros;
    frac = (field << (1 - exp)) & ((64'd1 << (p - 1)) - 1);
  endfunction

  function automatic fp_result_t fp_rec7(fp_fmt_e fmt, logic [63:0] a, logic [2:0] rm); /*verilator no_inline_task*/
    fp_unpacked_t x = unpack(fmt, a);
    int p = fmt_precision(fmt);
    int bias = fmt_bias(fmt);
    int exp;
    int out_exp;
    logic [63:0] frac;
    logic [63:0] out_frac;
    fp_result_t r;
    r = '0;
    if (x.nan) begin
      r.bits = canonical_nan(fmt);
      r.flags[FLAG_NV] = x.snan;
      return r;
    end
    if (x.inf) begin
      r.bits = pack(fmt, x.sign, 0, 64'd0);
      return r;
    end
    if (x.zero) begin
      r.bits = pack(fmt, x.sign, 2 * bias + 1, 64'd0);
      r.flags[FLAG_DZ] = 1'b1;
      return r;
    end
    estimate_input(fmt, a, exp, frac);
    out_exp = 2 * bias - 1 - exp;
    if (out_exp > 2 * bias) begin
      bit to_inf;
      case (rm)
        RM_RTZ:  to_inf = 1'b0;
        RM_RDN:  to_inf = x.sign;
        RM_RUP:  to_inf = !x.sign;
        default: to_inf = 1'b1;
      endcase
      r.bits = to_inf ? pack(fmt, x.sign, 2 * bias + 1, 64'd0) :
                        pack(fmt, x.sign, 2 * bias, {64{1'b1}});
      r.flags[FLAG_OF] = 1'b1;
      r.flags[FLAG_NX] = 1'b1;
      return r;
    end
    out_frac = 64'(rec7_entry(int'(frac >> (p - 8)))) << (p - 8);
    if (out_exp <= 0) begin
      out_frac = ((64'd1 << (p - 1)) | out_frac) >> (1 - out_exp);
      out_exp = 0;
    end
    r.bits = pack(fmt, x.sign, out_exp, out_frac);
    return r;
  endfunction

  function automatic fp_result_t fp_rsqrt7(fp_fmt_e fmt, logic [63:0] a); /*verilator no_inline_task*/
    fp_unpacked_t x = unpack(fmt, a);
    int p = fmt_precision(fmt);
    int bias = fmt_bias(fmt);
    int exp;
    logic [63:0] frac;
    fp_result_t r;
    r = '0;
    if (x.nan || (x.sign && !x.zero)) begin
      r.bits = canonical_nan(fmt);
      r.flags[FLAG_NV] = x.snan || !x.nan;
      return r;
    end
    if (x.zero) begin
      r.bits = pack(fmt, x.sign, 2 * bias + 1, 64'd0);
      r.flags[FLAG_DZ] = 1'b1;
      return r;
    end
    if (x.inf) begin
      r.bits = 64'd0;
      return r;
    end
    estimate_input(fmt, a, exp, frac);
    r.bits = pack(fmt, 1'b0, (3 * bias - 1 - exp) / 2,
                  64'(rsqrt7_entry(exp & 1, int'(frac >> (p - 7)))) << (p - 8));
    return r;
  endfunction

endpackage
