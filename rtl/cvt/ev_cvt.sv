// Conversions, sign injection, min/max, classify, merge and compares of one lane.
// Conversions run in slots of 16, 32 and 64 bits, each slot the width of the wider
// side, so a widening or narrowing conversion uses the slots of twice the SEW and
// narrowing fills twice as many slots from the 128-bit vs2. The other operations
// are computed in the first stage and wait for the conversions, so every
// operation takes three cycles and the unit never stalls.
module ev_cvt
  import ev_pkg::*;
  import ev_cvt_pkg::*;
#(
    parameter type tag_t = logic
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     in_valid_i,
    input  cvt_op_e                  in_op_i,
    input  vsew_e                    in_sew_i,
    input  logic                     in_widen_i,
    input  logic                     in_vs2_wide_i,
    input  logic                     in_narrow_i,
    input  logic    [           2:0] in_rm_i,
    input  logic    [    LANE_W-1:0] in_vs1_i,
    input  logic    [  2*LANE_W-1:0] in_vs2_i,
    input  logic    [    LANE_W-1:0] in_vd_i,
    input  logic    [LANE_BYTES-1:0] in_active_i,
    input  logic    [LANE_BYTES-1:0] in_v0_i,
    input  tag_t                     in_tag_i,
    output logic                     out_valid_o,
    output logic    [    LANE_W-1:0] out_result_o,
    output logic    [LANE_BYTES-1:0] out_mask_o,
    output logic    [  FFLAGS_W-1:0] out_fflags_o,
    output tag_t                     out_tag_o
);

  localparam int unsigned SLOTS_16 = 8;
  localparam int unsigned SLOTS_32 = 4;
  localparam int unsigned SLOTS_64 = 2;

  // Slot width of a conversion, as its vsew_e code
  localparam logic [1:0] SLOT_16 = 2'd1;
  localparam logic [1:0] SLOT_32 = 2'd2;
  localparam logic [1:0] SLOT_64 = 2'd3;

  typedef struct packed {
    logic                  conv;
    logic [1:0]            slot;
    logic                  narrow;
    logic [LANE_BYTES-1:0] active;
    logic [LANE_W-1:0]     result;
    logic [LANE_BYTES-1:0] mask;
    logic [FFLAGS_W-1:0]   flags;
    tag_t                  tag;
  } stage_t;

  // The .wv forms do not exist for these operations, no operation reads vd, and
  // merges run at SEW 16 and up, so v0 bits 7:4 have no slot
  logic unused_inputs;
  assign unused_inputs = ^{in_vs2_wide_i, in_vd_i, in_v0_i[LANE_BYTES-1:4]};

  // ---------------------------------------------------------------------------
  // Decode

  conv_ctl_t       ctl;
  logic            is_conv;
  logic      [1:0] slot_code;

  assign is_conv = in_op_i inside {CVT_XU_F, CVT_X_F, CVT_RTZ_XU_F, CVT_RTZ_X_F, CVT_F_XU,
      CVT_F_X, CVT_F_F, CVT_ROD_F_F};
  assign slot_code = in_sew_i[1:0] + 2'(in_widen_i | in_narrow_i);

  always_comb begin
    ctl.src_fp     = in_op_i inside {CVT_XU_F, CVT_X_F, CVT_RTZ_XU_F, CVT_RTZ_X_F, CVT_F_F,
        CVT_ROD_F_F};
    ctl.dst_fp = in_op_i inside {CVT_F_XU, CVT_F_X, CVT_F_F, CVT_ROD_F_F};
    ctl.src_signed = in_op_i == CVT_F_X;
    ctl.dst_signed = in_op_i inside {CVT_X_F, CVT_RTZ_X_F};
    ctl.src_wide = !in_widen_i;
    ctl.dst_wide = !in_narrow_i;
    ctl.round_odd = in_op_i == CVT_ROD_F_F;
    ctl.rm = in_op_i inside {CVT_RTZ_XU_F, CVT_RTZ_X_F} ? RM_RTZ : in_rm_i;
  end

  // ---------------------------------------------------------------------------
  // Conversion slots; slot j always reads bits [j*W +: W] of vs2

  logic [SLOTS_16-1:0][15:0] conv_16;
  logic [SLOTS_32-1:0][31:0] conv_32;
  logic [SLOTS_64-1:0][63:0] conv_64;
  logic [SLOTS_16-1:0][FFLAGS_W-1:0] flags_16;
  logic [SLOTS_32-1:0][FFLAGS_W-1:0] flags_32;
  logic [SLOTS_64-1:0][FFLAGS_W-1:0] flags_64;

  for (genvar j = 0; j < SLOTS_16; j++) begin : g_slot_16
    ev_cvt_conv #(
        .WIDTH      (16),
        .NARROW_ONLY(j >= SLOTS_16 / 2)
    ) u_conv (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .in_valid_i  (in_valid_i && is_conv && slot_code == SLOT_16 &&
                      (j < SLOTS_16 / 2 || in_narrow_i)),
        .in_ctl_i(ctl),
        .in_operand_i(in_vs2_i[j*16+:16]),
        .out_result_o(conv_16[j]),
        .out_flags_o(flags_16[j])
    );
  end

  for (genvar j = 0; j < SLOTS_32; j++) begin : g_slot_32
    ev_cvt_conv #(
        .WIDTH      (32),
        .NARROW_ONLY(j >= SLOTS_32 / 2)
    ) u_conv (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .in_valid_i  (in_valid_i && is_conv && slot_code == SLOT_32 &&
                      (j < SLOTS_32 / 2 || in_narrow_i)),
        .in_ctl_i(ctl),
        .in_operand_i(in_vs2_i[j*32+:32]),
        .out_result_o(conv_32[j]),
        .out_flags_o(flags_32[j])
    );
  end

  for (genvar j = 0; j < SLOTS_64; j++) begin : g_slot_64
    ev_cvt_conv #(
        .WIDTH      (64),
        .NARROW_ONLY(j >= SLOTS_64 / 2)
    ) u_conv (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .in_valid_i  (in_valid_i && is_conv && slot_code == SLOT_64 &&
                      (j < SLOTS_64 / 2 || in_narrow_i)),
        .in_ctl_i(ctl),
        .in_operand_i(in_vs2_i[j*64+:64]),
        .out_result_o(conv_64[j]),
        .out_flags_o(flags_64[j])
    );
  end

  // ---------------------------------------------------------------------------
  // Other operations at SEW, in the first stage

  logic [         3:0][        15:0] ops_16;
  logic [         1:0][        31:0] ops_32;
  logic [        63:0]               ops_64;
  logic [         3:0]               mask_16;
  logic [         1:0]               mask_32;
  logic                              mask_64;
  logic [         3:0][FFLAGS_W-1:0] ops_flags_16;
  logic [         1:0][FFLAGS_W-1:0] ops_flags_32;
  logic [FFLAGS_W-1:0]               ops_flags_64;

  for (genvar k = 0; k < 4; k++) begin : g_ops_16
    ev_cvt_fpops #(
        .WIDTH(16)
    ) u_ops (
        .op_i    (in_op_i),
        .vs2_i   (in_vs2_i[k*16+:16]),
        .vs1_i   (in_vs1_i[k*16+:16]),
        .v0_i    (in_v0_i[k]),
        .result_o(ops_16[k]),
        .mask_o  (mask_16[k]),
        .flags_o (ops_flags_16[k])
    );
  end

  for (genvar k = 0; k < 2; k++) begin : g_ops_32
    ev_cvt_fpops #(
        .WIDTH(32)
    ) u_ops (
        .op_i    (in_op_i),
        .vs2_i   (in_vs2_i[k*32+:32]),
        .vs1_i   (in_vs1_i[k*32+:32]),
        .v0_i    (in_v0_i[k]),
        .result_o(ops_32[k]),
        .mask_o  (mask_32[k]),
        .flags_o (ops_flags_32[k])
    );
  end

  ev_cvt_fpops #(
      .WIDTH(64)
  ) u_ops_64 (
      .op_i    (in_op_i),
      .vs2_i   (in_vs2_i[63:0]),
      .vs1_i   (in_vs1_i),
      .v0_i    (in_v0_i[0]),
      .result_o(ops_64),
      .mask_o  (mask_64),
      .flags_o (ops_flags_64)
  );

  stage_t a_d;
  stage_t a_q;
  stage_t b_q;
  logic   valid_a_q;
  logic   valid_b_q;

  always_comb begin
    a_d.conv   = is_conv;
    a_d.slot   = slot_code;
    a_d.narrow = in_narrow_i;
    a_d.active = in_active_i;
    a_d.tag    = in_tag_i;
    a_d.flags  = '0;
    case (in_sew_i)
      SEW_16: begin
        a_d.result = ops_16;
        a_d.mask   = LANE_BYTES'(mask_16);
        for (int k = 0; k < 4; k++) begin
          if (in_active_i[k]) a_d.flags |= ops_flags_16[k];
        end
      end
      SEW_32: begin
        a_d.result = ops_32;
        a_d.mask   = LANE_BYTES'(mask_32);
        for (int k = 0; k < 2; k++) begin
          if (in_active_i[k]) a_d.flags |= ops_flags_32[k];
        end
      end
      default: begin
        a_d.result = ops_64;
        a_d.mask   = LANE_BYTES'(mask_64);
        if (in_active_i[0]) a_d.flags = ops_flags_64;
      end
    endcase
    if (is_conv) begin
      a_d.mask  = '0;
      a_d.flags = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_a_q   <= 1'b0;
      valid_b_q   <= 1'b0;
      out_valid_o <= 1'b0;
    end else begin
      valid_a_q   <= in_valid_i;
      valid_b_q   <= valid_a_q;
      out_valid_o <= valid_b_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) a_q <= a_d;
    if (valid_a_q) b_q <= a_q;
  end

  // ---------------------------------------------------------------------------
  // Stage C: collect the slots

  logic [  LANE_W-1:0] conv_result;
  logic [FFLAGS_W-1:0] conv_flags;

  always_comb begin
    conv_flags = '0;
    case (b_q.slot)
      SLOT_16: begin
        for (int j = 0; j < SLOTS_16; j++) begin
          if (b_q.active[j]) conv_flags |= flags_16[j];
        end
        if (b_q.narrow) begin
          for (int j = 0; j < SLOTS_16; j++) conv_result[j*8+:8] = conv_16[j][7:0];
        end else begin
          conv_result = conv_16[3:0];
        end
      end
      SLOT_32: begin
        for (int j = 0; j < SLOTS_32; j++) begin
          if (b_q.active[j]) conv_flags |= flags_32[j];
        end
        if (b_q.narrow) begin
          for (int j = 0; j < SLOTS_32; j++) conv_result[j*16+:16] = conv_32[j][15:0];
        end else begin
          conv_result = conv_32[1:0];
        end
      end
      default: begin
        for (int j = 0; j < SLOTS_64; j++) begin
          if (b_q.active[j]) conv_flags |= flags_64[j];
        end
        if (b_q.narrow) begin
          conv_result = {conv_64[1][31:0], conv_64[0][31:0]};
        end else begin
          conv_result = conv_64[0];
        end
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (valid_b_q) begin
      out_result_o <= b_q.conv ? conv_result : b_q.result;
      out_mask_o   <= b_q.mask;
      out_fflags_o <= b_q.conv ? conv_flags : b_q.flags;
      out_tag_o    <= b_q.tag;
    end
  end

endmodule
