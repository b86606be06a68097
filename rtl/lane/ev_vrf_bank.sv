// One register file bank: flop array with asynchronous reads and a byte-masked write
// to a one-hot row
module ev_vrf_bank
  import ev_pkg::*;
  import ev_lane_pkg::*;
(
    input  logic                                      clk_i,
    input  logic [BANK_RD_PORTS-1:0][BANK_ADDR_W-1:0] rd_addr_i,
    output logic [BANK_RD_PORTS-1:0][     LANE_W-1:0] rd_data_o,
    input  logic                                      wr_en_i,
    input  logic [    BANK_ROWS-1:0]                  wr_rows_i,
    input  logic [       LANE_W-1:0]                  wr_data_i,
    input  logic [   LANE_BYTES-1:0]                  wr_be_i
);

  logic [LANE_W-1:0] mem[BANK_ROWS];

  for (genvar p = 0; p < BANK_RD_PORTS; p++) begin : g_rd
    assign rd_data_o[p] = mem[rd_addr_i[p]];
  end

  // Contents need no reset. The write row comes one-hot, so a row's byte enables
  // are one AND away from the write port.
  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < BANK_ROWS; r++) begin
      for (int unsigned b = 0; b < LANE_BYTES; b++) begin
        if (wr_en_i && wr_rows_i[r] && wr_be_i[b]) mem[r][b*8+:8] <= wr_data_i[b*8+:8];
      end
    end
  end

endmodule
