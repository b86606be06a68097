// Assertions for ev_cvt: fixed latency, tags, known outputs and flag rules
module ev_cvt_chk
  import ev_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     in_valid_i,
    input cvt_op_e                  in_op_i,
    input logic    [LANE_BYTES-1:0] in_active_i,
    input logic    [     TAG_W-1:0] in_tag_i,
    input logic                     out_valid_o,
    input logic    [    LANE_W-1:0] out_result_o,
    input logic    [LANE_BYTES-1:0] out_mask_o,
    input logic    [  FFLAGS_W-1:0] out_fflags_o,
    input logic    [     TAG_W-1:0] out_tag_o
);

  localparam int unsigned LATENCY = 3;

  // Cycles out of reset. A property looks k cycles back only with reset_free[k]
  // set, so that it never reads the junk that flops hold before a reset. A
  // result is owed only for inputs whose flight saw no reset.
  logic [LATENCY:1] reset_free;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_free <= '0;
    end else begin
      reset_free <= {reset_free[LATENCY-1:1], 1'b1};
    end
  end

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##LATENCY out_valid_o);

  a_no_extra_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> reset_free[LATENCY] && $past(
      in_valid_i, LATENCY
  ));

  a_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reset_free[LATENCY] && out_valid_o |-> out_tag_o == $past(
      in_tag_i, LATENCY
  ));

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !$isunknown(
      {out_result_o, out_mask_o, out_fflags_o}
  ));

  // No operation of the unit divides
  a_no_dz :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !out_fflags_o[FLAG_DZ]);

  // Sign injection, classify, merge and move raise no flag, and only compares write mask bits
  a_quiet_ops :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reset_free[LATENCY] && out_valid_o && $past(
      in_op_i, LATENCY
  ) inside {CVT_SGNJ, CVT_SGNJN, CVT_SGNJX, CVT_CLASS, CVT_MERGE, CVT_MV} |-> out_fflags_o == '0);

  a_mask_only_compares :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reset_free[LATENCY] && out_valid_o && !($past(
      in_op_i, LATENCY
  ) inside {CVT_MFEQ, CVT_MFNE, CVT_MFLT, CVT_MFLE, CVT_MFGT, CVT_MFGE}) |-> out_mask_o == '0);

  // Invalid comes alone, without overflow, underflow or inexact
  a_invalid_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reset_free[LATENCY] && out_valid_o && out_fflags_o[FLAG_NV] && $past(
      in_op_i, LATENCY
  ) inside {CVT_XU_F, CVT_X_F, CVT_RTZ_XU_F, CVT_RTZ_X_F} && $onehot(
      $past(in_active_i, LATENCY)
  ) |-> out_fflags_o == FFLAGS_W'(1 << FLAG_NV));

endmodule

bind ev_cvt ev_cvt_chk #(
    .TAG_W($bits(tag_t))
) u_ev_cvt_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (in_valid_i),
    .in_op_i     (in_op_i),
    .in_active_i (in_active_i),
    .in_tag_i    (in_tag_i),
    .out_valid_o (out_valid_o),
    .out_result_o(out_result_o),
    .out_mask_o  (out_mask_o),
    .out_fflags_o(out_fflags_o),
    .out_tag_o   (out_tag_o)
);
