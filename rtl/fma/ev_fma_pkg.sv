// Formats, frame layout and stage records of the lane FMA
package ev_fma_pkg;

  import ev_pkg::*;

  // Formats and slices
  localparam int unsigned NUM_FMTS = 3;
  localparam int unsigned MAX_SLICES = 4;
  localparam int unsigned MAN_W = 53;
  localparam int unsigned PROD_LSB = 3;
  localparam int unsigned FRAME_W = 3 * MAN_W + 6;
  localparam int unsigned EXP_W = 14;
  localparam int unsigned AMT_W = 8;
  localparam int unsigned CNT_W = 8;
  localparam int unsigned BOOTH_ROWS = MAN_W / 2 + 1;
  localparam int unsigned BPACK_W = 2 * BOOTH_ROWS + 1;

  function automatic int unsigned fmt_prec(int unsigned f);
    return (f == 0) ? 11 : (f == 1) ? 24 : 53;
  endfunction

  function automatic int unsigned fmt_expw(int unsigned f);
    return (f == 0) ? 5 : (f == 1) ? 8 : 11;
  endfunction

  function automatic int unsigned fmt_slices(int unsigned f);
    return (f == 0) ? 4 : (f == 1) ? 2 : 1;
  endfunction

  function automatic int unsigned fmt_slot_w(int unsigned f);
    return (f == 0) ? 16 : (f == 1) ? 32 : 64;
  endfunction

  function automatic int fmt_bias(int unsigned f);
    return (1 << (fmt_expw(f) - 1)) - 1;
  endfunction

  function automatic int fmt_emin(int unsigned f);
    return 1 - fmt_bias(f);
  endfunction

  // Region of one slice inside the frame: sign bit on top, then the
  // unshifted addend, two guard columns, the product and three columns below
  function automatic int unsigned region_w(int unsigned f);
    return 3 * fmt_prec(f) + 6;
  endfunction

  function automatic int unsigned region_base(int unsigned f, int unsigned k);
    return k * region_w(f);
  endfunction

  function automatic int unsigned slice_rows(int unsigned f);
    return fmt_prec(f) / 2 + 1;
  endfunction

  // Slice that owns frame bit i, or MAX_SLICES outside every region
  function automatic int unsigned slice_of(int unsigned f, int unsigned i);
    for (int unsigned k = 0; k < fmt_slices(f); k++) begin
      if (i >= region_base(f, k) && i < region_base(f, k) + region_w(f)) return k;
    end
    return MAX_SLICES;
  endfunction

  function automatic logic [FRAME_W-1:0] region_lsb_mask(int unsigned f);
    logic [FRAME_W-1:0] mask;
    mask = '0;
    for (int unsigned k = 0; k < fmt_slices(f); k++) mask[region_base(f, k)] = 1'b1;
    return mask;
  endfunction

  function automatic logic [FRAME_W-1:0] region_msb_mask(int unsigned f);
    logic [FRAME_W-1:0] mask;
    mask = '0;
    for (int unsigned k = 0; k < fmt_slices(f); k++) begin
      mask[region_base(f, k)+region_w(f)-1] = 1'b1;
    end
    return mask;
  endfunction

  function automatic logic [FRAME_W-1:0] region_mask(int unsigned f);
    logic [FRAME_W-1:0] mask;
    mask = '0;
    for (int unsigned i = 0; i < FRAME_W; i++) mask[i] = (slice_of(f, i) != MAX_SLICES);
    return mask;
  endfunction

  // Product columns kept by the reduction tree, one above the product
  function automatic logic [FRAME_W-1:0] product_mask(int unsigned f);
    logic [FRAME_W-1:0] mask;
    mask = '0;
    for (int unsigned k = 0; k < fmt_slices(f); k++) begin
      for (int unsigned i = 0; i <= PROD_LSB + 2 * fmt_prec(f); i++) begin
        mask[region_base(f, k)+i] = 1'b1;
      end
    end
    return mask;
  endfunction

  // Sign-extension constant of the Booth rows, modulo the kept columns
  function automatic logic [FRAME_W-1:0] booth_constant(int unsigned f);
    logic        [FRAME_W-1:0] total;
    logic        [FRAME_W-1:0] slice;
    int unsigned               top;
    total = '0;
    top   = PROD_LSB + 2 * fmt_prec(f);
    for (int unsigned k = 0; k < fmt_slices(f); k++) begin
      slice = '0;
      for (int unsigned j = 0; j < slice_rows(f); j++) begin
        if (PROD_LSB + 2 * j + fmt_prec(f) + 2 <= top) begin
          slice = slice - (FRAME_W'(1) << (PROD_LSB + 2 * j + fmt_prec(f) + 2));
        end
      end
      slice = slice & ((FRAME_W'(1) << (top + 1)) - 1);
      total = total | (slice << region_base(f, k));
    end
    return total;
  endfunction

  // One operand after unpacking; exp is the unbiased exponent of bit p-1
  typedef struct packed {
    logic                    sign;
    logic                    zero;
    logic infinite;
    logic                    nan;
    logic                    snan;
    logic signed [EXP_W-1:0] exp;
    logic [MAN_W-1:0]        man;
  } fma_opnd_t;

  // Per-slice control that travels with the operation
  typedef struct packed {
    logic                    sign;
    logic                    sub;
    logic                    tiny;
    logic                    nan;
    logic infinite;
    logic                    inf_sign;
    logic                    nv;
    logic signed [EXP_W-1:0] room;
  } fma_slice_t;

endpackage
