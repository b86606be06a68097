// 32-byte rotate of a beat and its byte mask: output byte b takes input byte (b + amount) mod 32
module ev_lsu_rot
  import ev_pkg::*;
  import ev_lsu_pkg::*;
(
    input  logic [     ROW_W-1:0] data_i,
    input  logic [ ROW_BYTES-1:0] mask_i,
    input  logic [BEAT_OFF_W-1:0] amount_i,
    output logic [     ROW_W-1:0] data_o,
    output logic [ ROW_BYTES-1:0] mask_o
);

  // log shifter, one stage per amount bit
  logic [ROW_BYTES-1:0][7:0] data_stage[BEAT_OFF_W+1];
  logic [ROW_BYTES-1:0] mask_stage[BEAT_OFF_W+1];

  assign data_stage[0] = data_i;
  assign mask_stage[0] = mask_i;

  for (genvar s = 0; s < BEAT_OFF_W; s++) begin : g_stage
    for (genvar b = 0; b < ROW_BYTES; b++) begin : g_byte
      localparam int unsigned FROM = (b + (1 << s)) % ROW_BYTES;
      assign data_stage[s+1][b] = amount_i[s] ? data_stage[s][FROM] : data_stage[s][b];
      assign mask_stage[s+1][b] = amount_i[s] ? mask_stage[s][FROM] : mask_stage[s][b];
    end
  end

  assign data_o = data_stage[BEAT_OFF_W];
  assign mask_o = mask_stage[BEAT_OFF_W];

endmodule
