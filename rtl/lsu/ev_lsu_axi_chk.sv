// Assertions on the AXI4 master channels of ev_lsu
module ev_lsu_axi_chk
  import ev_pkg::*;
  import ev_lsu_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [AXI_ADDR_W-1:0] ar_addr,
    input logic [           7:0] ar_len,
    input logic [           2:0] ar_size,
    input logic [           1:0] ar_burst,
    input logic                  ar_valid,
    input logic                  ar_ready,
    input logic                  r_valid,
    input logic                  r_ready,
    input logic                  r_last,
    input logic [AXI_ADDR_W-1:0] aw_addr,
    input logic [           7:0] aw_len,
    input logic [           2:0] aw_size,
    input logic [           1:0] aw_burst,
    input logic                  aw_valid,
    input logic                  aw_ready,
    input logic [AXI_DATA_W-1:0] w_data,
    input logic [AXI_STRB_W-1:0] w_strb,
    input logic                  w_last,
    input logic                  w_valid,
    input logic                  w_ready,
    input logic                  b_valid,
    input logic                  b_ready
);

  localparam int unsigned LEN_DEPTH = 64;
  localparam int unsigned LEN_PTR_W = $clog2(LEN_DEPTH);

  // Reset: no valid or ready in any reset cycle
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !(ar_valid || aw_valid || w_valid || r_ready || b_ready));

  // Valid held until ready, payload stable
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (ar_valid && !ar_ready) |=> ar_valid && $stable(
      ar_addr
  ) && $stable(
      ar_len
  ));

  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (aw_valid && !aw_ready) |=> aw_valid && $stable(
      aw_addr
  ) && $stable(
      aw_len
  ));

  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (w_valid && !w_ready) |=> w_valid && $stable(
      w_data
  ) && $stable(
      w_strb
  ) && $stable(
      w_last
  ));

  // Burst shape: 32-byte beats, INCR, one or two beats, two-beat bursts 64-byte aligned
  a_ar_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ar_valid |-> (ar_size == 3'(BEAT_OFF_W)) && (ar_burst == AXI_BURST_INCR) &&
                   (ar_len <= 8'd1) && (ar_addr[BEAT_OFF_W-1:0] == '0) &&
                   ((ar_len == 8'd0) || !ar_addr[BEAT_OFF_W]));

  a_aw_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_valid |-> (aw_size == 3'(BEAT_OFF_W)) && (aw_burst == AXI_BURST_INCR) &&
                   (aw_len <= 8'd1) && (aw_addr[BEAT_OFF_W-1:0] == '0) &&
                   ((aw_len == 8'd0) || !aw_addr[BEAT_OFF_W]));

  // Outstanding reads
  logic [OUT_CNT_W:0] reads_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) reads_q <= '0;
    else
      reads_q <= reads_q + (OUT_CNT_W + 1)'(ar_valid && ar_ready) -
        (OUT_CNT_W + 1)'(r_valid && r_ready && r_last);
  end

  a_max_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reads_q <= (OUT_CNT_W + 1)'(MAX_READS));

  a_r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (r_valid && r_ready) |-> (reads_q != '0) || (ar_valid && ar_ready));

  // W beats follow accepted AW bursts, WLAST on the last beat of each
  logic [7:0] aw_lens_q[LEN_DEPTH];
  logic [LEN_PTR_W:0] aw_wr_q;
  logic [LEN_PTR_W:0] aw_rd_q;
  logic [7:0] w_beat_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_wr_q  <= '0;
      aw_rd_q  <= '0;
      w_beat_q <= '0;
    end else begin
      if (aw_valid && aw_ready) begin
        aw_lens_q[aw_wr_q[LEN_PTR_W-1:0]] <= aw_len;
        aw_wr_q <= aw_wr_q + 1'b1;
      end
      if (w_valid && w_ready) begin
        if (w_last) begin
          w_beat_q <= '0;
          aw_rd_q  <= aw_rd_q + 1'b1;
        end else begin
          w_beat_q <= w_beat_q + 1'b1;
        end
      end
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid |-> (aw_wr_q != aw_rd_q));

  a_wlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (w_valid && (aw_wr_q != aw_rd_q)) |->
                   (w_last == (w_beat_q == aw_lens_q[aw_rd_q[LEN_PTR_W-1:0]])));

  // every B response closes a burst whose W beats are complete
  logic [LEN_PTR_W:0] b_seen_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) b_seen_q <= '0;
    else if (b_valid && b_ready) b_seen_q <= b_seen_q + 1'b1;
  end

  a_b_after_w :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (b_valid && b_ready) |-> (b_seen_q != aw_rd_q));

  a_aw_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (aw_wr_q - aw_rd_q) <= (LEN_PTR_W + 1)'(LEN_DEPTH - 1));

endmodule

bind ev_lsu ev_lsu_axi_chk u_ev_lsu_axi_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .ar_addr (axi_rd.ar_addr),
    .ar_len  (axi_rd.ar_len),
    .ar_size (axi_rd.ar_size),
    .ar_burst(axi_rd.ar_burst),
    .ar_valid(axi_rd.ar_valid),
    .ar_ready(axi_rd.ar_ready),
    .r_valid (axi_rd.r_valid),
    .r_ready (axi_rd.r_ready),
    .r_last  (axi_rd.r_last),
    .aw_addr (axi_wr.aw_addr),
    .aw_len  (axi_wr.aw_len),
    .aw_size (axi_wr.aw_size),
    .aw_burst(axi_wr.aw_burst),
    .aw_valid(axi_wr.aw_valid),
    .aw_ready(axi_wr.aw_ready),
    .w_data  (axi_wr.w_data),
    .w_strb  (axi_wr.w_strb),
    .w_last  (axi_wr.w_last),
    .w_valid (axi_wr.w_valid),
    .w_ready (axi_wr.w_ready),
    .b_valid (axi_wr.b_valid),
    .b_ready (axi_wr.b_ready)
);
