// Scoreboard registration, release and row permissions
interface ev_sb_if;
  import ev_pkg::*;

  // registration at dispatch, in program order
  logic alloc_valid;
  logic [ID_W-1:0] alloc_id;
  sb_entry_t alloc_entry;

  // release at completion, in program order
  logic free_valid;
  logic [ID_W-1:0] free_id;

  // row a of source slot s of instruction i may be read when a < src_lim[i][s];
  // destination row a may be written when a < dst_lim[i]
  logic [NUM_SRC-1:0][ROW_LIM_W-1:0] src_lim[NUM_IDS];
  logic [ROW_LIM_W-1:0] dst_lim[NUM_IDS];

  modport sb(
      input alloc_valid,
      input alloc_id,
      input alloc_entry,
      input free_valid,
      input free_id,
      output src_lim,
      output dst_lim
  );
  modport seq(
      output alloc_valid,
      output alloc_id,
      output alloc_entry,
      input free_valid,
      input free_id,
      input src_lim,
      input dst_lim
  );
  modport cmt(input alloc_valid, input alloc_id, output free_valid, output free_id);
  modport unit(input src_lim, input dst_lim);
endinterface
