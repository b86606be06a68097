// Transfer plan of a pipe, from its plan queue to the stage that walks the data beats
interface ev_lsu_plan_if;
  import ev_lsu_pkg::*;

  logic  valid;
  logic  ready;
  // Transfers are whole structs; the beat stage reads only its own fields.
  /* verilator lint_off UNUSEDSIGNAL */
  xfer_t xfer;
  /* verilator lint_on UNUSEDSIGNAL */

  modport src(output valid, output xfer, input ready);
  modport dst(input valid, input xfer, output ready);
endinterface
