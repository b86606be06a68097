// Mask bits of one source row from a lane unit to the mask assembly of ev_perm
interface ev_mask_if;
  import ev_pkg::*;

  localparam int unsigned ROW_ELEMS = ROW_BYTES;

  // Bit k belongs to element k of source row step of instruction id, lanes
  // concatenated, at the source SEW; active marks the bits to be written
  logic                  valid;
  logic  [     ID_W-1:0] id;
  logic                  last;
  logic  [   STEP_W-1:0] step;
  vsew_e                 sew;
  logic  [ROW_ELEMS-1:0] bits;
  logic  [ROW_ELEMS-1:0] active;

  // always taken: the lane unit pipelines cannot stall
  modport src(
      output valid,
      output id,
      output last,
      output step,
      output sew,
      output bits,
      output active
  );
  modport perm(input valid, input id, input last, input step, input sew, input bits, input active);
endinterface
