// Assertions for ev_lsu_ag
module ev_lsu_ag_chk
  import ev_pkg::*;
  import ev_lsu_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      s1_go,
    input logic                      s1_masked,
    input logic                      s1_strided,
    input xfer_kind_e                out_kind,
    input logic                      need_xlat,
    input logic       [VSTART_W-1:0] xlat_lo,
    input logic       [VSTART_W-1:0] xlat_hi,
    input logic       [VSTART_W-1:0] page_lo,
    input logic       [VSTART_W-1:0] page_hi,
    input logic       [    VLEN-1:0] v0
);

  logic [VSTART_W-1:0] lo;
  logic [VSTART_W-1:0] hi;
  logic                active;

  assign lo = need_xlat ? xlat_lo : page_lo;
  assign hi = need_xlat ? xlat_hi : page_hi;

  always_comb begin
    active = 1'b0;
    for (int i = 0; i < VLEN; i++) begin
      if (VSTART_W'(i) >= lo && VSTART_W'(i) <= hi && v0[i]) active = 1'b1;
    end
  end

  // A masked unit-stride data transfer goes only to a page with an active element
  a_masked_page_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_go && s1_masked && !s1_strided && out_kind == XFER_DATA |-> active);

endmodule

bind ev_lsu_ag ev_lsu_ag_chk u_ev_lsu_ag_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .s1_go     (s1_go),
    .s1_masked (s1_masked_q),
    .s1_strided(s1_q.strided),
    .out_kind  (s1_out.kind),
    .need_xlat (need_xlat),
    .xlat_lo   (xlat.xlat.elem_lo),
    .xlat_hi   (xlat.xlat.elem_hi),
    .page_lo   (page_q.elem_lo),
    .page_hi   (page_q.elem_hi),
    .v0        (v0_i)
);
