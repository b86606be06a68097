// Response records pushed at entry, in program order
interface ev_resp_if;
  import ev_pkg::*;

  logic        valid;
  logic        ready;
  resp_entry_t entry;

  modport seq(output valid, output entry, input ready);
  modport cmt(input valid, input entry, output ready);
endinterface
