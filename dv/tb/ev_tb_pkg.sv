// Testbench constants, instruction encoders and the error log
package ev_tb_pkg;

  // Port widths as doc/interface.rst gives them
  localparam int XLEN = 64;
  localparam int VLEN = 512;
  localparam int VLENB = VLEN / 8;
  localparam int AXI_DATA_BYTES = 32;
  localparam int PADDR_BITS = 56;
  localparam int VPN_BITS = 27;
  localparam int PPN_BITS = 44;

  // Response kinds
  localparam logic [2:0] RESP_ACCEPT = 3'd0;
  localparam logic [2:0] RESP_VALUE = 3'd1;
  localparam logic [2:0] RESP_ILLEGAL = 3'd2;
  localparam logic [2:0] RESP_NOFAULT = 3'd3;
  localparam logic [2:0] RESP_FAULT = 3'd4;
  localparam logic [2:0] RESP_TRIM = 3'd5;

  // Exception causes
  localparam logic [3:0] CAUSE_ILLEGAL = 4'd2;
  localparam logic [3:0] CAUSE_LOAD_ACCESS = 4'd5;
  localparam logic [3:0] CAUSE_STORE_ACCESS = 4'd7;
  localparam logic [3:0] CAUSE_LOAD_PAGE = 4'd13;
  localparam logic [3:0] CAUSE_STORE_PAGE = 4'd15;

  // CSR numbers
  localparam logic [11:0] CSR_VSTART = 12'h008;
  localparam logic [11:0] CSR_VL = 12'hC20;
  localparam logic [11:0] CSR_VTYPE = 12'hC21;
  localparam logic [11:0] CSR_VLENB = 12'hC22;

  // Major opcodes
  localparam logic [6:0] OPC_OPV = 7'b1010111;
  localparam logic [6:0] OPC_LOADFP = 7'b0000111;
  localparam logic [6:0] OPC_STOREFP = 7'b0100111;
  localparam logic [6:0] OPC_SYSTEM = 7'b1110011;

  // OP-V funct3
  localparam logic [2:0] F3_OPFVV = 3'b001;
  localparam logic [2:0] F3_OPFVF = 3'b101;
  localparam logic [2:0] F3_OPCFG = 3'b111;

  // Rounding modes
  localparam logic [2:0] FRM_RNE = 3'd0;
  localparam logic [2:0] FRM_RTZ = 3'd1;
  localparam logic [2:0] FRM_RDN = 3'd2;
  localparam logic [2:0] FRM_RUP = 3'd3;
  localparam logic [2:0] FRM_RMM = 3'd4;

  // fflags bits
  localparam int FLAG_NX = 0;
  localparam int FLAG_UF = 1;
  localparam int FLAG_OF = 2;
  localparam int FLAG_DZ = 3;
  localparam int FLAG_NV_BIT = 4;

  // FP operations the unit executes: the multiply-add family, then add, subtract and multiply
  typedef enum int {
    OP_FMACC,
    OP_FNMACC,
    OP_FMSAC,
    OP_FNMSAC,
    OP_FMADD,
    OP_FNMADD,
    OP_FMSUB,
    OP_FNMSUB,
    OP_FWMACC,
    OP_FWNMACC,
    OP_FWMSAC,
    OP_FWNMSAC,
    OP_FADD,
    OP_FSUB,
    OP_FRSUB,
    OP_FMUL,
    OP_FWADD,
    OP_FWSUB,
    OP_FWADDW,
    OP_FWSUBW,
    OP_FWMUL
  } fma_op_e;

  localparam int NUM_FMA_OPS = 21;

  // Issue modes: wait for every response, back-to-back, or wait for memory answers only
  typedef enum int {
    MODE_STEP,
    MODE_B2B,
    MODE_MEMWAIT
  } issue_mode_e;

  typedef struct packed {
    logic [2:0]  kind;
    logic [63:0] value;
    logic [3:0]  cause;
    logic [8:0]  elem;
    logic [63:0] tval;
  } resp_t;

  // vtype fields
  function automatic logic [10:0] vtypei(int sew, int lmul_code, bit ta, bit ma);
    logic [2:0] vsew;
    case (sew)
      8: vsew = 3'd0;
      16: vsew = 3'd1;
      32: vsew = 3'd2;
      default: vsew = 3'd3;
    endcase
    return {3'b000, ma, ta, vsew, 3'(lmul_code)};
  endfunction

  // lmul_code 0..3 = m1..m8, 5..7 = mf8..mf2; returns LMUL in eighths
  function automatic int lmul_eighths(int lmul_code); /*verilator no_inline_task*/
    case (lmul_code & 7)
      0: return 8;
      1: return 16;
      2: return 32;
      3: return 64;
      5: return 1;
      6: return 2;
      7: return 4;
      default: return 0;
    endcase
  endfunction

  function automatic string lmul_name(int lmul_code); /*verilator no_inline_task*/
    case (lmul_code & 7)
      0: return "m1";
      1: return "m2";
      2: return "m4";
      3: return "m8";
      5: return "mf8";
      6: return "mf4";
      7: return "mf2";
      default: return "m?";
    endcase
  endfunction

  // Encoders
  function automatic logic [31:0] enc_vsetvli(int rd, int rs1, logic [10:0] vti); /*verilator no_inline_task*/
    return {1'b0, vti, 5'(rs1), F3_OPCFG, 5'(rd), OPC_OPV};
  endfunction

  function automatic logic [31:0] enc_vsetivli(int rd, int uimm, logic [10:0] vti); /*verilator no_inline_task*/
    return {2'b11, vti[9:0], 5'(uimm), F3_OPCFG, 5'(rd), OPC_OPV};
  endfunction

  function automatic logic [31:0] enc_vsetvl(int rd, int rs1, int rs2); /*verilator no_inline_task*/
    return {7'b1000000, 5'(rs2), 5'(rs1), F3_OPCFG, 5'(rd), OPC_OPV};
  endfunction

  // funct3: 1 csrrw, 2 csrrs, 3 csrrc, 5..7 immediate forms
  function automatic logic [31:0] enc_csr(int funct3, int rd, int rs1, logic [11:0] csr); /*verilator no_inline_task*/
    return {csr, 5'(rs1), 3'(funct3), 5'(rd), OPC_SYSTEM};
  endfunction

  function automatic logic [31:0] enc_csrr(int rd, logic [11:0] csr); /*verilator no_inline_task*/
    return enc_csr(2, rd, 0, csr);
  endfunction

  function automatic logic [31:0] enc_csrw(int rs1, logic [11:0] csr); /*verilator no_inline_task*/
    return enc_csr(1, 0, rs1, csr);
  endfunction

  function automatic logic [31:0] enc_csrwi(int uimm, logic [11:0] csr); /*verilator no_inline_task*/
    return enc_csr(5, 0, uimm, csr);
  endfunction

  function automatic logic [5:0] fma_funct6(fma_op_e op); /*verilator no_inline_task*/
    case (op)
      OP_FMACC: return 6'b101100;
      OP_FNMACC: return 6'b101101;
      OP_FMSAC: return 6'b101110;
      OP_FNMSAC: return 6'b101111;
      OP_FMADD: return 6'b101000;
      OP_FNMADD: return 6'b101001;
      OP_FMSUB: return 6'b101010;
      OP_FNMSUB: return 6'b101011;
      OP_FWMACC: return 6'b111100;
      OP_FWNMACC: return 6'b111101;
      OP_FWMSAC: return 6'b111110;
      OP_FWNMSAC: return 6'b111111;
      OP_FADD: return 6'b000000;
      OP_FSUB: return 6'b000010;
      OP_FRSUB: return 6'b100111;
      OP_FMUL: return 6'b100100;
      OP_FWADD: return 6'b110000;
      OP_FWSUB: return 6'b110010;
      OP_FWADDW: return 6'b110100;
      OP_FWSUBW: return 6'b110110;
      default: return 6'b111000;
    endcase
  endfunction

  function automatic string fma_name(fma_op_e op); /*verilator no_inline_task*/
    case (op)
      OP_FMACC: return "vfmacc";
      OP_FNMACC: return "vfnmacc";
      OP_FMSAC: return "vfmsac";
      OP_FNMSAC: return "vfnmsac";
      OP_FMADD: return "vfmadd";
      OP_FNMADD: return "vfnmadd";
      OP_FMSUB: return "vfmsub";
      OP_FNMSUB: return "vfnmsub";
      OP_FWMACC: return "vfwmacc";
      OP_FWNMACC: return "vfwnmacc";
      OP_FWMSAC: return "vfwmsac";
      OP_FWNMSAC: return "vfwnmsac";
      OP_FADD: return "vfadd";
      OP_FSUB: return "vfsub";
      OP_FRSUB: return "vfrsub";
      OP_FMUL: return "vfmul";
      OP_FWADD: return "vfwadd";
      OP_FWSUB: return "vfwsub";
      OP_FWADDW: return "vfwadd.w";
      OP_FWSUBW: return "vfwsub.w";
      default: return "vfwmul";
    endcase
  endfunction

  // 2*SEW destination
  function automatic bit fma_is_widening(fma_op_e op); /*verilator no_inline_task*/
    return op inside {[OP_FWMACC : OP_FWNMSAC], [OP_FWADD : OP_FWMUL]};
  endfunction

  // vs2 is a 2*SEW operand (.wv and .wf forms)
  function automatic bit fma_wide_vs2(fma_op_e op); /*verilator no_inline_task*/
    return op == OP_FWADDW || op == OP_FWSUBW;
  endfunction

  // vd is an addend (the multiply-add family)
  function automatic bit fma_reads_vd(fma_op_e op); /*verilator no_inline_task*/
    return op <= OP_FWNMSAC;
  endfunction

  // vfrsub has only the .vf form
  function automatic bit fma_has_vv(fma_op_e op); /*verilator no_inline_task*/
    return op != OP_FRSUB;
  endfunction

  // vm = 1 is unmasked
  function automatic logic [31:0] enc_fma_vv(fma_op_e op, int vd, int vs1, int vs2, bit vm); /*verilator no_inline_task*/
    return {fma_funct6(op), vm, 5'(vs2), 5'(vs1), F3_OPFVV, 5'(vd), OPC_OPV};
  endfunction

  function automatic logic [31:0] enc_fma_vf(fma_op_e op, int vd, int rs1, int vs2, bit vm); /*verilator no_inline_task*/
    return {fma_funct6(op), vm, 5'(vs2), 5'(rs1), F3_OPFVF, 5'(vd), OPC_OPV};
  endfunction

  function automatic logic [2:0] width_code(int eew); /*verilator no_inline_task*/
    case (eew)
      8: return 3'b000;
      16: return 3'b101;
      32: return 3'b110;
      default: return 3'b111;
    endcase
  endfunction

  function automatic logic [31:0] enc_mem(bit store, int nf, int mop, bit vm, int rs2_or_umop,
                                          int rs1, int eew, int vd); /*verilator no_inline_task*/
    return {3'(nf), 1'b0, 2'(mop), vm, 5'(rs2_or_umop), 5'(rs1), width_code(eew), 5'(vd),
            store ? OPC_STOREFP : OPC_LOADFP};
  endfunction

  function automatic logic [31:0] enc_vle(int eew, int vd, int rs1, bit vm); /*verilator no_inline_task*/
    return enc_mem(0, 0, 0, vm, 5'b00000, rs1, eew, vd);
  endfunction

  function automatic logic [31:0] enc_vse(int eew, int vs3, int rs1, bit vm); /*verilator no_inline_task*/
    return enc_mem(1, 0, 0, vm, 5'b00000, rs1, eew, vs3);
  endfunction

  function automatic logic [31:0] enc_vleff(int eew, int vd, int rs1, bit vm); /*verilator no_inline_task*/
    return enc_mem(0, 0, 0, vm, 5'b10000, rs1, eew, vd);
  endfunction

  function automatic logic [31:0] enc_vlse(int eew, int vd, int rs1, int rs2, bit vm); /*verilator no_inline_task*/
    return enc_mem(0, 0, 2, vm, rs2, rs1, eew, vd);
  endfunction

  function automatic logic [31:0] enc_vsse(int eew, int vs3, int rs1, int rs2, bit vm); /*verilator no_inline_task*/
    return enc_mem(1, 0, 2, vm, rs2, rs1, eew, vs3);
  endfunction

  function automatic logic [31:0] enc_vlm(int vd, int rs1); /*verilator no_inline_task*/
    return enc_mem(0, 0, 0, 1'b1, 5'b01011, rs1, 8, vd);
  endfunction

  function automatic logic [31:0] enc_vsm(int vs3, int rs1); /*verilator no_inline_task*/
    return enc_mem(1, 0, 0, 1'b1, 5'b01011, rs1, 8, vs3);
  endfunction

  // nreg 1, 2, 4 or 8
  function automatic logic [31:0] enc_vlr(int nreg, int eew, int vd, int rs1); /*verilator no_inline_task*/
    return enc_mem(0, nreg - 1, 0, 1'b1, 5'b01000, rs1, eew, vd);
  endfunction

  function automatic logic [31:0] enc_vsr(int nreg, int vs3, int rs1); /*verilator no_inline_task*/
    return enc_mem(1, nreg - 1, 0, 1'b1, 5'b01000, rs1, 8, vs3);
  endfunction

  // Error log shared by every checker
  int unsigned error_count = 0;
  string first_error = "";
  longint unsigned cycle = 0;
  bit verbose = 0;
  int error_lines = 20;

  function automatic void tb_error(string msg);
    if (error_count == 0) first_error = msg;
    error_count++;
    if (error_count <= error_lines) $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  function automatic void tb_info(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction

  // Deterministic random sources, seeded from +SEED. The program draws from its own stream and
  // every bus model from another, so a seed gives the same instructions whatever the design's
  // timing.
  typedef enum int {
    RNG_PROGRAM,
    RNG_AXI,
    RNG_MMU,
    RNG_CORE
  } rng_stream_e;

  localparam int RNG_STREAMS = 4;

  class ev_rng;
    static longint unsigned state[RNG_STREAMS];

    static function longint unsigned mix(longint unsigned value);
      value += 64'h9E37_79B9_7F4A_7C15;
      value = (value ^ (value >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      value = (value ^ (value >> 27)) * 64'h94D0_49BB_1331_11EB;
      return value ^ (value >> 31);
    endfunction

    static function void seed_stream(int stream, longint unsigned value);
      if (stream == RNG_PROGRAM)
        state[stream] = value * 64'h9E37_79B9_7F4A_7C15 + 64'h1234_5678_9ABC_DEF1;
      else state[stream] = mix(value ^ (64'(stream) * 64'hD1B5_4A32_D192_ED03));
      if (state[stream] == 0) state[stream] = 1;
    endfunction

    static function void seed(longint unsigned value);
      for (int s = 0; s < RNG_STREAMS; s++) seed_stream(s, value);
    endfunction

    static function longint unsigned next(int stream = RNG_PROGRAM);
      longint unsigned x = state[stream];
      x ^= x << 13;
      x ^= x >> 7;
      x ^= x << 17;
      state[stream] = x;
      return x;
    endfunction

    static function int range(int lo, int hi, int stream = RNG_PROGRAM);
      if (hi <= lo) return lo;
      return lo + int'(next(stream) % longint'(hi - lo + 1));
    endfunction

    static function bit pct(int percent, int stream = RNG_PROGRAM);
      return range(0, 99, stream) < percent;
    endfunction

    static function logic [63:0] fp(int sew);
      int ebits = (sew == 16) ? 5 : (sew == 32) ? 8 : 11;
      int mbits = sew - 1 - ebits;
      int emax = (1 << ebits) - 1;
      logic [63:0] sign = 64'(next() & 1);
      logic [63:0] frac = next() & ((64'd1 << mbits) - 1);
      logic [63:0] expo;
      int pick = range(0, 99);
      if (pick < 40) expo = 64'(range(emax / 2 - 4, emax / 2 + 4));
      else if (pick < 55) expo = 64'(range(1, emax - 1));
      else if (pick < 63) expo = 0;
      else if (pick < 70) expo = 64'(range(emax - 3, emax - 1));
      else if (pick < 74) begin
        expo = emax;
        frac = 0;
      end else if (pick < 78) begin
        expo = emax;
        frac = (64'd1 << (mbits - 1)) | (frac & 64'hF);
      end else if (pick < 81) begin
        expo = emax;
        frac = (frac & 64'hF) | 64'd1;
      end else if (pick < 85) begin
        expo = 0;
        frac = 0;
      end else if (pick < 93) begin
        // short mantissas make exact products and ties likely
        expo = 64'(range(emax / 2 - 2, emax / 2 + 2));
        frac = frac & ~((64'd1 << (mbits - 3)) - 1);
      end else begin
        expo = 64'(range(1, 3));
      end
      return (sign << (sew - 1)) | (expo << mbits) | frac;
    endfunction
  endclass

  function automatic void rng_seed(longint unsigned seed);
    ev_rng::seed(seed);
  endfunction

  // The bus models' streams alone, for timing variants of one program
  function automatic void rng_seed_bus(longint unsigned seed);
    for (int s = RNG_AXI; s < RNG_STREAMS; s++) ev_rng::seed_stream(s, seed);
  endfunction

  // Program stream
  function automatic longint unsigned rnd64();
    return ev_rng::next(RNG_PROGRAM);
  endfunction

  // Uniform in [lo, hi]
  function automatic int rnd_range(int lo, int hi);
    return ev_rng::range(lo, hi, RNG_PROGRAM);
  endfunction

  function automatic bit rnd_pct(int pct);
    return ev_rng::pct(pct, RNG_PROGRAM);
  endfunction

  // A bus model's own stream
  function automatic longint unsigned rnd64_of(rng_stream_e stream);
    return ev_rng::next(stream);
  endfunction

  function automatic int rnd_range_of(rng_stream_e stream, int lo, int hi);
    return ev_rng::range(lo, hi, stream);
  endfunction

  function automatic bit rnd_pct_of(rng_stream_e stream, int pct);
    return ev_rng::pct(pct, stream);
  endfunction

  // Running checksum of the program as the issue port accepted it
  function automatic longint unsigned checksum_add(longint unsigned sum, longint unsigned value);
    return ev_rng::mix(sum ^ value) + 64'h2545_F491_4F6C_DD1D;
  endfunction

  function automatic string kind_name(logic [2:0] kind); /*verilator no_inline_task*/
    case (kind)
      RESP_ACCEPT: return "ACCEPT";
      RESP_VALUE: return "VALUE";
      RESP_ILLEGAL: return "ILLEGAL";
      RESP_NOFAULT: return "NOFAULT";
      RESP_FAULT: return "FAULT";
      RESP_TRIM: return "TRIM";
      default: return "KIND?";
    endcase
  endfunction

  function automatic string resp_str(resp_t r); /*verilator no_inline_task*/
    case (r.kind)
      RESP_VALUE, RESP_TRIM: return $sformatf("%s value=0x%0h", kind_name(r.kind), r.value);
      RESP_FAULT:
      return $sformatf("FAULT cause=%0d elem=%0d tval=0x%0h", r.cause, r.elem, r.tval);
      RESP_ILLEGAL: return $sformatf("ILLEGAL cause=%0d tval=0x%0h", r.cause, r.tval);
      default: return kind_name(r.kind);
    endcase
  endfunction

  // Trace comments: "<name> <before> to <after>" in hex, and the flag rule of the trace replays
  function automatic int text_find(string line, string text); /*verilator no_inline_task*/
    for (int i = 0; i + text.len() <= line.len(); i++)
    if (line.substr(i, i + text.len() - 1) == text) return i;
    return -1;
  endfunction

  // Value of "<name> <before> to <after>" in the comment of a trace line, or -1 if it has none
  function automatic int trace_comment_value(string line, string name, bit want_after); /*verilator no_inline_task*/
    int hash = text_find(line, "#");
    int at;
    string rest;
    string words[3];
    int value;
    int start;
    int w = 0;
    if (hash < 0) return -1;
    rest = line.substr(hash, line.len() - 1);
    at = text_find(rest, {", ", name, " "});
    if (at < 0) return -1;
    start = at + name.len() + 3;
    for (int i = start; i <= rest.len() && w < 3; i++)
    if (i == rest.len() || rest[i] == " " || rest[i] == "," || rest[i] == "\n") begin
      if (i > start) words[w++] = rest.substr(start, i - 1);
      start = i + 1;
    end
    if (w < 3 || words[1] != "to") return -1;
    if ($sscanf(want_after ? words[2] : words[0], "%h", value) != 1) return -1;
    return value;
  endfunction

  // Flags an instruction raised against the trace's flags before and after it: a raised flag
  // must be set after, a flag that rises in the trace must be raised, and from clear flags the
  // two are equal
  function automatic bit flags_differ(logic [4:0] raised, logic [4:0] flags_before,
                                      logic [4:0] flags_after); /*verilator no_inline_task*/
    return (raised & ~flags_after) != 0 || (flags_after & ~flags_before & ~raised) != 0 ||
        (flags_before == 0 && flags_after != raised);
  endfunction

  // Weighted FP operand: cancellation partners, subnormals, overflow, NaN, ties
  function automatic logic [63:0] rnd_fp(int sew);
    return ev_rng::fp(sew);
  endfunction

endpackage
