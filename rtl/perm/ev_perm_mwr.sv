// Mask writer. Destination mask rows come from the two lane assemblies and from
// the mask instructions of ev_perm itself, each source through its own small
// queue. A row whose destination the scoreboard allows reads the old row,
// merges its enabled bits into it and writes it back. Reads are pipelined, so
// a row per cycle goes through when the ports allow, and the last row of an
// instruction reports its write progress and done once it has left the write
// port register.
module ev_perm_mwr
  import ev_pkg::*;
  import ev_perm_pkg::*;
#(
    localparam int unsigned NUM_JOB_SRC = 3
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic      [NUM_JOB_SRC-1:0] job_valid_i,
    output logic      [NUM_JOB_SRC-1:0] job_ready_o,
    input  mask_job_t [NUM_JOB_SRC-1:0] job_i,
    output logic      [NUM_JOB_SRC-1:0] job_pop_o,
    input  logic      [  ROW_LIM_W-1:0] dst_lim_i  [NUM_IDS],

    // read port, granted ahead of the load phase
    output logic                 rd_valid_o,
    input  logic                 rd_grant_i,
    output logic [     ID_W-1:0] rd_id_o,
    output logic [ROW_IDX_W-1:0] rd_row_o,
    input  logic                 rsp_valid_i,
    input  logic [    ROW_W-1:0] rsp_data_i,

    // write port, granted ahead of the row pipelines; port_rows_i is high while
    // a row of the mask writer waits in the port register, and taken_last_i
    // when the last row of an instruction leaves it
    output logic                 wr_valid_o,
    input  logic                 wr_grant_i,
    output logic [     ID_W-1:0] wr_id_o,
    output logic [ROW_IDX_W-1:0] wr_row_o,
    output logic [    ROW_W-1:0] wr_data_o,
    output logic [ROW_BYTES-1:0] wr_be_o,
    output logic                 wr_last_o,
    input  logic                 port_rows_i,
    input  logic                 taken_last_i,
    input  logic [     ID_W-1:0] taken_id_i,

    // progress and done of a finished mask instruction
    output logic            report_valid_o,
    output logic [ID_W-1:0] report_id_o,
    output logic            busy_o
);

  localparam int unsigned JQ_CNT_W = $clog2(MJOB_DEPTH + 1);
  localparam int unsigned FL_PTR_W = $clog2(MFLIGHT_DEPTH);
  localparam int unsigned FL_CNT_W = $clog2(MFLIGHT_DEPTH + 1);
  localparam int unsigned SRC_W = $clog2(NUM_JOB_SRC);

  // Job queues
  logic [NUM_JOB_SRC-1:0] head_valid;
  mask_job_t [NUM_JOB_SRC-1:0] head;
  logic [NUM_JOB_SRC-1:0] pop;
  logic [NUM_JOB_SRC-1:0][JQ_CNT_W-1:0] jq_count;

  for (genvar s = 0; s < NUM_JOB_SRC; s++) begin : g_jq
    ev_fifo #(
        .DEPTH (MJOB_DEPTH),
        .data_t(mask_job_t)
    ) u_jq (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (1'b0),
        .push_valid_i(job_valid_i[s]),
        .push_ready_o(job_ready_o[s]),
        .push_data_i (job_i[s]),
        .pop_valid_o (head_valid[s]),
        .pop_ready_i (pop[s]),
        .pop_data_o  (head[s]),
        .count_o     (jq_count[s])
    );
  end

  // Rows in flight between their read and their write
  mask_job_t flight_q[MFLIGHT_DEPTH];
  logic [MFLIGHT_DEPTH-1:0] merged_q;
  logic [FL_PTR_W-1:0] fl_head_q;
  logic [FL_PTR_W-1:0] fl_tail_q;
  logic [FL_PTR_W-1:0] fl_rsp_q;
  logic [FL_CNT_W-1:0] fl_count_q;

  function automatic logic [FL_PTR_W-1:0] fl_next(logic [FL_PTR_W-1:0] ptr);
    return (ptr == FL_PTR_W'(MFLIGHT_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Issue: rotating choice among heads whose row the scoreboard allows, so a
  // younger row waiting on an older one never holds up the older one
  logic [SRC_W-1:0] first_q;
  logic [NUM_JOB_SRC-1:0] allowed;
  logic issue_any;
  logic [SRC_W-1:0] issue_src;
  logic issue;

  always_comb begin
    logic [SRC_W:0] s;
    for (int k = 0; k < NUM_JOB_SRC; k++) begin
      allowed[k] = head_valid[k] && ({1'b0, head[k].row} < dst_lim_i[head[k].id]);
    end
    issue_any = 1'b0;
    issue_src = first_q;
    for (int k = NUM_JOB_SRC - 1; k >= 0; k--) begin
      s = {1'b0, first_q} + (SRC_W + 1)'(k);
      if (s >= (SRC_W + 1)'(NUM_JOB_SRC)) s = s - (SRC_W + 1)'(NUM_JOB_SRC);
      if (allowed[s[SRC_W-1:0]]) begin
        issue_any = 1'b1;
        issue_src = s[SRC_W-1:0];
      end
    end
  end

  assign rd_valid_o = rst_ni && issue_any && (fl_count_q != FL_CNT_W'(MFLIGHT_DEPTH));
  assign rd_id_o = head[issue_src].id;
  assign rd_row_o = head[issue_src].row;
  assign issue = rd_valid_o && rd_grant_i;

  always_comb begin
    pop = '0;
    if (issue) pop[issue_src] = 1'b1;
  end

  assign job_pop_o = pop;

  // Write of the oldest merged row. A row without enabled bits is dropped once
  // no row of ours waits in the port register, so that a last row reports only
  // after the rows ahead of it are written.
  mask_job_t out;
  logic out_ready;
  logic out_drop;
  logic out_pop;

  assign out = flight_q[fl_head_q];
  assign out_ready = (fl_count_q != '0) && merged_q[fl_head_q];
  assign wr_valid_o = rst_ni && out_ready && (out.en != '0);
  assign wr_id_o = out.id;
  assign wr_row_o = out.row;
  assign wr_data_o = out.bits;
  assign wr_be_o = bits_be(out.en);
  assign wr_last_o = out.last;
  assign out_drop = out_ready && (out.en == '0) && !port_rows_i;
  assign out_pop = out_drop || (wr_valid_o && wr_grant_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      first_q <= '0;
      fl_head_q <= '0;
      fl_tail_q <= '0;
      fl_rsp_q <= '0;
      fl_count_q <= '0;
      merged_q <= '0;
    end else begin
      if (issue) begin
        first_q <= (issue_src == SRC_W'(NUM_JOB_SRC - 1)) ? '0 : issue_src + 1'b1;
        fl_tail_q <= fl_next(fl_tail_q);
        merged_q[fl_tail_q] <= 1'b0;
      end
      if (rsp_valid_i) begin
        fl_rsp_q <= fl_next(fl_rsp_q);
        merged_q[fl_rsp_q] <= 1'b1;
      end
      if (out_pop) fl_head_q <= fl_next(fl_head_q);
      fl_count_q <= fl_count_q + FL_CNT_W'(issue) - FL_CNT_W'(out_pop);
    end
  end

  // The old row takes the enabled bits
  always_ff @(posedge clk_i) begin
    if (issue) flight_q[fl_tail_q] <= head[issue_src];
    if (rsp_valid_i) begin
      flight_q[fl_rsp_q].bits <= (rsp_data_i & ~flight_q[fl_rsp_q].en) |
          (flight_q[fl_rsp_q].bits & flight_q[fl_rsp_q].en);
    end
  end

  // Report one cycle after the last row has left the port register or has been
  // dropped. Both never happen together, because a row is dropped only while
  // the port register holds none of ours.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      report_valid_o <= 1'b0;
      report_id_o <= '0;
    end else begin
      report_valid_o <= taken_last_i || (out_drop && out.last);
      report_id_o <= taken_last_i ? taken_id_i : out.id;
    end
  end

  assign busy_o = (fl_count_q != '0) || (|head_valid) || report_valid_o;

  // Queue fill is visible to the checker through the heads only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_JOB_SRC-1:0][JQ_CNT_W-1:0] unused_count;
  assign unused_count = jq_count;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
