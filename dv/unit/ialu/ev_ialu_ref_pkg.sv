// Element-by-element reference of the ev_ialu operations on one lane word
package ev_ialu_ref_pkg;

  import ev_pkg::*;

  typedef logic signed [135:0] big_t;

  typedef struct {
    ialu_op_e     op;
    vsew_e        sew;
    logic         widen;
    logic         vs2_wide;
    logic         narrow;
    logic [1:0]   ext;
    logic         vm;
    logic [1:0]   vxrm;
    logic [63:0]  vs1;
    logic [127:0] vs2;
    logic [63:0]  vd;
    logic [7:0]   active;
    logic [7:0]   v0;
  } ialu_req_t;

  typedef struct {
    logic [63:0] result;
    logic [7:0]  mask;
    logic        vxsat;
    int          dest_w;
    int          slots;
    logic        mask_op;
  } ialu_rsp_t;

  function automatic int bits_of(vsew_e sew);
    return 8 << int'(sew);
  endfunction

  function automatic big_t field(logic [127:0] word, int lsb, int width, bit signed_value);
    logic [127:0] value;
    value = (word >> lsb) & ((128'd1 << width) - 1);
    if (signed_value && value[width-1]) return big_t'(value) - (big_t'(1) << width);
    return big_t'(value);
  endfunction

  function automatic big_t floor_shift(big_t value, int amount);
    return value >>> amount;
  endfunction

  // roundoff_unsigned and roundoff_signed: the rounding increment depends
  // only on the bits shifted out and the new lsb
  function automatic big_t roundoff(big_t value, int amount, logic [1:0] vxrm);
    logic increment;
    logic lsb;
    logic half;
    logic below;
    if (amount == 0) return value;
    lsb   = value[amount];
    half  = value[amount-1];
    below = (amount > 1) ? ((value & ((big_t'(1) << (amount - 1)) - 1)) != 0) : 1'b0;
    case (vxrm)
      2'd0: increment = half;
      2'd1: increment = half & (below | lsb);
      2'd2: increment = 1'b0;
      default: increment = ~lsb & (half | below);
    endcase
    return floor_shift(value, amount) + big_t'(increment);
  endfunction

  function automatic big_t clip_signed(big_t value, int width, ref logic sat);
    big_t high;
    big_t low;
    high = (big_t'(1) <<< (width - 1)) - 1;
    low  = -(big_t'(1) <<< (width - 1));
    if (value > high) begin
      sat = 1'b1;
      return high;
    end
    if (value < low) begin
      sat = 1'b1;
      return low;
    end
    return value;
  endfunction

  function automatic big_t clip_unsigned(big_t value, int width, ref logic sat);
    big_t high;
    high = (big_t'(1) <<< width) - 1;
    if (value > high) begin
      sat = 1'b1;
      return high;
    end
    if (value < 0) begin
      sat = 1'b1;
      return 0;
    end
    return value;
  endfunction

  function automatic big_t min_of(big_t a, big_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic big_t max_of(big_t a, big_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic ialu_rsp_t model(ialu_req_t req);
    ialu_rsp_t rsp;
    int sew;
    int dest_w;
    int src2_w;
    int slots;
    sew = bits_of(req.sew);
    dest_w = req.widen ? 2 * sew : sew;
    src2_w = (req.narrow || (req.widen && req.vs2_wide)) ? 2 * sew : sew;
    slots = 64 / dest_w;
    rsp.result = '0;
    rsp.mask = '0;
    rsp.vxsat = 1'b0;
    rsp.dest_w = dest_w;
    rsp.slots = slots;
    rsp.mask_op = req.op inside {IALU_MADC, IALU_MSBC, IALU_MSEQ, IALU_MSNE, IALU_MSLTU,
                                 IALU_MSLT, IALU_MSLEU, IALU_MSLE, IALU_MSGTU, IALU_MSGT};
    for (int k = 0; k < slots; k++) begin
      int vs1_lsb;
      int vs2_lsb;
      big_t x_u, x_s, y_u, y_s, d_u, d_s;
      big_t value;
      big_t shift;
      logic sat;
      logic bit_v0;
      logic bit_mask;
      vs1_lsb = k * dest_w;
      vs2_lsb = req.narrow ? k * 2 * sew : k * dest_w;
      x_u = field({64'd0, req.vs1}, vs1_lsb, sew, 1'b0);
      x_s = field({64'd0, req.vs1}, vs1_lsb, sew, 1'b1);
      y_u = field(req.vs2, vs2_lsb, src2_w, 1'b0);
      y_s = field(req.vs2, vs2_lsb, src2_w, 1'b1);
      d_u = field({64'd0, req.vd}, k * dest_w, dest_w, 1'b0);
      d_s = field({64'd0, req.vd}, k * dest_w, dest_w, 1'b1);
      bit_v0 = req.v0[k];
      sat = 1'b0;
      bit_mask = 1'b0;
      value = 0;
      shift = x_u & (sew - 1);
      case (req.op)
        IALU_ADD: value = y_u + x_u;
        IALU_SUB: value = y_u - x_u;
        IALU_RSUB: value = x_u - y_u;
        IALU_AND: value = y_u & x_u;
        IALU_OR: value = y_u | x_u;
        IALU_XOR: value = y_u ^ x_u;
        IALU_SLL: value = y_u << shift;
        IALU_SRL: value = y_u >> shift;
        IALU_SRA: value = y_s >>> shift;
        IALU_MINU: value = min_of(y_u, x_u);
        IALU_MIN: value = min_of(y_s, x_s);
        IALU_MAXU: value = max_of(y_u, x_u);
        IALU_MAX: value = max_of(y_s, x_s);
        IALU_MERGE: value = bit_v0 ? x_u : y_u;
        IALU_MV: value = x_u;
        IALU_ADC: value = y_u + x_u + big_t'(bit_v0);
        IALU_SBC: value = y_u - x_u - big_t'(bit_v0);
        IALU_MADC: bit_mask = ((y_u + x_u + big_t'(bit_v0 & ~req.vm)) >>> sew) != 0;
        IALU_MSBC: bit_mask = (y_u - x_u - big_t'(bit_v0 & ~req.vm)) < 0;
        IALU_MSEQ: bit_mask = y_u == x_u;
        IALU_MSNE: bit_mask = y_u != x_u;
        IALU_MSLTU: bit_mask = y_u < x_u;
        IALU_MSLT: bit_mask = y_s < x_s;
        IALU_MSLEU: bit_mask = y_u <= x_u;
        IALU_MSLE: bit_mask = y_s <= x_s;
        IALU_MSGTU: bit_mask = y_u > x_u;
        IALU_MSGT: bit_mask = y_s > x_s;
        IALU_ZEXT: value = field(req.vs2, vs2_lsb, sew >> req.ext, 1'b0);
        IALU_SEXT: value = field(req.vs2, vs2_lsb, sew >> req.ext, 1'b1);
        IALU_WADDU: value = y_u + x_u;
        IALU_WADD: value = y_s + x_s;
        IALU_WSUBU: value = y_u - x_u;
        IALU_WSUB: value = y_s - x_s;
        IALU_NSRL: value = y_u >> (x_u & (2 * sew - 1));
        IALU_NSRA: value = y_s >>> (x_u & (2 * sew - 1));
        IALU_MUL: value = y_s * x_s;
        IALU_MULH: value = (y_s * x_s) >>> sew;
        IALU_MULHU: value = (y_u * x_u) >>> sew;
        IALU_MULHSU: value = (y_s * x_u) >>> sew;
        IALU_WMUL: value = y_s * x_s;
        IALU_WMULU: value = y_u * x_u;
        IALU_WMULSU: value = y_s * x_u;
        IALU_MACC: value = x_s * y_s + d_s;
        IALU_NMSAC: value = -(x_s * y_s) + d_s;
        IALU_MADD: value = x_s * d_s + y_s;
        IALU_NMSUB: value = -(x_s * d_s) + y_s;
        IALU_WMACC: value = x_s * y_s + d_s;
        IALU_WMACCU: value = x_u * y_u + d_u;
        IALU_WMACCSU: value = x_s * y_u + d_s;
        IALU_WMACCUS: value = x_u * y_s + d_s;
        IALU_SADDU: value = clip_unsigned(y_u + x_u, sew, sat);
        IALU_SADD: value = clip_signed(y_s + x_s, sew, sat);
        IALU_SSUBU: value = clip_unsigned(y_u - x_u, sew, sat);
        IALU_SSUB: value = clip_signed(y_s - x_s, sew, sat);
        IALU_AADDU: value = roundoff(y_u + x_u, 1, req.vxrm);
        IALU_AADD: value = roundoff(y_s + x_s, 1, req.vxrm);
        IALU_ASUBU: value = roundoff(y_u - x_u, 1, req.vxrm);
        IALU_ASUB: value = roundoff(y_s - x_s, 1, req.vxrm);
        IALU_SMUL: value = clip_signed(roundoff(y_s * x_s, sew - 1, req.vxrm), sew, sat);
        IALU_SSRL: value = roundoff(y_u, int'(shift), req.vxrm);
        IALU_SSRA: value = roundoff(y_s, int'(shift), req.vxrm);
        IALU_NCLIPU: begin
          value = clip_unsigned(roundoff(y_u, int'(x_u & (2 * sew - 1)), req.vxrm), sew, sat);
        end
        IALU_NCLIP: begin
          value = clip_signed(roundoff(y_s, int'(x_u & (2 * sew - 1)), req.vxrm), sew, sat);
        end
        default: value = 0;
      endcase
      for (int b = 0; b < dest_w; b++) rsp.result[k*dest_w+b] = value[b];
      rsp.mask[k] = bit_mask;
      if (req.active[k]) rsp.vxsat = rsp.vxsat | sat;
    end
    return rsp;
  endfunction

endpackage
