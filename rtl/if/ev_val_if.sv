// Scalar result of vmv.x.s, vfmv.f.s, vcpop.m or vfirst.m for its pending response
interface ev_val_if;
  import ev_pkg::*;

  // values arrive in program order, one per pending value response
  logic            valid;
  logic [XLEN-1:0] value;

  modport src(output valid, output value);
  modport cmt(input valid, input value);
endinterface
