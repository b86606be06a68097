// Slot layout helpers of the integer unit
package ev_ialu_pkg;

  import ev_pkg::*;

  localparam int unsigned CHUNK_W = 8;
  localparam int unsigned MAX_SLOTS = LANE_W / CHUNK_W;
  localparam int unsigned WIDE_W = 2 * LANE_W;
  localparam int unsigned PROD_W = 2 * LANE_W;
  localparam int unsigned AMT_W = 6;

  // Result paths
  typedef enum logic [3:0] {
    KIND_ADD    = 4'd0,
    KIND_LOGIC  = 4'd1,
    KIND_SLL    = 4'd2,
    KIND_SHR    = 4'd3,
    KIND_MINMAX = 4'd4,
    KIND_MOVE   = 4'd5,
    KIND_MASK   = 4'd6,
    KIND_EXT    = 4'd7,
    KIND_SAT    = 4'd8,
    KIND_AVG    = 4'd9,
    KIND_SSR    = 4'd10,
    KIND_NARROW = 4'd11,
    KIND_MUL    = 4'd12
  } ialu_kind_e;

  function automatic int unsigned slot_w(vsew_e width);
    return CHUNK_W << width;
  endfunction

  function automatic vsew_e wider(vsew_e width);
    return (width == SEW_64) ? SEW_64 : vsew_e'(width + 3'd1);
  endfunction

  // Every helper below loops over the four widths so each index is a constant

  // Chunks that begin a slot
  function automatic logic [MAX_SLOTS-1:0] slot_starts(vsew_e width);
    logic [MAX_SLOTS-1:0] starts;
    starts = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (width == vsew_e'(w)) begin
        for (int unsigned c = 0; c < MAX_SLOTS; c++) starts[c] = (c % (1 << w)) == 0;
      end
    end
    return starts;
  endfunction

  // One bit per slot spread to the chunks of that slot
  function automatic logic [MAX_SLOTS-1:0] slots_to_chunks(logic [MAX_SLOTS-1:0] bits,
                                                           vsew_e width);
    logic [MAX_SLOTS-1:0] chunks;
    chunks = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (width == vsew_e'(w)) begin
        for (int unsigned c = 0; c < MAX_SLOTS; c++) chunks[c] = bits[c>>w];
      end
    end
    return chunks;
  endfunction

  // One bit per slot taken from the top chunk of each slot
  function automatic logic [MAX_SLOTS-1:0] chunks_to_slots(logic [MAX_SLOTS-1:0] chunks,
                                                           vsew_e width);
    logic [MAX_SLOTS-1:0] bits;
    bits = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (width == vsew_e'(w)) begin
        for (int unsigned k = 0; k < (MAX_SLOTS >> w); k++) bits[k] = chunks[((k+1)<<w)-1];
      end
    end
    return bits;
  endfunction

  // One bit per slot spread to every bit of that slot
  function automatic logic [LANE_W-1:0] slots_to_bits(logic [MAX_SLOTS-1:0] bits, vsew_e width);
    logic [LANE_W-1:0] word;
    word = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (width == vsew_e'(w)) begin
        for (int unsigned p = 0; p < LANE_W; p++) word[p] = bits[p>>(3+w)];
      end
    end
    return word;
  endfunction

  // Top bit of every slot
  function automatic logic [MAX_SLOTS-1:0] slot_signs(logic [LANE_W-1:0] word, vsew_e width);
    logic [MAX_SLOTS-1:0] signs;
    signs = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (width == vsew_e'(w)) begin
        for (int unsigned k = 0; k < (MAX_SLOTS >> w); k++) begin
          signs[k] = word[(k+1)*(CHUNK_W<<w)-1];
        end
      end
    end
    return signs;
  endfunction

  // Bottom bit of every slot
  function automatic logic [MAX_SLOTS-1:0] slot_lsbs(logic [LANE_W-1:0] word, vsew_e width);
    logic [MAX_SLOTS-1:0] lsbs;
    lsbs = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (width == vsew_e'(w)) begin
        for (int unsigned k = 0; k < (MAX_SLOTS >> w); k++) lsbs[k] = word[k*(CHUNK_W<<w)];
      end
    end
    return lsbs;
  endfunction

  // The low part of every slot extended to the full slot
  function automatic logic [LANE_W-1:0] extend(logic [LANE_W-1:0] word, vsew_e width, vsew_e from,
                                               logic sign);
    logic [LANE_W-1:0] result;
    result = word;
    for (int unsigned w = 0; w < 4; w++) begin
      for (int unsigned f = 0; f < w; f++) begin
        if (width == vsew_e'(w) && from == vsew_e'(f)) begin
          for (int unsigned p = 0; p < LANE_W; p++) begin
            if (p % (CHUNK_W << w) >= (CHUNK_W << f)) begin
              result[p] = sign & word[p-(p%(CHUNK_W<<w))+(CHUNK_W<<f)-1];
            end
          end
        end
      end
    end
    return result;
  endfunction

  // Slots that exist at a width
  function automatic logic [MAX_SLOTS-1:0] slot_present(vsew_e width);
    logic [MAX_SLOTS-1:0] present;
    present = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (width == vsew_e'(w)) begin
        for (int unsigned k = 0; k < (MAX_SLOTS >> w); k++) present[k] = 1'b1;
      end
    end
    return present;
  endfunction

  // Top bit of every slot set
  function automatic logic [LANE_W-1:0] slot_tops(vsew_e width);
    logic [LANE_W-1:0] tops;
    tops = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (width == vsew_e'(w)) begin
        for (int unsigned p = 0; p < LANE_W; p++)
        tops[p] = (p % (CHUNK_W << w)) == (CHUNK_W << w) - 1;
      end
    end
    return tops;
  endfunction

  // Per-slot OR of a word
  function automatic logic [MAX_SLOTS-1:0] slot_any(logic [LANE_W-1:0] word, vsew_e width);
    logic [MAX_SLOTS-1:0] chunk_any;
    logic [MAX_SLOTS-1:0] any;
    for (int unsigned c = 0; c < MAX_SLOTS; c++) chunk_any[c] = |word[c*CHUNK_W+:CHUNK_W];
    any = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (width == vsew_e'(w)) begin
        for (int unsigned c = 0; c < MAX_SLOTS; c++) any[c>>w] = any[c>>w] | chunk_any[c];
      end
    end
    return any;
  endfunction

endpackage
