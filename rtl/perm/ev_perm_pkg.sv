// Types and helpers shared by the submodules of ev_perm
package ev_perm_pkg;
  import ev_pkg::*;

  // Row geometry
  localparam int unsigned ROW_ELEMS = ROW_BYTES;
  localparam int unsigned ELEM_IDX_W = $clog2(ROW_ELEMS);
  localparam int unsigned BUF_ROWS = MAX_STEPS;
  localparam int unsigned BUF_IDX_W = $clog2(BUF_ROWS);
  localparam int unsigned MASK_BITS = VLEN;
  localparam int unsigned EIDX_W = $clog2(VLMAX_MAX) + 1;

  // VRF reads in flight, shared by the load phase and the mask writer
  localparam int unsigned PERM_READS = 8;

  // Mask writer queues. The lane sequencer of each compare unit holds one credit
  // per entry of that unit's job queue, so the queue can never overflow.
  localparam int unsigned MJOB_DEPTH = 2;
  localparam int unsigned MASK_CREDITS = MJOB_DEPTH;
  localparam int unsigned MFLIGHT_DEPTH = 4;

  // Where one element of a destination row takes its value
  typedef enum logic [2:0] {
    ESRC_NONE   = 3'd0,
    ESRC_ROW    = 3'd1,
    ESRC_ZERO   = 3'd2,
    ESRC_SCALAR = 3'd3,
    ESRC_AUX    = 3'd4
  } elem_src_e;

  typedef struct packed {
    elem_src_e             src;
    logic [BUF_IDX_W-1:0]  row;
    logic [ELEM_IDX_W-1:0] pos;
    logic [EIDX_W-1:0]     aux;
  } plan_elem_t;

  typedef plan_elem_t [ROW_ELEMS-1:0] plan_row_t;

  // Local buffers the load phase fills
  typedef enum logic [1:0] {
    BUF_DATA  = 2'd0,
    BUF_INDEX = 2'd1,
    BUF_V0    = 2'd2
  } buf_e;

  // Read tag, one per VRF read in flight
  typedef struct packed {
    logic                 mask_wr;
    buf_e                 target;
    logic [BUF_IDX_W-1:0] row;
  } rd_tag_t;

  // One destination mask row for read-modify-write. last marks the last row
  // of its instruction, after which the writer reports progress and done.
  typedef struct packed {
    logic [ID_W-1:0]      id;
    logic [ROW_IDX_W-1:0] row;
    logic [ROW_W-1:0]     bits;
    logic [ROW_W-1:0]     en;
    logic                 last;
  } mask_job_t;

  // One row on its way to the write port. A mask writer row marks the last row
  // of its instruction, and an engine row carries the rows of its instruction
  // that are written once it is.
  typedef struct packed {
    logic                  mask_wr;
    logic                  last;
    logic [STEP_CNT_W-1:0] count;
    logic [ID_W-1:0]       id;
    logic [ROW_IDX_W-1:0]  row;
    logic [ROW_W-1:0]      data;
    logic [ROW_BYTES-1:0]  be;
  } wr_entry_t;

  // Registers of a group at LMUL, one for the fractional settings
  function automatic logic [4:0] group_regs(vlmul_e lmul);
    if (lmul[2]) return 5'd1;
    return 5'd1 << lmul[1:0];
  endfunction

  function automatic logic [STEP_CNT_W-1:0] group_rows(vlmul_e lmul);
    return STEP_CNT_W'(group_regs(lmul)) << 1;
  endfunction

  // vsew_e bit 2 marks the reserved encodings, which never get this far
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [EIDX_W-1:0] vlmax(vsew_e sew, vlmul_e lmul);
    logic [EIDX_W-1:0] per_reg;
    per_reg = EIDX_W'(VLENB) >> sew[1:0];
    if (lmul[2]) return per_reg >> (3'd0 - lmul);
    return per_reg << lmul[1:0];
  endfunction

  // Byte enables of the active elements of a row
  function automatic logic [ROW_BYTES-1:0] elem_be(vsew_e sew, logic [ROW_ELEMS-1:0] act);
    logic [ROW_BYTES-1:0] be;
    for (int b = 0; b < ROW_BYTES; b++) be[b] = act[b>>sew[1:0]];
    return be;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Bytes with any enabled bit
  function automatic logic [ROW_BYTES-1:0] bits_be(logic [ROW_W-1:0] en);
    logic [ROW_BYTES-1:0] be;
    for (int b = 0; b < ROW_BYTES; b++) be[b] = |en[8*b+:8];
    return be;
  endfunction

  // Count of the set bits below each position of a row, in five adder levels
  typedef logic [ROW_ELEMS-1:0][ELEM_IDX_W:0] prefix_t;

  function automatic prefix_t prefix_count(logic [ROW_ELEMS-1:0] bits);
    prefix_t sum;
    prefix_t next;
    for (int k = 0; k < ROW_ELEMS; k++) sum[k] = (k == 0) ? '0 : (ELEM_IDX_W + 1)'(bits[k-1]);
    for (int d = 1; d < ROW_ELEMS; d = d * 2) begin
      next = sum;
      for (int k = d; k < ROW_ELEMS; k++) next[k] = sum[k] + sum[k-d];
      sum = next;
    end
    return sum;
  endfunction

endpackage
