// Micro-op and instruction completion reported to ev_cmt
interface ev_done_if;
  import ev_pkg::*;

  logic                valid;
  logic [    ID_W-1:0] id;
  logic                last;
  logic [FFLAGS_W-1:0] fflags;
  logic                vxsat;

  modport unit(output valid, output id, output last, output fflags, output vxsat);
  modport cmt(input valid, input id, input last, input fflags, input vxsat);
endinterface
