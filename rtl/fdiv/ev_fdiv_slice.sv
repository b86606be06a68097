// One element slot of ev_fdiv: operand preparation, the radix-4 recurrence and
// the rounding of its result. The prepare step unpacks the operands, detects
// special operands and loads the recurrence, or loads the result directly when
// the divisor significand is one or the radicand a power of four. After the
// last step we normalize, denormalize with a sticky bit and round, one stage
// each. Integer divides run on the magnitudes and fix the signs at the end.
module ev_fdiv_slice
  import ev_pkg::*;
  import ev_fdiv_pkg::*;
#(
    parameter int unsigned WIDTH = 64
) (
    input  logic                    clk_i,
    input  logic                    prep_i,
    input  logic                    step_i,
    input  logic                    norm_i,
    input  logic                    shift_i,
    input  fdiv_op_e                op_i,
    input  vsew_e                   sew_i,
    input  logic     [         2:0] rm_i,
    input  logic     [   WIDTH-1:0] x_i,
    input  logic     [   WIDTH-1:0] y_i,
    output logic                    early_o,
    output logic     [   WIDTH-1:0] result_o,
    output logic     [FFLAGS_W-1:0] fflags_o
);

  localparam bit HAS_FP = WIDTH >= 16;
  localparam int unsigned PREC = WIDTH >= 64 ? 53 : WIDTH >= 32 ? 24 : 11;
  localparam int unsigned SHIFT_W = $clog2(WIDTH);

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
  logic [SHIFT_W-1:0] elem_shift;
  logic x_neg;
  logic y_neg;

  assign x_wide = 64'(x_i);
  assign y_wide = 64'(y_i);

  always_comb begin
    elem_mask  = '1;
    elem_shift = '0;
    x_neg      = x_wide[WIDTH-1];
    y_neg      = y_wide[WIDTH-1];
    case (sew_i)
      SEW_8: begin
        elem_mask  = WIDTH'(8'hff);
        elem_shift = SHIFT_W'(WIDTH - 8);
        x_neg      = x_wide[7];
        y_neg      = y_wide[7];
      end
      SEW_16: begin
        elem_mask  = WIDTH'(16'hffff);
        elem_shift = SHIFT_W'(WIDTH >= 16 ? WIDTH - 16 : 0);
        x_neg      = x_wide[15];
        y_neg      = y_wide[15];
      end
      SEW_32: begin
        elem_mask  = WIDTH'(32'hffff_ffff);
        elem_shift = SHIFT_W'(WIDTH >= 32 ? WIDTH - 32 : 0);
        x_neg      = x_wide[31];
        y_neg      = y_wide[31];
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

  // Recurrence load values of the FP operations
  logic fp_early;
  logic [WIDTH-1:0] fp_rem;
  logic [WIDTH-1:0] fp_stream;
  logic [WIDTH-1:0] fp_divisor;
  logic [WIDTH-1:0] fp_quot;

  // Recurrence
  logic iter_load;
  logic iter_step;
  logic [WIDTH-1:0] load_rem;
  logic [WIDTH-1:0] load_stream;
  logic [WIDTH-1:0] load_divisor;
  logic [WIDTH-1:0] load_quot;
  logic [WIDTH-1:0] quot;
  logic [WIDTH-1:0] rem;

  // A slice with a direct result holds it while the others step
  assign iter_load    = prep_i;
  assign iter_step    = step_i && !early_o;
  assign load_rem     = op_int ? '0 : fp_rem;
  assign load_stream  = op_int ? x_mag << elem_shift : fp_stream;
  assign load_divisor = op_int ? y_mag : fp_divisor;
  assign load_quot    = op_int ? '0 : fp_quot;

  ev_fdiv_iter #(
      .WIDTH(WIDTH)
  ) u_iter (
      .clk_i    (clk_i),
      .load_i   (iter_load),
      .step_i   (iter_step),
      .sqrt_i   (op_sqrt),
      .rem_i    (load_rem),
      .stream_i (load_stream),
      .divisor_i(load_divisor),
      .quot_i   (load_quot),
      .quot_o   (quot),
      .rem_o    (rem)
  );

  assign early_o = op_est || (!op_int && fp_early);

  // Integer result with the RISC-V answers for a zero divisor
  logic [WIDTH-1:0] quot_elem;
  logic [WIDTH-1:0] rem_elem;
  logic [WIDTH-1:0] int_result;

  assign quot_elem = quot & elem_mask;
  assign rem_elem  = rem & elem_mask;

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
        .WIDTH(WIDTH),
        .PREC (PREC)
    ) u_fp (
        .clk_i    (clk_i),
        .prep_i   (prep_i),
        .norm_i   (norm_i),
        .shift_i  (shift_i),
        .op_div_i (op_div),
        .op_sqrt_i(op_sqrt),
        .op_rec_i (op_i == FDIV_REC7),
        .sew_i    (sew_i),
        .rm_i     (rm_i),
        .x_i      (x_i),
        .y_i      (y_i),
        .quot_i   (quot),
        .rem_i    (rem),
        .early_o  (fp_early),
        .rem_o    (fp_rem),
        .stream_o (fp_stream),
        .divisor_o(fp_divisor),
        .quot_o   (fp_quot),
        .result_o (fp_result),
        .fflags_o (fp_fflags)
    );

  end else begin : g_no_fp

    logic unused_fp;

    assign unused_fp  = ^{shift_i, rm_i, op_div};
    assign fp_early   = 1'b1;
    assign fp_rem     = '0;
    assign fp_stream  = '0;
    assign fp_divisor = '0;
    assign fp_quot    = '0;
    assign fp_result  = '0;
    assign fp_fflags  = '0;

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
