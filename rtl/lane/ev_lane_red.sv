// Lane tree of the unordered reductions. This lane's vs2 words are queued as
// they arrive (and split into two 2*SEW halves at the front for the widening forms), the rows
// are paired as a balanced tree in row order, and the slots of the last word
// are folded by adding the word to itself shifted by one, two and four slots.
// Every add borrows the input slot of the lane's FMA, IALU or CVT in a cycle
// the lane does not use it. A node with one input is passed on by the select
// after the unit, so it is neither rounded nor flagged.
module ev_lane_red
  import ev_pkg::*;
  import ev_lane_pkg::*;
(
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
           ev_red_lane_if.lane                                red,
    output logic                                              req_valid_o,
    output red_unit_e                                         req_unit_o,
    input  logic                                              req_grant_i,
    output logic               [    LANE_W-1:0]               req_a_o,
    output logic               [    LANE_W-1:0]               req_c_o,
    output logic               [LANE_BYTES-1:0]               req_both_o,
    output vsew_e                                             req_esize_o,
    output fp_fmt_e                                           req_fmt_o,
    output ialu_op_e                                          req_ialu_op_o,
    output cvt_op_e                                           req_cvt_op_o,
    output logic               [           2:0]               req_frm_o,
    input  logic                                              fma_valid_i,
    input  logic               [    LANE_W-1:0]               fma_result_i,
    input  logic               [ FMA_SLOTS-1:0][FFLAGS_W-1:0] fma_fflags_i,
    input  logic                                              ialu_valid_i,
    input  logic               [    LANE_W-1:0]               ialu_result_i,
    input  logic                                              cvt_valid_i,
    input  logic               [    LANE_W-1:0]               cvt_result_i,
    input  logic               [  FFLAGS_W-1:0]               cvt_fflags_i
);

  localparam int unsigned SLOTS = LANE_BYTES;
  localparam int unsigned FLIGHT = 8;
  localparam int unsigned FLIGHT_W = $clog2(FLIGHT + 1);
  localparam int unsigned LEVEL_W = 4;
  localparam int unsigned ROW_LEVELS = 4;
  localparam int unsigned STREAMS = 2;

  typedef struct packed {
    logic [LANE_W-1:0] word;
    logic [SLOTS-1:0]  active;
  } row_t;

  typedef struct packed {
    logic [LANE_W-1:0]  word;
    logic [SLOTS-1:0]   valid;
    logic [LEVEL_W-1:0] level;
    logic               stream;
  } item_t;

  typedef struct packed {
    logic [LANE_W-1:0]  a;
    logic [LANE_W-1:0]  c;
    logic [SLOTS-1:0]   a_valid;
    logic [SLOTS-1:0]   c_valid;
    logic [SLOTS-1:0]   keep;
    logic [LEVEL_W-1:0] level;
    logic               stream;
  } flight_t;

  typedef enum logic [1:0] {
    ACT_PARK  = 2'd0,
    ACT_ISSUE = 2'd1,
    ACT_FINAL = 2'd2
  } act_e;

  // Tree shape and operation of the instruction, registered as they arrive. ev_red
  // holds these fields for the whole instruction and a row reaches the front one
  // cycle after it is queued, so the copies are current for every row, and the
  // front's decisions start from flops.
  vsew_e esize_in;
  logic [LEVEL_W-1:0] row_levels_in;
  logic [LEVEL_W-1:0] cross_level_in;
  vsew_e esize;
  vsew_e sew;
  logic widen;
  logic sign_ext;
  logic fp_sum;
  logic [LEVEL_W-1:0] row_levels;
  logic [LEVEL_W-1:0] cross_level;
  logic [LEVEL_W-1:0] final_level;
  red_unit_e unit_in;
  ialu_op_e ialu_op_in;
  fp_fmt_e fmt_in;

  assign esize_in = red.widen ? vsew_e'(red.sew + 3'd1) : red.sew;
  assign row_levels_in = LEVEL_W'(red.rows_log);
  assign cross_level_in = row_levels_in + LEVEL_W'(2'd3 - esize_in[1:0]);

  always_comb begin
    unique case (red.op)
      RED_FUSUM: unit_in = RU_FMA;
      RED_FMAX, RED_FMIN: unit_in = RU_CVT;
      default: unit_in = RU_IALU;
    endcase
    unique case (red.op)
      RED_MAXU: ialu_op_in = IALU_MAXU;
      RED_MAX:  ialu_op_in = IALU_MAX;
      RED_MINU: ialu_op_in = IALU_MINU;
      RED_MIN:  ialu_op_in = IALU_MIN;
      RED_AND:  ialu_op_in = IALU_AND;
      RED_OR:   ialu_op_in = IALU_OR;
      RED_XOR:  ialu_op_in = IALU_XOR;
      default:  ialu_op_in = IALU_ADD;
    endcase
    unique case (esize_in)
      SEW_16:  fmt_in = FMT_FP16;
      SEW_32:  fmt_in = FMT_FP32;
      default: fmt_in = FMT_FP64;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      esize <= SEW_8;
      sew <= SEW_8;
      widen <= 1'b0;
      sign_ext <= 1'b0;
      fp_sum <= 1'b0;
      row_levels <= '0;
      cross_level <= '0;
      final_level <= '0;
      req_unit_o <= RU_IALU;
      req_ialu_op_o <= IALU_ADD;
      req_cvt_op_o <= CVT_MAX;
      req_fmt_o <= FMT_FP64;
      req_frm_o <= '0;
    end else begin
      esize <= esize_in;
      sew <= red.sew;
      widen <= red.widen;
      sign_ext <= red.op != RED_SUMU;
      fp_sum <= red.op == RED_FUSUM;
      row_levels <= row_levels_in;
      cross_level <= cross_level_in;
      final_level <= cross_level_in + LEVEL_W'(red.widen);
      req_unit_o <= unit_in;
      req_ialu_op_o <= ialu_op_in;
      req_cvt_op_o <= (red.op == RED_FMIN) ? CVT_MIN : CVT_MAX;
      req_fmt_o <= fmt_in;
      req_frm_o <= red.frm;
    end
  end

  assign req_esize_o = esize;

  // Rows are queued as they arrive and widened at the front, so the conversion of
  // the FP16 and FP32 halves runs from the queue's flops
  row_t row_in;

  assign row_in.word   = red.row_word;
  assign row_in.active = red.row_active;

  logic row_avail;
  logic row_pop;
  row_t row_head;

  ev_fifo #(
      .DEPTH (RED_LANE_ROWS),
      .data_t(row_t)
  ) u_rows (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(red.row_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      .push_ready_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .push_data_i (row_in),
      .pop_valid_o (row_avail),
      .pop_ready_i (row_pop),
      .pop_data_o  (row_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Adds in flight and their results; results come back in issue order
  logic unit_back;
  logic flight_avail;
  flight_t back;
  flight_t issued;
  logic issue;
  item_t combined;
  logic [FFLAGS_W-1:0] back_fflags;
  logic res_avail;
  logic res_pop;
  item_t res_head;

  ev_fifo #(
      .DEPTH (FLIGHT),
      .data_t(flight_t)
  ) u_flight (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(issue),
      /* verilator lint_off PINCONNECTEMPTY */
      .push_ready_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .push_data_i (issued),
      .pop_valid_o (flight_avail),
      .pop_ready_i (unit_back),
      .pop_data_o  (back),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // One-input slots take their operand, two-input slots the unit's result
  assign unit_back = fma_valid_i | ialu_valid_i | cvt_valid_i;

  always_comb begin
    logic [LANE_W-1:0] unit_word;
    logic [SLOTS-1:0] both;
    logic [2:0] slot;
    unit_word = fma_valid_i ? fma_result_i : (ialu_valid_i ? ialu_result_i : cvt_result_i);
    both = back.a_valid & back.c_valid & back.keep;
    for (int b = 0; b < SLOTS; b++) begin
      slot = 3'(b >> esize);
      if (both[slot]) combined.word[b*8+:8] = unit_word[b*8+:8];
      else if (back.a_valid[slot]) combined.word[b*8+:8] = back.a[b*8+:8];
      else combined.word[b*8+:8] = back.c[b*8+:8];
    end
    combined.valid = (back.a_valid | back.c_valid) & back.keep;
    combined.level = back.level;
    combined.stream = back.stream;
    back_fflags = cvt_valid_i ? cvt_fflags_i : '0;
    for (int k = 0; k < FMA_SLOTS; k++) begin
      if (fma_valid_i && both[k]) back_fflags |= fma_fflags_i[k];
    end
  end

  ev_fifo #(
      .DEPTH (FLIGHT),
      .data_t(item_t)
  ) u_results (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(unit_back),
      /* verilator lint_off PINCONNECTEMPTY */
      .push_ready_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .push_data_i (combined),
      .pop_valid_o (res_avail),
      .pop_ready_i (res_pop),
      .pop_data_o  (res_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Front: one item per cycle, results ahead of new rows
  logic row_half_q;
  logic [ROW_LEVELS-1:0][STREAMS-1:0] pend_valid_q;
  logic [ROW_LEVELS-1:0][STREAMS-1:0][LANE_W-1:0] pend_word_q;
  logic [ROW_LEVELS-1:0][STREAMS-1:0][SLOTS-1:0] pend_slots_q;
  logic cross_valid_q;
  logic [LANE_W-1:0] cross_word_q;
  logic [SLOTS-1:0] cross_slots_q;
  logic [FLIGHT_W-1:0] outstanding_q;
  logic [FFLAGS_W-1:0] fflags_q;

  item_t row_item;
  item_t cur;
  logic have;
  act_e act;
  logic in_rows;
  logic in_cross;
  logic [1:0] row_level;
  logic credit;
  logic advance;

  // The widening forms take the low half of the word and then the high half, each
  // split into elements of twice the width
  always_comb begin
    logic [LANE_W/2-1:0] half;
    half = row_half_q ? row_head.word[LANE_W-1:LANE_W/2] : row_head.word[LANE_W/2-1:0];
    row_item.word = row_head.word;
    row_item.valid = row_head.active;
    row_item.level = '0;
    row_item.stream = row_half_q;
    if (widen) begin
      unique case (sew)
        SEW_8: begin
          for (int k = 0; k < 4; k++) begin
            row_item.word[k*16+:16] = {{8{sign_ext & half[k*8+7]}}, half[k*8+:8]};
          end
          row_item.valid = SLOTS'(row_half_q ? row_head.active[7:4] : row_head.active[3:0]);
        end
        SEW_16: begin
          if (fp_sum) begin
            row_item.word = {widen16(half[31:16]), widen16(half[15:0])};
          end else begin
            for (int k = 0; k < 2; k++) begin
              row_item.word[k*32+:32] = {{16{sign_ext & half[k*16+15]}}, half[k*16+:16]};
            end
          end
          row_item.valid = SLOTS'(row_half_q ? row_head.active[3:2] : row_head.active[1:0]);
        end
        default: begin
          if (fp_sum) begin
            row_item.word = widen32(half);
          end else begin
            row_item.word = {{32{sign_ext & half[31]}}, half};
          end
          row_item.valid = SLOTS'(row_half_q ? row_head.active[1] : row_head.active[0]);
        end
      endcase
    end
  end

  assign have = res_avail | row_avail;
  assign cur = res_avail ? res_head : row_item;
  assign row_level = cur.level[1:0];
  assign in_rows = cur.level < row_levels;
  assign in_cross = !in_rows && cur.level == cross_level;

  always_comb begin
    logic [1:0] step;
    logic [1:0] shift_log;
    step = 2'(cur.level - row_levels);
    shift_log = esize[1:0] + step;
    issued = '0;
    issued.level = cur.level + LEVEL_W'(1);
    issued.stream = cur.stream;
    issued.c = cur.word;
    issued.c_valid = cur.valid;
    issued.keep = '1;
    act = ACT_PARK;
    if (cur.level == final_level) begin
      act = ACT_FINAL;
    end else if (in_rows) begin
      issued.a = pend_word_q[row_level][cur.stream];
      issued.a_valid = pend_slots_q[row_level][cur.stream];
      if (pend_valid_q[row_level][cur.stream]) act = ACT_ISSUE;
    end else if (in_cross) begin
      issued.a = cross_word_q;
      issued.a_valid = cross_slots_q;
      if (cross_valid_q) act = ACT_ISSUE;
    end else begin
      // Slot step: the word against itself shifted down by 2^step slots
      issued.a = cur.word;
      issued.a_valid = cur.valid;
      issued.c = cur.word >> (7'd8 << shift_log);
      issued.c_valid = cur.valid >> (4'd1 << step);
      for (int k = 0; k < SLOTS; k++) begin
        issued.keep[k] = (3'(k) & ((3'd2 << step) - 3'd1)) == '0;
      end
      act = ACT_ISSUE;
    end
  end

  // A result popped in the same cycle frees the entry the new add takes
  assign credit = outstanding_q != FLIGHT_W'(FLIGHT) || res_avail;
  assign req_valid_o = have && act == ACT_ISSUE && credit;
  assign req_a_o = issued.a;
  assign req_c_o = issued.c;
  assign req_both_o = issued.a_valid & issued.c_valid & issued.keep;
  assign issue = req_valid_o && req_grant_i;
  assign advance = have && (act != ACT_ISSUE || issue);
  assign res_pop = advance && res_avail;
  assign row_pop = advance && !res_avail && (!widen || row_half_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      row_half_q <= 1'b0;
      pend_valid_q <= '0;
      pend_word_q <= '0;
      pend_slots_q <= '0;
      cross_valid_q <= 1'b0;
      cross_word_q <= '0;
      cross_slots_q <= '0;
      outstanding_q <= '0;
      fflags_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + FLIGHT_W'(issue) - FLIGHT_W'(res_pop);
      if (advance && !res_avail && widen) row_half_q <= !row_half_q;

      if (advance && in_rows && act != ACT_FINAL) begin
        pend_valid_q[row_level][cur.stream] <= act == ACT_PARK;
        if (act == ACT_PARK) begin
          pend_word_q[row_level][cur.stream]  <= cur.word;
          pend_slots_q[row_level][cur.stream] <= cur.valid;
        end
      end
      if (advance && in_cross && act != ACT_FINAL) begin
        cross_valid_q <= act == ACT_PARK;
        if (act == ACT_PARK) begin
          cross_word_q  <= cur.word;
          cross_slots_q <= cur.valid;
        end
      end

      if (advance && act == ACT_FINAL) fflags_q <= '0;
      else if (unit_back) fflags_q <= fflags_q | back_fflags;
    end
  end

  // Result and row credits leave from registers
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      red.row_taken <= 1'b0;
      red.res_valid <= 1'b0;
      red.res_word <= '0;
      red.res_present <= 1'b0;
      red.res_fflags <= '0;
    end else begin
      red.row_taken <= row_pop;
      red.res_valid <= advance && act == ACT_FINAL;
      if (advance && act == ACT_FINAL) begin
        red.res_word <= cur.word;
        red.res_present <= cur.valid[0];
        red.res_fflags <= fflags_q;
      end
    end
  end

  logic unused_flight;
  assign unused_flight = flight_avail;

endmodule
