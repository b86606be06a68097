// Types and helpers of the reduction unit
package ev_red_pkg;
  import ev_pkg::*;

  localparam int unsigned MAX_ROWS = 16;
  localparam int unsigned ROW_CNT_W = $clog2(MAX_ROWS);
  localparam int unsigned MAX_ROW_ELEMS = ROW_W / 8;
  localparam int unsigned RED_READS = 4;

  // Ordered sums: the row buffer and the FP elements of one row
  localparam int unsigned ORDER_ROWS = 2;
  localparam int unsigned ORDER_CNT_W = $clog2(ORDER_ROWS + 1);
  localparam int unsigned ORDER_ELEMS = ROW_W / 16;
  localparam int unsigned ORDER_IDX_W = $clog2(ORDER_ELEMS);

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

  // Signaling NaN test on element 0 of a word at one FP width, sign bit dropped
  function automatic logic is_snan(logic [LANE_W-2:0] word, vsew_e esize);
    unique case (esize)
      SEW_16:  return word[14:10] == '1 && !word[9] && word[8:0] != '0;
      SEW_32:  return word[30:23] == '1 && !word[22] && word[21:0] != '0;
      default: return word[62:52] == '1 && !word[51] && word[50:0] != '0;
    endcase
  endfunction

endpackage
