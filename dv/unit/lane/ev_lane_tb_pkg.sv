// Floating-point helpers of the lane testbench. They are exact for the operand
// values the testbench uses (small integers and infinities) and only NV is raised.
package ev_lane_tb_pkg;
  import ev_pkg::*;

  typedef struct {
    bit  is_nan;
    bit  is_inf;
    bit  sign;
    real mag;
  } fpval_t;

  function automatic int unsigned fmt_width(fp_fmt_e fmt);
    case (fmt)
      FMT_FP16: return 16;
      FMT_FP32: return 32;
      default:  return 64;
    endcase
  endfunction

  function automatic int unsigned exp_bits(fp_fmt_e fmt);
    case (fmt)
      FMT_FP16: return 5;
      FMT_FP32: return 8;
      default:  return 11;
    endcase
  endfunction

  function automatic fp_fmt_e half_fmt(fp_fmt_e fmt);
    return (fmt == FMT_FP64) ? FMT_FP32 : FMT_FP16;
  endfunction

  function automatic fp_fmt_e sew_fmt(int unsigned sew_bytes);
    case (sew_bytes)
      2: return FMT_FP16;
      4: return FMT_FP32;
      default: return FMT_FP64;
    endcase
  endfunction

  function automatic real pow2(int n);
    real p;
    p = 1.0;
    for (int i = 0; i < n; i++) p = p * 2.0;
    for (int i = 0; i > n; i--) p = p / 2.0;
    return p;
  endfunction

  function automatic fpval_t decode(logic [63:0] bits, fp_fmt_e fmt);
    fpval_t v;
    int unsigned w;
    int unsigned eb;
    int unsigned mb;
    int bias;
    longint unsigned e;
    longint unsigned m;
    w = fmt_width(fmt);
    eb = exp_bits(fmt);
    mb = w - 1 - eb;
    bias = (1 << (eb - 1)) - 1;
    v.sign = bits[w-1];
    e = (bits >> mb) & ((64'd1 << eb) - 1);
    m = bits & ((64'd1 << mb) - 1);
    v.is_nan = (e == (64'd1 << eb) - 1) && (m != 0);
    v.is_inf = (e == (64'd1 << eb) - 1) && (m == 0);
    if (e == 0) v.mag = real'(m) * pow2(1 - bias - int'(mb));
    else v.mag = (1.0 + real'(m) / pow2(int'(mb))) * pow2(int'(e) - bias);
    return v;
  endfunction

  function automatic logic [63:0] encode(fpval_t v, fp_fmt_e fmt);
    int unsigned w;
    int unsigned eb;
    int unsigned mb;
    int bias;
    logic [63:0] bits;
    real mag;
    int e;
    w = fmt_width(fmt);
    eb = exp_bits(fmt);
    mb = w - 1 - eb;
    bias = (1 << (eb - 1)) - 1;
    mag = v.mag;
    e = 0;
    bits = 64'(v.sign) << (w - 1);
    if (v.is_nan) return (((64'd1 << (eb + 1)) - 1) << (mb - 1));
    if (v.is_inf || mag >= pow2(bias + 1)) return bits | (((64'd1 << eb) - 1) << mb);
    if (mag == 0.0) return bits;
    while (mag >= 2.0 && e < 2000) begin
      mag = mag / 2.0;
      e++;
    end
    while (mag < 1.0 && e > -2000) begin
      mag = mag * 2.0;
      e--;
    end
    if (e + bias <= 0) return bits;
    bits |= 64'(e + bias) << mb;
    bits |= 64'(longint'((mag - 1.0) * pow2(int'(mb)))) & ((64'd1 << mb) - 1);
    return bits;
  endfunction

  // (-1)^neg_prod * x * y + (-1)^neg_addend * z with one rounding; exact values only
  function automatic fpval_t fused(fpval_t x, fpval_t y, bit neg_prod, fpval_t z, bit neg_addend,
                                   bit mul_only, logic [2:0] rm, output bit nv);
    fpval_t p;
    fpval_t r;
    real sp;
    real sz;
    nv = 1'b0;
    r = '{is_nan: 1'b0, is_inf: 1'b0, sign: 1'b0, mag: 0.0};
    p.is_nan = x.is_nan | y.is_nan;
    p.sign = x.sign ^ y.sign ^ neg_prod;
    p.is_inf = x.is_inf | y.is_inf;
    p.mag = x.mag * y.mag;
    if ((x.is_inf && !y.is_inf && y.mag == 0.0) || (y.is_inf && !x.is_inf && x.mag == 0.0))
      nv = 1'b1;
    if (mul_only) begin
      r = p;
    end else begin
      z.sign ^= neg_addend;
      if (p.is_nan || z.is_nan) begin
        r.is_nan = 1'b1;
      end else if (p.is_inf && z.is_inf) begin
        if (p.sign != z.sign) nv = 1'b1;
        r = p;
      end else if (p.is_inf) begin
        r = p;
      end else if (z.is_inf) begin
        r = z;
      end else begin
        sp = p.sign ? -p.mag : p.mag;
        sz = z.sign ? -z.mag : z.mag;
        sp = sp + sz;
        r.sign = (sp < 0.0) || (sp == 0.0 && ((p.sign && z.sign) || (p.sign != z.sign && rm == RM_RDN)));
        r.mag = (sp < 0.0) ? -sp : sp;
      end
    end
    if (nv) r = '{is_nan: 1'b1, is_inf: 1'b0, sign: 1'b0, mag: 0.0};
    return r;
  endfunction

endpackage
