// FP sums of the reduction unit on its own FMA. The vs2 rows are kept in a
// buffer of 64 words with a valid bit per value. The unordered sum walks the
// specified tree level by level (rows, then slots and lanes, then vs1[0]),
// issuing one SIMD add per cycle within a level and overwriting the buffer in
// place; a value without a partner is passed on by the select after the FMA.
// The ordered sum feeds each result straight back into the FMA, one add per
// FMA latency, and takes the active elements in order from the valid bits.
module ev_red_fsum
  import ev_pkg::*;
  import ev_red_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        begin_i,
    input  red_op_e                     op_i,
    input  vsew_e                       sew_i,
    input  vlmul_e                      vlmul_i,
    input  logic                        widen_i,
    input  logic    [              2:0] frm_i,
    input  logic                        row_valid_i,
    input  logic    [    ROW_CNT_W-1:0] row_idx_i,
    input  logic    [        ROW_W-1:0] row_data_i,
    input  logic    [MAX_ROW_ELEMS-1:0] row_active_i,
    input  logic                        start_i,
    input  logic    [       LANE_W-1:0] scalar_i,
    output logic                        result_valid_o,
    output logic    [       LANE_W-1:0] result_o,
    output logic    [     FFLAGS_W-1:0] fflags_o
);

  typedef enum logic [2:0] {
    SUM_IDLE   = 3'd0,
    SUM_ROW    = 3'd1,
    SUM_FLAT   = 3'd2,
    SUM_SCALAR = 3'd3,
    SUM_ORDER  = 3'd4,
    SUM_DONE   = 3'd5
  } sum_state_e;

  typedef struct packed {
    logic                   ordered;
    logic                   parity;
    logic [BUF_IDX_W-1:0]   dst;
    logic [WORD_VALUES-1:0] a_valid;
    logic [WORD_VALUES-1:0] c_valid;
    logic [LANE_W-1:0]      a;
    logic [LANE_W-1:0]      c;
  } sum_tag_t;

  localparam int unsigned OP_CNT_W = 6;
  localparam int unsigned FLIGHT_W = 4;

  // Formats
  vsew_e esize;
  fp_fmt_e fmt;
  logic [2:0] row_levels;
  logic [2:0] flat_levels;
  logic [2:0] log_values;
  logic [1:0] log_per_word;

  assign esize = widen_i ? vsew_e'(sew_i + 3'd1) : sew_i;
  assign fmt = fp_fmt_e'(esize[1:0] - 2'd1);
  assign row_levels = vlmul_i[2] ? 3'd1 : 3'(vlmul_i[1:0]) + 3'd1;
  assign log_values = 3'd5 - sew_i;
  assign flat_levels = log_values;
  assign log_per_word = 2'd3 - esize[1:0];

  // Buffer
  logic [BUF_WORDS-1:0][LANE_W-1:0] word_q;
  logic [BUF_WORDS-1:0][WORD_VALUES-1:0] valid_q;

  // Level walk
  sum_state_e state_q;
  logic [2:0] level_q;
  logic [OP_CNT_W-1:0] op_q;
  logic issued_q;
  logic [FLIGHT_W-1:0] flight_q;
  logic [FFLAGS_W-1:0] flags_q;

  // Ops in the current level, as a power of two
  logic [3:0] log_ops;
  logic [3:0] log_level_values;
  logic [OP_CNT_W-1:0] last_op;
  logic second_word;

  always_comb begin
    log_level_values = 4'(log_values) - 4'(level_q);
    second_word = log_level_values > 4'(log_per_word);
    unique case (state_q)
      SUM_ROW:  log_ops = 4'(row_levels) - 4'(level_q) - 4'd1 + (widen_i ? 4'd3 : 4'd2);
      SUM_FLAT: log_ops = second_word ? log_level_values - 4'd1 - 4'(log_per_word) : 4'd0;
      default:  log_ops = 4'd0;
    endcase
    last_op = OP_CNT_W'((7'd1 << log_ops) - 7'd1);
  end

  // Operands of the op at op_q
  logic widen_level;
  logic [BUF_IDX_W-1:0] idx_a;
  logic [BUF_IDX_W-1:0] idx_c;
  logic [BUF_IDX_W-1:0] dst;
  logic [LANE_W-1:0] opnd_a;
  logic [LANE_W-1:0] opnd_c;
  logic [WORD_VALUES-1:0] opnd_a_valid;
  logic [WORD_VALUES-1:0] opnd_c_valid;

  assign widen_level = widen_i && level_q == '0;

  always_comb begin
    logic [1:0] log_vlanes;
    logic [2:0] word_0;
    logic [2:0] word_1;
    logic [2*LANE_W-1:0] pair;
    logic [2*WORD_VALUES-1:0] pair_valid;

    idx_a = '0;
    idx_c = '0;
    dst = '0;
    opnd_a = '0;
    opnd_c = '0;
    opnd_a_valid = '0;
    opnd_c_valid = '0;
    log_vlanes = (widen_i && level_q != '0) ? 2'd3 : 2'd2;
    word_0 = '0;
    word_1 = '0;
    pair = '0;
    pair_valid = '0;

    unique case (state_q)
      SUM_ROW: begin
        if (widen_level) begin
          // (row pair m, lane l, half h); the result goes to row 2m+h of lane l
          idx_a = BUF_IDX_W'({op_q[OP_CNT_W-1:3], 3'b000}) + BUF_IDX_W'(op_q[2:1]);
          idx_c = idx_a + BUF_IDX_W'(4);
          dst = BUF_IDX_W'({op_q[OP_CNT_W-1:3], 3'b000}) + BUF_IDX_W'({op_q[0], 2'b00}) +
              BUF_IDX_W'(op_q[2:1]);
          opnd_a = widen_half(word_q[idx_a], op_q[0], sew_i);
          opnd_c = widen_half(word_q[idx_c], op_q[0], sew_i);
          opnd_a_valid = widen_half_valid(valid_q[idx_a], op_q[0], sew_i);
          opnd_c_valid = widen_half_valid(valid_q[idx_c], op_q[0], sew_i);
        end else begin
          // (row pair m, virtual lane v) at index row * lanes + v
          idx_a = BUF_IDX_W'(((op_q >> log_vlanes) << (3'(log_vlanes) + 3'd1)) |
                             (op_q & ((OP_CNT_W'(1) << log_vlanes) - OP_CNT_W'(1))));
          idx_c = idx_a + (BUF_IDX_W'(1) << log_vlanes);
          dst = BUF_IDX_W'(op_q);
          opnd_a = word_q[idx_a];
          opnd_c = word_q[idx_c];
          opnd_a_valid = valid_q[idx_a];
          opnd_c_valid = valid_q[idx_c];
        end
      end
      SUM_FLAT: begin
        // Widened virtual lane (l, h) sits at word 4h + l after the row levels
        word_0 = {op_q[1:0], 1'b0};
        word_1 = {op_q[1:0], 1'b1};
        if (widen_level) begin
          word_0 = {word_0[0], word_0[2:1]};
          word_1 = {word_1[0], word_1[2:1]};
        end
        idx_a = BUF_IDX_W'(word_0);
        idx_c = BUF_IDX_W'(word_1);
        dst = BUF_IDX_W'(op_q);
        pair = {second_word ? word_q[idx_c] : LANE_W'(0), word_q[idx_a]};
        pair_valid = {second_word ? valid_q[idx_c] : WORD_VALUES'(0), valid_q[idx_a]};
        unique case (esize)
          SEW_16: begin
            for (int p = 0; p < 4; p++) begin
              opnd_a[p*16+:16] = pair[(2*p)*16+:16];
              opnd_c[p*16+:16] = pair[(2*p+1)*16+:16];
              opnd_a_valid[p]  = pair_valid[(2*p)%4+4*((2*p)/4)];
              opnd_c_valid[p]  = pair_valid[(2*p+1)%4+4*((2*p+1)/4)];
            end
          end
          SEW_32: begin
            for (int p = 0; p < 2; p++) begin
              opnd_a[p*32+:32] = pair[(2*p)*32+:32];
              opnd_c[p*32+:32] = pair[(2*p+1)*32+:32];
            end
            opnd_a_valid = {2'b00, pair_valid[4], pair_valid[0]};
            opnd_c_valid = {2'b00, pair_valid[5], pair_valid[1]};
          end
          default: begin
            opnd_a = pair[LANE_W-1:0];
            opnd_c = pair[2*LANE_W-1:LANE_W];
            opnd_a_valid = {3'b000, pair_valid[0]};
            opnd_c_valid = {3'b000, pair_valid[4]};
          end
        endcase
      end
      SUM_SCALAR: begin
        opnd_a = word_q[0];
        opnd_a_valid = {3'b000, valid_q[0][0]};
        opnd_c = scalar_i;
        opnd_c_valid = 4'b0001;
      end
      default: ;
    endcase
  end

  // A level starts while the one before it is still in the FMA. An op waits
  // until the ops that write its operands are back: the previous level's op j
  // writes word j, except that the widening level writes its results permuted
  // within each group of eight words. Adds come back in order, so a count per
  // level (two levels are in flight at most) is enough.
  logic parity_q;
  logic [1:0][OP_CNT_W:0] back_q;
  logic first_level;
  logic after_widen;
  logic [BUF_IDX_W-1:0] last_read;
  logic [OP_CNT_W:0] need;
  logic operands_ready;

  assign first_level = state_q == SUM_ROW && level_q == '0;
  assign after_widen = widen_i && ((state_q == SUM_ROW && level_q == 3'd1) ||
                                   (state_q == SUM_FLAT && level_q == '0 && row_levels == 3'd1));
  assign last_read = (state_q == SUM_ROW || (state_q == SUM_FLAT && second_word)) ? idx_c : idx_a;
  assign need = after_widen ? ((OP_CNT_W + 1)'(last_read[BUF_IDX_W-1:3]) + (OP_CNT_W + 1)'(1)) << 3 :
      (OP_CNT_W + 1)'(last_read) + (OP_CNT_W + 1)'(1);
  assign operands_ready = first_level || back_q[!parity_q] >= need;

  // Issue register
  logic tree_state;
  logic issue;
  logic iss_valid_q;
  sum_tag_t iss_tag_q;

  assign tree_state = state_q == SUM_ROW || state_q == SUM_FLAT || state_q == SUM_SCALAR;
  assign issue = tree_state && !issued_q && operands_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      iss_valid_q <= 1'b0;
      iss_tag_q   <= '0;
    end else begin
      iss_valid_q <= issue;
      if (issue) begin
        iss_tag_q.ordered <= 1'b0;
        iss_tag_q.parity <= parity_q;
        iss_tag_q.dst <= dst;
        iss_tag_q.a_valid <= opnd_a_valid;
        iss_tag_q.c_valid <= opnd_c_valid;
        iss_tag_q.a <= opnd_a;
        iss_tag_q.c <= opnd_c;
      end
    end
  end

  // Ordered sum: pick the next active element, then extract and widen it
  logic [BUF_WORDS*WORD_VALUES-1:0] remaining;
  logic any_left;
  logic [BUF_IDX_W+1:0] first;
  logic pick_valid_q;
  logic [BUF_IDX_W+1:0] pick_q;
  logic next_valid_q;
  logic [LANE_W-1:0] next_q;
  logic busy_q;
  logic [LANE_W-1:0] acc_q;
  logic order_issue;
  logic take_pick;
  logic take_first;

  assign remaining = valid_q;

  always_comb begin
    any_left = 1'b0;
    first = '0;
    for (int b = BUF_WORDS * WORD_VALUES - 1; b >= 0; b--) begin
      if (remaining[b]) begin
        any_left = 1'b1;
        first = (BUF_IDX_W + 2)'(b);
      end
    end
  end

  logic [LANE_W-1:0] picked_word;
  logic [LANE_W-1:0] picked_elem;

  always_comb begin
    picked_word = word_q[pick_q[BUF_IDX_W+1:2]];
    unique case (sew_i)
      SEW_16: begin
        picked_elem = LANE_W'(picked_word[pick_q[1:0]*16+:16]);
        if (widen_i) picked_elem = LANE_W'(widen16(picked_elem[15:0]));
      end
      SEW_32: begin
        picked_elem = LANE_W'(picked_word[pick_q[0]*32+:32]);
        if (widen_i) picked_elem = widen32(picked_elem[31:0]);
      end
      default: picked_elem = picked_word;
    endcase
  end

  // FMA
  sum_tag_t fma_out_tag;
  logic fma_out_valid;
  logic [LANE_W-1:0] fma_out_result;
  logic [3:0][FFLAGS_W-1:0] fma_out_fflags;
  logic fma_in_valid;
  logic [LANE_W-1:0] fma_in_a;
  logic [LANE_W-1:0] fma_in_c;
  sum_tag_t fma_in_tag;
  logic order_back;

  assign order_back  = fma_out_valid && fma_out_tag.ordered;
  assign order_issue = state_q == SUM_ORDER && next_valid_q && (!busy_q || order_back);
  assign take_pick   = pick_valid_q && (!next_valid_q || order_issue);
  assign take_first  = state_q == SUM_ORDER && any_left && (!pick_valid_q || take_pick);

  always_comb begin
    fma_in_tag = iss_tag_q;
    if (state_q == SUM_ORDER) begin
      fma_in_valid = order_issue;
      fma_in_a = next_q;
      // The sum goes back in the cycle it comes out, so each add takes one FMA latency
      fma_in_c = order_back ? fma_out_result : acc_q;
      fma_in_tag = '0;
      fma_in_tag.ordered = 1'b1;
    end else begin
      fma_in_valid = iss_valid_q;
      fma_in_a = iss_tag_q.a;
      fma_in_c = iss_tag_q.c;
    end
  end

  ev_fma #(
      .tag_t(sum_tag_t)
  ) u_fma (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (fma_in_valid),
      .in_fmt_i       (fmt),
      .in_a_narrow_i  (1'b0),
      .in_b_narrow_i  (1'b0),
      .in_c_narrow_i  (1'b0),
      .in_a_i         (fma_in_a),
      .in_b_i         ('0),
      .in_c_i         (fma_in_c),
      .in_b_one_i     (1'b1),
      .in_mul_only_i  (1'b0),
      .in_neg_prod_i  (1'b0),
      .in_neg_addend_i(1'b0),
      .in_rm_i        (frm_i),
      .in_tag_i       (fma_in_tag),
      .out_valid_o    (fma_out_valid),
      .out_result_o   (fma_out_result),
      .out_fflags_o   (fma_out_fflags),
      .out_tag_o      (fma_out_tag)
  );

  // Node select: an add where both inputs hold a value, else the one input as it is
  logic [LANE_W-1:0] node_word;
  logic [WORD_VALUES-1:0] node_valid;
  logic [FFLAGS_W-1:0] node_flags;

  always_comb begin
    logic [WORD_VALUES-1:0] both;
    both = fma_out_tag.a_valid & fma_out_tag.c_valid;
    node_word = fma_out_result;
    node_valid = fma_out_tag.a_valid | fma_out_tag.c_valid;
    node_flags = '0;
    unique case (esize)
      SEW_16: begin
        for (int p = 0; p < 4; p++) begin
          if (!both[p]) begin
            node_word[p*16+:16] = fma_out_tag.a_valid[p] ? fma_out_tag.a[p*16+:16] :
                fma_out_tag.c[p*16+:16];
          end else begin
            node_flags |= fma_out_fflags[p];
          end
        end
      end
      SEW_32: begin
        for (int p = 0; p < 2; p++) begin
          if (!both[p]) begin
            node_word[p*32+:32] = fma_out_tag.a_valid[p] ? fma_out_tag.a[p*32+:32] :
                fma_out_tag.c[p*32+:32];
          end else begin
            node_flags |= fma_out_fflags[p];
          end
        end
      end
      default: begin
        if (!both[0]) begin
          node_word = fma_out_tag.a_valid[0] ? fma_out_tag.a : fma_out_tag.c;
        end else begin
          node_flags = fma_out_fflags[0];
        end
      end
    endcase
  end

  // Level control
  logic tree_back;
  logic level_done;

  assign tree_back  = fma_out_valid && !fma_out_tag.ordered;
  assign level_done = tree_state && issued_q && (state_q != SUM_SCALAR || flight_q == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= SUM_IDLE;
      level_q <= '0;
      op_q <= '0;
      issued_q <= 1'b0;
      flight_q <= '0;
      parity_q <= 1'b0;
      back_q <= '0;
      flags_q <= '0;
      acc_q <= '0;
      busy_q <= 1'b0;
      pick_valid_q <= 1'b0;
      pick_q <= '0;
      next_valid_q <= 1'b0;
      next_q <= '0;
    end else begin
      flight_q <= flight_q + FLIGHT_W'(issue) - FLIGHT_W'(tree_back);

      if (issue) begin
        op_q <= op_q + OP_CNT_W'(1);
        if (op_q == last_op) issued_q <= 1'b1;
      end

      if (tree_back) back_q[fma_out_tag.parity] <= back_q[fma_out_tag.parity] + 1'b1;

      // The level before the current one is complete by now, so its count is reused
      if (level_done) begin
        op_q <= '0;
        issued_q <= 1'b0;
        parity_q <= !parity_q;
        back_q[!parity_q] <= '0;
        level_q <= level_q + 3'd1;
        unique case (state_q)
          SUM_ROW: begin
            if (level_q == row_levels - 3'd1) begin
              state_q <= SUM_FLAT;
              level_q <= '0;
            end
          end
          SUM_FLAT: begin
            if (level_q == flat_levels - 3'd1) begin
              state_q <= SUM_SCALAR;
              level_q <= '0;
            end
          end
          default: state_q <= SUM_DONE;
        endcase
      end

      if (tree_back) flags_q <= flags_q | node_flags;

      // Ordered sum
      if (take_pick) begin
        next_valid_q <= 1'b1;
        next_q <= picked_elem;
      end else if (order_issue) begin
        next_valid_q <= 1'b0;
      end
      if (take_first) begin
        pick_valid_q <= 1'b1;
        pick_q <= first;
      end else if (take_pick) begin
        pick_valid_q <= 1'b0;
      end
      if (order_back) begin
        acc_q   <= fma_out_result;
        flags_q <= flags_q | fma_out_fflags[0];
      end
      if (order_issue) busy_q <= 1'b1;
      else if (order_back) busy_q <= 1'b0;
      if (state_q == SUM_ORDER && !any_left && !pick_valid_q && !next_valid_q && !busy_q) begin
        state_q <= SUM_DONE;
      end

      if (state_q == SUM_DONE) state_q <= SUM_IDLE;

      if (start_i) begin
        level_q <= '0;
        op_q <= '0;
        issued_q <= 1'b0;
        parity_q <= 1'b0;
        back_q <= '0;
        flags_q <= '0;
        acc_q <= scalar_i;
        state_q <= (op_i == RED_FOSUM) ? SUM_ORDER : SUM_ROW;
      end
    end
  end

  // Buffer writes: rows, node results and the elements the ordered sum has taken
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      word_q  <= '0;
      valid_q <= '0;
    end else begin
      if (begin_i) valid_q <= '0;
      if (row_valid_i) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          word_q[{row_idx_i, 2'(l)}] <= row_data_i[l*LANE_W+:LANE_W];
          for (int p = 0; p < WORD_VALUES; p++) begin
            valid_q[{
              row_idx_i, 2'(l)
            }][p] <= (p < (8 >> sew_i)) && row_active_i[(l*(8>>sew_i)+p)%MAX_ROW_ELEMS];
          end
        end
      end
      if (tree_back) begin
        word_q[fma_out_tag.dst]  <= node_word;
        valid_q[fma_out_tag.dst] <= node_valid;
      end
      if (take_first) valid_q[first[BUF_IDX_W+1:2]][first[1:0]] <= 1'b0;
    end
  end

  assign result_valid_o = state_q == SUM_DONE;
  assign result_o = (state_q == SUM_DONE && op_i == RED_FOSUM) ? acc_q : word_q[0];
  assign fflags_o = flags_q;

endmodule
