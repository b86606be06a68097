// Write of a v0 row, broadcast to every copy of v0
interface ev_v0_if;
  import ev_pkg::*;

  logic                 valid;
  logic [ROW_IDX_W-1:0] row;
  logic [    ROW_W-1:0] data;
  logic [ROW_BYTES-1:0] be;

  modport src(output valid, output row, output data, output be);
  modport dst(input valid, input row, input data, input be);
endinterface
