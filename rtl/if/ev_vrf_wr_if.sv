// Row write into the register file from a shared unit (LSU, later ev_perm and ev_red)
interface ev_vrf_wr_if;
  import ev_pkg::*;

  logic                 valid;
  logic                 ready;
  logic [     ID_W-1:0] id;
  logic [ROW_IDX_W-1:0] row;
  logic [    ROW_W-1:0] data;
  logic [ROW_BYTES-1:0] be;

  // ready never depends on valid in the same cycle
  modport src(output valid, output id, output row, output data, output be, input ready);
  modport lane(input valid, input id, input row, input data, input be, output ready);
endinterface
