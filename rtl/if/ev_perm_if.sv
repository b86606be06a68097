// Whole instructions from the PERM unit queue to ev_perm
interface ev_perm_if;
  import ev_pkg::*;

  logic        valid;
  logic        ready;
  perm_instr_t instr;

  modport src(output valid, output instr, input ready);
  modport dst(input valid, input instr, output ready);
endinterface
