// Miter of ev_lsu_ag and a mutated copy of it (module ev_lsu_ag_mutant), both from one reset
module ev_lsu_ag_miter
  import ev_pkg::*;
  import ev_lsu_pkg::*;
#(
    parameter bit STORE = 1'b0
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input lsu_instr_t           entry_i    [TAB_DEPTH],
    input logic [TAB_PTR_W-1:0] tail_i,
    input logic [     VLEN-1:0] v0_i,
    input logic [  NUM_IDS-1:0] v0_ok_i,
    input logic                 xlat_valid_i,
    input xlat_t                xlat_i,
    input logic                 addr_valid_i,
    input logic [  VADDR_W-1:0] addr_i,
    input logic                 out_ready_i
);

  typedef struct packed {
    logic                 xlat_ready;
    logic                 addr_ready;
    logic                 frame_valid;
    logic [TAB_IDX_W-1:0] frame_tab;
    logic                 frame_seg;
    logic                 frame_unused;
    logic [FRAME_W-1:0]   frame;
    logic                 out_valid;
    xfer_t                out;
  } ag_out_t;

  ag_out_t gold;
  ag_out_t gate;

  ev_xlat_if xlat_gold ();
  ev_xlat_if xlat_gate ();

  assign xlat_gold.valid = xlat_valid_i;
  assign xlat_gold.xlat  = xlat_i;
  assign xlat_gate.valid = xlat_valid_i;
  assign xlat_gate.xlat  = xlat_i;
  assign gold.xlat_ready = xlat_gold.ready;
  assign gate.xlat_ready = xlat_gate.ready;

  ev_lsu_ag #(
      .STORE(STORE)
  ) u_gold (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .entry_i       (entry_i),
      .tail_i        (tail_i),
      .v0_i          (v0_i),
      .v0_ok_i       (v0_ok_i),
      .xlat          (xlat_gold),
      .addr_valid_i  (addr_valid_i),
      .addr_i        (addr_i),
      .addr_ready_o  (gold.addr_ready),
      .frame_valid_o (gold.frame_valid),
      .frame_tab_o   (gold.frame_tab),
      .frame_seg_o   (gold.frame_seg),
      .frame_unused_o(gold.frame_unused),
      .frame_o       (gold.frame),
      .out_valid_o   (gold.out_valid),
      .out_o         (gold.out),
      .out_ready_i   (out_ready_i)
  );

  ev_lsu_ag_mutant #(
      .STORE(STORE)
  ) u_gate (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .entry_i       (entry_i),
      .tail_i        (tail_i),
      .v0_i          (v0_i),
      .v0_ok_i       (v0_ok_i),
      .xlat          (xlat_gate),
      .addr_valid_i  (addr_valid_i),
      .addr_i        (addr_i),
      .addr_ready_o  (gate.addr_ready),
      .frame_valid_o (gate.frame_valid),
      .frame_tab_o   (gate.frame_tab),
      .frame_seg_o   (gate.frame_seg),
      .frame_unused_o(gate.frame_unused),
      .frame_o       (gate.frame),
      .out_valid_o   (gate.out_valid),
      .out_o         (gate.out),
      .out_ready_i   (out_ready_i)
  );

  // The run starts in reset, and the outputs are compared from the first edge in reset on
  logic started = 1'b0;
  logic reset_seen = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
    if (!rst_ni) reset_seen <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_ni);
    if (reset_seen) assert (gold == gate);
  end

endmodule
