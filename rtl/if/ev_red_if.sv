// Whole instructions from the RED unit queue to ev_red
interface ev_red_if;
  import ev_pkg::*;

  logic       valid;
  logic       ready;
  red_instr_t instr;

  modport src(output valid, output instr, input ready);
  modport dst(input valid, input instr, output ready);
endinterface
