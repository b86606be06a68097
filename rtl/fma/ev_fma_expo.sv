// Exponent compare and special operands of every slice. It gives the addend
// alignment, the headroom of the normalization shift above the minimum
// exponent (room), the signs and the special result of each slice.
module ev_fma_expo
  import ev_pkg::*;
  import ev_fma_pkg::*;
(
    input  fp_fmt_e                                fmt_i,
    input  fma_opnd_t  [MAX_SLICES-1:0]            a_i,
    input  fma_opnd_t  [MAX_SLICES-1:0]            b_i,
    input  fma_opnd_t  [MAX_SLICES-1:0]            c_i,
    input  logic                                   mul_only_i,
    input  logic                                   neg_prod_i,
    input  logic                                   neg_addend_i,
    output logic       [MAX_SLICES-1:0][AMT_W-1:0] shift_o,
    output fma_slice_t [MAX_SLICES-1:0]            slice_o
);

  for (genvar k = 0; k < MAX_SLICES; k++) begin : g_slice
    logic signed [EXP_W-1:0] distance;
    logic signed [EXP_W-1:0] prec;
    logic signed [EXP_W-1:0] emin;
    logic signed [EXP_W-1:0] prod_room;
    logic signed [EXP_W-1:0] addend_room;
    logic signed [EXP_W-1:0] max_shift;
    logic signed [EXP_W-1:0] room;
    logic                    prod_zero;
    logic                    addend_zero;
    logic                    prod_sign;
    logic                    addend_sign;
    logic                    inf_times_zero;
    logic                    prod_inf;
    logic                    addend_inf;
    logic                    any_nan;
    logic                    any_snan;
    logic                    inf_diff;

    // Format constants
    always_comb begin
      prec = EXP_W'(fmt_prec(2));
      emin = EXP_W'(fmt_emin(2));
      for (int unsigned f = 0; f < NUM_FMTS; f++) begin
        if (fmt_i == fp_fmt_e'(f)) begin
          prec = EXP_W'(fmt_prec(f));
          emin = EXP_W'(fmt_emin(f));
        end
      end
    end

    // Alignment distance and the headroom of both candidate frames, in
    // parallel; the frame follows the product unless the addend dominates
    assign prod_zero   = a_i[k].zero | b_i[k].zero;
    assign addend_zero = c_i[k].zero | mul_only_i;
    assign distance    = a_i[k].exp + b_i[k].exp - c_i[k].exp + prec + 3;
    assign prod_room   = a_i[k].exp + b_i[k].exp + prec + 4 - emin;
    assign addend_room = c_i[k].exp + 1 - emin;
    assign max_shift   = 3 * prec + 4;

    always_comb begin
      if (prod_zero) begin
        shift_o[k] = '0;
        room       = addend_room;
      end else if (addend_zero) begin
        shift_o[k] = AMT_W'(max_shift);
        room       = prod_room;
      end else if (distance <= 0) begin
        shift_o[k] = '0;
        room       = addend_room;
      end else begin
        shift_o[k] = (distance > max_shift) ? AMT_W'(max_shift) : AMT_W'(distance);
        room       = prod_room;
      end
    end

    // Signs and special operands
    assign prod_sign = a_i[k].sign ^ b_i[k].sign ^ neg_prod_i;
    assign addend_sign = c_i[k].sign ^ neg_addend_i;
    assign inf_times_zero = (a_i[k].infinite & b_i[k].zero) | (a_i[k].zero & b_i[k].infinite);
    assign prod_inf       = (a_i[k].infinite | b_i[k].infinite) & ~a_i[k].nan & ~b_i[k].nan & ~inf_times_zero;
    assign addend_inf = c_i[k].infinite & ~mul_only_i;
    assign any_nan = a_i[k].nan | b_i[k].nan | (c_i[k].nan & ~mul_only_i);
    assign any_snan = a_i[k].snan | b_i[k].snan | (c_i[k].snan & ~mul_only_i);
    assign inf_diff = prod_inf & addend_inf & (prod_sign ^ addend_sign);

    always_comb begin
      slice_o[k].sign     = prod_sign;
      slice_o[k].sub      = ~mul_only_i & (prod_sign ^ addend_sign);
      slice_o[k].room     = room;
      slice_o[k].tiny     = ~prod_zero & room[EXP_W-1];
      slice_o[k].nan      = any_nan | inf_times_zero | inf_diff;
      slice_o[k].infinite = prod_inf | addend_inf;
      slice_o[k].inf_sign = prod_inf ? prod_sign : addend_sign;
      slice_o[k].nv       = any_snan | inf_times_zero | inf_diff;
    end
  end

endmodule
