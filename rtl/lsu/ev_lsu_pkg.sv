// Types and sizes shared by the read and write pipes of ev_lsu
package ev_lsu_pkg;
  import ev_pkg::*;

  // Instruction table of one pipe
  localparam int unsigned TAB_DEPTH = 8;
  localparam int unsigned TAB_IDX_W = $clog2(TAB_DEPTH);
  localparam int unsigned TAB_PTR_W = TAB_IDX_W + 1;

  // Program order of memory instructions, counted per kind at the page checker entry
  localparam int unsigned ORD_W = 7;
  localparam int unsigned ORDQ_DEPTH = 32;

  // Group bytes, rows and beats
  localparam int unsigned GRP_BYTE_W = 13;
  localparam int unsigned REL_ROW_W = 5;
  localparam int unsigned BEAT_OFF_W = $clog2(ROW_BYTES);
  localparam int unsigned PIECE_LEN_W = BEAT_OFF_W + 1;
  localparam int unsigned FRAME_W = PADDR_W - PAGE_OFFSET_W;
  localparam int unsigned BLOCK_OFF_W = $clog2(BURST_BYTES);

  // Segment fields, counted per instruction in element and field order
  localparam int unsigned FIELD_SHIFT_W = 3;
  localparam int unsigned SEQ_W = VL_W + 3;

  // Segment buffer bank of the read pipe and the controls of its read-out:
  // the shift in bytes and the nf and EEW that choose the pick pattern
  localparam int unsigned SEG_BANK_ROWS = 8;
  localparam int unsigned SEG_BANK_W = SEG_BANK_ROWS * ROW_W;
  localparam int unsigned SEG_SHIFT_W = 6;
  localparam int unsigned SEG_CFG_W = 5;

  // Transfer bookkeeping
  localparam int unsigned PLAN_DEPTH = MAX_READS + 8;
  localparam int unsigned MAX_WRITES = 32;
  localparam int unsigned OUT_CNT_W = $clog2(MAX_READS + 1);
  localparam int unsigned AR_DEPTH = 2;
  localparam int unsigned AW_DEPTH = 2;
  localparam int unsigned RQ_DEPTH = 2;
  localparam int unsigned EMITQ_DEPTH = 4;
  localparam int unsigned ROWBUF_DEPTH = 8;
  localparam int unsigned ROWBUF_CNT_W = $clog2(ROWBUF_DEPTH + 1);

  // What a transfer does: moves data, only steps the rows of a page never accessed,
  // only walks the pages of an inactive element, or closes the instruction
  typedef enum logic [1:0] {
    XFER_DATA    = 2'd0,
    XFER_PHANTOM = 2'd1,
    XFER_SKIP    = 2'd2,
    XFER_MARKER  = 2'd3
  } xfer_kind_e;

  // Memory instruction as a pipe holds it
  typedef struct packed {
    logic [ID_W-1:0]          id;
    logic                     strided;
    // indexed accesses are walked like strided ones, with the address of every
    // element taken from the page checker
    logic                     indexed;
    logic                     empty;
    vsew_e                    eew;
    logic                     vm;
    logic [VSTART_W-1:0]      vstart;
    logic [VL_W-1:0]          limit;
    // first element (segment) wholly on the second page of a contiguous access
    // and whether the one below it straddles the boundary, from the check result
    logic [VL_W-1:0]          split_elem;
    logic                     split_straddle;
    logic [REG_IDX_W-1:0]     vd;
    logic [REL_ROW_W-1:0]     rows;
    logic [GRP_BYTE_W-1:0]    lo_byte;
    logic [GRP_BYTE_W-1:0]    hi_byte;
    logic [REL_ROW_W-1:0]     last_row;
    // a unit-stride access walks from its first active byte and keeps the page
    // offset of its base for row numbers and rotation, a strided one walks from its base
    logic [VADDR_W-1:0]       first_va;
    logic [PAGE_OFFSET_W-1:0] base_off;
    logic [XLEN-1:0]          stride;
    // low bits of the last byte address, for the 8 KiB block span and the page offset
    logic [PAGE_OFFSET_W:0]   last_off;
    logic [ORD_W-1:0]         other_before;
    // segment accesses: fields after the first, log2 of the rows per field, and
    // the store data reads of the instruction, one per segment field
    logic                     seg;
    logic [2:0]               nf;
    logic [FIELD_SHIFT_W-1:0] field_shift;
    logic [SEQ_W-1:0]         reads;
    // rows of the memory range counted from the base, as for vse8 of the same
    // bytes (the field rows of any other access)
    logic [REL_ROW_W-1:0]     stream_first;
    logic [REL_ROW_W-1:0]     stream_last;
  } lsu_instr_t;

  // Physical byte ranges an in-flight instruction holds, as 4 KiB frame and offsets
  typedef struct packed {
    logic                          active;
    logic                          all_mem;
    logic [ORD_W-1:0]              order;
    logic [1:0]                    seg_used;
    logic [1:0][PAGE_OFFSET_W-1:0] seg_lo;
    logic [1:0][PAGE_OFFSET_W-1:0] seg_hi;
    logic [1:0]                    seg_known;
    logic [1:0][FRAME_W-1:0]       seg_frame;
  } lsu_range_t;

  // One transfer as the address generator builds it (virtual) and issues it (physical)
  typedef struct packed {
    xfer_kind_e             kind;
    logic [TAB_IDX_W-1:0]   tab;
    logic                   two_beats;
    logic                   strided;
    logic                   seg;
    logic [REL_ROW_W-1:0]   row;
    logic [BEAT_OFF_W-1:0]  rot;
    logic [BEAT_OFF_W-1:0]  start;
    logic [PIECE_LEN_W-1:0] len;
    logic                   pop_after;
    logic [SEQ_W-1:0]       seq;
    logic                   first;
    logic                   last;
    logic [VADDR_W-1:0]     addr;
  } xfer_t;

  // Destination row of a load as the row assembly emits it. A final entry without
  // a row only closes its instruction.
  typedef struct packed {
    logic                 has_row;
    logic                 final_row;
    logic [TAB_IDX_W-1:0] tab;
    logic [REL_ROW_W-1:0] row;
    logic [ROW_W-1:0]     data;
    logic [ROW_BYTES-1:0] rcv;
  } lsu_emit_t;

  // Store data row waiting for its beats
  typedef struct packed {
    logic [TAB_IDX_W-1:0] tab;
    logic [REL_ROW_W-1:0] row;
    logic [SEQ_W-1:0]     seq;
    logic [ROW_BYTES-1:0] be;
  } row_tag_t;

  typedef struct packed {
    row_tag_t         tag;
    logic [ROW_W-1:0] data;
  } row_buf_t;

  // First row of the group byte range
  function automatic logic [REL_ROW_W-1:0] first_row(logic [GRP_BYTE_W-1:0] lo_byte);
    return REL_ROW_W'(lo_byte >> BEAT_OFF_W);
  endfunction

  // Signed distance test of two order counts: a is at or past b
  function automatic logic ord_reached(logic [ORD_W-1:0] a, logic [ORD_W-1:0] b);
    logic [ORD_W-1:0] diff;
    diff = a - b;
    return !diff[ORD_W-1];
  endfunction

endpackage
