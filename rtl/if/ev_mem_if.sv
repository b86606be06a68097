// Memory instruction to the page checker (at entry) or to a pipe (at dispatch)
interface ev_mem_if;
  import ev_pkg::*;

  logic       valid;
  logic       ready;
  mem_instr_t instr;

  // entry channel only: some queued or in-flight instruction still writes v0
  logic       v0_busy;

  modport src(output valid, output instr, output v0_busy, input ready);
  modport dst(input valid, input instr, input v0_busy, output ready);
endinterface
