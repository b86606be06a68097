// ev_ram_1r1w for ASAP7 synthesis: arrays over 4,096 bits on fakeregfile macros
module ev_ram_1r1w #(
    parameter  int unsigned DEPTH  = 512,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  localparam int unsigned MACRO_ROWS = 128;
  localparam int unsigned MACRO_BITS = 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_ROWS);
  localparam int unsigned FLOP_LIMIT = 4096;

  if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk_i) begin
      if (we_i) mem[waddr_i] <= wdata_i;
    end

    always_ff @(posedge clk_i) begin
      if (re_i) rdata_o <= mem[raddr_i];
    end

  end else begin : g_macro
    localparam int unsigned BANKS = (DEPTH + MACRO_ROWS - 1) / MACRO_ROWS;
    localparam int unsigned SLICES = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int unsigned PAD_W = SLICES * MACRO_BITS;

    logic [MACRO_ADDR_W-1:0] waddr_row;
    logic [MACRO_ADDR_W-1:0] raddr_row;
    logic [BANK_W-1:0] wbank;
    logic [BANK_W-1:0] rbank;
    logic [BANK_W-1:0] rbank_q;
    logic [PAD_W-1:0] wdata_pad;
    logic [BANKS-1:0][PAD_W-1:0] bank_rdata;

    assign waddr_row = MACRO_ADDR_W'(waddr_i);
    assign raddr_row = MACRO_ADDR_W'(raddr_i);
    assign wbank = (BANKS > 1) ? BANK_W'(waddr_i >> MACRO_ADDR_W) : '0;
    assign rbank = (BANKS > 1) ? BANK_W'(raddr_i >> MACRO_ADDR_W) : '0;
    assign wdata_pad = PAD_W'(wdata_i);

    // Bank of the word in flight
    always_ff @(posedge clk_i) begin
      if (re_i) rbank_q <= rbank;
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar s = 0; s < SLICES; s++) begin : g_slice
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (re_i && (rbank == BANK_W'(b))),
            .raddr_in (raddr_row),
            .rdata_out(bank_rdata[b][s*MACRO_BITS+:MACRO_BITS]),
            .wen_in   (we_i && (wbank == BANK_W'(b))),
            .waddr_in (waddr_row),
            .wdata_in (wdata_pad[s*MACRO_BITS+:MACRO_BITS]),
            .wmask_in ('1)
        );
      end
    end

    assign rdata_o = WIDTH'(bank_rdata[rbank_q]);
  end

endmodule
