// Assertions for ev_lsu_ag
module ev_lsu_ag_chk
  import ev_pkg::*;
  import ev_lsu_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      s1_valid,
    input logic                      s1_go,
    input logic                      s1_masked,
    input logic                      s1_strided,
    input logic                      s1_first,
    input logic                      s1_last,
    input xfer_kind_e                s1_kind,
    input xfer_kind_e                out_kind,
    input logic                      need_xlat,
    input logic       [VSTART_W-1:0] vstart,
    input logic       [    VL_W-1:0] limit,
    input logic       [    VL_W-1:0] split_elem,
    input logic                      split_straddle,
    input logic       [    VLEN-1:0] v0
);

  // Translations the instruction in the second stage has taken so far
  logic [1:0] taken_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else if (s1_go) begin
      if ((s1_kind == XFER_MARKER) || s1_last) taken_q <= '0;
      else if (need_xlat && taken_q != 2'd3) taken_q <= taken_q + 1'b1;
    end
  end

  // Element bounds of the instruction's page, from its check result
  logic [VSTART_W-1:0] lo;
  logic [VSTART_W-1:0] hi;
  logic [VSTART_W-1:0] page_lo_q;
  logic [VSTART_W-1:0] page_hi_q;
  logic [    VL_W-1:0] first_end;
  logic                active;

  always_comb begin
    first_end = (split_elem < limit) ? split_elem : limit;
    if (!need_xlat) begin
      lo = page_lo_q;
      hi = page_hi_q;
    end else if (taken_q == '0) begin
      lo = vstart;
      hi = VSTART_W'(first_end - 1'b1);
    end else begin
      lo = VSTART_W'(split_elem - VL_W'(split_straddle));
      hi = VSTART_W'(limit - 1'b1);
    end

    active = 1'b0;
    for (int i = 0; i < VLEN; i++) begin
      if (VSTART_W'(i) >= lo && VSTART_W'(i) <= hi && v0[i]) active = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      page_lo_q <= '0;
      page_hi_q <= '0;
    end else if (s1_go && need_xlat) begin
      page_lo_q <= lo;
      page_hi_q <= hi;
    end
  end

  // A masked unit-stride data transfer goes only to a page with an active element
  a_masked_page_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_go && s1_masked && !s1_strided && out_kind == XFER_DATA |-> active);

  // A unit-stride block takes the first translation of its instruction exactly
  // when it is the first block, and an instruction takes at most two
  a_first_translation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid && !s1_strided && s1_kind == XFER_DATA && need_xlat |->
      s1_first == (taken_q == '0) && taken_q < 2'd2);

  a_first_block_new_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid && !s1_strided && s1_kind == XFER_DATA && s1_first |-> need_xlat);

endmodule

bind ev_lsu_ag ev_lsu_ag_chk u_ev_lsu_ag_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .s1_valid      (s1_valid_q),
    .s1_go         (s1_go),
    .s1_masked     (s1_masked_q),
    .s1_strided    (s1_q.strided),
    .s1_first      (s1_q.first),
    .s1_last       (s1_q.last),
    .s1_kind       (s1_q.kind),
    .out_kind      (s1_out.kind),
    .need_xlat     (need_xlat),
    .vstart        (entry_i[s1_q.tab].vstart),
    .limit         (entry_i[s1_q.tab].limit),
    .split_elem    (entry_i[s1_q.tab].split_elem),
    .split_straddle(entry_i[s1_q.tab].split_straddle),
    .v0            (v0_i)
);
