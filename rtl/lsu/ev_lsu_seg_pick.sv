// Read-out network of the segment buffer. Byte k of unit i of field f comes from
// bank byte (i * (nf + 1) + f) * EEW + k, so over every nf, EEW and field each
// output byte has a fixed set of at most 74 source bytes, and it takes one of
// them by an AND-OR choice. The choice is decoded from nf, EEW and the shift
// amount f * EEW, and the network has no state.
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
  localparam int unsigned FIELDS = 8;
  localparam int unsigned EEWS = 4;

  // Shape and field decode. The buffer only gives amounts f * EEW with f up to
  // nf, and any other amount picks nothing.
  logic [FIELDS-1:0][EEWS-1:0][FIELDS-1:0] hit;

  always_comb begin
    for (int n = 0; n < FIELDS; n++) begin
      for (int e = 0; e < EEWS; e++) begin
        for (int f = 0; f < FIELDS; f++) begin
          hit[n][e][f] = (f <= n) && (config_i == SEG_CFG_W'(n * EEWS + e)) &&
              (amount_i == SEG_SHIFT_W'(f << e));
        end
      end
    end
  end

  // Per output byte, the OR of the decodes that name each source byte goes
  // first, so every source byte is gated once. Gating it once per decode
  // instead doubles the network.
  for (genvar b = 0; b < ROW_BYTES; b++) begin : g_byte
    logic [BANK_BYTES-1:0] take;

    always_comb begin
      take = '0;
      for (int n = 0; n < FIELDS; n++) begin
        for (int e = 0; e < EEWS; e++) begin
          for (int f = 0; f <= n; f++) begin
            int unsigned unit_bytes;
            int unsigned src;
            unit_bytes = 1 << e;
            src = ((b / unit_bytes) * (n + 1) + f) * unit_bytes + (b % unit_bytes);
            if (src < BANK_BYTES) take[src] = take[src] | hit[n][e][f];
          end
        end
      end
    end

    always_comb begin
      data_o[b*8+:8] = '0;
      for (int c = 0; c < BANK_BYTES; c++) begin
        data_o[b*8+:8] = data_o[b*8+:8] | (bank_i[c*8+:8] & {8{take[c]}});
      end
    end
  end

endmodule
