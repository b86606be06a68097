// Instruction engine of ev_perm. It takes one instruction at a time from the
// unit queue and first reads every source row it needs into local buffers:
// the vs2 group, the vs1 group (gather indices or a mask operand) and v0. Once
// the reads are in, the sources are released in the scoreboard and the
// instruction runs out of the buffers. Element results go through the row or
// compress pipeline and the write register, mask results go to the mask
// writer, and scalar results go to the value channel.
module ev_perm_eng
  import ev_pkg::*;
  import ev_perm_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         rst_ni,
          ev_perm_if.dst                                instr,
    input logic          [  NUM_SRC-1:0][ROW_LIM_W-1:0] src_lim_i[NUM_IDS],
    input logic          [ROW_LIM_W-1:0]                dst_lim_i[NUM_IDS],

    // source reads
    output logic                    rd_valid_o,
    input  logic                    rd_grant_i,
    output logic    [     ID_W-1:0] rd_id_o,
    output logic    [ROW_IDX_W-1:0] rd_row_o,
    output rd_tag_t                 rd_tag_o,
    input  logic                    rsp_valid_i,
    // the owner bit was used to route the response here
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_tag_t                 rsp_tag_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [    ROW_W-1:0] rsp_data_i,

    // destination writes; wr_count_o rows are written once this row is.
    // port_rows_i is high while a row of ours waits in the port register, and
    // taken_i when one leaves it with taken_count_i.
    output logic                  wr_valid_o,
    input  logic                  wr_grant_i,
    output logic [      ID_W-1:0] wr_id_o,
    output logic [ ROW_IDX_W-1:0] wr_row_o,
    output logic [     ROW_W-1:0] wr_data_o,
    output logic [ ROW_BYTES-1:0] wr_be_o,
    output logic [STEP_CNT_W-1:0] wr_count_o,
    input  logic                  port_rows_i,
    input  logic                  taken_i,
    input  logic [STEP_CNT_W-1:0] taken_count_i,

    // mask rows for the mask writer
    output logic      job_valid_o,
    input  logic      job_ready_i,
    output mask_job_t job_o,

    // progress, done and value; report_grant_i is low while the mask writer
    // reports
    output logic                  rd_report_o,
    output logic [      ID_W-1:0] rd_report_id_o,
    output logic [STEP_CNT_W-1:0] rd_report_count_o,
    output logic                  wr_report_o,
    output logic [      ID_W-1:0] wr_report_id_o,
    output logic [STEP_CNT_W-1:0] wr_report_count_o,
    output logic                  done_o,
    output logic [      ID_W-1:0] done_id_o,
    input  logic                  report_grant_i,
    output logic                  val_valid_o,
    output logic [      XLEN-1:0] val_o,
    output logic                  busy_o
);

  typedef enum logic [3:0] {
    ST_IDLE  = 4'd0,
    ST_LOAD  = 4'd1,
    ST_WAIT  = 4'd2,
    ST_ROWS  = 4'd3,
    ST_CMP   = 4'd4,
    ST_MASK  = 4'd5,
    ST_MROW0 = 4'd6,
    ST_MROW1 = 4'd7,
    ST_VALUE = 4'd8,
    ST_SEND  = 4'd9,
    ST_DRAIN = 4'd10,
    ST_DONE  = 4'd11
  } state_e;

  // Ranges of source rows to load; the last entry stays empty and ends the list
  localparam int unsigned NUM_RANGES = 4;
  localparam int unsigned RANGE_W = $clog2(NUM_RANGES);
  localparam logic [RANGE_W-1:0] RANGE_END = RANGE_W'(NUM_RANGES - 1);

  typedef struct packed {
    logic                  valid;
    logic [1:0]            slot;
    logic [ROW_IDX_W-1:0]  base;
    logic [STEP_CNT_W-1:0] rows;
    buf_e                  target;
    logic [BUF_IDX_W-1:0]  buf_base;
  } range_t;

  state_e state_q;
  // vs1 and vs2 are used by the load plan only
  /* verilator lint_off UNUSEDSIGNAL */
  perm_instr_t cur_q;
  /* verilator lint_on UNUSEDSIGNAL */
  range_t [NUM_RANGES-1:0] ranges_q;
  logic [RANGE_W-1:0] range_q;
  logic [STEP_CNT_W-1:0] range_row_q;
  logic [$clog2(PERM_READS + 1)-1:0] reads_out_q;

  // Buffers
  logic [BUF_ROWS-1:0][ROW_W-1:0] data_buf_q;
  logic [BUF_ROWS-1:0][ROW_W-1:0] index_buf_q;
  logic [MASK_BITS-1:0] v0_buf_q;

  // Instruction classes
  function automatic logic is_rows_op(perm_op_e op);
    return op inside {PERM_SLIDEUP, PERM_SLIDEDOWN, PERM_SLIDE1UP, PERM_SLIDE1DOWN, PERM_RGATHER,
                      PERM_RGATHER_X, PERM_RGATHEREI16, PERM_ID, PERM_IOTA, PERM_MV_S_X,
                      PERM_FMV_S_F, PERM_MV_NR};
  endfunction

  function automatic logic is_mask_op(perm_op_e op);
    return op inside {PERM_MAND, PERM_MNAND, PERM_MANDN, PERM_MXOR, PERM_MOR, PERM_MNOR,
                      PERM_MORN, PERM_MXNOR, PERM_MSBF, PERM_MSIF, PERM_MSOF};
  endfunction

  function automatic logic is_mask_logic(perm_op_e op);
    return op inside {PERM_MAND, PERM_MNAND, PERM_MANDN, PERM_MXOR, PERM_MOR, PERM_MNOR,
                      PERM_MORN, PERM_MXNOR};
  endfunction

  // Source rows of an instruction
  function automatic range_t make_range(logic [1:0] slot, logic [REG_IDX_W-1:0] vreg,
                                        logic [STEP_CNT_W-1:0] rows, buf_e target,
                                        logic [BUF_IDX_W-1:0] buf_base);
    range_t r;
    r.valid = 1'b1;
    r.slot = slot;
    r.base = {vreg, 1'b0};
    r.rows = rows;
    r.target = target;
    r.buf_base = buf_base;
    return r;
  endfunction

  // The load plan reads the register numbers from the queue entry and the
  // engine keeps the rest. vsew_e bit 2 is never set.
  /* verilator lint_off UNUSEDSIGNAL */

  // Rows of the vrgatherei16 index group, EMUL = 16 / SEW * LMUL
  function automatic logic [STEP_CNT_W-1:0] ei16_rows(vsew_e sew, vlmul_e lmul);
    logic signed [4:0] emul_log;
    logic [STEP_CNT_W-1:0] rows;
    emul_log = 5'(signed'({lmul[2], lmul})) + 5'sd1 - 5'(signed'({3'b000, sew[1:0]}));
    if (emul_log <= 0) rows = STEP_CNT_W'(ROWS_PER_REG);
    else rows = STEP_CNT_W'(ROWS_PER_REG) << emul_log[1:0];
    return rows;
  endfunction

  function automatic range_t [NUM_RANGES-1:0] plan_ranges(perm_instr_t in);
    range_t [NUM_RANGES-1:0] r;
    logic   [STEP_CNT_W-1:0] group;
    logic   [STEP_CNT_W-1:0] mask_rows;
    group = group_rows(in.vlmul);
    mask_rows = STEP_CNT_W'(ROWS_PER_REG);
    r = '0;
    if (!in.vm) r[0] = make_range(2'(SRC_V0), '0, mask_rows, BUF_V0, '0);
    unique case (in.op)
      PERM_SLIDEUP, PERM_SLIDEDOWN, PERM_SLIDE1UP, PERM_SLIDE1DOWN, PERM_RGATHER_X, PERM_MV_NR:
      r[1] = make_range(2'(SRC_VS2), in.vs2, group, BUF_DATA, '0);
      PERM_RGATHER: begin
        r[1] = make_range(2'(SRC_VS2), in.vs2, group, BUF_DATA, '0);
        r[2] = make_range(2'(SRC_VS1), in.vs1, group, BUF_INDEX, '0);
      end
      PERM_RGATHEREI16: begin
        r[1] = make_range(2'(SRC_VS2), in.vs2, group, BUF_DATA, '0);
        r[2] = make_range(2'(SRC_VS1), in.vs1, ei16_rows(in.sew, in.vlmul), BUF_INDEX, '0);
      end
      PERM_COMPRESS: begin
        r[1] = make_range(2'(SRC_VS2), in.vs2, group, BUF_DATA, '0);
        r[2] = make_range(2'(SRC_VS1), in.vs1, mask_rows, BUF_INDEX, '0);
      end
      PERM_MV_X_S, PERM_FMV_F_S: r[1] = make_range(2'(SRC_VS2), in.vs2, 1, BUF_DATA, '0);
      PERM_CPOP, PERM_FIRST, PERM_MSBF, PERM_MSIF, PERM_MSOF, PERM_IOTA:
      r[1] = make_range(2'(SRC_VS2), in.vs2, mask_rows, BUF_INDEX, '0);
      PERM_MAND, PERM_MNAND, PERM_MANDN, PERM_MXOR, PERM_MOR, PERM_MNOR, PERM_MORN, PERM_MXNOR:
      begin
        r[1] = make_range(2'(SRC_VS2), in.vs2, mask_rows, BUF_INDEX, '0);
        r[2] = make_range(2'(SRC_VS1), in.vs1, mask_rows, BUF_INDEX, BUF_IDX_W'(ROWS_PER_REG));
      end
      default: ;
    endcase
    return r;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Load phase: one read per cycle, each as soon as the scoreboard allows it
  range_t cur_range;
  logic [ROW_IDX_W-1:0] load_row;
  logic range_end;
  logic load_ok;
  logic load_fire;

  assign cur_range = ranges_q[range_q];
  assign load_row = cur_range.base + ROW_IDX_W'(range_row_q);
  assign range_end = range_row_q + 1'b1 >= cur_range.rows;
  assign load_ok = ({1'b0, load_row} < src_lim_i[cur_q.id][cur_range.slot]) &&
      (reads_out_q != ($clog2(
      PERM_READS + 1
  ))'(PERM_READS));

  assign rd_valid_o = rst_ni && (state_q == ST_LOAD) && cur_range.valid && load_ok;
  assign rd_id_o = cur_q.id;
  assign rd_row_o = load_row;
  assign rd_tag_o = '{
          mask_wr: 1'b0,
          target: cur_range.target,
          row: cur_range.buf_base + BUF_IDX_W'(range_row_q)
      };
  assign load_fire = rd_valid_o && rd_grant_i;

  // Buffers take the responses
  always_ff @(posedge clk_i) begin
    if (rsp_valid_i) begin
      unique case (rsp_tag_i.target)
        BUF_DATA:  data_buf_q[rsp_tag_i.row] <= rsp_data_i;
        BUF_INDEX: index_buf_q[rsp_tag_i.row] <= rsp_data_i;
        default:   v0_buf_q[ROW_W*rsp_tag_i.row[0]+:ROW_W] <= rsp_data_i;
      endcase
    end
  end

  // Row pipelines
  logic [STEP_CNT_W-1:0] dst_rows;
  logic [EIDX_W-1:0] cur_vlmax;
  logic rows_start;
  logic cmp_start;
  logic rows_valid;
  logic [STEP_W-1:0] rows_row;
  logic [ROW_W-1:0] rows_data;
  logic [ROW_BYTES-1:0] rows_be;
  logic rows_done;
  logic cmp_valid;
  logic [STEP_W-1:0] cmp_row;
  logic [ROW_W-1:0] cmp_data;
  logic [ROW_BYTES-1:0] cmp_be;
  logic cmp_done;
  logic w_free;

  assign dst_rows  = group_rows(cur_q.vlmul);
  assign cur_vlmax = vlmax(cur_q.sew, cur_q.vlmul);

  ev_perm_rows u_rows (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (rows_start),
      .op_i       (cur_q.op),
      .sew_i      (cur_q.sew),
      .rows_i     (dst_rows),
      .vlmax_i    (cur_vlmax),
      .vm_i       (cur_q.vm),
      .vl_i       (cur_q.vl),
      .vstart_i   (cur_q.vstart),
      .scalar_i   (cur_q.scalar),
      .data_buf_i (data_buf_q),
      .index_buf_i(index_buf_q),
      .v0_buf_i   (v0_buf_q),
      .out_valid_o(rows_valid),
      .out_ready_i(w_free && state_q == ST_ROWS),
      .out_row_o  (rows_row),
      .out_data_o (rows_data),
      .out_be_o   (rows_be),
      .done_o     (rows_done)
  );

  ev_perm_cmp u_cmp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (cmp_start),
      .sew_i      (cur_q.sew),
      .rows_i     (dst_rows),
      .vl_i       (cur_q.vl),
      .data_buf_i (data_buf_q),
      .mask_i     ({index_buf_q[1], index_buf_q[0]}),
      .out_valid_o(cmp_valid),
      .out_ready_i(w_free && state_q == ST_CMP),
      .out_row_o  (cmp_row),
      .out_data_o (cmp_data),
      .out_be_o   (cmp_be),
      .done_o     (cmp_done)
  );

  // Write register. A row without enabled bytes only counts as progress, so it
  // leaves once no row of ours waits in the port register.
  logic w_valid_q;
  logic [STEP_W-1:0] w_row_q;
  logic [ROW_W-1:0] w_data_q;
  logic [ROW_BYTES-1:0] w_be_q;
  logic [ROW_IDX_W-1:0] w_abs_row;
  logic w_leave;
  logic w_load;

  assign w_abs_row = {cur_q.vd, 1'b0} + ROW_IDX_W'(w_row_q);
  assign wr_valid_o = rst_ni && w_valid_q && (w_be_q != '0) &&
      ({1'b0, w_abs_row} < dst_lim_i[cur_q.id]);
  assign wr_id_o = cur_q.id;
  assign wr_row_o = w_abs_row;
  assign wr_data_o = w_data_q;
  assign wr_be_o = w_be_q;
  assign wr_count_o = STEP_CNT_W'(w_row_q) + 1'b1;
  assign w_leave = w_valid_q && (((w_be_q == '0) && !port_rows_i) || (wr_valid_o && wr_grant_i));
  assign w_free = !w_valid_q || w_leave;
  assign w_load = (state_q == ST_ROWS && rows_valid && w_free) ||
      (state_q == ST_CMP && cmp_valid && w_free);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
    end else if (w_load) begin
      w_valid_q <= 1'b1;
    end else if (w_leave) begin
      w_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      w_row_q  <= (state_q == ST_CMP) ? cmp_row : rows_row;
      w_data_q <= (state_q == ST_CMP) ? cmp_data : rows_data;
      w_be_q   <= (state_q == ST_CMP) ? cmp_be : rows_be;
    end
  end

  // Write progress, sent when the mask writer leaves the report ports free; a
  // newer count replaces one not yet sent. A written row counts when it leaves
  // the port register and a row without enabled bytes when it leaves the write
  // register, which never happen together.
  logic wr_pend_q;
  logic [STEP_CNT_W-1:0] wr_count_q;
  logic final_report;

  assign final_report = state_q == ST_DONE;
  assign wr_report_o = rst_ni && (wr_pend_q || final_report) && report_grant_i;
  assign wr_report_id_o = cur_q.id;
  assign wr_report_count_o = final_report ? dst_rows : wr_count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_pend_q  <= 1'b0;
      wr_count_q <= '0;
    end else if (taken_i) begin
      wr_pend_q  <= 1'b1;
      wr_count_q <= taken_count_i;
    end else if (w_leave && (w_be_q == '0)) begin
      wr_pend_q  <= 1'b1;
      wr_count_q <= wr_count_o;
    end else if (wr_report_o || final_report) begin
      wr_pend_q <= 1'b0;
    end
  end

  // Population count as an adder tree over bytes
  function automatic logic [EIDX_W-1:0] popcount(logic [MASK_BITS-1:0] bits);
    logic [MASK_BITS/8-1:0][EIDX_W-1:0] level;
    for (int c = 0; c < MASK_BITS / 8; c++) begin
      level[c] = '0;
      for (int b = 0; b < 8; b++) level[c] = level[c] + EIDX_W'(bits[8*c+b]);
    end
    for (int width = MASK_BITS / 16; width >= 1; width = width / 2) begin
      for (int k = 0; k < width; k++) level[k] = level[2*k] + level[2*k+1];
    end
    return level[0];
  endfunction

  // Index of the lowest set bit, found in a tree; MASK_BITS when none is set
  function automatic logic [EIDX_W-1:0] first_set(logic [MASK_BITS-1:0] bits);
    logic [MASK_BITS-1:0] found;
    logic [MASK_BITS-1:0][EIDX_W-1:0] index;
    for (int i = 0; i < MASK_BITS; i++) begin
      found[i] = bits[i];
      index[i] = EIDX_W'(i);
    end
    for (int width = MASK_BITS / 2; width >= 1; width = width / 2) begin
      for (int k = 0; k < width; k++) begin
        index[k] = found[2*k] ? index[2*k] : index[2*k+1];
        found[k] = found[2*k] | found[2*k+1];
      end
    end
    return found[0] ? index[0] : EIDX_W'(MASK_BITS);
  endfunction

  // Scalar results over the buffers
  logic [MASK_BITS-1:0] body;
  logic [MASK_BITS-1:0] active;
  logic [MASK_BITS-1:0] src_mask;
  logic [MASK_BITS-1:0] hits;
  logic [EIDX_W-1:0] first_hit;
  logic any_hit;
  logic [EIDX_W-1:0] pop_count;
  logic [XLEN-1:0] elem0;
  logic [XLEN-1:0] value;

  always_comb begin
    for (int i = 0; i < MASK_BITS; i++) begin
      body[i] = (EIDX_W'(i) >= EIDX_W'(cur_q.vstart)) && (EIDX_W'(i) < EIDX_W'(cur_q.vl));
    end
    active = body & (cur_q.vm ? '1 : v0_buf_q);
    src_mask = {index_buf_q[1], index_buf_q[0]};
    hits = src_mask & active;

    pop_count = popcount(hits);
    any_hit = |hits;
    first_hit = first_set(hits);

    unique case (cur_q.sew)
      SEW_8:   elem0 = XLEN'(signed'(data_buf_q[0][7:0]));
      SEW_16:  elem0 = XLEN'(signed'(data_buf_q[0][15:0]));
      SEW_32:  elem0 = XLEN'(signed'(data_buf_q[0][31:0]));
      default: elem0 = data_buf_q[0][63:0];
    endcase

    unique case (cur_q.op)
      PERM_CPOP: value = XLEN'(pop_count);
      PERM_FIRST: value = any_hit ? XLEN'(first_hit) : '1;
      PERM_FMV_F_S: begin
        unique case (cur_q.sew)
          SEW_16:  value = {48'hffff_ffff_ffff, data_buf_q[0][15:0]};
          SEW_32:  value = {32'hffff_ffff, data_buf_q[0][31:0]};
          default: value = data_buf_q[0][63:0];
        endcase
      end
      default: value = elem0;
    endcase
  end

  // Mask results, one row per job
  logic [MASK_BITS-1:0] vs1_mask;
  logic [MASK_BITS-1:0] logic_bits;
  logic [MASK_BITS-1:0] set_bits;
  logic [MASK_BITS-1:0] mask_bits;
  logic [MASK_BITS-1:0] mask_en;
  // Synthesis would take this register for a state machine and unroll the
  // priority encoder in front of it into a transition table, so we keep it plain
  (* fsm_encoding = "none" *)
  logic [EIDX_W-1:0] first_q;

  always_comb begin
    vs1_mask = {index_buf_q[3], index_buf_q[2]};
    unique case (cur_q.op)
      PERM_MAND: logic_bits = src_mask & vs1_mask;
      PERM_MNAND: logic_bits = ~(src_mask & vs1_mask);
      PERM_MANDN: logic_bits = src_mask & ~vs1_mask;
      PERM_MXOR: logic_bits = src_mask ^ vs1_mask;
      PERM_MOR: logic_bits = src_mask | vs1_mask;
      PERM_MNOR: logic_bits = ~(src_mask | vs1_mask);
      PERM_MORN: logic_bits = src_mask | ~vs1_mask;
      default: logic_bits = ~(src_mask ^ vs1_mask);
    endcase
    for (int i = 0; i < MASK_BITS; i++) begin
      unique case (cur_q.op)
        PERM_MSBF: set_bits[i] = EIDX_W'(i) < first_q;
        PERM_MSIF: set_bits[i] = EIDX_W'(i) <= first_q;
        default:   set_bits[i] = EIDX_W'(i) == first_q;
      endcase
    end
    mask_bits = is_mask_logic(cur_q.op) ? logic_bits : set_bits;
    mask_en   = is_mask_logic(cur_q.op) ? body : active;
  end

  assign job_valid_o = rst_ni && (state_q == ST_MROW0 || state_q == ST_MROW1);
  always_comb begin
    job_o.id   = cur_q.id;
    job_o.last = state_q == ST_MROW1;
    job_o.row  = {cur_q.vd, (state_q == ST_MROW1)};
    job_o.bits = (state_q == ST_MROW1) ? mask_bits[MASK_BITS-1:ROW_W] : mask_bits[ROW_W-1:0];
    job_o.en   = (state_q == ST_MROW1) ? mask_en[MASK_BITS-1:ROW_W] : mask_en[ROW_W-1:0];
  end

  // Reports
  assign rd_report_o = rst_ni && (state_q == ST_WAIT) && (reads_out_q == '0);
  assign rd_report_id_o = cur_q.id;
  assign rd_report_count_o = dst_rows;
  assign done_o = rst_ni && (final_report || state_q == ST_SEND) && report_grant_i;
  assign done_id_o = cur_q.id;
  assign val_valid_o = rst_ni && (state_q == ST_SEND) && report_grant_i;

  always_ff @(posedge clk_i) begin
    if (state_q == ST_VALUE) val_o <= value;
  end

  // Control
  assign instr.ready = rst_ni && (state_q == ST_IDLE);
  assign rows_start = (state_q == ST_WAIT) && (reads_out_q == '0) && is_rows_op(cur_q.op);
  assign cmp_start = (state_q == ST_WAIT) && (reads_out_q == '0) && (cur_q.op == PERM_COMPRESS);
  assign busy_o = state_q != ST_IDLE;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      cur_q <= '0;
      ranges_q <= '0;
      range_q <= '0;
      range_row_q <= '0;
      reads_out_q <= '0;
      first_q <= '0;
    end else begin
      reads_out_q <= reads_out_q + ($clog2(
          PERM_READS + 1
      ))'(load_fire) - ($clog2(
          PERM_READS + 1
      ))'(rsp_valid_i);
      unique case (state_q)
        ST_IDLE: begin
          if (instr.valid) begin
            cur_q <= instr.instr;
            ranges_q <= plan_ranges(instr.instr);
            range_q <= '0;
            range_row_q <= '0;
            state_q <= ST_LOAD;
          end
        end
        ST_LOAD: begin
          if (range_q == RANGE_END) begin
            state_q <= ST_WAIT;
          end else if (!cur_range.valid || (load_fire && range_end)) begin
            range_q <= range_q + 1'b1;
            range_row_q <= '0;
          end else if (load_fire) begin
            range_row_q <= range_row_q + 1'b1;
          end
        end
        ST_WAIT: begin
          if (reads_out_q == '0) begin
            if (is_rows_op(cur_q.op)) state_q <= ST_ROWS;
            else if (cur_q.op == PERM_COMPRESS) state_q <= ST_CMP;
            else if (is_mask_op(cur_q.op)) state_q <= ST_MASK;
            else state_q <= ST_VALUE;
          end
        end
        ST_ROWS:  if (rows_done && !w_valid_q) state_q <= ST_DRAIN;
        ST_CMP:   if (cmp_done && !w_valid_q) state_q <= ST_DRAIN;
        ST_DRAIN: if (!wr_pend_q && !port_rows_i) state_q <= ST_DONE;
        ST_DONE:  if (report_grant_i) state_q <= ST_IDLE;
        ST_MASK: begin
          first_q <= any_hit ? first_hit : EIDX_W'(MASK_BITS);
          state_q <= ST_MROW0;
        end
        ST_MROW0: if (job_ready_i) state_q <= ST_MROW1;
        ST_MROW1: if (job_ready_i) state_q <= ST_IDLE;
        ST_VALUE: state_q <= ST_SEND;
        ST_SEND:  if (report_grant_i) state_q <= ST_IDLE;
        default:  state_q <= ST_IDLE;
      endcase
    end
  end

endmodule
