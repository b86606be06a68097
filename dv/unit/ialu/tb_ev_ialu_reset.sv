// ev_ialu short reset from random state with the bound checker live
module tb_ev_ialu_reset;
  import ev_pkg::*;
  import ev_ialu_pkg::*;

  typedef logic [7:0] tag_t;

  logic clk;
  logic rst_n;
  logic in_valid;
  ialu_op_e in_op;
  logic [2:0] in_sew;
  logic in_widen;
  logic in_vs2_wide;
  logic in_narrow;
  logic [1:0] in_ext;
  logic in_vm;
  logic [1:0] in_vxrm;
  logic [LANE_W-1:0] in_vs1;
  logic [WIDE_W-1:0] in_vs2;
  logic [LANE_W-1:0] in_vd;
  logic [7:0] in_active;
  logic [7:0] in_v0;
  tag_t in_tag;
  logic out_valid;
  logic [LANE_W-1:0] out_result;
  logic [7:0] out_mask;
  logic out_vxsat;
  tag_t out_tag;

  ev_ialu #(
      .tag_t(tag_t)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .in_valid_i   (in_valid),
      .in_op_i      (in_op),
      .in_sew_i     (vsew_e'(in_sew)),
      .in_widen_i   (in_widen),
      .in_vs2_wide_i(in_vs2_wide),
      .in_narrow_i  (in_narrow),
      .in_ext_i     (in_ext),
      .in_vm_i      (in_vm),
      .in_vxrm_i    (in_vxrm),
      .in_vs1_i     (in_vs1),
      .in_vs2_i     (in_vs2),
      .in_vd_i      (in_vd),
      .in_active_i  (in_active),
      .in_v0_i      (in_v0),
      .in_tag_i     (in_tag),
      .out_valid_o  (out_valid),
      .out_result_o (out_result),
      .out_mask_o   (out_mask),
      .out_vxsat_o  (out_vxsat),
      .out_tag_o    (out_tag)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Any word, as a flop of the lane holds it before its reset
  task automatic random_inputs(logic valid);
    in_valid    = valid;
    in_op       = ialu_op_e'($urandom_range(0, 62));
    in_sew      = 3'($urandom);
    in_widen    = 1'($urandom);
    in_vs2_wide = 1'($urandom);
    in_narrow   = 1'($urandom);
    in_ext      = 2'($urandom);
    in_vm       = 1'($urandom);
    in_vxrm     = 2'($urandom);
    in_vs1      = {$urandom, $urandom};
    in_vs2      = {$urandom, $urandom, $urandom, $urandom};
    in_vd       = {$urandom, $urandom};
    in_active   = 8'($urandom);
    in_v0       = 8'($urandom);
    in_tag      = 8'($urandom);
  endtask

  ialu_op_e same_width_ops[$] = '{
      IALU_ADD,
      IALU_MUL,
      IALU_MULH,
      IALU_MULHU,
      IALU_MULHSU,
      IALU_MACC,
      IALU_NMSAC,
      IALU_MADD,
      IALU_NMSUB,
      IALU_SADD,
      IALU_SSUBU,
      IALU_SMUL
  };
  int seed;
  int reset_cycles;

  // The first edge is the reset edge, so every input before it is junk with valid high
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    random_inputs(1'b1);
    @(negedge clk);
    random_inputs(1'b0);
    repeat (reset_cycles - 1) @(negedge clk);
    rst_n = 1'b1;

    // Idle, then legal operations straight after the reset
    repeat (8) @(negedge clk);
    for (int i = 0; i < 16; i++) begin
      random_inputs(1'b1);
      in_op = same_width_ops[$urandom_range(0, same_width_ops.size() - 1)];
      in_sew = 3'($urandom_range(0, 3));
      in_ext = 2'd0;
      in_widen = 1'b0;
      in_narrow = 1'b0;
      in_vs2_wide = 1'b0;
      @(negedge clk);
    end
    in_valid = 1'b0;
    repeat (8) @(negedge clk);
    if (out_valid !== 1'b0) $display("FAIL: result with nothing in flight");
    else $display("PASS");
    $finish;
  end

endmodule
