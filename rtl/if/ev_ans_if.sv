// Page check answer of the memory instruction waiting at entry
interface ev_ans_if;
  import ev_pkg::*;

  logic     valid;
  mem_ans_t ans;

  modport lsu(output valid, output ans);
  modport dst(input valid, input ans);
endinterface
