// Read-out network of the segment buffer. The bank is shifted down to the field,
// and unit i of the field is picked at byte i * (nf + 1) * EEW, a fixed pattern
// per nf and EEW. It has no state, so the field row reaches the row write
// stage in the cycle the bank is read.
module ev_lsu_seg_pick
  import ev_pkg::*;
  import ev_lsu_pkg::*;
(
    input  logic [ SEG_BANK_W-1:0] bank_i,
    input  logic [SEG_SHIFT_W-1:0] amount_i,
    input  logic [  SEG_CFG_W-1:0] config_i,
    output logic [      ROW_W-1:0] data_o
);

  localparam int unsigned BANK_BYTES = SEG_BANK_ROWS * ROW_BYTES;

  logic [SEG_BANK_W-1:0] shifted;

  always_comb begin
    shifted = bank_i;
    for (int k = 0; k < SEG_SHIFT_W; k++) begin
      if (amount_i[k]) shifted = shifted >> (8 * (1 << k));
    end
  end

  always_comb begin
    for (int b = 0; b < ROW_BYTES; b++) begin
      logic [(1<<SEG_CFG_W)-1:0][7:0] pick;
      for (int n = 0; n < 8; n++) begin
        for (int e = 0; e < 4; e++) begin
          int unsigned unit_bytes;
          int unsigned src;
          unit_bytes = 1 << e;
          src = (b / unit_bytes) * (n + 1) * unit_bytes + (b % unit_bytes);
          pick[n*4+e] = (src < BANK_BYTES) ? shifted[src*8+:8] : 8'h00;
        end
      end
      data_o[b*8+:8] = pick[config_i];
    end
  end

endmodule
