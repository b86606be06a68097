// Lane micro-op channel from the sequencer to one lane
interface ev_uop_if;
  import ev_pkg::*;

  logic      valid;
  logic      ready;
  lane_uop_t uop;

  // ready never depends on valid in the same cycle
  modport seq(output valid, output uop, input ready);
  modport lane(input valid, input uop, output ready);
endinterface
