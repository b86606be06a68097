// Translations from the page checker to a pipe, one per page visit in visit order
interface ev_xlat_if;
  import ev_pkg::*;

  logic  valid;
  logic  ready;
  xlat_t xlat;

  modport src(output valid, output xlat, input ready);
  modport dst(input valid, input xlat, output ready);
endinterface
