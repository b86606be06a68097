// Lane divide unit: FP divide and square root, the 7-bit estimates and integer
// divide and remainder, one 64-bit word at a time. Every element slot has its
// own preparation and rounding, and all of them share one radix-4 recurrence
// that is cut into one group per element at the SEW boundaries. The step count
// follows the operation and format, and a word whose active slots all have
// special operands or exact results skips the recurrence.
module ev_fdiv
  import ev_pkg::*;
  import ev_fdiv_pkg::*;
#(
    parameter type tag_t = logic
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    in_valid_i,
    output logic                    in_ready_o,
    input  fdiv_op_e                in_op_i,
    input  vsew_e                   in_sew_i,
    input  logic     [         2:0] in_rm_i,
    input  logic     [        63:0] in_vs1_i,
    input  logic     [        63:0] in_vs2_i,
    input  logic     [         7:0] in_active_i,
    input  tag_t                    in_tag_i,
    output logic                    out_valid_o,
    output logic                    out_soon_o,
    input  logic                    out_ready_i,
    output logic     [        63:0] out_result_o,
    output logic     [FFLAGS_W-1:0] out_fflags_o,
    output tag_t                    out_tag_o
);

  localparam int unsigned SLOTS = 8;
  localparam int unsigned COUNT_W = 6;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_PREP,
    ST_LOAD,
    ST_ITER,
    ST_RESOLVE,
    ST_NORM,
    ST_SHIFT,
    ST_ROUND,
    ST_DONE
  } state_e;

  state_e state_q;
  state_e state_d;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;

  // Operation held for the whole word
  fdiv_op_e op_q;
  vsew_e sew_q;
  logic [2:0] rm_q;
  logic [63:0] vs1_q;
  logic [63:0] vs2_q;
  logic [SLOTS-1:0] active_q;
  tag_t tag_q;
  logic accept;

  assign in_ready_o = rst_ni && state_q == ST_IDLE;
  assign accept = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      op_q     <= in_op_i;
      sew_q    <= in_sew_i;
      rm_q     <= in_rm_i;
      vs1_q    <= in_vs1_i;
      vs2_q    <= in_vs2_i;
      active_q <= in_active_i;
      tag_q    <= in_tag_i;
    end
  end

  // Element operands, the dividend in x
  logic [63:0] x_word;
  logic [63:0] y_word;
  logic [SLOTS-1:0][63:0] x_elem;
  logic [SLOTS-1:0][63:0] y_elem;
  logic [SLOTS-1:0] slot_used;

  assign x_word = op_q == FDIV_RDIV ? vs1_q : vs2_q;
  assign y_word = op_q == FDIV_RDIV ? vs2_q : vs1_q;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      case (sew_q)
        SEW_8: begin
          x_elem[k] = 64'(x_word[k*8+:8]);
          y_elem[k] = 64'(y_word[k*8+:8]);
        end
        SEW_16: begin
          x_elem[k] = 64'(x_word[(k%4)*16+:16]);
          y_elem[k] = 64'(y_word[(k%4)*16+:16]);
        end
        SEW_32: begin
          x_elem[k] = 64'(x_word[(k%2)*32+:32]);
          y_elem[k] = 64'(y_word[(k%2)*32+:32]);
        end
        default: begin
          x_elem[k] = x_word;
          y_elem[k] = y_word;
        end
      endcase
    end
  end

  always_comb begin
    case (sew_q)
      SEW_8:   slot_used = 8'hff;
      SEW_16:  slot_used = 8'h0f;
      SEW_32:  slot_used = 8'h03;
      default: slot_used = 8'h01;
    endcase
  end

  // Slices
  logic prep;
  logic load;
  logic step;
  logic resolve;
  logic norm;
  logic shift;
  logic [SLOTS-1:0] early;
  logic [SLOTS-1:0][63:0] slice_result;
  logic [SLOTS-1:0][FFLAGS_W-1:0] slice_fflags;
  logic [SLOTS-1:0][REC_W-1:0] slot_rem;
  logic [SLOTS-1:0][REC_W-1:0] slot_divisor;
  logic [SLOTS-1:0][REC_W-1:0] slot_root;
  logic [SLOTS-1:0][REC_W-1:0] slot_root_minus;
  logic [SLOTS-1:0][REC_W-1:0] slot_stream;
  logic [SLOTS-1:0][REC_W-1:0] slot_quot;
  logic [SLOTS-1:0][REC_W-1:0] slot_rem_out;

  assign prep    = state_q == ST_PREP;
  assign load    = state_q inside {ST_PREP, ST_LOAD};
  assign step    = state_q == ST_ITER;
  assign resolve = state_q == ST_RESOLVE;
  assign norm    = state_q == ST_NORM;
  assign shift   = state_q == ST_SHIFT;

  for (genvar k = 0; k < SLOTS; k++) begin : g_slice
    localparam int unsigned W = k == 0 ? 64 : k == 1 ? 32 : k < 4 ? 16 : 8;

    logic [W-1:0] result;

    ev_fdiv_slice #(
        .WIDTH(W)
    ) u_slice (
        .clk_i       (clk_i),
        .prep_i      (prep),
        .load_i      (load),
        .norm_i      (norm),
        .shift_i     (shift),
        .op_i        (op_q),
        .sew_i       (sew_q),
        .rm_i        (rm_q),
        .x_i         (x_elem[k][W-1:0]),
        .y_i         (y_elem[k][W-1:0]),
        .early_o     (early[k]),
        .rem_o       (slot_rem[k]),
        .divisor_o   (slot_divisor[k]),
        .root_o      (slot_root[k]),
        .root_minus_o(slot_root_minus[k]),
        .stream_o    (slot_stream[k]),
        .quot_i      (slot_quot[k]),
        .rem_i       (slot_rem_out[k]),
        .result_o    (result),
        .fflags_o    (slice_fflags[k])
    );

    assign slice_result[k] = 64'(result);
  end

  // Slot groups in the shared recurrence, slot k at chunk k times the group
  // size, so slots 4 to 7 only take part at SEW 8
  logic [ REC_W-1:0] rec_rem;
  logic [ REC_W-1:0] rec_divisor;
  logic [ REC_W-1:0] rec_root;
  logic [ REC_W-1:0] rec_root_minus;
  logic [ REC_W-1:0] rec_stream;
  logic [ REC_W-1:0] rec_quot;
  logic [ REC_W-1:0] rec_rem_out;
  logic [CHUNKS-1:0] hold;

  always_comb begin
    rec_rem        = '0;
    rec_divisor    = '0;
    rec_root       = '0;
    rec_root_minus = '0;
    rec_stream     = '0;
    hold           = '0;
    slot_quot      = '0;
    slot_rem_out   = '0;
    case (sew_q)
      SEW_8: begin
        for (int k = 0; k < 8; k++) begin
          rec_rem[k*CHUNK_W+:CHUNK_W]        = slot_rem[k][CHUNK_W-1:0];
          rec_divisor[k*CHUNK_W+:CHUNK_W]    = slot_divisor[k][CHUNK_W-1:0];
          rec_root[k*CHUNK_W+:CHUNK_W]       = slot_root[k][CHUNK_W-1:0];
          rec_root_minus[k*CHUNK_W+:CHUNK_W] = slot_root_minus[k][CHUNK_W-1:0];
          rec_stream[k*CHUNK_W+:CHUNK_W]     = slot_stream[k][CHUNK_W-1:0];
          hold[k]                            = early[k];
          slot_quot[k]                       = REC_W'(rec_quot[k*CHUNK_W+:CHUNK_W]);
          slot_rem_out[k]                    = REC_W'(rec_rem_out[k*CHUNK_W+:CHUNK_W]);
        end
      end
      SEW_16: begin
        for (int k = 0; k < 4; k++) begin
          rec_rem[k*2*CHUNK_W+:2*CHUNK_W]        = slot_rem[k][2*CHUNK_W-1:0];
          rec_divisor[k*2*CHUNK_W+:2*CHUNK_W]    = slot_divisor[k][2*CHUNK_W-1:0];
          rec_root[k*2*CHUNK_W+:2*CHUNK_W]       = slot_root[k][2*CHUNK_W-1:0];
          rec_root_minus[k*2*CHUNK_W+:2*CHUNK_W] = slot_root_minus[k][2*CHUNK_W-1:0];
          rec_stream[k*2*CHUNK_W+:2*CHUNK_W]     = slot_stream[k][2*CHUNK_W-1:0];
          hold[k*2+:2]                           = {2{early[k]}};
          slot_quot[k]                           = REC_W'(rec_quot[k*2*CHUNK_W+:2*CHUNK_W]);
          slot_rem_out[k]                        = REC_W'(rec_rem_out[k*2*CHUNK_W+:2*CHUNK_W]);
        end
      end
      SEW_32: begin
        for (int k = 0; k < 2; k++) begin
          rec_rem[k*4*CHUNK_W+:4*CHUNK_W]        = slot_rem[k][4*CHUNK_W-1:0];
          rec_divisor[k*4*CHUNK_W+:4*CHUNK_W]    = slot_divisor[k][4*CHUNK_W-1:0];
          rec_root[k*4*CHUNK_W+:4*CHUNK_W]       = slot_root[k][4*CHUNK_W-1:0];
          rec_root_minus[k*4*CHUNK_W+:4*CHUNK_W] = slot_root_minus[k][4*CHUNK_W-1:0];
          rec_stream[k*4*CHUNK_W+:4*CHUNK_W]     = slot_stream[k][4*CHUNK_W-1:0];
          hold[k*4+:4]                           = {4{early[k]}};
          slot_quot[k]                           = REC_W'(rec_quot[k*4*CHUNK_W+:4*CHUNK_W]);
          slot_rem_out[k]                        = REC_W'(rec_rem_out[k*4*CHUNK_W+:4*CHUNK_W]);
        end
      end
      default: begin
        rec_rem         = slot_rem[0];
        rec_divisor     = slot_divisor[0];
        rec_root        = slot_root[0];
        rec_root_minus  = slot_root_minus[0];
        rec_stream      = slot_stream[0];
        hold            = {CHUNKS{early[0]}};
        slot_quot[0]    = rec_quot;
        slot_rem_out[0] = rec_rem_out;
      end
    endcase
  end

  ev_fdiv_iter u_iter (
      .clk_i       (clk_i),
      .load_i      (load),
      .step_i      (step),
      .resolve_i   (resolve),
      .sew_i       (sew_q),
      .sqrt_i      (op_q == FDIV_SQRT),
      .hold_i      (hold),
      .rem_i       (rec_rem),
      .divisor_i   (rec_divisor),
      .root_i      (rec_root),
      .root_minus_i(rec_root_minus),
      .stream_i    (rec_stream),
      .quot_o      (rec_quot),
      .rem_o       (rec_rem_out)
  );

  // Step count
  logic op_int;
  logic [SLOTS-1:0] live;
  logic [COUNT_W-1:0] steps;

  assign live   = active_q & slot_used;
  assign op_int = op_q inside {FDIV_DIVU, FDIV_DIVS, FDIV_REMU, FDIV_REMS};

  always_comb begin
    case (op_q)
      FDIV_DIV, FDIV_RDIV: steps = COUNT_W'(div_steps(sew_q));
      FDIV_SQRT: steps = COUNT_W'(sqrt_steps(sew_q));
      FDIV_REC7, FDIV_RSQRT7: steps = '0;
      default: steps = COUNT_W'(int_steps(sew_q));
    endcase
    if ((early | ~live) == '1) begin
      steps = '0;
    end
  end

  // Sequence
  always_comb begin
    state_d = state_q;
    count_d = count_q;
    case (state_q)
      ST_IDLE: begin
        if (accept) begin
          state_d = ST_PREP;
        end
      end
      // The FP loads are ready in the prepare step. The integer loads need
      // the registered magnitudes and take one more step.
      ST_PREP: begin
        count_d = steps;
        if (steps == '0) begin
          state_d = ST_NORM;
        end else if (op_int) begin
          state_d = ST_LOAD;
        end else begin
          state_d = ST_ITER;
        end
      end
      ST_LOAD: state_d = ST_ITER;
      ST_ITER: begin
        count_d = count_q - COUNT_W'(1);
        if (count_q == COUNT_W'(1)) begin
          state_d = ST_RESOLVE;
        end
      end
      ST_RESOLVE: state_d = ST_NORM;
      ST_NORM: state_d = ST_SHIFT;
      ST_SHIFT: state_d = ST_ROUND;
      ST_ROUND: state_d = ST_DONE;
      ST_DONE: begin
        if (out_ready_i) begin
          state_d = ST_IDLE;
        end
      end
      default: state_d = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      count_q <= '0;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
    end
  end

  // Result word and flags of the active slots
  logic [63:0] word;
  logic [FFLAGS_W-1:0] fflags;
  logic [63:0] result_q;
  logic [FFLAGS_W-1:0] fflags_q;

  always_comb begin
    word   = '0;
    fflags = '0;
    for (int k = 0; k < SLOTS; k++) begin
      case (sew_q)
        SEW_8:   word[k*8+:8] = slice_result[k][7:0];
        SEW_16:  if (k < 4) word[k*16+:16] = slice_result[k][15:0];
        SEW_32:  if (k < 2) word[k*32+:32] = slice_result[k][31:0];
        default: if (k == 0) word = slice_result[0];
      endcase
      if (live[k]) begin
        fflags = fflags | slice_fflags[k];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ST_ROUND) begin
      result_q <= word;
      fflags_q <= fflags;
    end
  end

  // The rounding step always leads to the result in the next cycle. Its flag has a
  // flop of its own, because it leaves the lane and the state flops drive the datapath.
  logic soon_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      soon_q <= 1'b0;
    end else begin
      soon_q <= state_d == ST_ROUND;
    end
  end

  assign out_valid_o  = state_q == ST_DONE;
  assign out_soon_o   = soon_q;
  assign out_result_o = result_q;
  assign out_fflags_o = fflags_q;
  assign out_tag_o    = tag_q;

endmodule
