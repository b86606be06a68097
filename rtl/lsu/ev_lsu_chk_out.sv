// Output side of the page checker. It keeps the open translation entry of the
// instruction being checked and merges page visits into it while they stay in
// its page, at its page size. An entry is pushed to the buffer of the
// instruction's pipe when a visit leaves that page and at the end of the
// instruction, together with the check result. A faulting page that only
// inactive elements touch is passed as a 4 KiB page with no_access set.
module ev_lsu_chk_out
  import ev_pkg::*;
#(
    localparam int unsigned PAGE_W = VADDR_W - PAGE_OFFSET_W
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          visit_valid_i,
    input  logic            [ PAGE_W-1:0] visit_page_i,
    input  xlat_t                         visit_xlat_i,
    input  logic                          visit_store_i,
    input  logic                          visit_addr_i,
    input  logic            [VADDR_W-1:0] visit_vaddr_i,
    input  logic                          end_valid_i,
    input  logic                          end_store_i,
    input  logic            [   VL_W-1:0] end_limit_i,
    input  logic            [   VL_W-1:0] end_split_i,
    input  logic                          end_straddle_i,
    output logic                          stall_o,
    output logic                          idle_o,
           ev_xlat_if.src                 ld_xlat,
           ev_chkres_if.src               ld_res,
           ev_xlat_if.src                 st_xlat,
           ev_chkres_if.src               st_res,
    input  logic                          ld_retire_i,
    input  logic                          st_retire_i,

    // element addresses of indexed accesses, one per element in element order
    output logic               ld_addr_valid_o,
    output logic [VADDR_W-1:0] ld_addr_o,
    input  logic               ld_addr_ready_i,
    output logic               st_addr_valid_o,
    output logic [VADDR_W-1:0] st_addr_o,
    input  logic               st_addr_ready_i,

    // every check result pushed so far has been taken by its pipe
    output logic ld_res_taken_o,
    output logic st_res_taken_o
);

  localparam int unsigned LEVEL_W = 9;
  localparam int unsigned RES_DEPTH = 4;
  localparam int unsigned RES_CNT_W = $clog2(RES_DEPTH + 1);
  localparam int unsigned INFLIGHT_W = 8;

  function automatic logic same_page(logic [PAGE_W-1:0] a, logic [PAGE_W-1:0] b,
                                     logic [PGSIZE_W-1:0] size);
    logic [PAGE_W-1:0] mask;
    mask = '1;
    if (size == PGSIZE_2M) mask[LEVEL_W-1:0] = '0;
    if (size == PGSIZE_1G) mask[2*LEVEL_W-1:0] = '0;
    return ((a ^ b) & mask) == '0;
  endfunction

  logic               cur_valid_q;
  logic  [PAGE_W-1:0] cur_page_q;
  xlat_t              cur_xlat_q;
  logic               cur_store_q;

  logic               ld_xlat_push_ready;
  logic               st_xlat_push_ready;
  logic               ld_res_push_ready;
  logic               st_res_push_ready;
  logic               xlat_ready;
  logic               res_ready;
  logic               merge;
  logic               xlat_push;
  logic               res_push;
  logic               take_visit;

  assign xlat_ready = cur_store_q ? st_xlat_push_ready : ld_xlat_push_ready;
  assign res_ready = end_store_i ? st_res_push_ready : ld_res_push_ready;
  assign merge = cur_valid_q & same_page(cur_page_q, visit_page_i, cur_xlat_q.size);

  // Pushes
  logic ld_addr_push_ready;
  logic st_addr_push_ready;
  logic addr_stall;
  logic addr_push;

  assign addr_stall = visit_valid_i & visit_addr_i &
      !(visit_store_i ? st_addr_push_ready : ld_addr_push_ready);

  always_comb begin
    xlat_push = 1'b0;
    res_push  = 1'b0;
    stall_o   = addr_stall;
    if (visit_valid_i && cur_valid_q && !merge) begin
      xlat_push = xlat_ready & !addr_stall;
      stall_o   = !xlat_ready | addr_stall;
    end
    if (end_valid_i) begin
      stall_o   = !res_ready | (cur_valid_q & !xlat_ready);
      xlat_push = cur_valid_q & !stall_o;
      res_push  = !stall_o;
    end
  end

  assign take_visit = visit_valid_i & !stall_o;
  assign addr_push  = take_visit & visit_addr_i;

  // Open entry, and whether the instruction has moved on to a second one
  logic split_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      split_q <= 1'b0;
    end else if (take_visit) begin
      cur_valid_q <= 1'b1;
      if (cur_valid_q && !merge) split_q <= 1'b1;
    end else if (res_push) begin
      cur_valid_q <= 1'b0;
      split_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_visit) begin
      if (merge) begin
        cur_xlat_q.no_access <= cur_xlat_q.no_access & visit_xlat_i.no_access;
      end else begin
        cur_page_q  <= visit_page_i;
        cur_xlat_q  <= visit_xlat_i;
        cur_store_q <= visit_store_i;
      end
    end
  end

  // Translation buffers and check results
  logic                     ld_xlat_valid;
  logic                     st_xlat_valid;
  logic                     ld_res_valid;
  logic                     st_res_valid;
  logic                     ld_buf_empty;
  logic                     st_buf_empty;
  logic     [RES_CNT_W-1:0] ld_res_count;
  logic     [RES_CNT_W-1:0] st_res_count;
  chk_res_t                 res_data;

  // a contiguous access on one translation runs up to its limit
  assign res_data.elem_limit = end_limit_i;
  assign res_data.split_elem = split_q ? end_split_i : end_limit_i;
  assign res_data.split_straddle = split_q & end_straddle_i;

  ev_lsu_chk_buf #(
      .DEPTH (XLAT_DEPTH),
      .data_t(xlat_t)
  ) u_ld_buf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(xlat_push & !cur_store_q),
      .push_ready_o(ld_xlat_push_ready),
      .push_data_i (cur_xlat_q),
      .pop_valid_o (ld_xlat_valid),
      .pop_ready_i (ld_xlat.ready),
      .pop_data_o  (ld_xlat.xlat),
      .empty_o     (ld_buf_empty)
  );

  ev_lsu_chk_buf #(
      .DEPTH (XLAT_DEPTH),
      .data_t(xlat_t)
  ) u_st_buf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(xlat_push & cur_store_q),
      .push_ready_o(st_xlat_push_ready),
      .push_data_i (cur_xlat_q),
      .pop_valid_o (st_xlat_valid),
      .pop_ready_i (st_xlat.ready),
      .pop_data_o  (st_xlat.xlat),
      .empty_o     (st_buf_empty)
  );

  ev_fifo #(
      .DEPTH (RES_DEPTH),
      .data_t(chk_res_t)
  ) u_ld_res (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(res_push & !end_store_i),
      .push_ready_o(ld_res_push_ready),
      .push_data_i (res_data),
      .pop_valid_o (ld_res_valid),
      .pop_ready_i (ld_res.ready),
      .pop_data_o  (ld_res.res),
      .count_o     (ld_res_count)
  );

  ev_fifo #(
      .DEPTH (RES_DEPTH),
      .data_t(chk_res_t)
  ) u_st_res (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(res_push & end_store_i),
      .push_ready_o(st_res_push_ready),
      .push_data_i (res_data),
      .pop_valid_o (st_res_valid),
      .pop_ready_i (st_res.ready),
      .pop_data_o  (st_res.res),
      .count_o     (st_res_count)
  );

  // Element addresses
  logic ld_addr_valid;
  logic st_addr_valid;
  logic ld_addr_empty;
  logic st_addr_empty;

  ev_lsu_chk_buf #(
      .DEPTH (XLAT_DEPTH),
      .data_t(logic [VADDR_W-1:0])
  ) u_ld_addr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(addr_push & !visit_store_i),
      .push_ready_o(ld_addr_push_ready),
      .push_data_i (visit_vaddr_i),
      .pop_valid_o (ld_addr_valid),
      .pop_ready_i (ld_addr_ready_i),
      .pop_data_o  (ld_addr_o),
      .empty_o     (ld_addr_empty)
  );

  ev_lsu_chk_buf #(
      .DEPTH (XLAT_DEPTH),
      .data_t(logic [VADDR_W-1:0])
  ) u_st_addr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(addr_push & visit_store_i),
      .push_ready_o(st_addr_push_ready),
      .push_data_i (visit_vaddr_i),
      .pop_valid_o (st_addr_valid),
      .pop_ready_i (st_addr_ready_i),
      .pop_data_o  (st_addr_o),
      .empty_o     (st_addr_empty)
  );

  assign ld_addr_valid_o = rst_ni & ld_addr_valid;
  assign st_addr_valid_o = rst_ni & st_addr_valid;
  assign ld_res_taken_o = (ld_res_count == '0);
  assign st_res_taken_o = (st_res_count == '0);

  assign ld_xlat.valid = rst_ni & ld_xlat_valid;
  assign st_xlat.valid = rst_ni & st_xlat_valid;
  assign ld_res.valid = rst_ni & ld_res_valid;
  assign st_res.valid = rst_ni & st_res_valid;

  // Instructions between check result and retirement
  logic [INFLIGHT_W-1:0] inflight_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + INFLIGHT_W'(res_push) - INFLIGHT_W'(ld_retire_i) -
          INFLIGHT_W'(st_retire_i);
    end
  end

  assign idle_o = !cur_valid_q & (inflight_q == '0) & ld_buf_empty & st_buf_empty &
      ld_addr_empty & st_addr_empty & (ld_res_count == '0) & (st_res_count == '0);

endmodule
