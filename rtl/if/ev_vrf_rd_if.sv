// Row read from the register file by a shared unit (store data, later indices)
interface ev_vrf_rd_if;
  import ev_pkg::*;

  logic                 req_valid;
  logic                 req_ready;
  logic [     ID_W-1:0] req_id;
  logic [ROW_IDX_W-1:0] req_row;

  // responses come back in request order, two or three cycles after the request
  // is taken, and are always taken
  logic                 resp_valid;
  logic [    ROW_W-1:0] resp_data;

  modport src(
      output req_valid,
      output req_id,
      output req_row,
      input req_ready,
      input resp_valid,
      input resp_data
  );
  modport lane(
      input req_valid,
      input req_id,
      input req_row,
      output req_ready,
      output resp_valid,
      output resp_data
  );
endinterface
