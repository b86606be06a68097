// Read pipe of ev_lsu, in four parts. The request side takes loads into the
// instruction table and issues their AR bursts, each recorded in the plan
// queue. The row assembly pairs R beats with the plan and builds destination
// rows, and the row write stage writes them to the register file in
// increasing order, the field rows of a unit-stride segment load coming from
// the segment buffer through its read-out network.
module ev_lsu_rd
  import ev_pkg::*;
  import ev_lsu_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
           ev_mem_if.dst                  ld,
           ev_chkres_if.dst               res,
           ev_xlat_if.dst                 xlat,
    input  logic                          addr_valid_i,
    input  logic            [VADDR_W-1:0] addr_i,
    output logic                          addr_ready_o,
    input  logic                          ord_valid_i,
    input  logic            [  ORD_W-1:0] ord_other_i,
    output logic                          ord_pop_o,
           ev_sb_if.unit                  sb,
           ev_prog_if.unit                prog,
           ev_done_if.unit                done,
           ev_vrf_wr_if.src               vrf_wr,
    input  logic            [   VLEN-1:0] v0_i,
    input  logic            [NUM_IDS-1:0] v0_ok_i,
           ev_axi_if.rd                   axi,

    // ranges for the write pipe and the older stores to check against
    output lsu_range_t             range_o      [TAB_DEPTH],
    output logic       [ORD_W-1:0] taken_o,
    input  lsu_range_t             other_range_i[TAB_DEPTH],
    input  logic       [ORD_W-1:0] other_taken_i,

    output logic               retire_o,
    output logic               err_valid_o,
    output logic [PADDR_W-1:0] err_addr_o,
    output logic               err_pending_o
);

  // Request side
  lsu_instr_t entry[TAB_DEPTH];
  logic [REL_ROW_W-1:0] rows[TAB_DEPTH];
  logic complete_valid;
  logic [TAB_IDX_W-1:0] complete_tab;
  logic free;
  logic r_last_hs;

  ev_lsu_plan_if plan ();

  ev_lsu_rd_req u_req (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ld              (ld),
      .res             (res),
      .xlat            (xlat),
      .addr_valid_i    (addr_valid_i),
      .addr_i          (addr_i),
      .addr_ready_o    (addr_ready_o),
      .ord_valid_i     (ord_valid_i),
      .ord_other_i     (ord_other_i),
      .ord_pop_o       (ord_pop_o),
      .v0_i            (v0_i),
      .v0_ok_i         (v0_ok_i),
      .entry_o         (entry),
      .complete_valid_i(complete_valid),
      .complete_tab_i  (complete_tab),
      .free_i          (free),
      .ar_valid_o      (axi.ar_valid),
      .ar_ready_i      (axi.ar_ready),
      .ar_id_o         (axi.ar_id),
      .ar_addr_o       (axi.ar_addr),
      .ar_len_o        (axi.ar_len),
      .ar_size_o       (axi.ar_size),
      .ar_burst_o      (axi.ar_burst),
      .r_last_hs_i     (r_last_hs),
      .plan            (plan),
      .range_o         (range_o),
      .taken_o         (taken_o),
      .other_range_i   (other_range_i),
      .other_taken_i   (other_taken_i)
  );

  always_comb begin
    for (int t = 0; t < TAB_DEPTH; t++) rows[t] = entry[t].rows;
  end

  // Row assembly
  ev_lsu_emit_if emit ();

  ev_lsu_rd_asm u_asm (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .plan            (plan),
      .rows_i          (rows),
      .r_valid_i       (axi.r_valid),
      .r_ready_o       (axi.r_ready),
      .r_data_i        (axi.r_data),
      .r_resp_i        (axi.r_resp),
      .r_last_i        (axi.r_last),
      .r_last_hs_o     (r_last_hs),
      .emit            (emit),
      .complete_valid_o(complete_valid),
      .complete_tab_o  (complete_tab),
      .err_valid_o     (err_valid_o),
      .err_addr_o      (err_addr_o),
      .err_pending_o   (err_pending_o)
  );

  // Row write stage and the read-out network of its segment buffer
  logic [SEG_BANK_W-1:0] seg_bank;
  logic [SEG_SHIFT_W-1:0] seg_amount;
  logic [SEG_CFG_W-1:0] seg_config;
  logic [ROW_W-1:0] seg_data;

  ev_lsu_rd_row u_row (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .emit        (emit),
      .entry_i     (entry),
      .v0_i        (v0_i),
      .seg_bank_o  (seg_bank),
      .seg_amount_o(seg_amount),
      .seg_config_o(seg_config),
      .seg_data_i  (seg_data),
      .sb          (sb),
      .prog        (prog),
      .done        (done),
      .vrf_wr      (vrf_wr),
      .free_o      (free)
  );

  ev_lsu_seg_pick u_pick (
      .bank_i  (seg_bank),
      .amount_i(seg_amount),
      .config_i(seg_config),
      .data_o  (seg_data)
  );

  assign retire_o = free;

endmodule
