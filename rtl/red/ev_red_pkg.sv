// Types and helpers of the reduction unit
package ev_red_pkg;
  import ev_pkg::*;

  localparam int unsigned MAX_ROWS = 16;
  localparam int unsigned ROW_CNT_W = $clog2(MAX_ROWS);
  localparam int unsigned BUF_WORDS = MAX_ROWS * NUM_LANES;
  localparam int unsigned BUF_IDX_W = $clog2(BUF_WORDS);
  localparam int unsigned MAX_ROW_ELEMS = ROW_W / 8;
  localparam int unsigned WORD_VALUES = 4;
  localparam int unsigned ACC_W = 2 * ROW_W;
  localparam int unsigned ACC_WORDS = ACC_W / LANE_W;
  localparam int unsigned RED_READS = 4;

  // Read tags: what a response in flight holds
  typedef enum logic [1:0] {
    RD_V0  = 2'd0,
    RD_VS1 = 2'd1,
    RD_VS2 = 2'd2
  } rd_kind_e;

  typedef struct packed {
    rd_kind_e             kind;
    logic [ROW_CNT_W-1:0] row;
  } red_tag_t;

  // Canonical NaN of a format, in the low bits of a word
  function automatic logic [LANE_W-1:0] canonical_nan(vsew_e esize);
    unique case (esize)
      SEW_16:  return LANE_W'(16'h7e00);
      SEW_32:  return LANE_W'(32'h7fc0_0000);
      default: return 64'h7ff8_0000_0000_0000;
    endcase
  endfunction

  // One half of a word of SEW values, widened to 2*SEW
  function automatic logic [LANE_W-1:0] widen_half(logic [LANE_W-1:0] word, logic half, vsew_e sew);
    if (sew == SEW_16) begin
      return half ? {widen16(word[63:48]), widen16(word[47:32])} : {widen16(word[31:16]),
                                                                    widen16(word[15:0])};
    end
    return half ? widen32(word[63:32]) : widen32(word[31:0]);
  endfunction

  function automatic logic [WORD_VALUES-1:0] widen_half_valid(logic [WORD_VALUES-1:0] valid,
                                                              logic half, vsew_e sew);
    if (sew == SEW_16) return half ? {2'b00, valid[3:2]} : {2'b00, valid[1:0]};
    return {3'b000, half ? valid[1] : valid[0]};
  endfunction

  // Neutral element of an integer or min/max reduction at one element width
  function automatic logic [LANE_W-1:0] identity_word(red_op_e op, vsew_e esize);
    logic [LANE_W-1:0] top;
    logic [LANE_W-1:0] nan;
    unique case (esize)
      SEW_8:   top = {8{8'h80}};
      SEW_16:  top = {4{16'h8000}};
      SEW_32:  top = {2{32'h8000_0000}};
      default: top = 64'h8000_0000_0000_0000;
    endcase
    unique case (esize)
      SEW_16:  nan = {4{16'h7e00}};
      SEW_32:  nan = {2{32'h7fc0_0000}};
      default: nan = 64'h7ff8_0000_0000_0000;
    endcase
    unique case (op)
      RED_AND, RED_MINU: return '1;
      RED_MAX: return top;
      RED_MIN: return ~top;
      RED_FMAX, RED_FMIN: return nan;
      default: return '0;
    endcase
  endfunction

  function automatic logic is_fp_sum(red_op_e op);
    return op == RED_FUSUM || op == RED_FOSUM;
  endfunction

endpackage
