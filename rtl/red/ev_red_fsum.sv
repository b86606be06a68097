// FP sums of the reduction unit on its own FMA. For the unordered sums it adds
// the four lane results in pairs (0, 1) and (2, 3), then the two sums, then
// vs1[0]. A node with one value passes it on without the FMA, so it is neither
// rounded nor flagged. For the ordered sums the FMA is an accumulator: each sum
// goes back into the addend input as it comes out, together with the next
// element of the stream, so every add takes one FMA latency.
module ev_red_fsum
  import ev_pkg::*;
  import ev_red_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  fp_fmt_e                             fmt_i,
    input  logic    [          2:0]             frm_i,
    input  logic                                tree_start_i,
    input  logic    [NUM_LANES-1:0][LANE_W-1:0] lane_word_i,
    input  logic    [NUM_LANES-1:0]             lane_present_i,
    input  logic    [   LANE_W-1:0]             scalar_i,
    input  logic                                order_start_i,
    input  logic                                elem_valid_i,
    input  logic    [   LANE_W-1:0]             elem_i,
    output logic                                elem_ready_o,
    input  logic                                stream_end_i,
    output logic                                result_valid_o,
    output logic    [   LANE_W-1:0]             result_o,
    output logic    [ FFLAGS_W-1:0]             fflags_o
);

  localparam int unsigned NODES = 4;
  localparam int unsigned NODE_W = $clog2(NODES);
  localparam logic [NODE_W-1:0] NODE_TOP = NODE_W'(2);
  localparam logic [NODE_W-1:0] NODE_SCALAR = NODE_W'(3);

  typedef enum logic [1:0] {
    SUM_IDLE  = 2'd0,
    SUM_TREE  = 2'd1,
    SUM_ORDER = 2'd2,
    SUM_DONE  = 2'd3
  } sum_state_e;

  typedef struct packed {
    logic              ordered;
    logic [NODE_W-1:0] node;
  } sum_tag_t;

  sum_state_e state_q;

  // Tree nodes: 0 is lanes (0, 1), 1 is lanes (2, 3), 2 their sum, 3 adds vs1[0]
  logic [NODE_W-1:0] node_q;
  logic issued_q;
  logic [NODES-1:0] node_done_q;
  logic [NODES-1:0] node_valid_q;
  logic [NODES-1:0][LANE_W-1:0] node_word_q;

  logic [LANE_W-1:0] opnd_a;
  logic [LANE_W-1:0] opnd_c;
  logic opnd_a_valid;
  logic opnd_c_valid;
  logic opnd_ready;

  always_comb begin
    unique case (node_q)
      2'd0: begin
        opnd_a = lane_word_i[0];
        opnd_c = lane_word_i[1];
        opnd_a_valid = lane_present_i[0];
        opnd_c_valid = lane_present_i[1];
        opnd_ready = 1'b1;
      end
      2'd1: begin
        opnd_a = lane_word_i[2];
        opnd_c = lane_word_i[3];
        opnd_a_valid = lane_present_i[2];
        opnd_c_valid = lane_present_i[3];
        opnd_ready = 1'b1;
      end
      2'd2: begin
        opnd_a = node_word_q[0];
        opnd_c = node_word_q[1];
        opnd_a_valid = node_valid_q[0];
        opnd_c_valid = node_valid_q[1];
        opnd_ready = node_done_q[0] && node_done_q[1];
      end
      default: begin
        opnd_a = node_word_q[NODE_TOP];
        opnd_c = scalar_i;
        opnd_a_valid = node_valid_q[NODE_TOP];
        opnd_c_valid = 1'b1;
        opnd_ready = node_done_q[NODE_TOP];
      end
    endcase
  end

  logic node_step;
  logic node_add;
  logic node_pass;

  assign node_step = state_q == SUM_TREE && !issued_q && opnd_ready;
  assign node_add  = node_step && opnd_a_valid && opnd_c_valid;
  assign node_pass = node_step && !(opnd_a_valid && opnd_c_valid);

  // Ordered sum: one add in flight, the next one issues as its sum comes out
  logic busy_q;
  logic acc_valid_q;
  logic [LANE_W-1:0] acc_q;
  logic order_back;
  logic order_issue;

  logic fma_in_valid;
  logic [LANE_W-1:0] fma_in_a;
  logic [LANE_W-1:0] fma_in_c;
  sum_tag_t fma_in_tag;
  logic fma_out_valid;
  logic [LANE_W-1:0] fma_out_result;
  // Every sum sits in slot 0, so the flags of the other slots are never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3:0][FFLAGS_W-1:0] fma_out_fflags;
  /* verilator lint_on UNUSEDSIGNAL */
  sum_tag_t fma_out_tag;

  assign order_back   = fma_out_valid && fma_out_tag.ordered;
  assign order_issue  = state_q == SUM_ORDER && elem_valid_i && (!busy_q || order_back);
  assign elem_ready_o = order_issue;

  always_comb begin
    if (state_q == SUM_ORDER) begin
      fma_in_valid = order_issue;
      fma_in_a = elem_i;
      fma_in_c = order_back ? fma_out_result : acc_valid_q ? acc_q : scalar_i;
      fma_in_tag = '{ordered: 1'b1, node: '0};
    end else begin
      fma_in_valid = node_add;
      fma_in_a = opnd_a;
      fma_in_c = opnd_c;
      fma_in_tag = '{ordered: 1'b0, node: node_q};
    end
  end

  ev_fma #(
      .tag_t(sum_tag_t)
  ) u_fma (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (fma_in_valid),
      .in_fmt_i       (fmt_i),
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

  logic tree_back;

  assign tree_back = fma_out_valid && !fma_out_tag.ordered;

  // Sequence
  logic [FFLAGS_W-1:0] flags_q;
  logic [  LANE_W-1:0] result_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= SUM_IDLE;
      node_q <= '0;
      issued_q <= 1'b0;
      node_done_q <= '0;
      node_valid_q <= '0;
      node_word_q <= '0;
      busy_q <= 1'b0;
      acc_valid_q <= 1'b0;
      acc_q <= '0;
      flags_q <= '0;
      result_q <= '0;
    end else begin
      // Unordered tree
      if (node_step) begin
        node_q <= node_q + NODE_W'(1);
        if (node_q == NODE_SCALAR) issued_q <= 1'b1;
      end
      if (node_pass) begin
        node_done_q[node_q]  <= 1'b1;
        node_valid_q[node_q] <= opnd_a_valid || opnd_c_valid;
        node_word_q[node_q]  <= opnd_a_valid ? opnd_a : opnd_c;
      end
      if (tree_back) begin
        node_done_q[fma_out_tag.node] <= 1'b1;
        node_valid_q[fma_out_tag.node] <= 1'b1;
        node_word_q[fma_out_tag.node] <= fma_out_result;
        flags_q <= flags_q | fma_out_fflags[0];
      end
      if (state_q == SUM_TREE && node_done_q[NODE_SCALAR]) begin
        result_q <= node_word_q[NODE_SCALAR];
        state_q  <= SUM_DONE;
      end

      // Ordered sum
      if (order_issue) busy_q <= 1'b1;
      else if (order_back) busy_q <= 1'b0;
      if (order_back) begin
        acc_valid_q <= 1'b1;
        acc_q <= fma_out_result;
        flags_q <= flags_q | fma_out_fflags[0];
      end
      if (state_q == SUM_ORDER && stream_end_i && !busy_q) begin
        result_q <= acc_valid_q ? acc_q : scalar_i;
        state_q  <= SUM_DONE;
      end

      if (state_q == SUM_DONE) state_q <= SUM_IDLE;

      if (tree_start_i || order_start_i) begin
        node_q <= '0;
        issued_q <= 1'b0;
        node_done_q <= '0;
        node_valid_q <= '0;
        acc_valid_q <= 1'b0;
        flags_q <= '0;
        state_q <= tree_start_i ? SUM_TREE : SUM_ORDER;
      end
    end
  end

  assign result_valid_o = state_q == SUM_DONE;
  assign result_o = result_q;
  assign fflags_o = flags_q;

endmodule
