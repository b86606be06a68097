// Active bytes of one destination or source row: inside [vstart, limit) and, when masked, v0 set
module ev_lsu_rowmask
  import ev_pkg::*;
  import ev_lsu_pkg::*;
(
    // only the byte range, EEW and mask fields of the entry are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  lsu_instr_t                 instr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [     VLEN-1:0] v0_i,
    input  logic       [REL_ROW_W-1:0] row_i,
    output logic       [ROW_BYTES-1:0] mask_o
);

  localparam int unsigned ELEM_IDX_W = $clog2(VLEN);

  // mask bits of the row's elements
  logic [ELEM_IDX_W-1:0] first_elem;
  logic [ ROW_BYTES-1:0] row_bits;
  logic [ REL_ROW_W-1:0] field_row;

  // every segment field has the element layout of the first
  assign field_row = row_i & ~(REL_ROW_W'('1) << instr_i.field_shift);

  always_comb begin
    first_elem = ELEM_IDX_W'({field_row, BEAT_OFF_W'(0)} >> instr_i.eew);
    row_bits   = v0_i[first_elem+:ROW_BYTES];
  end

  always_comb begin
    for (int b = 0; b < ROW_BYTES; b++) begin
      logic [GRP_BYTE_W-1:0] byte_idx;
      logic in_body;
      logic bit_set;
      byte_idx  = GRP_BYTE_W'({field_row, BEAT_OFF_W'(b)});
      in_body   = (byte_idx >= instr_i.lo_byte) && (byte_idx < instr_i.hi_byte);
      bit_set   = row_bits[BEAT_OFF_W'(b)>>instr_i.eew];
      mask_o[b] = in_body && !instr_i.empty && (instr_i.vm || bit_set);
    end
  end

endmodule
