// Mask bits of one lane unit to ev_perm, registered, with this lane's slots placed
// at their element positions in the row; ev_top ORs the four lanes
module ev_lane_mask_out
  import ev_pkg::*;
  import ev_lane_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           valid_i,
    input unit_tag_t                      tag_i,
    input logic          [WORD_SLOTS-1:0] bits_i,
          ev_mask_if.src                  mask
);

  localparam int unsigned ROW_ELEMS = ROW_BYTES;

  logic [ROW_ELEMS-1:0] row_bits;
  logic [ROW_ELEMS-1:0] row_active;

  // The write fields of the tag are not needed for mask bits
  logic unused_tag;
  assign unused_tag = ^{tag_i.row, tag_i.be, tag_i.writes, tag_i.red};

  // Slot k of lane word LANE is element LANE * (8 >> sew) + k of the row
  always_comb begin
    row_bits   = '0;
    row_active = '0;
    for (int unsigned k = 0; k < WORD_SLOTS; k++) begin
      if (k < (WORD_SLOTS >> tag_i.sew)) begin
        row_bits[(LANE*(WORD_SLOTS>>tag_i.sew))+k]   = bits_i[k];
        row_active[(LANE*(WORD_SLOTS>>tag_i.sew))+k] = tag_i.active[k];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mask.valid <= 1'b0;
    end else begin
      mask.valid <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      mask.id <= tag_i.id;
      mask.last <= tag_i.last;
      mask.step <= tag_i.step;
      mask.sew <= tag_i.sew;
      mask.bits <= row_bits;
      mask.active <= row_active;
    end
  end

endmodule
