// One register file bank: flop array with asynchronous reads and a byte-masked write
module ev_vrf_bank
  import ev_pkg::*;
  import ev_lane_pkg::*;
(
    input  logic                                      clk_i,
    input  logic [BANK_RD_PORTS-1:0][BANK_ADDR_W-1:0] rd_addr_i,
    output logic [BANK_RD_PORTS-1:0][     LANE_W-1:0] rd_data_o,
    input  logic                                      wr_en_i,
    input  logic [  BANK_ADDR_W-1:0]                  wr_addr_i,
    input  logic [       LANE_W-1:0]                  wr_data_i,
    input  logic [   LANE_BYTES-1:0]                  wr_be_i
);

  logic [LANE_W-1:0] mem[BANK_ROWS];

  for (genvar p = 0; p < BANK_RD_PORTS; p++) begin : g_rd
    assign rd_data_o[p] = mem[rd_addr_i[p]];
  end

  // contents need no reset
  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      for (int unsigned b = 0; b < LANE_BYTES; b++) begin
        if (wr_be_i[b]) mem[wr_addr_i][b*8+:8] <= wr_data_i[b*8+:8];
      end
    end
  end

endmodule
