// vs2 words from ev_red to one lane's reduction engine, and the lane's result back
interface ev_red_lane_if;
  import ev_pkg::*;

  // Held by ev_red for the whole instruction
  red_op_e                  op;
  vsew_e                    sew;
  logic                     widen;
  logic    [           2:0] frm;
  logic    [           2:0] rows_log;

  // This lane's word of each vs2 row in row order, with one active bit per element
  logic                     row_valid;
  logic    [    LANE_W-1:0] row_word;
  logic    [LANE_BYTES-1:0] row_active;
  logic                     row_taken;

  // The lane tree result in element 0 at the result width, present when any
  // element of the lane was active
  logic                     res_valid;
  logic    [    LANE_W-1:0] res_word;
  logic                     res_present;
  logic    [  FFLAGS_W-1:0] res_fflags;

  // ev_red offers a row only while it holds a credit of the lane's row queue
  modport red(
      output op,
      output sew,
      output widen,
      output frm,
      output rows_log,
      output row_valid,
      output row_word,
      output row_active,
      input row_taken,
      input res_valid,
      input res_word,
      input res_present,
      input res_fflags
  );
  modport lane(
      input op,
      input sew,
      input widen,
      input frm,
      input rows_log,
      input row_valid,
      input row_word,
      input row_active,
      output row_taken,
      output res_valid,
      output res_word,
      output res_present,
      output res_fflags
  );
endinterface
