// Per-instruction row progress reported by one unit to the scoreboard
interface ev_prog_if;
  import ev_pkg::*;

  // rd_count steps of instruction rd_id have read all their source rows
  logic                  rd_valid;
  logic [      ID_W-1:0] rd_id;
  logic [STEP_CNT_W-1:0] rd_count;

  // wr_count destination rows of instruction wr_id are written
  logic                  wr_valid;
  logic [      ID_W-1:0] wr_id;
  logic [STEP_CNT_W-1:0] wr_count;

  modport unit(
      output rd_valid,
      output rd_id,
      output rd_count,
      output wr_valid,
      output wr_id,
      output wr_count
  );
  modport sb(
      input rd_valid,
      input rd_id,
      input rd_count,
      input wr_valid,
      input wr_id,
      input wr_count
  );
endinterface
