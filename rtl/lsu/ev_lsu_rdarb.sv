// Shares the LSU's register read port between the page checker's index reads
// and the write pipe's store data reads. The granted request waits in a
// two-entry queue whose head drives the port, so the request leaves a flop and
// the lanes' ready reaches only the queue.
module ev_lsu_rdarb
  import ev_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    ev_vrf_rd_if.lane idx_rd,
    ev_vrf_rd_if.lane data_rd,
    ev_vrf_rd_if.src vrf_rd
);

  localparam int unsigned OWNER_DEPTH = 8;
  localparam int unsigned PORT_DEPTH = 2;

  typedef struct packed {
    logic [ID_W-1:0]      id;
    logic [ROW_IDX_W-1:0] row;
  } rd_req_t;

  // Owners of the reads queued or in flight, oldest first
  logic owner_space;
  logic owner_valid;
  logic owner_idx;
  logic [$clog2(OWNER_DEPTH+1)-1:0] unused_owner_count;
  logic port_space;
  logic grant_idx;
  rd_req_t granted;
  logic take;

  // Index reads go first, because entry waits for the answer they lead to
  assign grant_idx = idx_rd.req_valid;
  assign granted = grant_idx ?
      '{id: idx_rd.req_id, row: idx_rd.req_row} :
      '{id: data_rd.req_id, row: data_rd.req_row};
  assign take = rst_ni & owner_space & port_space & (idx_rd.req_valid | data_rd.req_valid);
  assign idx_rd.req_ready = rst_ni & owner_space & port_space;
  assign data_rd.req_ready = rst_ni & owner_space & port_space & !idx_rd.req_valid;

  ev_fifo #(
      .DEPTH (OWNER_DEPTH),
      .data_t(logic)
  ) u_owner (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(take),
      .push_ready_o(owner_space),
      .push_data_i (grant_idx),
      .pop_valid_o (owner_valid),
      .pop_ready_i (vrf_rd.resp_valid),
      .pop_data_o  (owner_idx),
      .count_o     (unused_owner_count)
  );

  // Port queue. Two entries keep one request a cycle while the lanes stay ready.
  logic port_valid;
  rd_req_t port_head;
  logic [$clog2(PORT_DEPTH+1)-1:0] unused_port_count;

  ev_fifo #(
      .DEPTH (PORT_DEPTH),
      .data_t(rd_req_t)
  ) u_port (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(take),
      .push_ready_o(port_space),
      .push_data_i (granted),
      .pop_valid_o (port_valid),
      .pop_ready_i (vrf_rd.req_ready),
      .pop_data_o  (port_head),
      .count_o     (unused_port_count)
  );

  assign vrf_rd.req_valid = rst_ni & port_valid;
  assign vrf_rd.req_id = port_head.id;
  assign vrf_rd.req_row = port_head.row;

  // Responses
  assign idx_rd.resp_valid = vrf_rd.resp_valid & owner_valid & owner_idx;
  assign idx_rd.resp_data = vrf_rd.resp_data;
  assign data_rd.resp_valid = vrf_rd.resp_valid & owner_valid & !owner_idx;
  assign data_rd.resp_data = vrf_rd.resp_data;

endmodule
