// Lane copy of v0. It follows the registered broadcast of every v0 row write,
// sends this lane's own v0 row writes out (registered), and gives the mask bits
// of one lane word.
module ev_v0_copy
  import ev_pkg::*;
  import ev_lane_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
           ev_v0_if.dst                  v0_bcast,
           ev_v0_if.src                  v0_wr,
    input  logic                         wr_valid_i,
    input  logic                         wr_row_i,
    input  logic        [    LANE_W-1:0] wr_word_i,
    input  logic        [LANE_BYTES-1:0] wr_be_i,
    input  logic        [WORD_IDX_W-1:0] word_i,
    input  logic        [           1:0] sew_i,
    output logic        [WORD_SLOTS-1:0] mask_o
);

  // Copy, contents need no reset
  logic [ROWS_PER_REG-1:0][ROW_BYTES-1:0][7:0] copy_q;

  always_ff @(posedge clk_i) begin
    if (v0_bcast.valid) begin
      for (int unsigned b = 0; b < ROW_BYTES; b++) begin
        if (v0_bcast.be[b]) copy_q[v0_bcast.row[0]][b] <= v0_bcast.data[b*8+:8];
      end
    end
  end

  // Own writes out to the broadcast
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      v0_wr.valid <= 1'b0;
    end else begin
      v0_wr.valid <= wr_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      v0_wr.row <= ROW_IDX_W'(wr_row_i);
      v0_wr.data <= '0;
      v0_wr.data[LANE*LANE_W+:LANE_W] <= wr_word_i;
      v0_wr.be <= '0;
      v0_wr.be[LANE*LANE_BYTES+:LANE_BYTES] <= wr_be_i;
    end
  end

  // Mask bits of lane word word_i: 8 >> sew bits starting at bit word_i << (3 - sew),
  // which always sit inside one byte of v0
  logic [VLENB-1:0][7:0] copy_bytes;
  logic [WORD_IDX_W-1:0] byte_idx;
  logic [2:0] bit_ofs;
  logic [7:0] mask_byte;

  assign copy_bytes = copy_q;
  assign byte_idx = word_i >> sew_i;
  assign bit_ofs = 3'(word_i << (2'd3 - sew_i));
  assign mask_byte = copy_bytes[byte_idx];
  assign mask_o = mask_byte >> bit_ofs;

endmodule
