// Byte-range check of one transfer against the older in-flight instructions of the other pipe
module ev_lsu_ovl
  import ev_pkg::*;
  import ev_lsu_pkg::*;
(
    // transfers are beat aligned
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [      PADDR_W-1:0] addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           two_beats_i,
    // the first and last block of a unit-stride access start and end at its own bytes
    input  logic                           clip_lo_i,
    input  logic                           clip_hi_i,
    input  logic       [PAGE_OFFSET_W-1:0] first_byte_i,
    input  logic       [PAGE_OFFSET_W-1:0] last_byte_i,
    input  logic       [        ORD_W-1:0] before_i,
    input  logic       [        ORD_W-1:0] other_taken_i,
    input  lsu_range_t                     range_i      [TAB_DEPTH],
    output logic                           block_o
);

  logic [PAGE_OFFSET_W-1:0] lo;
  logic [PAGE_OFFSET_W-1:0] hi;
  logic [FRAME_W-1:0] frame;
  logic [TAB_DEPTH-1:0] hit;

  assign frame = addr_i[PADDR_W-1:PAGE_OFFSET_W];
  logic [PAGE_OFFSET_W-1:0] block_lo;
  logic [PAGE_OFFSET_W-1:0] block_hi;

  assign block_lo = {addr_i[PAGE_OFFSET_W-1:BEAT_OFF_W], BEAT_OFF_W'(0)};
  assign block_hi = block_lo +
      (two_beats_i ? PAGE_OFFSET_W'(2 * ROW_BYTES - 1) : PAGE_OFFSET_W'(ROW_BYTES - 1));

  // Bytes of the block outside the access are read and dropped, or written with a
  // zero strobe, so they need no order against the other pipe. This keeps a
  // misaligned load from waiting on the last bytes of the store before it.
  assign lo = clip_lo_i ? first_byte_i : block_lo;
  assign hi = clip_hi_i ? last_byte_i : block_hi;

  always_comb begin
    for (int i = 0; i < TAB_DEPTH; i++) begin
      logic older;
      logic [1:0] seg_hit;
      older = !ord_reached(range_i[i].order, before_i);
      for (int s = 0; s < 2; s++) begin
        seg_hit[s] = range_i[i].seg_used[s] && (lo <= range_i[i].seg_hi[s]) &&
            (range_i[i].seg_lo[s] <= hi) &&
            (!range_i[i].seg_known[s] || (range_i[i].seg_frame[s] == frame));
      end
      hit[i] = range_i[i].active && older && (range_i[i].all_mem || (|seg_hit));
    end
  end

  // an older instruction of the other pipe that is not in its table yet blocks as well
  assign block_o = (|hit) || !ord_reached(other_taken_i, before_i);

endmodule
