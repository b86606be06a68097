// Behavioural model of the ASAP7 fakeregfile_128x64 macro for netlist simulation

// The platform's own Verilog view of this macro has other ports than its Liberty view,
// which the netlist uses, so we model the Liberty pins here. A read in the cycle of a
// write to the same row returns the old row, as the flip-flop form of ev_ram_1r1w does.
module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  reg [63:0] mem[0:127];

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule
