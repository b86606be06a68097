// SIMD adder whose slots are cut on byte chunks. A separator column below every
// chunk either passes the carry on, kills it, or injects the carry-in of a new
// slot, so one carry-propagate adder serves every slot width.
module ev_ialu_add
  import ev_ialu_pkg::*;
#(
    parameter int unsigned WIDTH = 64
) (
    input  logic [  WIDTH-1:0] a_i,
    input  logic [  WIDTH-1:0] b_i,
    input  logic [WIDTH/8-1:0] start_i,
    input  logic [WIDTH/8-1:0] cin_i,
    output logic [  WIDTH-1:0] sum_o,
    output logic [WIDTH/8-1:0] cout_o
);

  localparam int unsigned CHUNKS = WIDTH / CHUNK_W;
  localparam int unsigned STEP = CHUNK_W + 1;
  localparam int unsigned EXT_W = CHUNKS * STEP + 1;

  logic [EXT_W-1:0] a_ext;
  logic [EXT_W-1:0] b_ext;
  logic [EXT_W-1:0] sum_ext;

  // Separator columns: (1,0) passes, (0,0) kills, (1,1) injects a carry
  always_comb begin
    for (int unsigned c = 0; c < CHUNKS; c++) begin
      a_ext[c*STEP]            = start_i[c] ? cin_i[c] : 1'b1;
      b_ext[c*STEP]            = start_i[c] & cin_i[c];
      a_ext[c*STEP+1+:CHUNK_W] = a_i[c*CHUNK_W+:CHUNK_W];
      b_ext[c*STEP+1+:CHUNK_W] = b_i[c*CHUNK_W+:CHUNK_W];
    end
    a_ext[EXT_W-1] = 1'b0;
    b_ext[EXT_W-1] = 1'b0;
  end

  assign sum_ext = a_ext + b_ext;

  // A passing separator shows the inverted carry
  always_comb begin
    for (int unsigned c = 0; c < CHUNKS; c++) begin
      sum_o[c*CHUNK_W+:CHUNK_W] = sum_ext[c*STEP+1+:CHUNK_W];
      if (c + 1 < CHUNKS) begin
        cout_o[c] = sum_ext[(c+1)*STEP] ^ ~start_i[c+1];
      end else begin
        cout_o[c] = sum_ext[EXT_W-1];
      end
    end
  end

endmodule
