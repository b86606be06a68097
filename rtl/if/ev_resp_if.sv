// Response records pushed at entry, in program order
interface ev_resp_if;
  import ev_pkg::*;

  logic        valid;
  logic        ready;
  resp_entry_t entry;
  // room for one more record behind the one offered now
  logic        spare;

  modport seq(output valid, output entry, input ready, input spare);
  modport cmt(input valid, input entry, output ready, output spare);
endinterface
