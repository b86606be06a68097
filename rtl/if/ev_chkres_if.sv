// Check result of one memory instruction from the page checker to a pipe
interface ev_chkres_if;
  import ev_pkg::*;

  logic     valid;
  logic     ready;
  chk_res_t res;

  modport src(output valid, output res, input ready);
  modport dst(input valid, input res, output ready);
endinterface
