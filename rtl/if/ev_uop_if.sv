// Lane micro-op channel from the sequencer to one lane
interface ev_uop_if;
  import ev_pkg::*;

  logic valid;
  logic ready;
  lane_uop_t uop;

  // unit_ready[u] is registered: the operand queue of lane unit u takes a micro-op.
  // ready is unit_ready of the offered micro-op's unit and never depends on valid.
  // A lane drives only unit_ready, and ev_top picks ready from the four lanes' AND.
  logic [NUM_LANE_UNITS-1:0] unit_ready;

  modport seq(output valid, output uop, input ready, input unit_ready);
  modport lane(input valid, input uop, output unit_ready);
endinterface
