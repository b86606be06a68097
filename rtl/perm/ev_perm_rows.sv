// Destination-row pipeline of slides, gathers, whole-register moves, vid,
// viota and the scalar-to-element moves, in two stages. The plan stage works
// out where every element of one destination row comes from, and the pass
// stage moves the elements from the buffered source rows into the output row.
module ev_perm_rows
  import ev_pkg::*;
  import ev_perm_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 start_i,
    input  perm_op_e                             op_i,
    input  vsew_e                                sew_i,
    input  logic     [STEP_CNT_W-1:0]            rows_i,
    input  logic     [    EIDX_W-1:0]            vlmax_i,
    input  logic                                 vm_i,
    input  logic     [      VL_W-1:0]            vl_i,
    input  logic     [  VSTART_W-1:0]            vstart_i,
    input  logic     [      XLEN-1:0]            scalar_i,
    input  logic     [  BUF_ROWS-1:0][ROW_W-1:0] data_buf_i,
    input  logic     [  BUF_ROWS-1:0][ROW_W-1:0] index_buf_i,
    input  logic     [ MASK_BITS-1:0]            v0_buf_i,
    output logic                                 out_valid_o,
    input  logic                                 out_ready_i,
    output logic     [    STEP_W-1:0]            out_row_o,
    output logic     [     ROW_W-1:0]            out_data_o,
    output logic     [ ROW_BYTES-1:0]            out_be_o,
    output logic                                 done_o
);

  logic plan_valid;
  logic plan_take;
  logic [STEP_W-1:0] plan_row;
  plan_row_t plan;
  logic [ROW_ELEMS-1:0] plan_act;
  logic plan_idle;
  logic pass_idle;

  ev_perm_rows_plan u_plan (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_i),
      .op_i        (op_i),
      .sew_i       (sew_i),
      .rows_i      (rows_i),
      .vlmax_i     (vlmax_i),
      .vm_i        (vm_i),
      .vl_i        (vl_i),
      .vstart_i    (vstart_i),
      .scalar_i    (scalar_i),
      .index_buf_i (index_buf_i),
      .v0_buf_i    (v0_buf_i),
      .plan_valid_o(plan_valid),
      .plan_take_i (plan_take),
      .plan_row_o  (plan_row),
      .plan_o      (plan),
      .plan_act_o  (plan_act),
      .idle_o      (plan_idle)
  );

  ev_perm_rows_pass u_pass (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sew_i       (sew_i),
      .scalar_i    (scalar_i),
      .data_buf_i  (data_buf_i),
      .plan_valid_i(plan_valid),
      .plan_take_o (plan_take),
      .plan_row_i  (plan_row),
      .plan_i      (plan),
      .plan_act_i  (plan_act),
      .out_valid_o (out_valid_o),
      .out_ready_i (out_ready_i),
      .out_row_o   (out_row_o),
      .out_data_o  (out_data_o),
      .out_be_o    (out_be_o),
      .idle_o      (pass_idle)
  );

  assign done_o = plan_idle && pass_idle;

endmodule
