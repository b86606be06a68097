// One element slot of ev_fdiv: operand preparation, the loads of its group in
// the shared recurrence and the rounding of its result. The prepare step
// unpacks the operands and detects special operands, and the load step places
// the significands, or a direct result when the divisor significand is one or
// the radicand a power of four. Integer divides run on the magnitudes with the
// divisor normalized to a leading one, and fix the signs at the end. After the
// resolve step we normalize, denormalize with a sticky bit and round, one
// stage each.
module ev_fdiv_slice
  import ev_pkg::*;
  import ev_fdiv_pkg::*;
#(
    parameter int unsigned WIDTH = 64
) (
    input  logic                    clk_i,
    input  logic                    prep_i,
    input  logic                    load_i,
    input  logic                    norm_i,
    input  logic                    shift_i,
    input  fdiv_op_e                op_i,
    input  vsew_e                   sew_i,
    input  logic     [         2:0] rm_i,
    input  logic     [   WIDTH-1:0] x_i,
    input  logic     [   WIDTH-1:0] y_i,
    output logic                    early_o,
    output logic     [   REC_W-1:0] rem_o,
    output logic     [   REC_W-1:0] divisor_o,
    output logic     [   REC_W-1:0] root_o,
    output logic     [   REC_W-1:0] root_minus_o,
    output logic     [   REC_W-1:0] stream_o,
    input  logic     [   REC_W-1:0] quot_i,
    input  logic     [   REC_W-1:0] rem_i,
    output logic     [   WIDTH-1:0] result_o,
    output logic     [FFLAGS_W-1:0] fflags_o
);

  localparam bit HAS_FP = WIDTH >= 16;
  localparam int unsigned PREC = WIDTH >= 64 ? 53 : WIDTH >= 32 ? 24 : 11;
  localparam int unsigned GROUP_W = WIDTH * CHUNK_W / 8;
  localparam int unsigned COUNT_W = $clog2(WIDTH + 1);

  // Operation
  logic op_div;
  logic op_sqrt;
  logic op_est;
  logic op_int;
  logic op_signed;
  logic op_rem;

  assign op_div = op_i inside {FDIV_DIV, FDIV_RDIV};
  assign op_sqrt = op_i == FDIV_SQRT;
  assign op_est = op_i inside {FDIV_REC7, FDIV_RSQRT7};
  assign op_int = op_i inside {FDIV_DIVU, FDIV_DIVS, FDIV_REMU, FDIV_REMS};
  assign op_signed = op_i inside {FDIV_DIVS, FDIV_REMS};
  assign op_rem = op_i inside {FDIV_REMU, FDIV_REMS};

  // Integer operands at the element width
  logic [63:0] x_wide;
  logic [63:0] y_wide;
  logic [WIDTH-1:0] elem_mask;
  logic x_neg;
  logic y_neg;

  assign x_wide = 64'(x_i);
  assign y_wide = 64'(y_i);

  always_comb begin
    elem_mask = '1;
    x_neg     = x_wide[WIDTH-1];
    y_neg     = y_wide[WIDTH-1];
    case (sew_i)
      SEW_8: begin
        elem_mask = WIDTH'(8'hff);
        x_neg     = x_wide[7];
        y_neg     = y_wide[7];
      end
      SEW_16: begin
        elem_mask = WIDTH'(16'hffff);
        x_neg     = x_wide[15];
        y_neg     = y_wide[15];
      end
      SEW_32: begin
        elem_mask = WIDTH'(32'hffff_ffff);
        x_neg     = x_wide[31];
        y_neg     = y_wide[31];
      end
      default: ;
    endcase
    x_neg = x_neg && op_signed;
    y_neg = y_neg && op_signed;
  end

  logic [WIDTH-1:0] x_mag;
  logic [WIDTH-1:0] y_mag;
  logic y_zero;

  assign x_mag  = (x_neg ? -x_i : x_i) & elem_mask;
  assign y_mag  = (y_neg ? -y_i : y_i) & elem_mask;
  assign y_zero = (y_i & elem_mask) == '0;

  // Magnitudes held for the load step
  logic [WIDTH-1:0] x_mag_q;
  logic [WIDTH-1:0] y_mag_q;

  always_ff @(posedge clk_i) begin
    if (prep_i) begin
      x_mag_q <= x_mag;
      y_mag_q <= y_mag;
    end
  end

  // Divisor normalization: the element is moved to the top of the slot, so
  // the leading zero count is the shift of both operands
  logic [WIDTH-1:0] y_top;
  logic [COUNT_W-1:0] lead_zeros;
  logic [COUNT_W-1:0] norm_shift_q;
  logic unused_y_all_zero;

  always_comb begin
    case (sew_i)
      SEW_8:   y_top = y_mag_q << (WIDTH - 8);
      SEW_16:  y_top = y_mag_q << (WIDTH >= 16 ? WIDTH - 16 : 0);
      SEW_32:  y_top = y_mag_q << (WIDTH >= 32 ? WIDTH - 32 : 0);
      default: y_top = y_mag_q;
    endcase
  end

  ev_lzc #(
      .WIDTH(WIDTH)
  ) u_lzc (
      .data_i (y_top),
      .count_o(lead_zeros),
      .zero_o (unused_y_all_zero)
  );

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      norm_shift_q <= lead_zeros;
    end
  end

  // Integer loads. With n bits and the normalized divisor d, the residual
  // starts at the top n - 2 bits of x << s and the other n + 2 bits stream
  // in two per step. The divisor has its leading one at g - 4 and its lowest
  // bit at g - 3 - n.
  logic [ 2*64-1:0] x_norm;
  logic [WIDTH-1:0] y_norm;
  logic [REC_W-1:0] int_rem;
  logic [REC_W-1:0] int_divisor;
  logic [REC_W-1:0] int_stream;

  assign x_norm = 128'(x_mag_q) << lead_zeros;
  assign y_norm = y_top << lead_zeros;

  always_comb begin
    case (sew_i)
      SEW_8: begin
        int_rem     = REC_W'(x_norm >> 10);
        int_divisor = REC_W'(y_norm >> (WIDTH - 8));
        int_stream  = REC_W'(x_norm[9:0]) << 1;
      end
      SEW_16: begin
        int_rem     = REC_W'(x_norm >> 18) << 3;
        int_divisor = REC_W'(y_norm >> (WIDTH >= 16 ? WIDTH - 16 : 0)) << 3;
        int_stream  = REC_W'(x_norm[17:0]) << 4;
      end
      SEW_32: begin
        int_rem     = REC_W'(x_norm >> 34) << 9;
        int_divisor = REC_W'(y_norm >> (WIDTH >= 32 ? WIDTH - 32 : 0)) << 9;
        int_stream  = REC_W'(x_norm[33:0]) << 10;
      end
      default: begin
        int_rem     = REC_W'(x_norm >> 66) << 21;
        int_divisor = REC_W'(y_norm) << 21;
        int_stream  = REC_W'(x_norm[65:0]) << 22;
      end
    endcase
  end

  // FP loads
  logic fp_early;
  logic [GROUP_W-1:0] fp_rem;
  logic [GROUP_W-1:0] fp_divisor;
  logic [GROUP_W-1:0] fp_root;
  logic [GROUP_W-1:0] fp_root_minus;

  assign early_o      = op_est || (!op_int && fp_early);
  assign rem_o        = op_int ? int_rem : REC_W'(fp_rem);
  assign divisor_o    = op_int ? int_divisor : REC_W'(fp_divisor);
  assign root_o       = op_int ? '0 : REC_W'(fp_root);
  assign root_minus_o = op_int ? '1 : REC_W'(fp_root_minus);
  assign stream_o     = op_int ? int_stream : '0;

  // Results out of the group: the quotient low, the root below the unit
  // weight, the remainder above the lowest live bit
  logic [WIDTH-1:0] quot_elem;
  logic [WIDTH-1:0] root_elem;
  logic [WIDTH-1:0] rem_elem;
  logic [REC_W-1:0] rem_live;

  always_comb begin
    case (sew_i)
      SEW_8: begin
        rem_live  = rem_i;
        root_elem = '0;
      end
      SEW_16: begin
        rem_live  = rem_i >> 3;
        root_elem = WIDTH'(quot_i[17:6]);
      end
      SEW_32: begin
        rem_live  = rem_i >> 9;
        root_elem = WIDTH'(quot_i[39:14]);
      end
      default: begin
        rem_live  = rem_i >> 21;
        root_elem = WIDTH'(quot_i[83:30]);
      end
    endcase
  end

  logic unused_quot_top;

  assign unused_quot_top = ^quot_i[REC_W-1:84];
  assign quot_elem = WIDTH'(quot_i) & elem_mask;
  assign rem_elem = WIDTH'(rem_live >> norm_shift_q) & elem_mask;

  // Integer result with the RISC-V answers for a zero divisor
  logic [WIDTH-1:0] int_result;

  always_comb begin
    if (op_rem) begin
      int_result = y_zero ? x_i : ((x_neg ? -rem_elem : rem_elem) & elem_mask);
    end else begin
      int_result = y_zero ? elem_mask : ((x_neg ^ y_neg ? -quot_elem : quot_elem) & elem_mask);
    end
  end

  // FP path
  logic [WIDTH-1:0] fp_result;
  logic [FFLAGS_W-1:0] fp_fflags;
  logic [WIDTH-1:0] int_result_q;

  if (HAS_FP) begin : g_fp

    ev_fdiv_fp #(
        .WIDTH  (WIDTH),
        .PREC   (PREC),
        .GROUP_W(GROUP_W)
    ) u_fp (
        .clk_i       (clk_i),
        .prep_i      (prep_i),
        .norm_i      (norm_i),
        .shift_i     (shift_i),
        .op_div_i    (op_div),
        .op_sqrt_i   (op_sqrt),
        .op_rec_i    (op_i == FDIV_REC7),
        .sew_i       (sew_i),
        .rm_i        (rm_i),
        .x_i         (x_i),
        .y_i         (y_i),
        .quot_i      (op_sqrt ? root_elem : WIDTH'(quot_i)),
        .rem_nz_i    (rem_i != '0),
        .early_o     (fp_early),
        .rem_o       (fp_rem),
        .divisor_o   (fp_divisor),
        .root_o      (fp_root),
        .root_minus_o(fp_root_minus),
        .result_o    (fp_result),
        .fflags_o    (fp_fflags)
    );

  end else begin : g_no_fp

    logic unused_fp;

    assign unused_fp     = ^{shift_i, rm_i, op_div, op_sqrt, root_elem};
    assign fp_early      = 1'b1;
    assign fp_rem        = '0;
    assign fp_divisor    = '0;
    assign fp_root       = '0;
    assign fp_root_minus = '0;
    assign fp_result     = '0;
    assign fp_fflags     = '0;

  end

  // Result of the rounding step
  always_ff @(posedge clk_i) begin
    if (norm_i) begin
      int_result_q <= int_result;
    end
  end

  assign result_o = op_int ? int_result_q : fp_result;
  assign fflags_o = op_int ? '0 : fp_fflags;

endmodule
