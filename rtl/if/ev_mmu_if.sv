// Translation requests, responses and micro-TLB flush
interface ev_mmu_if;
  import ev_pkg::*;

  logic                req_valid;
  logic                req_ready;
  logic [   VPN_W-1:0] req_vpn;
  logic                req_store;

  // responses come back in request order and are always taken
  logic                resp_valid;
  logic [   PPN_W-1:0] resp_ppn;
  logic [PGSIZE_W-1:0] resp_size;
  logic                resp_read;
  logic                resp_write;
  logic                resp_page_fault;
  logic                resp_access_fault;

  logic                flush_req;
  logic                flush_ack;

  modport lsu(
      output req_valid,
      output req_vpn,
      output req_store,
      input req_ready,
      input resp_valid,
      input resp_ppn,
      input resp_size,
      input resp_read,
      input resp_write,
      input resp_page_fault,
      input resp_access_fault,
      input flush_req,
      output flush_ack
  );
  modport mmu(
      input req_valid,
      input req_vpn,
      input req_store,
      output req_ready,
      output resp_valid,
      output resp_ppn,
      output resp_size,
      output resp_read,
      output resp_write,
      output resp_page_fault,
      output resp_access_fault,
      output flush_req,
      input flush_ack
  );
endinterface
