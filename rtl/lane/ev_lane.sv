// One vector lane: the register file slice with its operand collector and the
// FMA. A micro-op is decoded for the FMA as it enters, reads its rows, crosses
// the operand exchange, and enters the FMA from flops two cycles after its
// read. The result is written in the cycle it leaves the FMA, into the write
// slot that the micro-op reserved when it left the collector.
module ev_lane
  import ev_pkg::*;
  import ev_lane_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic clk_i,
    input logic rst_ni,
    ev_uop_if.lane uop,
    ev_vrf_wr_if.lane lsu_wr,
    ev_vrf_rd_if.lane lsu_rd,
    ev_v0_if.src v0_wr,
    ev_v0_if.dst v0_bcast,
    output logic [XCHG_OPNDS-1:0][LANE_W-1:0] xchg_word_o,
    input logic [NUM_LANES-1:0][XCHG_OPNDS-1:0][LANE_W-1:0] xchg_words_i,
    ev_prog_if.unit prog,
    ev_done_if.unit done
);

  // Decode at entry
  fma_ctl_t uop_ctl;
  logic [XCHG_OPNDS-1:0] uop_rd_en;

  ev_fma_map u_fma_map (
      .uop_i  (uop.uop),
      .ctl_o  (uop_ctl),
      .rd_en_o(uop_rd_en)
  );

  // Register file
  logic iss_valid;
  opq_entry_t iss_entry;
  logic [XCHG_OPNDS-1:0][LANE_W-1:0] iss_opnd;
  logic [WORD_SLOTS-1:0] iss_active;
  logic [LANE_BYTES-1:0] iss_be;
  logic unit_wr_valid;
  unit_wr_t unit_wr;

  ev_vrf #(
      .LANE(LANE)
  ) u_vrf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .uop            (uop),
      .uop_ctl_i      (uop_ctl),
      .uop_rd_en_i    (uop_rd_en),
      .lsu_wr         (lsu_wr),
      .lsu_rd         (lsu_rd),
      .v0_wr          (v0_wr),
      .v0_bcast       (v0_bcast),
      .xchg_word_o    (xchg_word_o),
      .xchg_words_i   (xchg_words_i),
      .iss_valid_o    (iss_valid),
      .iss_entry_o    (iss_entry),
      .iss_opnd_o     (iss_opnd),
      .iss_active_o   (iss_active),
      .iss_be_o       (iss_be),
      .unit_wr_valid_i(unit_wr_valid),
      .unit_wr_i      (unit_wr),
      .prog           (prog),
      .done           (done)
  );

  // FMA input flops
  fma_ctl_t iss_ctl;
  fma_tag_t iss_tag;
  logic fma_in_valid;
  fp_fmt_e fma_in_fmt;
  logic fma_in_a_narrow;
  logic fma_in_b_narrow;
  logic fma_in_c_narrow;
  logic [LANE_W-1:0] fma_in_a;
  logic [LANE_W-1:0] fma_in_b;
  logic [LANE_W-1:0] fma_in_c;
  logic fma_in_b_one;
  logic fma_in_mul_only;
  logic fma_in_neg_prod;
  logic fma_in_neg_addend;
  logic [2:0] fma_in_rm;
  fma_tag_t fma_in_tag;

  // Read enables and the SEW-8 slots matter only before the FMA
  logic unused_iss;
  assign unused_iss = ^{iss_entry.rd_en, iss_active[WORD_SLOTS-1:FMA_SLOTS]};

  assign iss_ctl = iss_entry.ctl;
  assign iss_tag.id = iss_entry.uop.id;
  assign iss_tag.last = iss_entry.uop.last;
  assign iss_tag.step = iss_entry.uop.step;
  assign iss_tag.row = iss_entry.uop.vd_row;
  assign iss_tag.be = iss_be;
  assign iss_tag.active = iss_active[FMA_SLOTS-1:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fma_in_valid <= 1'b0;
    end else begin
      fma_in_valid <= iss_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (iss_valid) begin
      fma_in_fmt <= iss_ctl.fmt;
      fma_in_a_narrow <= iss_ctl.a_narrow;
      fma_in_b_narrow <= iss_ctl.b_narrow;
      fma_in_c_narrow <= iss_ctl.c_narrow;
      fma_in_a <= iss_opnd[iss_ctl.a_sel];
      fma_in_b <= iss_opnd[iss_ctl.b_sel];
      fma_in_c <= iss_opnd[iss_ctl.c_sel];
      fma_in_b_one <= iss_ctl.b_one;
      fma_in_mul_only <= iss_ctl.mul_only;
      fma_in_neg_prod <= iss_ctl.neg_prod;
      fma_in_neg_addend <= iss_ctl.neg_addend;
      fma_in_rm <= iss_entry.uop.frm;
      fma_in_tag <= iss_tag;
    end
  end

  // FMA
  logic fma_out_valid;
  logic [LANE_W-1:0] fma_out_result;
  logic [FMA_SLOTS-1:0][FFLAGS_W-1:0] fma_out_fflags;
  fma_tag_t fma_out_tag;

  ev_fma #(
      .tag_t(fma_tag_t)
  ) u_fma (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (fma_in_valid),
      .in_fmt_i       (fma_in_fmt),
      .in_a_narrow_i  (fma_in_a_narrow),
      .in_b_narrow_i  (fma_in_b_narrow),
      .in_c_narrow_i  (fma_in_c_narrow),
      .in_a_i         (fma_in_a),
      .in_b_i         (fma_in_b),
      .in_c_i         (fma_in_c),
      .in_b_one_i     (fma_in_b_one),
      .in_mul_only_i  (fma_in_mul_only),
      .in_neg_prod_i  (fma_in_neg_prod),
      .in_neg_addend_i(fma_in_neg_addend),
      .in_rm_i        (fma_in_rm),
      .in_tag_i       (fma_in_tag),
      .out_valid_o    (fma_out_valid),
      .out_result_o   (fma_out_result),
      .out_fflags_o   (fma_out_fflags),
      .out_tag_o      (fma_out_tag)
  );

  // Result into its write slot, with the flags of active elements only
  always_comb begin
    unit_wr_valid = fma_out_valid;
    unit_wr.id = fma_out_tag.id;
    unit_wr.last = fma_out_tag.last;
    unit_wr.step = fma_out_tag.step;
    unit_wr.row = fma_out_tag.row;
    unit_wr.data = fma_out_result;
    unit_wr.be = fma_out_tag.be;
    unit_wr.fflags = '0;
    for (int unsigned k = 0; k < FMA_SLOTS; k++) begin
      if (fma_out_tag.active[k]) unit_wr.fflags |= fma_out_fflags[k];
    end
  end

endmodule
