// ev_fdiv with the lane's tag, for synthesis of the unit alone
module ev_fdiv_syn
  import ev_pkg::*;
  import ev_fdiv_pkg::*;
  import ev_lane_pkg::unit_tag_t;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     in_valid_i,
    output logic                     in_ready_o,
    input  fdiv_op_e                 in_op_i,
    input  vsew_e                    in_sew_i,
    input  logic      [         2:0] in_rm_i,
    input  logic      [        63:0] in_vs1_i,
    input  logic      [        63:0] in_vs2_i,
    input  logic      [         7:0] in_active_i,
    input  unit_tag_t                in_tag_i,
    output logic                     out_valid_o,
    output logic                     out_soon_o,
    input  logic                     out_ready_i,
    output logic      [        63:0] out_result_o,
    output logic      [FFLAGS_W-1:0] out_fflags_o,
    output unit_tag_t                out_tag_o
);

  ev_fdiv #(
      .tag_t(unit_tag_t)
  ) u_fdiv (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (in_valid_i),
      .in_ready_o  (in_ready_o),
      .in_op_i     (in_op_i),
      .in_sew_i    (in_sew_i),
      .in_rm_i     (in_rm_i),
      .in_vs1_i    (in_vs1_i),
      .in_vs2_i    (in_vs2_i),
      .in_active_i (in_active_i),
      .in_tag_i    (in_tag_i),
      .out_valid_o (out_valid_o),
      .out_soon_o  (out_soon_o),
      .out_ready_i (out_ready_i),
      .out_result_o(out_result_o),
      .out_fflags_o(out_fflags_o),
      .out_tag_o   (out_tag_o)
  );

endmodule
