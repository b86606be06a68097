// Assembled destination rows of the read pipe, from the emit queue to the row write stage
interface ev_lsu_emit_if;
  import ev_lsu_pkg::*;

  logic      valid;
  logic      ready;
  lsu_emit_t head;

  modport src(output valid, output head, input ready);
  modport dst(input valid, input head, output ready);
endinterface
