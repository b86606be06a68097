// Shares the LSU's register read port between the page checker's index reads
// and the write pipe's store data reads
module ev_lsu_rdarb
  import ev_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    ev_vrf_rd_if.lane idx_rd,
    ev_vrf_rd_if.lane data_rd,
    ev_vrf_rd_if.src vrf_rd
);

  localparam int unsigned OWNER_DEPTH = 4;

  // Owners of the reads in flight, oldest first
  logic owner_space;
  logic owner_valid;
  logic owner_idx;
  logic [$clog2(OWNER_DEPTH+1)-1:0] unused_owner_count;
  logic grant_idx;
  logic fire;

  // Index reads go first, because entry waits for the answer they lead to
  assign grant_idx = idx_rd.req_valid;
  assign vrf_rd.req_valid = rst_ni & owner_space & (idx_rd.req_valid | data_rd.req_valid);
  assign vrf_rd.req_id = grant_idx ? idx_rd.req_id : data_rd.req_id;
  assign vrf_rd.req_row = grant_idx ? idx_rd.req_row : data_rd.req_row;
  assign idx_rd.req_ready = rst_ni & owner_space & vrf_rd.req_ready;
  assign data_rd.req_ready = rst_ni & owner_space & vrf_rd.req_ready & !idx_rd.req_valid;
  assign fire = vrf_rd.req_valid & vrf_rd.req_ready;

  ev_fifo #(
      .DEPTH (OWNER_DEPTH),
      .data_t(logic)
  ) u_owner (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(fire),
      .push_ready_o(owner_space),
      .push_data_i (grant_idx),
      .pop_valid_o (owner_valid),
      .pop_ready_i (vrf_rd.resp_valid),
      .pop_data_o  (owner_idx),
      .count_o     (unused_owner_count)
  );

  // Responses
  assign idx_rd.resp_valid  = vrf_rd.resp_valid & owner_valid & owner_idx;
  assign idx_rd.resp_data   = vrf_rd.resp_data;
  assign data_rd.resp_valid = vrf_rd.resp_valid & owner_valid & !owner_idx;
  assign data_rd.resp_data  = vrf_rd.resp_data;

endmodule
