// Cross-lane step of the integer and FP min/max reductions. Starting from
// vs1[0], the result of every lane that had an active element is merged in
// lane order, one lane per cycle on a single word unit. These operations give
// the same result in any order, and a lane without an active element is
// skipped, so no neutral element is needed.
module ev_red_int
  import ev_pkg::*;
  import ev_red_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  red_op_e                             op_i,
    input  vsew_e                               esize_i,
    input  logic                                start_i,
    input  logic    [NUM_LANES-1:0][LANE_W-1:0] lane_word_i,
    input  logic    [NUM_LANES-1:0]             lane_present_i,
    input  logic    [   LANE_W-1:0]             scalar_i,
    output logic                                result_valid_o,
    output logic    [   LANE_W-1:0]             result_o,
    output logic    [ FFLAGS_W-1:0]             fflags_o
);

  localparam int unsigned LANE_IDX_W = $clog2(NUM_LANES);

  logic run_q;
  logic done_q;
  logic [LANE_IDX_W-1:0] lane_q;
  logic [LANE_W-1:0] acc_q;
  logic [LANE_W-1:0] merged;

  ev_red_alu u_alu (
      .op_i   (op_i),
      .esize_i(esize_i[1:0]),
      .a_i    (acc_q),
      .b_i    (lane_word_i[lane_q]),
      .y_o    (merged)
  );

  // Lane walk
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      run_q  <= 1'b0;
      done_q <= 1'b0;
      lane_q <= '0;
      acc_q  <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        run_q  <= 1'b1;
        lane_q <= '0;
        acc_q  <= scalar_i;
      end else if (run_q) begin
        if (lane_present_i[lane_q]) acc_q <= merged;
        lane_q <= lane_q + LANE_IDX_W'(1);
        if (lane_q == LANE_IDX_W'(NUM_LANES - 1)) begin
          run_q  <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  // NV of the FP forms: a signaling NaN among the lane results or in vs1[0]
  logic fp_minmax;
  logic any_present;
  logic snan;

  assign fp_minmax   = op_i == RED_FMAX || op_i == RED_FMIN;
  assign any_present = lane_present_i != '0;

  always_comb begin
    snan = is_snan(scalar_i[LANE_W-2:0], esize_i);
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane_present_i[l] && is_snan(lane_word_i[l][LANE_W-2:0], esize_i)) snan = 1'b1;
    end
  end

  // With no active element acc_q still holds vs1[0] as it was read, a NaN included
  assign result_valid_o = done_q;
  assign result_o = acc_q;

  always_comb begin
    fflags_o = '0;
    fflags_o[FLAG_NV] = fp_minmax && any_present && snan;
  end

endmodule
