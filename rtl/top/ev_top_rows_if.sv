// Register writes and the LSU's register read of one cycle, each with the allocation
// number of its instruction, from ev_top_row_track to the row order checks
interface ev_top_rows_if #(
    parameter int unsigned AGE_W = 32,
    parameter int unsigned NUM_WRITES = 1
);
  import ev_pkg::*;

  logic                                 rd_fire;
  logic [ ROW_IDX_W-1:0]                rd_row;
  logic [     AGE_W-1:0]                rd_age;
  logic [NUM_WRITES-1:0]                write_valid;
  logic [NUM_WRITES-1:0][ROW_IDX_W-1:0] write_row;
  logic [NUM_WRITES-1:0][    AGE_W-1:0] write_age;

  modport chk(
      input rd_fire,
      input rd_row,
      input rd_age,
      input write_valid,
      input write_row,
      input write_age
  );
endinterface
