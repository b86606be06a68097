// Reduction unit. It takes one instruction at a time from the RED queue and
// reads v0 (when masked), vs1 row 0 and every vs2 row through its VRF read
// port as the scoreboard allows. Every reduction except the ordered sums hands
// each lane its word of each vs2 row, and once the four lanes have reduced
// their own elements, their results and vs1[0] are combined on the integer
// datapath or the FMA. The ordered sums stream their active elements through a
// row buffer of two rows into the FMA. The result goes into element 0 of vd.
module ev_red
  import ev_pkg::*;
  import ev_red_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
           ev_red_if.dst      instr,
           ev_sb_if.unit      sb,
           ev_vrf_rd_if.src   vrf_rd,
           ev_vrf_wr_if.src   vrf_wr,
           ev_prog_if.unit    prog,
           ev_done_if.unit    done,
           ev_red_lane_if.red lanes [NUM_LANES],
    output logic              busy_o
);

  typedef enum logic [2:0] {
    RED_IDLE  = 3'd0,
    RED_READ  = 3'd1,
    RED_LANES = 3'd2,
    RED_RUN   = 3'd3,
    RED_WRITE = 3'd4,
    RED_DONE  = 3'd5
  } red_state_e;

  localparam int unsigned READ_CNT_W = 5;
  localparam int unsigned CREDIT_W = $clog2(RED_LANE_ROWS + 1);
  localparam logic [STEP_CNT_W-1:0] DST_ROWS = STEP_CNT_W'(ROWS_PER_REG);

  red_state_e state_q;
  red_instr_t cur_q;
  logic lane_tree;
  logic ordered;

  assign lane_tree = cur_q.op != RED_FOSUM;
  assign ordered   = cur_q.op == RED_FOSUM;

  // Scoreboard limits, one cycle late, so the read and write requests wait on
  // flops and not on ev_sb's port. A late limit is never above the current one,
  // because an ID's limits only grow while it is live and read zero from its
  // release until after its next registration.
  logic [NUM_SRC-1:0][ROW_LIM_W-1:0] src_lim_q[NUM_IDS];
  logic [ROW_LIM_W-1:0] dst_lim_q[NUM_IDS];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      src_lim_q <= '{default: '0};
      dst_lim_q <= '{default: '0};
    end else begin
      src_lim_q <= sb.src_lim;
      dst_lim_q <= sb.dst_lim;
    end
  end

  // Reads: v0 rows when masked, vs1 row 0, then the vs2 rows
  logic [READ_CNT_W-1:0] v0_reads;
  logic [READ_CNT_W-1:0] vs2_rows;
  logic [READ_CNT_W-1:0] total_reads;
  logic [READ_CNT_W-1:0] req_cnt_q;
  logic [READ_CNT_W-1:0] rsp_cnt_q;
  red_tag_t req_tag;
  logic [ROW_IDX_W-1:0] req_row;
  logic [$clog2(NUM_SRC)-1:0] req_src;
  logic req_allowed;
  logic tag_room;
  logic rd_fire;

  assign v0_reads = cur_q.vm ? '0 : READ_CNT_W'(ROWS_PER_REG);
  assign vs2_rows = cur_q.vlmul[2] ? READ_CNT_W'(1) : READ_CNT_W'(2) << cur_q.vlmul[1:0];
  assign total_reads = v0_reads + READ_CNT_W'(1) + vs2_rows;

  always_comb begin
    logic [READ_CNT_W-1:0] vs2_index;
    vs2_index = req_cnt_q - v0_reads - READ_CNT_W'(1);
    if (req_cnt_q < v0_reads) begin
      req_tag = '{kind: RD_V0, row: ROW_CNT_W'(req_cnt_q)};
      req_row = ROW_IDX_W'(req_cnt_q);
      req_src = 2'(SRC_V0);
    end else if (req_cnt_q == v0_reads) begin
      req_tag = '{kind: RD_VS1, row: '0};
      req_row = {cur_q.vs1, 1'b0};
      req_src = 2'(SRC_VS1);
    end else begin
      req_tag = '{kind: RD_VS2, row: ROW_CNT_W'(vs2_index)};
      req_row = {cur_q.vs2, 1'b0} + ROW_IDX_W'(vs2_index);
      req_src = 2'(SRC_VS2);
    end
    req_allowed = ROW_LIM_W'(req_row) < src_lim_q[cur_q.id][req_src];
  end

  // A vs2 row needs a credit of every lane's row queue, or of the ordered row buffer
  logic req_vs2;
  logic [NUM_LANES-1:0] row_taken;
  logic [NUM_LANES-1:0][CREDIT_W-1:0] credit_q;
  logic lanes_room;
  logic order_room;
  logic lane_send;
  logic order_send;

  assign req_vs2 = req_cnt_q > v0_reads;

  always_comb begin
    lanes_room = 1'b1;
    for (int l = 0; l < NUM_LANES; l++) if (credit_q[l] == '0) lanes_room = 1'b0;
  end

  typedef struct packed {
    logic [ID_W-1:0]      id;
    logic [ROW_IDX_W-1:0] row;
  } rd_req_t;

  logic req_valid;
  logic slice_room;
  logic slice_valid;
  rd_req_t slice_req;

  assign req_valid = state_q == RED_READ && req_cnt_q != total_reads && req_allowed && tag_room &&
      (!req_vs2 || (lane_tree ? lanes_room : order_room));
  assign rd_fire = rst_ni && req_valid && slice_room;

  // Read requests leave from a two-entry slice, because the lanes pick their banks on the
  // request in its own cycle. Tags and credits are taken when a request enters the slice.
  ev_fifo #(
      .DEPTH (2),
      .data_t(rd_req_t)
  ) u_rd_slice (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(rd_fire),
      .push_ready_o(slice_room),
      .push_data_i ('{id: cur_q.id, row: req_row}),
      .pop_valid_o (slice_valid),
      .pop_ready_i (vrf_rd.req_ready),
      .pop_data_o  (slice_req),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign vrf_rd.req_valid = rst_ni && slice_valid;
  assign vrf_rd.req_id = slice_req.id;
  assign vrf_rd.req_row = slice_req.row;
  assign lane_send = rd_fire && req_vs2 && lane_tree;
  assign order_send = rd_fire && req_vs2 && ordered;

  logic rsp_tag_valid;
  red_tag_t rsp_tag;

  ev_fifo #(
      .DEPTH (RED_READS),
      .data_t(red_tag_t)
  ) u_tags (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(rd_fire),
      .push_ready_o(tag_room),
      .push_data_i (req_tag),
      .pop_valid_o (rsp_tag_valid),
      .pop_ready_i (vrf_rd.resp_valid),
      .pop_data_o  (rsp_tag),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  logic take;

  assign take = instr.valid && instr.ready;

  // Responses: v0 bits, vs1[0] and active elements of each vs2 row
  logic [ROWS_PER_REG-1:0][ROW_W-1:0] v0_q;
  logic [LANE_W-1:0] scalar_q;
  logic rsp_v0;
  logic rsp_vs1;
  logic rsp_vs2;

  assign rsp_v0  = vrf_rd.resp_valid && rsp_tag.kind == RD_V0;
  assign rsp_vs1 = vrf_rd.resp_valid && rsp_tag.kind == RD_VS1;
  assign rsp_vs2 = vrf_rd.resp_valid && rsp_tag.kind == RD_VS2;

  // Elements of row r are r * per_row and up; per_row is 32 >> SEW
  logic [VL_W-1:0] row_first;
  logic [VL_W:0] row_left;
  logic [MAX_ROW_ELEMS-1:0] row_mask_bits;
  logic [MAX_ROW_ELEMS-1:0] row_in_vl;
  logic [MAX_ROW_ELEMS-1:0] row_active;
  logic [2*ROW_W-1:0] v0_flat;

  assign v0_flat = v0_q;

  always_comb begin
    logic [5:0] per_row;
    per_row = 6'd32 >> cur_q.sew;
    row_first = VL_W'(rsp_tag.row) << (3'd5 - 3'(cur_q.sew));
    row_left = {1'b0, cur_q.vl} - {1'b0, row_first};
    row_mask_bits = MAX_ROW_ELEMS'(v0_flat >> row_first);
    for (int j = 0; j < MAX_ROW_ELEMS; j++) begin
      row_in_vl[j] = !row_left[VL_W] && (VL_W'(j) < row_left[VL_W-1:0]) && (6'(j) < per_row);
    end
    row_active = row_in_vl & (cur_q.vm ? '1 : row_mask_bits);
  end

  // Active bits in the order of the lane words, so that each lane's bits leave
  // from their own flops
  logic [NUM_LANES-1:0][LANE_BYTES-1:0] lane_active;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      unique case (cur_q.sew)
        SEW_8:   lane_active[l] = row_active[l*8+:8];
        SEW_16:  lane_active[l] = LANE_BYTES'(row_active[l*4+:4]);
        SEW_32:  lane_active[l] = LANE_BYTES'(row_active[l*2+:2]);
        default: lane_active[l] = LANE_BYTES'(row_active[l]);
      endcase
    end
  end

  logic row_valid_q;
  logic [ROW_W-1:0] row_data_q;
  logic [NUM_LANES-1:0][LANE_BYTES-1:0] row_active_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      v0_q <= '0;
      scalar_q <= '0;
      row_valid_q <= 1'b0;
      row_data_q <= '0;
      row_active_q <= '0;
    end else begin
      if (rsp_v0) v0_q[rsp_tag.row[0]] <= vrf_rd.resp_data;
      if (rsp_vs1) scalar_q <= vrf_rd.resp_data[LANE_W-1:0];
      row_valid_q <= rsp_vs2 && lane_tree;
      if (rsp_vs2 && lane_tree) begin
        row_data_q   <= vrf_rd.resp_data;
        row_active_q <= lane_active;
      end
    end
  end

  // Rows to the lanes, each lane's word with its elements' active bits
  logic [2:0] rows_log;
  logic [NUM_LANES-1:0][FFLAGS_W-1:0] lane_res_fflags;
  logic [NUM_LANES-1:0] lane_seen_q;
  logic [NUM_LANES-1:0] lane_present_q;
  logic [NUM_LANES-1:0][LANE_W-1:0] lane_word_q;

  assign rows_log = cur_q.vlmul[2] ? 3'd0 : 3'(cur_q.vlmul[1:0]) + 3'd1;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lanes
    assign lanes[l].op = cur_q.op;
    assign lanes[l].sew = cur_q.sew;
    assign lanes[l].widen = cur_q.widen;
    assign lanes[l].frm = cur_q.frm;
    assign lanes[l].rows_log = rows_log;
    assign lanes[l].row_valid = row_valid_q;
    assign lanes[l].row_word = row_data_q[l*LANE_W+:LANE_W];
    assign lanes[l].row_active = row_active_q[l];

    assign row_taken[l] = lanes[l].row_taken;
    assign lane_res_fflags[l] = lanes[l].res_valid ? lanes[l].res_fflags : '0;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        lane_seen_q[l] <= 1'b0;
        lane_present_q[l] <= 1'b0;
        lane_word_q[l] <= '0;
      end else if (take) begin
        lane_seen_q[l] <= 1'b0;
      end else if (lanes[l].res_valid) begin
        lane_seen_q[l] <= 1'b1;
        lane_present_q[l] <= lanes[l].res_present;
        lane_word_q[l] <= lanes[l].res_word;
      end
    end
  end

  // Lane row credits
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      credit_q <= {NUM_LANES{CREDIT_W'(RED_LANE_ROWS)}};
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        credit_q[l] <= credit_q[l] - CREDIT_W'(lane_send) + CREDIT_W'(row_taken[l]);
      end
    end
  end

  logic [FFLAGS_W-1:0] lane_fflags;

  always_comb begin
    lane_fflags = '0;
    for (int l = 0; l < NUM_LANES; l++) lane_fflags |= lane_res_fflags[l];
  end

  // Ordered element stream; the vs2 rows go into its buffer as they are read
  logic elem_valid;
  logic [LANE_W-1:0] elem;
  logic elem_ready;
  logic stream_empty;

  ev_red_ostream u_ostream (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sew_i       (cur_q.sew),
      .widen_i     (cur_q.widen),
      .reserve_i   (order_send),
      .room_o      (order_room),
      .row_valid_i (rsp_vs2 && ordered),
      .row_data_i  (vrf_rd.resp_data),
      .row_active_i(row_active[ORDER_ELEMS-1:0]),
      .elem_valid_o(elem_valid),
      .elem_o      (elem),
      .elem_ready_i(elem_ready),
      .empty_o     (stream_empty)
  );

  // Datapaths: lane results and vs1[0], or the ordered stream
  logic begin_instr;
  logic reads_done;
  logic lanes_start;
  vsew_e esize;
  fp_fmt_e fmt;
  logic int_valid;
  logic [LANE_W-1:0] int_result;
  logic [FFLAGS_W-1:0] int_fflags;
  logic sum_valid;
  logic [LANE_W-1:0] sum_result;
  logic [FFLAGS_W-1:0] sum_fflags;

  // The ordered sum starts one cycle after the handshake, once cur_q holds the instruction
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      begin_instr <= 1'b0;
    end else begin
      begin_instr <= take;
    end
  end

  assign reads_done = rsp_cnt_q == total_reads;
  assign lanes_start = state_q == RED_LANES && lane_seen_q == '1;
  assign esize = cur_q.widen ? vsew_e'(cur_q.sew + 3'd1) : cur_q.sew;
  assign fmt = fp_fmt_e'(esize[1:0] - 2'd1);

  ev_red_int u_int (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .op_i          (cur_q.op),
      .esize_i       (esize),
      .start_i       (lanes_start && cur_q.op != RED_FUSUM),
      .lane_word_i   (lane_word_q),
      .lane_present_i(lane_present_q),
      .scalar_i      (scalar_q),
      .result_valid_o(int_valid),
      .result_o      (int_result),
      .fflags_o      (int_fflags)
  );

  ev_red_fsum u_fsum (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .fmt_i         (fmt),
      .frm_i         (cur_q.frm),
      .tree_start_i  (lanes_start && cur_q.op == RED_FUSUM),
      .lane_word_i   (lane_word_q),
      .lane_present_i(lane_present_q),
      .scalar_i      (scalar_q),
      .order_start_i (begin_instr && ordered),
      .elem_valid_i  (elem_valid),
      .elem_i        (elem),
      .elem_ready_o  (elem_ready),
      .stream_end_i  (reads_done && stream_empty),
      .result_valid_o(sum_valid),
      .result_o      (sum_result),
      .fflags_o      (sum_fflags)
  );

  // Result and its write into element 0 of vd. The valid and the byte enables
  // leave from registers, so the write is offered one cycle after dst_lim
  // allows it. The offer then holds, because the limit of a live ID only grows.
  logic [LANE_W-1:0] result_q;
  logic [FFLAGS_W-1:0] fflags_q;
  logic [LANE_BYTES-1:0] res_be;
  logic [LANE_BYTES-1:0] wr_be_q;
  logic dst_open;
  logic wr_valid_q;
  logic wr_fire;

  assign res_be   = LANE_BYTES'((9'd1 << (4'd1 << esize)) - 9'd1);
  assign dst_open = ROW_LIM_W'({cur_q.vd, 1'b0}) < dst_lim_q[cur_q.id];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= state_q == RED_WRITE && dst_open && !wr_fire;
    end
  end

  assign vrf_wr.valid = rst_ni && wr_valid_q;
  assign vrf_wr.id = cur_q.id;
  assign vrf_wr.row = {cur_q.vd, 1'b0};
  assign vrf_wr.data = {NUM_LANES{result_q}};
  assign vrf_wr.be = ROW_BYTES'(wr_be_q);
  assign wr_fire = vrf_wr.valid && vrf_wr.ready;

  // Sequence
  assign instr.ready = rst_ni && state_q == RED_IDLE;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= RED_IDLE;
      cur_q <= '0;
      req_cnt_q <= '0;
      rsp_cnt_q <= '0;
      result_q <= '0;
      wr_be_q <= '0;
      fflags_q <= '0;
    end else begin
      if (rd_fire) req_cnt_q <= req_cnt_q + READ_CNT_W'(1);
      if (state_q != RED_IDLE) fflags_q <= fflags_q | lane_fflags;
      if (vrf_rd.resp_valid) rsp_cnt_q <= rsp_cnt_q + READ_CNT_W'(1);

      unique case (state_q)
        // The queue moves on at the handshake, so the instruction is taken then
        RED_IDLE: begin
          if (take) begin
            cur_q <= instr.instr;
            req_cnt_q <= '0;
            rsp_cnt_q <= '0;
            fflags_q <= '0;
            state_q <= RED_READ;
          end
        end
        RED_READ: begin
          if (reads_done) state_q <= lane_tree ? RED_LANES : RED_RUN;
        end
        RED_LANES: begin
          if (lanes_start) state_q <= RED_RUN;
        end
        // With vl of 0 every path ends with vs1[0] and no flags, and nothing is written
        RED_RUN: begin
          if (int_valid || sum_valid) begin
            result_q <= sum_valid ? sum_result : int_result;
            wr_be_q  <= res_be;
            fflags_q <= fflags_q | (sum_valid ? sum_fflags : int_fflags);
            state_q  <= (cur_q.vl == '0) ? RED_DONE : RED_WRITE;
          end
        end
        RED_WRITE: if (wr_fire) state_q <= RED_DONE;
        default:   state_q <= RED_IDLE;
      endcase
    end
  end

  // Progress and done leave from registers
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prog.rd_valid <= 1'b0;
      prog.rd_id <= '0;
      prog.rd_count <= '0;
      prog.wr_valid <= 1'b0;
      prog.wr_id <= '0;
      prog.wr_count <= '0;
      done.valid <= 1'b0;
      done.id <= '0;
      done.fflags <= '0;
    end else begin
      prog.rd_valid <= state_q == RED_READ && reads_done;
      prog.rd_id <= cur_q.id;
      prog.rd_count <= STEP_CNT_W'(1);
      prog.wr_valid <= wr_fire || (state_q == RED_DONE && cur_q.vl == '0);
      prog.wr_id <= cur_q.id;
      prog.wr_count <= DST_ROWS;
      done.valid <= state_q == RED_DONE;
      done.id <= cur_q.id;
      done.fflags <= fflags_q;
    end
  end

  assign done.last = 1'b1;
  assign done.vxsat = 1'b0;

  assign busy_o = state_q != RED_IDLE || rsp_tag_valid;

endmodule
