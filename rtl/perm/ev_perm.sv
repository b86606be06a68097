// Permutation unit. The engine runs the instructions of the PERM queue out of
// local row buffers, and the mask writer merges mask results, its own and
// those of the lane compares, into their destination rows. Both share one VRF
// read port and one write port to the four lanes; the mask writer goes first
// on both, because the lane units cannot hold back their mask bits. Both ports
// leave from registers. Each lane
// compare unit owns a job queue, and ev_seq issues a compare step that hands
// over a row only with a credit, which comes back when the row leaves its queue.
module ev_perm
  import ev_pkg::*;
  import ev_perm_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
           ev_perm_if.dst                   instr,
    input  logic                            alloc_valid_i,
    input  logic            [     ID_W-1:0] alloc_id_i,
    input  logic            [ROW_IDX_W-1:0] alloc_base_i,
           ev_sb_if.unit                    sb,
           ev_mask_if.perm                  ialu_mask,
           ev_mask_if.perm                  cvt_mask,
           ev_vrf_rd_if.src                 vrf_rd,
           ev_vrf_wr_if.src                 vrf_wr,
           ev_prog_if.unit                  prog,
           ev_done_if.unit                  done,
           ev_val_if.src                    val,
    output logic                            ialu_credit_o,
    output logic                            cvt_credit_o,
    output logic                            busy_o
);

  localparam int unsigned JOB_IALU = 0;
  localparam int unsigned JOB_CVT = 1;
  localparam int unsigned JOB_ENG = 2;
  localparam int unsigned NUM_JOB_SRC = 3;

  // Destination rows of every ID, recorded at registration
  logic [NUM_IDS-1:0][ROW_IDX_W-1:0] dst_base_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dst_base_q <= '0;
    end else if (alloc_valid_i) begin
      dst_base_q[alloc_id_i] <= alloc_base_i;
    end
  end

  // Scoreboard limits, one cycle late. The engine and the mask writer gate their
  // requests on these copies, so no request waits on ev_sb's port in its own
  // cycle. A late limit is never above the current one, because an ID's limits
  // only grow while it is live and read zero from its release until after its
  // next registration.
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

  // Mask assembly of the lane units
  logic [NUM_JOB_SRC-1:0] job_valid;
  logic [NUM_JOB_SRC-1:0] job_ready;
  logic [NUM_JOB_SRC-1:0] job_pop;
  mask_job_t [NUM_JOB_SRC-1:0] job;

  ev_perm_masm u_ialu_masm (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .mask       (ialu_mask),
      .dst_base_i (dst_base_q),
      .job_valid_o(job_valid[JOB_IALU]),
      .job_o      (job[JOB_IALU])
  );

  ev_perm_masm u_cvt_masm (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .mask       (cvt_mask),
      .dst_base_i (dst_base_q),
      .job_valid_o(job_valid[JOB_CVT]),
      .job_o      (job[JOB_CVT])
  );

  // Read port: a tag per read in flight tells where its response goes
  logic rd_slot;
  logic rd_fire;
  rd_tag_t rd_tag;
  logic rsp_tag_valid;
  rd_tag_t rsp_tag;

  logic mwr_rd_valid;
  logic mwr_rd_grant;
  logic [ID_W-1:0] mwr_rd_id;
  logic [ROW_IDX_W-1:0] mwr_rd_row;
  logic eng_rd_valid;
  logic eng_rd_grant;
  logic [ID_W-1:0] eng_rd_id;
  logic [ROW_IDX_W-1:0] eng_rd_row;
  rd_tag_t eng_rd_tag;

  typedef struct packed {
    logic [ID_W-1:0]      id;
    logic [ROW_IDX_W-1:0] row;
  } rd_req_t;

  logic rd_space;
  logic rd_take;
  rd_req_t rd_req;
  logic rd_out_valid;
  rd_req_t rd_out;

  // A tag is taken when a request enters the output slice, so the tag queue also counts
  // the requests still waiting in the slice
  assign rd_take = rst_ni && rd_slot && rd_space;
  assign mwr_rd_grant = rd_take;
  assign eng_rd_grant = rd_take && !mwr_rd_valid;
  assign rd_fire = rd_take && (mwr_rd_valid || eng_rd_valid);
  assign rd_req.id = mwr_rd_valid ? mwr_rd_id : eng_rd_id;
  assign rd_req.row = mwr_rd_valid ? mwr_rd_row : eng_rd_row;
  assign rd_tag = mwr_rd_valid ? '{mask_wr: 1'b1, target: BUF_DATA, row: '0} : eng_rd_tag;

  // Read requests leave from flops, because the lanes arbitrate and select their banks on
  // the request in the same cycle
  ev_fifo #(
      .DEPTH (2),
      .data_t(rd_req_t)
  ) u_rd_slice (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(rd_fire),
      .push_ready_o(rd_space),
      .push_data_i (rd_req),
      .pop_valid_o (rd_out_valid),
      .pop_ready_i (vrf_rd.req_ready),
      .pop_data_o  (rd_out),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign vrf_rd.req_valid = rst_ni && rd_out_valid;

  // Responses are registered at the port and used one cycle later, because the
  // valid would otherwise fan out to the write enables of every buffer row
  logic rsp_valid_q;
  logic [ROW_W-1:0] rsp_data_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) rsp_valid_q <= 1'b0;
    else rsp_valid_q <= vrf_rd.resp_valid;
  end

  always_ff @(posedge clk_i) begin
    rsp_data_q <= vrf_rd.resp_data;
  end

  assign vrf_rd.req_id  = rd_out.id;
  assign vrf_rd.req_row = rd_out.row;

  ev_fifo #(
      .DEPTH (PERM_READS),
      .data_t(rd_tag_t)
  ) u_tags (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(rd_fire),
      .push_ready_o(rd_slot),
      .push_data_i (rd_tag),
      .pop_valid_o (rsp_tag_valid),
      .pop_ready_i (rsp_valid_q),
      .pop_data_o  (rsp_tag),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Write port
  logic mwr_wr_valid;
  logic [ID_W-1:0] mwr_wr_id;
  logic [ROW_IDX_W-1:0] mwr_wr_row;
  logic [ROW_W-1:0] mwr_wr_data;
  logic [ROW_BYTES-1:0] mwr_wr_be;
  logic mwr_wr_last;
  logic eng_wr_valid;
  logic [ID_W-1:0] eng_wr_id;
  logic [ROW_IDX_W-1:0] eng_wr_row;
  logic [ROW_W-1:0] eng_wr_data;
  logic [ROW_BYTES-1:0] eng_wr_be;
  logic [STEP_CNT_W-1:0] eng_wr_count;

  wr_entry_t mwr_entry;
  wr_entry_t eng_entry;
  logic wr_space;
  logic wr_taken;
  logic taken_mask_wr;
  logic taken_last;
  logic [STEP_CNT_W-1:0] taken_count;
  logic [ID_W-1:0] taken_id;
  logic port_mask_rows;
  logic port_eng_rows;
  logic port_busy;

  // A mask row counts its own row of the mask register, which only the checker looks at
  assign mwr_entry = '{
          mask_wr: 1'b1,
          last: mwr_wr_last,
          count: STEP_CNT_W'(mwr_wr_row[0]) + 1'b1,
          id: mwr_wr_id,
          row: mwr_wr_row,
          data: mwr_wr_data,
          be: mwr_wr_be
      };
  assign eng_entry = '{
          mask_wr: 1'b0,
          last: 1'b0,
          count: eng_wr_count,
          id: eng_wr_id,
          row: eng_wr_row,
          data: eng_wr_data,
          be: eng_wr_be
      };

  // The mask writer goes first. The port register holds a row until it is taken.
  ev_perm_wr_port u_wr_port (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_valid_i   (mwr_wr_valid || eng_wr_valid),
      .push_ready_o   (wr_space),
      .push_i         (mwr_wr_valid ? mwr_entry : eng_entry),
      .vrf_wr         (vrf_wr),
      .taken_o        (wr_taken),
      .taken_mask_wr_o(taken_mask_wr),
      .taken_last_o   (taken_last),
      .taken_count_o  (taken_count),
      .taken_id_o     (taken_id),
      .mask_rows_o    (port_mask_rows),
      .eng_rows_o     (port_eng_rows),
      .busy_o         (port_busy)
  );

  // Mask writer
  logic mwr_report;
  logic [ID_W-1:0] mwr_report_id;
  logic mwr_busy;

  ev_perm_mwr u_mwr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_valid_i   (job_valid),
      .job_ready_o   (job_ready),
      .job_i         (job),
      .job_pop_o     (job_pop),
      .dst_lim_i     (dst_lim_q),
      .rd_valid_o    (mwr_rd_valid),
      .rd_grant_i    (mwr_rd_grant),
      .rd_id_o       (mwr_rd_id),
      .rd_row_o      (mwr_rd_row),
      .rsp_valid_i   (rsp_valid_q && rsp_tag.mask_wr),
      .rsp_data_i    (rsp_data_q),
      .wr_valid_o    (mwr_wr_valid),
      .wr_grant_i    (wr_space),
      .wr_id_o       (mwr_wr_id),
      .wr_row_o      (mwr_wr_row),
      .wr_data_o     (mwr_wr_data),
      .wr_be_o       (mwr_wr_be),
      .wr_last_o     (mwr_wr_last),
      .port_rows_i   (port_mask_rows),
      .taken_last_i  (wr_taken && taken_mask_wr && taken_last),
      .taken_id_i    (taken_id),
      .report_valid_o(mwr_report),
      .report_id_o   (mwr_report_id),
      .busy_o        (mwr_busy)
  );

  // Engine
  logic eng_rd_report;
  logic [ID_W-1:0] eng_rd_report_id;
  logic [STEP_CNT_W-1:0] eng_rd_report_count;
  logic eng_wr_report;
  logic [ID_W-1:0] eng_wr_report_id;
  logic [STEP_CNT_W-1:0] eng_wr_report_count;
  logic eng_done;
  logic [ID_W-1:0] eng_done_id;
  logic eng_val_valid;
  logic [XLEN-1:0] eng_val;
  logic eng_busy;

  ev_perm_eng u_eng (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .instr            (instr),
      .src_lim_i        (src_lim_q),
      .dst_lim_i        (dst_lim_q),
      .rd_valid_o       (eng_rd_valid),
      .rd_grant_i       (eng_rd_grant),
      .rd_id_o          (eng_rd_id),
      .rd_row_o         (eng_rd_row),
      .rd_tag_o         (eng_rd_tag),
      .rsp_valid_i      (rsp_valid_q && !rsp_tag.mask_wr),
      .rsp_tag_i        (rsp_tag),
      .rsp_data_i       (rsp_data_q),
      .wr_valid_o       (eng_wr_valid),
      .wr_grant_i       (wr_space && !mwr_wr_valid),
      .wr_id_o          (eng_wr_id),
      .wr_row_o         (eng_wr_row),
      .wr_data_o        (eng_wr_data),
      .wr_be_o          (eng_wr_be),
      .wr_count_o       (eng_wr_count),
      .port_rows_i      (port_eng_rows),
      .taken_i          (wr_taken && !taken_mask_wr),
      .taken_count_i    (taken_count),
      .job_valid_o      (job_valid[JOB_ENG]),
      .job_ready_i      (job_ready[JOB_ENG]),
      .job_o            (job[JOB_ENG]),
      .rd_report_o      (eng_rd_report),
      .rd_report_id_o   (eng_rd_report_id),
      .rd_report_count_o(eng_rd_report_count),
      .wr_report_o      (eng_wr_report),
      .wr_report_id_o   (eng_wr_report_id),
      .wr_report_count_o(eng_wr_report_count),
      .done_o           (eng_done),
      .done_id_o        (eng_done_id),
      .report_grant_i   (!mwr_report),
      .val_valid_o      (eng_val_valid),
      .val_o            (eng_val),
      .busy_o           (eng_busy)
  );

  // Progress, done and values leave from registers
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
      val.valid <= 1'b0;
      val.value <= '0;
    end else begin
      prog.rd_valid <= eng_rd_report;
      prog.rd_id <= eng_rd_report_id;
      prog.rd_count <= eng_rd_report_count;
      prog.wr_valid <= mwr_report || eng_wr_report;
      prog.wr_id <= mwr_report ? mwr_report_id : eng_wr_report_id;
      prog.wr_count <= mwr_report ? STEP_CNT_W'(ROWS_PER_REG) : eng_wr_report_count;
      done.valid <= mwr_report || eng_done;
      done.id <= mwr_report ? mwr_report_id : eng_done_id;
      val.valid <= eng_val_valid;
      val.value <= eng_val;
    end
  end

  // Credits of the lane job queues; the engine waits on its queue instead
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_eng_pop;
  assign unused_eng_pop = job_pop[JOB_ENG];
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ialu_credit_o <= 1'b0;
      cvt_credit_o  <= 1'b0;
    end else begin
      ialu_credit_o <= job_pop[JOB_IALU];
      cvt_credit_o  <= job_pop[JOB_CVT];
    end
  end

  assign done.last = 1'b1;
  assign done.fflags = '0;
  assign done.vxsat = 1'b0;

  assign busy_o = eng_busy || mwr_busy || rsp_tag_valid || port_busy;

endmodule
