// Self-checking testbench of four lanes with the operand exchange and the v0
// broadcast. It plays sequencer and LSU: random FMA instructions as micro-ops,
// shared-port writes and reads (of the LSU, ev_perm and ev_red),
// and checks register contents against a byte model, flags and progress per
// micro-op, throughput and reset.
module tb_ev_lane;
  import ev_pkg::*;
  import ev_lane_tb_pkg::*;

  localparam int unsigned SEED_DEFAULT = 1;
  localparam int unsigned TIMEOUT_CYCLES = 1000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT
  logic uop_valid = 1'b0;
  logic uop_ready;
  lane_uop_t uop_data;
  logic wr_valid = 1'b0;
  logic wr_ready;
  logic [ID_W-1:0] wr_id;
  logic [ROW_IDX_W-1:0] wr_row;
  logic [ROW_W-1:0] wr_data;
  logic [ROW_BYTES-1:0] wr_be;
  logic perm_wr_valid = 1'b0;
  logic perm_wr_ready;
  logic [ROW_IDX_W-1:0] perm_wr_row;
  logic [ROW_W-1:0] perm_wr_data;
  logic [ROW_BYTES-1:0] perm_wr_be;
  logic red_wr_valid = 1'b0;
  logic red_wr_ready;
  logic [ROW_IDX_W-1:0] red_wr_row;
  logic [ROW_W-1:0] red_wr_data;
  logic [ROW_BYTES-1:0] red_wr_be;
  logic rd_valid = 1'b0;
  logic rd_ready;
  logic [ROW_IDX_W-1:0] rd_row;
  logic rd_resp_valid;
  logic [ROW_W-1:0] rd_resp_data;
  logic perm_rd_valid = 1'b0;
  logic perm_rd_ready;
  logic [ROW_IDX_W-1:0] perm_rd_row;
  logic perm_rd_resp_valid;
  logic [ROW_W-1:0] perm_rd_resp_data;
  logic red_rd_valid = 1'b0;
  logic red_rd_ready;
  logic [ROW_IDX_W-1:0] red_rd_row;
  logic red_rd_resp_valid;
  logic [ROW_W-1:0] red_rd_resp_data;
  logic v0_valid;
  logic [ROW_IDX_W-1:0] v0_row;
  logic [ROW_W-1:0] v0_data;
  logic [ROW_BYTES-1:0] v0_be;
  logic [NUM_LANES-1:0] prog_rd_valid;
  logic [NUM_LANES-1:0][ID_W-1:0] prog_rd_id;
  logic [NUM_LANES-1:0][STEP_CNT_W-1:0] prog_rd_count;
  logic [NUM_LANES-1:0] prog_wr_valid;
  logic [NUM_LANES-1:0][ID_W-1:0] prog_wr_id;
  logic [NUM_LANES-1:0][STEP_CNT_W-1:0] prog_wr_count;
  logic [NUM_LANES-1:0] done_valid;
  logic [NUM_LANES-1:0][ID_W-1:0] done_id;
  logic [NUM_LANES-1:0] done_last;
  logic [NUM_LANES-1:0][FFLAGS_W-1:0] done_fflags;
  logic [NUM_LANES-1:0] done_vxsat;
  logic [NUM_LANES-1:0] uop_lane_ready;
  logic [NUM_LANES-1:0] wr_lane_ready;
  logic [NUM_LANES-1:0] rd_lane_ready;
  logic ialu_mask_valid;
  logic [ROW_BYTES-1:0] ialu_mask_bits;
  logic [ROW_BYTES-1:0] ialu_mask_active;

  // Reduction engines of the lanes
  red_op_e red_op = RED_SUM;
  vsew_e red_sew = SEW_32;
  logic red_widen = 1'b0;
  logic [2:0] red_rows_log = '0;
  logic red_row_valid = 1'b0;
  logic [NUM_LANES-1:0][LANE_W-1:0] red_row_word = '0;
  logic [NUM_LANES-1:0][LANE_BYTES-1:0] red_row_active = '0;
  logic [NUM_LANES-1:0] red_row_taken;
  logic [NUM_LANES-1:0] red_res_valid;
  logic [NUM_LANES-1:0][LANE_W-1:0] red_res_word;
  logic [NUM_LANES-1:0] red_res_present;
  logic [NUM_LANES-1:0][FFLAGS_W-1:0] red_res_fflags;

  ev_lane_quad dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .uop_valid_i         (uop_valid),
      .uop_ready_o         (uop_ready),
      .uop_i               (uop_data),
      .wr_valid_i          (wr_valid),
      .wr_ready_o          (wr_ready),
      .wr_id_i             (wr_id),
      .wr_row_i            (wr_row),
      .wr_data_i           (wr_data),
      .wr_be_i             (wr_be),
      .perm_wr_valid_i     (perm_wr_valid),
      .perm_wr_ready_o     (perm_wr_ready),
      .perm_wr_row_i       (perm_wr_row),
      .perm_wr_data_i      (perm_wr_data),
      .perm_wr_be_i        (perm_wr_be),
      .red_wr_valid_i      (red_wr_valid),
      .red_wr_ready_o      (red_wr_ready),
      .red_wr_row_i        (red_wr_row),
      .red_wr_data_i       (red_wr_data),
      .red_wr_be_i         (red_wr_be),
      .rd_req_valid_i      (rd_valid),
      .rd_req_ready_o      (rd_ready),
      .rd_req_id_i         ('0),
      .rd_req_row_i        (rd_row),
      .rd_resp_valid_o     (rd_resp_valid),
      .rd_resp_data_o      (rd_resp_data),
      .perm_rd_req_valid_i (perm_rd_valid),
      .perm_rd_req_ready_o (perm_rd_ready),
      .perm_rd_req_row_i   (perm_rd_row),
      .perm_rd_resp_valid_o(perm_rd_resp_valid),
      .perm_rd_resp_data_o (perm_rd_resp_data),
      .red_rd_req_valid_i  (red_rd_valid),
      .red_rd_req_ready_o  (red_rd_ready),
      .red_rd_req_row_i    (red_rd_row),
      .red_rd_resp_valid_o (red_rd_resp_valid),
      .red_rd_resp_data_o  (red_rd_resp_data),
      .v0_valid_o          (v0_valid),
      .v0_row_o            (v0_row),
      .v0_data_o           (v0_data),
      .v0_be_o             (v0_be),
      .prog_rd_valid_o     (prog_rd_valid),
      .prog_rd_id_o        (prog_rd_id),
      .prog_rd_count_o     (prog_rd_count),
      .prog_wr_valid_o     (prog_wr_valid),
      .prog_wr_id_o        (prog_wr_id),
      .prog_wr_count_o     (prog_wr_count),
      .done_valid_o        (done_valid),
      .done_id_o           (done_id),
      .done_last_o         (done_last),
      .done_fflags_o       (done_fflags),
      .done_vxsat_o        (done_vxsat),
      .uop_lane_ready_o    (uop_lane_ready),
      .wr_lane_ready_o     (wr_lane_ready),
      .rd_lane_ready_o     (rd_lane_ready),
      .ialu_mask_valid_o   (ialu_mask_valid),
      .ialu_mask_bits_o    (ialu_mask_bits),
      .ialu_mask_active_o  (ialu_mask_active),
      .red_op_i            (red_op),
      .red_sew_i           (red_sew),
      .red_widen_i         (red_widen),
      .red_rows_log_i      (red_rows_log),
      .red_row_valid_i     (red_row_valid),
      .red_row_word_i      (red_row_word),
      .red_row_active_i    (red_row_active),
      .red_row_taken_o     (red_row_taken),
      .red_res_valid_o     (red_res_valid),
      .red_res_word_o      (red_res_word),
      .red_res_present_o   (red_res_present),
      .red_res_fflags_o    (red_res_fflags)
  );

  // Register model, one byte array per register
  logic [7:0] vreg[NUM_VREGS][VLENB];

  int errors = 0;
  int unsigned cycle = 0;

  task automatic fail(string msg);
    errors++;
    $display("ERROR @%0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "FAIL: too many errors");
  endtask

  function automatic logic [ROW_W-1:0] model_row(int unsigned row);
    logic [ROW_W-1:0] data;
    for (int unsigned b = 0; b < ROW_BYTES; b++) data[b*8+:8] = vreg[row/2][(row%2)*ROW_BYTES+b];
    return data;
  endfunction

  function automatic void model_write(int unsigned row, logic [ROW_W-1:0] data,
                                      logic [ROW_BYTES-1:0] be);
    for (int unsigned b = 0; b < ROW_BYTES; b++) begin
      if (be[b]) vreg[row/2][(row%2)*ROW_BYTES+b] = data[b*8+:8];
    end
  endfunction

  // Drivers and expectations
  typedef struct {
    logic [ROW_IDX_W-1:0] row;
    logic [ROW_W-1:0]     data;
    logic [ROW_BYTES-1:0] be;
  } wr_req_t;

  typedef struct {
    logic [ID_W-1:0]                    id;
    logic                               last;
    logic [STEP_CNT_W-1:0]              count;
    logic [NUM_LANES-1:0][FFLAGS_W-1:0] fflags;
  } uop_exp_t;

  lane_uop_t uop_q[$];
  wr_req_t wr_q[$];
  int unsigned rd_q[$];
  typedef struct {
    int unsigned      row;
    logic [ROW_W-1:0] data;
  } rd_exp_t;
  rd_exp_t rd_exp_q[$];

  // Reads of the ev_perm and ev_red ports
  int unsigned perm_rd_q[$];
  int unsigned red_rd_q[$];
  rd_exp_t perm_rd_exp_q[$];
  rd_exp_t red_rd_exp_q[$];

  // Writes of the ev_perm and ev_red ports
  wr_req_t perm_wr_q[$];
  wr_req_t red_wr_q[$];
  int unsigned perm_wrs_sent = 0;
  int unsigned red_wrs_sent = 0;
  bit perm_wr_taken = 1'b0;
  bit red_wr_taken = 1'b0;
  int unsigned perm_rds_sent = 0;
  int unsigned red_rds_sent = 0;
  bit perm_rd_taken = 1'b0;
  bit red_rd_taken = 1'b0;
  uop_exp_t rd_prog_q[$];
  uop_exp_t done_q[$];

  int unsigned uop_rate = 100;
  int unsigned wr_rate = 100;
  int unsigned rd_rate = 100;
  int unsigned uops_sent = 0;
  int unsigned wrs_sent = 0;
  int unsigned rds_sent = 0;
  int unsigned dones_seen = 0;
  int unsigned last_done_cycle = 0;
  bit in_reset = 1'b1;
  bit check_reads = 1'b1;
  bit verbose = 1'b0;
  logic rst_n_q = 1'b0;

  bit uop_taken = 1'b0;
  bit wr_taken = 1'b0;
  bit rd_taken = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      uop_taken = uop_valid && uop_ready;
      wr_taken  = wr_valid && wr_ready;
      rd_taken  = rd_valid && rd_ready;
      if (uop_valid && uop_ready) begin
        void'(uop_q.pop_front());
        uops_sent++;
      end
      if (wr_valid && wr_ready) begin
        model_write(wr_q[0].row, wr_q[0].data, wr_q[0].be);
        void'(wr_q.pop_front());
        wrs_sent++;
      end
      if (rd_valid && rd_ready) begin
        rd_exp_q.push_back('{row: rd_q[0], data: model_row(rd_q[0])});
        void'(rd_q.pop_front());
        rds_sent++;
      end
      perm_wr_taken = perm_wr_valid && perm_wr_ready;
      red_wr_taken  = red_wr_valid && red_wr_ready;
      if (perm_wr_taken) begin
        model_write(perm_wr_q[0].row, perm_wr_q[0].data, perm_wr_q[0].be);
        void'(perm_wr_q.pop_front());
        perm_wrs_sent++;
      end
      if (red_wr_taken) begin
        model_write(red_wr_q[0].row, red_wr_q[0].data, red_wr_q[0].be);
        void'(red_wr_q.pop_front());
        red_wrs_sent++;
      end
      perm_rd_taken = perm_rd_valid && perm_rd_ready;
      red_rd_taken  = red_rd_valid && red_rd_ready;
      if (perm_rd_taken) begin
        perm_rd_exp_q.push_back('{row: perm_rd_q[0], data: model_row(perm_rd_q[0])});
        void'(perm_rd_q.pop_front());
        perm_rds_sent++;
      end
      if (red_rd_taken) begin
        red_rd_exp_q.push_back('{row: red_rd_q[0], data: model_row(red_rd_q[0])});
        void'(red_rd_q.pop_front());
        red_rds_sent++;
      end
    end
  end

  // A valid stays up until it is taken
  always @(negedge clk) begin
    if (!rst_n) begin
      uop_valid <= 1'b0;
      wr_valid <= 1'b0;
      rd_valid <= 1'b0;
      perm_rd_valid <= 1'b0;
      red_rd_valid <= 1'b0;
      perm_wr_valid <= 1'b0;
      red_wr_valid <= 1'b0;
    end else begin
      if (!perm_wr_valid || perm_wr_taken) begin
        perm_wr_valid <= (perm_wr_q.size() != 0) && (($urandom % 100) < wr_rate);
        if (perm_wr_q.size() != 0) begin
          perm_wr_row  <= perm_wr_q[0].row;
          perm_wr_data <= perm_wr_q[0].data;
          perm_wr_be   <= perm_wr_q[0].be;
        end
      end
      if (!red_wr_valid || red_wr_taken) begin
        red_wr_valid <= (red_wr_q.size() != 0) && (($urandom % 100) < wr_rate);
        if (red_wr_q.size() != 0) begin
          red_wr_row  <= red_wr_q[0].row;
          red_wr_data <= red_wr_q[0].data;
          red_wr_be   <= red_wr_q[0].be;
        end
      end
      if (!perm_rd_valid || perm_rd_taken) begin
        perm_rd_valid <= (perm_rd_q.size() != 0) && (($urandom % 100) < rd_rate);
        if (perm_rd_q.size() != 0) perm_rd_row <= ROW_IDX_W'(perm_rd_q[0]);
      end
      if (!red_rd_valid || red_rd_taken) begin
        red_rd_valid <= (red_rd_q.size() != 0) && (($urandom % 100) < rd_rate);
        if (red_rd_q.size() != 0) red_rd_row <= ROW_IDX_W'(red_rd_q[0]);
      end
      if (!uop_valid || uop_taken) begin
        uop_valid <= (uop_q.size() != 0) && (($urandom % 100) < uop_rate);
        if (uop_q.size() != 0) uop_data <= uop_q[0];
      end
      if (!wr_valid || wr_taken) begin
        wr_valid <= (wr_q.size() != 0) && (($urandom % 100) < wr_rate);
        if (wr_q.size() != 0) begin
          wr_row  <= wr_q[0].row;
          wr_data <= wr_q[0].data;
          wr_be   <= wr_q[0].be;
          wr_id   <= ID_W'($urandom);
        end
      end
      if (!rd_valid || rd_taken) begin
        rd_valid <= (rd_q.size() != 0) && (($urandom % 100) < rd_rate);
        if (rd_q.size() != 0) rd_row <= ROW_IDX_W'(rd_q[0]);
      end
    end
    uop_taken = 1'b0;
    wr_taken = 1'b0;
    rd_taken = 1'b0;
    perm_rd_taken = 1'b0;
    red_rd_taken = 1'b0;
    perm_wr_taken = 1'b0;
    red_wr_taken = 1'b0;
  end

  // v0 as the broadcast shows it
  logic [7:0] v0_copy[VLENB];

  always @(posedge clk) begin
    if (rst_n && v0_valid) begin
      for (int unsigned b = 0; b < ROW_BYTES; b++) begin
        if (v0_be[b]) v0_copy[v0_row[0]*ROW_BYTES+b] = v0_data[b*8+:8];
      end
    end
  end

  // Monitors
  task automatic check_shared_resp(string port, ref rd_exp_t exp_q[$],
                                   input logic [ROW_W-1:0] data);
    if (exp_q.size() == 0) begin
      fail($sformatf("%s read response without request", port));
    end else begin
      if (check_reads && data !== exp_q[0].data) begin
        fail($sformatf(
             "%s read data row %0d\n  got %h\n  exp %h", port, exp_q[0].row, data, exp_q[0].data));
      end
      void'(exp_q.pop_front());
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && !in_reset) begin
      if (perm_rd_resp_valid) check_shared_resp("ev_perm", perm_rd_exp_q, perm_rd_resp_data);
      if (red_rd_resp_valid) check_shared_resp("ev_red", red_rd_exp_q, red_rd_resp_data);
    end
  end

  always @(posedge clk) begin
    if (rst_n && !in_reset) begin
      if (rd_resp_valid) begin
        if (rd_exp_q.size() == 0) begin
          fail("read response without request");
        end else begin
          if (check_reads && rd_resp_data !== rd_exp_q[0].data) begin
            fail($sformatf(
                 "read data row %0d\n  got %h\n  exp %h",
                 rd_exp_q[0].row,
                 rd_resp_data,
                 rd_exp_q[0].data
                 ));
          end
          void'(rd_exp_q.pop_front());
        end
      end
      if (prog_rd_valid[0]) begin
        if (rd_prog_q.size() == 0) begin
          fail("read progress without micro-op");
        end else begin
          if (prog_rd_id[0] !== rd_prog_q[0].id || prog_rd_count[0] !== rd_prog_q[0].count) begin
            fail($sformatf(
                 "read progress id %0d count %0d, exp id %0d count %0d",
                 prog_rd_id[0],
                 prog_rd_count[0],
                 rd_prog_q[0].id,
                 rd_prog_q[0].count
                 ));
          end
          void'(rd_prog_q.pop_front());
        end
      end
      if (prog_wr_valid[0] !== done_valid[0]) fail("write progress and done disagree");
      if (done_valid[0]) begin
        dones_seen++;
        last_done_cycle = cycle;
        if (done_q.size() == 0) begin
          fail("done without micro-op");
        end else begin
          if (done_id[0] !== done_q[0].id || done_last[0] !== done_q[0].last ||
              prog_wr_id[0] !== done_q[0].id || prog_wr_count[0] !== done_q[0].count) begin
            fail($sformatf(
                 "done id %0d last %0d wr_count %0d, exp id %0d last %0d count %0d",
                 done_id[0],
                 done_last[0],
                 prog_wr_count[0],
                 done_q[0].id,
                 done_q[0].last,
                 done_q[0].count
                 ));
          end
          for (int l = 0; l < NUM_LANES; l++) begin
            if (done_fflags[l] !== done_q[0].fflags[l] || done_vxsat[l] !== 1'b0) begin
              fail($sformatf(
                   "lane %0d flags %b exp %b (id %0d count %0d)",
                   l,
                   done_fflags[l],
                   done_q[0].fflags[l],
                   done_q[0].id,
                   done_q[0].count
                   ));
            end
          end
          void'(done_q.pop_front());
        end
      end
    end
  end

  // Every valid and ready output is low in reset
  always @(posedge clk) begin
    rst_n_q <= rst_n;
    if (!rst_n && !rst_n_q && cycle > 1) begin
      if (uop_ready || wr_ready || rd_ready || rd_resp_valid || v0_valid || (|prog_rd_valid) ||
          (|prog_wr_valid) || (|done_valid) || (|uop_lane_ready) || (|wr_lane_ready) ||
          (|rd_lane_ready) || perm_rd_ready || red_rd_ready || perm_rd_resp_valid ||
          red_rd_resp_valid || perm_wr_ready || red_wr_ready) begin
        fail($sformatf(
             "valid or ready output high in reset: %b",
             {
               uop_ready,
               wr_ready,
               rd_ready,
               rd_resp_valid,
               v0_valid,
               prog_rd_valid,
               prog_wr_valid,
               done_valid,
               uop_lane_ready,
               wr_lane_ready,
               rd_lane_ready,
               perm_rd_ready,
               red_rd_ready,
               perm_rd_resp_valid,
               red_rd_resp_valid
             }
             ));
      end
    end
  end

  // Instruction generation
  typedef struct {
    logic [ID_W-1:0] id;
    fma_op_e         op;
    int unsigned     sew;
    bit              widen;
    bit              vs2_wide;
    bit              use_scalar;
    logic [63:0]     scalar;
    int unsigned     vd;
    int unsigned     vs1;
    int unsigned     vs2;
    int unsigned     lmul;
    bit              vm;
    int unsigned     vl;
    int unsigned     vstart;
    logic [2:0]      frm;
  } instr_t;

  logic [ID_W-1:0] next_id = '0;

  // What the instructions exercised
  int unsigned n_widen = 0;
  int unsigned n_wide_vs2 = 0;
  int unsigned n_scalar = 0;
  int unsigned n_masked = 0;
  int unsigned n_vstart = 0;
  int unsigned n_nv_words = 0;
  int unsigned n_op[12];
  bit [NUM_VREGS-1:0] used;

  function automatic logic [63:0] nice_value(fp_fmt_e fmt);
    fpval_t v;
    int unsigned pick = $urandom % 100;
    v.is_nan = 1'b0;
    v.sign = $urandom % 2;
    v.is_inf = (pick < 12);
    v.mag = real'(1 + $urandom % 8);
    return encode(v, fmt);
  endfunction

  // A .vf scalar replicated over the slots, narrow in the low half of a wide slot
  function automatic logic [63:0] make_scalar(int unsigned sew, bit widen);
    logic [63:0] f = nice_value(sew_fmt(sew));
    logic [63:0] scalar = '0;
    int unsigned slot = widen ? 2 * sew : sew;
    for (int unsigned s = 0; s < 8 / slot; s++) begin
      for (int unsigned b = 0; b < sew; b++) scalar[(s*slot+b)*8+:8] = f[b*8+:8];
    end
    return scalar;
  endfunction

  function automatic logic [63:0] get_elem(int unsigned base, int unsigned e, int unsigned bytes);
    logic [63:0] value = '0;
    int unsigned off = e * bytes;
    for (int unsigned b = 0; b < bytes; b++) begin
      value[b*8+:8] = vreg[base+(off+b)/VLENB][(off+b)%VLENB];
    end
    return value;
  endfunction

  function automatic void put_elem(int unsigned base, int unsigned e, int unsigned bytes,
                                   logic [63:0] value);
    int unsigned off = e * bytes;
    for (int unsigned b = 0; b < bytes; b++) begin
      vreg[base+(off+b)/VLENB][(off+b)%VLENB] = value[b*8+:8];
    end
  endfunction

  // Fill a register group with exact values through the shared write port
  task automatic fill_group(int unsigned base, int unsigned regs, int unsigned bytes);
    logic [ROW_W-1:0] data;
    fp_fmt_e fmt = sew_fmt(bytes);
    for (int unsigned row = 2 * base; row < 2 * (base + regs); row++) begin
      for (int unsigned e = 0; e < ROW_BYTES / bytes; e++) begin
        logic [63:0] value = nice_value(fmt);
        for (int unsigned b = 0; b < bytes; b++) data[(e*bytes+b)*8+:8] = value[b*8+:8];
      end
      wr_q.push_back('{row: ROW_IDX_W'(row), data: data, be: '1});
    end
  endtask

  function automatic int find_group(int unsigned regs);
    int unsigned start = 1 + $urandom % NUM_VREGS;
    for (int unsigned i = 0; i < NUM_VREGS; i++) begin
      int unsigned base = ((start + i) % NUM_VREGS) / regs * regs;
      bit ok = (base != 0);
      for (int unsigned r = base; r < base + regs; r++) if (used[r]) ok = 0;
      if (ok) begin
        for (int unsigned r = base; r < base + regs; r++) used[r] = 1'b1;
        return base;
      end
    end
    return -1;
  endfunction

  function automatic bit random_instr(output instr_t ins);
    int g;
    int unsigned dsew;
    int unsigned dregs;
    int unsigned vlmax;
    ins.widen = ($urandom % 3) == 0;
    if (ins.widen) begin
      ins.sew  = ($urandom % 2) ? 2 : 4;
      ins.lmul = ($urandom % 2) ? 1 : 2;
      case ($urandom % 7)
        0: ins.op = FMA_ADD;
        1: ins.op = FMA_SUB;
        2: ins.op = FMA_MUL;
        3: ins.op = FMA_MACC;
        4: ins.op = FMA_NMACC;
        5: ins.op = FMA_MSAC;
        default: ins.op = FMA_NMSAC;
      endcase
      ins.vs2_wide = (ins.op == FMA_ADD || ins.op == FMA_SUB) && ($urandom % 2);
    end else begin
      ins.sew = 2 << ($urandom % 3);
      ins.lmul = 1 << ($urandom % 3);
      ins.op = fma_op_e'($urandom % 12);
      ins.vs2_wide = 1'b0;
    end
    ins.use_scalar = (ins.op == FMA_RSUB) || ($urandom % 3 == 0);
    dsew = ins.widen ? 2 * ins.sew : ins.sew;
    dregs = ins.widen ? 2 * ins.lmul : ins.lmul;
    ins.scalar = make_scalar(ins.sew, ins.widen);
    g = find_group(dregs);
    if (g < 0) return 0;
    ins.vd = g;
    g = find_group((ins.widen && !ins.vs2_wide) ? ins.lmul : dregs);
    if (g < 0) return 0;
    ins.vs2 = g;
    if (ins.use_scalar) begin
      ins.vs1 = 31;
    end else begin
      g = find_group(ins.widen ? ins.lmul : dregs);
      if (g < 0) return 0;
      ins.vs1 = g;
    end
    vlmax = ins.lmul * VLENB / ins.sew;
    ins.vl = ($urandom % 2) ? vlmax : $urandom % (vlmax + 1);
    ins.vstart = ($urandom % 3) ? 0 : $urandom % (ins.vl + 2);
    if (ins.vstart >= vlmax) ins.vstart = vlmax - 1;
    ins.vm  = $urandom % 2;
    ins.frm = 3'($urandom % 5);
    return 1;
  endfunction

  // Expected results, flags and micro-ops of one instruction
  task automatic issue_instr(instr_t ins);
    int unsigned dsew = ins.widen ? 2 * ins.sew : ins.sew;
    int unsigned dregs = ins.widen ? 2 * ins.lmul : ins.lmul;
    int unsigned steps = 2 * dregs;
    int unsigned vs1_bytes = ins.widen ? ins.sew : dsew;
    int unsigned vs2_bytes = (ins.widen && !ins.vs2_wide) ? ins.sew : dsew;
    fp_fmt_e dfmt = sew_fmt(dsew);
    logic [NUM_LANES-1:0][FFLAGS_W-1:0] flags[MAX_STEPS];
    fpval_t x1;
    fpval_t x2;
    fpval_t xd;
    fpval_t one;
    fpval_t r;
    bit nv;
    lane_uop_t u;

    ins.id = next_id;
    next_id++;
    n_widen += ins.widen;
    n_wide_vs2 += ins.vs2_wide;
    n_scalar += ins.use_scalar;
    n_masked += !ins.vm;
    n_vstart += (ins.vstart != 0);
    n_op[ins.op]++;
    one = '{is_nan: 1'b0, is_inf: 1'b0, sign: 1'b0, mag: 1.0};
    for (int unsigned s = 0; s < MAX_STEPS; s++) flags[s] = '0;

    for (int unsigned e = 0; e < dregs * VLENB / dsew; e++) begin
      bit mask = vreg[0][e/8][e%8];
      if (e < ins.vstart || e >= ins.vl || !(ins.vm || mask)) continue;
      x1 = ins.use_scalar ? decode(ins.scalar, sew_fmt(ins.sew)) :
          decode(get_elem(ins.vs1, e, vs1_bytes), sew_fmt(vs1_bytes));
      x2 = decode(get_elem(ins.vs2, e, vs2_bytes), sew_fmt(vs2_bytes));
      xd = decode(get_elem(ins.vd, e, dsew), dfmt);
      case (ins.op)
        FMA_ADD:   r = fused(x2, one, 0, x1, 0, 0, ins.frm, nv);
        FMA_SUB:   r = fused(x2, one, 0, x1, 1, 0, ins.frm, nv);
        FMA_RSUB:  r = fused(x1, one, 0, x2, 1, 0, ins.frm, nv);
        FMA_MUL:   r = fused(x2, x1, 0, one, 0, 1, ins.frm, nv);
        FMA_MACC:  r = fused(x1, x2, 0, xd, 0, 0, ins.frm, nv);
        FMA_NMACC: r = fused(x1, x2, 1, xd, 1, 0, ins.frm, nv);
        FMA_MSAC:  r = fused(x1, x2, 0, xd, 1, 0, ins.frm, nv);
        FMA_NMSAC: r = fused(x1, x2, 1, xd, 0, 0, ins.frm, nv);
        FMA_MADD:  r = fused(x1, xd, 0, x2, 0, 0, ins.frm, nv);
        FMA_NMADD: r = fused(x1, xd, 1, x2, 1, 0, ins.frm, nv);
        FMA_MSUB:  r = fused(x1, xd, 0, x2, 1, 0, ins.frm, nv);
        default:   r = fused(x1, xd, 1, x2, 0, 0, ins.frm, nv);
      endcase
      put_elem(ins.vd, e, dsew, encode(r, dfmt));
      n_nv_words += nv;
      flags[(e*dsew)/ROW_BYTES][((e*dsew)/LANE_BYTES)%NUM_LANES][FLAG_NV] |= nv;
    end

    for (int unsigned s = 0; s < steps; s++) begin
      u = '0;
      u.id = ins.id;
      u.last = (s == steps - 1);
      u.unit = UNIT_FMA;
      u.op = ins.op;
      u.sew = vsew_e'($clog2(ins.sew));
      u.widen = ins.widen;
      u.vs2_wide = ins.vs2_wide;
      u.step = STEP_W'(s);
      u.vd_row = ROW_IDX_W'(2 * ins.vd + s);
      u.vs1_row = ROW_IDX_W'(2 * ins.vs1 + (ins.widen ? s / 2 : s));
      u.vs2_row = ROW_IDX_W'(2 * ins.vs2 + ((ins.widen && !ins.vs2_wide) ? s / 2 : s));
      u.src_half = ins.widen & s[0];
      u.use_scalar = ins.use_scalar;
      u.scalar = ins.scalar;
      u.vm = ins.vm;
      u.vl = VL_W'(ins.vl);
      u.vstart = VSTART_W'(ins.vstart);
      u.frm = ins.frm;
      u.vxrm = 2'($urandom);
      uop_q.push_back(u);
      rd_prog_q.push_back('{id: ins.id, last: u.last, count: STEP_CNT_W'(s + 1), fflags: '0});
      done_q.push_back('{id: ins.id, last: u.last, count: STEP_CNT_W'(s + 1), fflags: flags[s]
                       });
    end
  endtask

  task automatic wait_idle();
    int unsigned start = cycle;
    while (uop_q.size() != 0 || wr_q.size() != 0 || rd_q.size() != 0 || rd_exp_q.size() != 0 ||
           done_q.size() != 0 || rd_prog_q.size() != 0 || perm_rd_q.size() != 0 ||
           red_rd_q.size() != 0 || perm_rd_exp_q.size() != 0 || red_rd_exp_q.size() != 0 ||
           perm_wr_q.size() != 0 || red_wr_q.size() != 0) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        $fatal(
            1,
            "FAIL: hang with %0d micro-ops, %0d writes, %0d reads, %0d responses, %0d dones left",
            uop_q.size(), wr_q.size(), rd_q.size(), rd_exp_q.size(), done_q.size());
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic check_all_rows();
    for (int unsigned row = 0; row < NUM_ROWS; row++) rd_q.push_back(row);
    wait_idle();
    for (int unsigned b = 0; b < VLENB; b++) begin
      if (v0_copy[b] !== vreg[0][b])
        fail($sformatf("v0 broadcast byte %0d is %h, exp %h", b, v0_copy[b], vreg[0][b]));
    end
  endtask

  // Port 0 is the LSU, 1 ev_perm, 2 ev_red, and 3 picks one of them at random
  task automatic random_write(int unsigned row, int unsigned port = 0);
    logic [ROW_W-1:0] data;
    logic [ROW_BYTES-1:0] be;
    for (int unsigned w = 0; w < ROW_W / 32; w++) data[w*32+:32] = $urandom;
    be = {$urandom, $urandom} & {$urandom, $urandom};
    if (port == 3) port = $urandom % 3;
    case (port)
      1: perm_wr_q.push_back('{row: ROW_IDX_W'(row), data: data, be: be});
      2: red_wr_q.push_back('{row: ROW_IDX_W'(row), data: data, be: be});
      default: wr_q.push_back('{row: ROW_IDX_W'(row), data: data, be: be});
    endcase
  endtask

  task automatic random_row_write(int unsigned reg_idx, int unsigned port = 0);
    random_write(2 * reg_idx + $urandom % 2, port);
  endtask

  // One batch of independent instructions with shared-port traffic around them
  task automatic run_batch(bit v0_dest);
    instr_t batch[$];
    instr_t ins;
    int unsigned free_regs[$];
    $display("batch at cycle %0d%s", cycle, string'(v0_dest ? ", v0 destination" : ""));
    used = '0;
    used[0] = 1'b1;
    uop_rate = 40 + $urandom % 61;
    wr_rate = 40 + $urandom % 61;
    rd_rate = 40 + $urandom % 61;

    // fresh mask
    if (!v0_dest) random_row_write(0);
    if (!v0_dest) random_row_write(0);

    for (int i = 0; i < 6; i++) begin
      if (!random_instr(ins)) break;
      batch.push_back(ins);
    end
    if (v0_dest) begin
      ins = batch[0];
      ins.vd = 0;
      ins.lmul = 1;
      ins.widen = 0;
      ins.vs2_wide = 0;
      ins.sew = 8;
      ins.vm = 1;
      ins.vl = $urandom % 5;
      ins.vstart = 0;
      ins.scalar = make_scalar(8, 0);
      batch[0] = ins;
      for (int i = 1; i < batch.size(); i++) batch[i].vm = 1;
    end

    // sources and destinations hold exact values
    foreach (batch[i]) begin
      int unsigned dsew = batch[i].widen ? 2 * batch[i].sew : batch[i].sew;
      int unsigned dregs = batch[i].widen ? 2 * batch[i].lmul : batch[i].lmul;
      fill_group(batch[i].vd, dregs, dsew);
      fill_group(batch[i].vs2, (batch[i].widen && !batch[i].vs2_wide) ? batch[i].lmul : dregs,
                 (batch[i].widen && !batch[i].vs2_wide) ? batch[i].sew : dsew);
      if (!batch[i].use_scalar) begin
        fill_group(batch[i].vs1, batch[i].widen ? batch[i].lmul : dregs,
                   batch[i].widen ? batch[i].sew : dsew);
      end
    end
    wait_idle();

    // instructions with unrelated shared traffic: writes to free registers,
    // reads of registers that nothing writes in this batch
    for (int unsigned r = 1; r < NUM_VREGS; r++) if (!used[r]) free_regs.push_back(r);
    foreach (batch[i]) begin
      if (verbose)
        $display(
            "  id %0d op %0d sew %0d widen %0d wide %0d scalar %0d vd %0d vs1 %0d vs2 %0d lmul %0d vm %0d vl %0d vstart %0d frm %0d",
            next_id,
            batch[i].op,
            batch[i].sew,
            batch[i].widen,
            batch[i].vs2_wide,
            batch[i].use_scalar,
            batch[i].vd,
            batch[i].vs1,
            batch[i].vs2,
            batch[i].lmul,
            batch[i].vm,
            batch[i].vl,
            batch[i].vstart,
            batch[i].frm
        );
      issue_instr(batch[i]);
    end
    for (int i = 0; i < 24; i++) begin
      if (free_regs.size() != 0 && ($urandom % 2)) begin
        random_row_write(free_regs[$urandom%free_regs.size()], 3);
      end
      if (v0_dest && i % 4 == 0) random_write(1, 3);
      if (batch.size() != 0) rd_q.push_back(2 * batch[$urandom%batch.size()].vs2 + $urandom % 2);
    end
    wait_idle();
    check_all_rows();
  endtask

  // Initialize every row with random bytes
  task automatic init_all();
    logic [ROW_W-1:0] data;
    for (int unsigned row = 0; row < NUM_ROWS; row++) begin
      for (int unsigned w = 0; w < ROW_W / 32; w++) data[w*32+:32] = $urandom;
      wr_q.push_back('{row: ROW_IDX_W'(row), data: data, be: '1});
    end
    wait_idle();
  endtask

  // Throughput: vfmacc.vf at SEW 64 and LMUL 8 beside full-rate shared traffic
  task automatic throughput_test();
    instr_t ins;
    int unsigned start;
    int unsigned reads_before;
    int unsigned writes_before;
    uop_rate = 100;
    wr_rate = 100;
    rd_rate = 100;
    ins = '{
        id: '0,
        op: FMA_MACC,
        sew: 8,
        widen: 0,
        vs2_wide: 0,
        use_scalar: 1,
        scalar: '0,
        vd: 8,
        vs1: 31,
        vs2: 16,
        lmul: 8,
        vm: 1,
        vl: 64,
        vstart: 0,
        frm: RM_RNE
    };
    ins.scalar = make_scalar(8, 0);
    fill_group(8, 8, 8);
    fill_group(16, 8, 8);
    wait_idle();
    for (int i = 0; i < 48; i++) begin
      random_row_write(1 + i % 6);
      rd_q.push_back(48 + i % 16);
    end
    @(negedge clk);
    start = cycle;
    reads_before = rds_sent;
    writes_before = wrs_sent;
    issue_instr(ins);
    while (done_q.size() != 0) @(posedge clk);
    $display("throughput: 16 micro-ops done in %0d cycles, %0d shared reads and %0d writes taken",
             last_done_cycle - start, rds_sent - reads_before, wrs_sent - writes_before);
    if (last_done_cycle - start > 16 + 12) fail("vfmacc.vf LMUL 8 slower than one row per cycle");
    if (rds_sent - reads_before < 16) fail("shared reads starved beside vfmacc.vf");
    if (wrs_sent - writes_before < 8) fail("shared writes starved beside vfmacc.vf");
    wait_idle();
    check_all_rows();
  endtask

  // Shared writes at full rate: each port alone on alternating banks, two ports in
  // opposite banks, and all three on one bank and on random rows with v0. The
  // owners are chosen a cycle ahead, so a port alone or two ports that alternate
  // in step write one row per cycle each, and three ports on one bank share it
  // without a lost cycle.
  task automatic shared_write_cycles(int unsigned rounds, int unsigned ports, bit one_bank,
                                     output int unsigned cycles);
    int unsigned start;
    int unsigned total;
    total = 0;
    for (int unsigned i = 0; i < rounds; i++) begin
      for (int unsigned p = 0; p < 3; p++) begin
        if (ports[p]) begin
          random_write(one_bank ? 2 * (1 + (i + p) % 7) : 2 * (1 + 2 * p) + (i + p) % 2 +
                       4 * ((i / 2) % 2), p);
          total++;
        end
      end
    end
    @(negedge clk);
    start = cycle;
    while (wr_q.size() != 0 || perm_wr_q.size() != 0 || red_wr_q.size() != 0) @(posedge clk);
    cycles = cycle - start;
  endtask

  task automatic shared_write_test();
    int unsigned cycles;
    string names[3] = '{"LSU", "ev_perm", "ev_red"};
    $display("shared write test at cycle %0d", cycle);
    wr_rate = 100;
    for (int unsigned p = 0; p < 3; p++) begin
      shared_write_cycles(32, 1 << p, 1'b0, cycles);
      $display("shared writes: %s alone, 32 rows in %0d cycles", names[p], cycles);
      if (cycles > 32 + 3) fail($sformatf("%s alone slower than one row per cycle", names[p]));
      wait_idle();
    end
    shared_write_cycles(32, 3'b011, 1'b0, cycles);
    $display("shared writes: LSU and ev_perm in opposite banks, 64 rows in %0d cycles", cycles);
    if (cycles > 32 + 4) fail("two shared ports in opposite banks slower than a row each per cycle");
    wait_idle();
    shared_write_cycles(32, 3'b110, 1'b0, cycles);
    $display("shared writes: ev_perm and ev_red in opposite banks, 64 rows in %0d cycles", cycles);
    if (cycles > 32 + 4) fail("two shared ports in opposite banks slower than a row each per cycle");
    wait_idle();
    shared_write_cycles(32, 3'b111, 1'b1, cycles);
    $display("shared writes: three ports on bank 0, 96 rows in %0d cycles", cycles);
    if (cycles > 96 + 4) fail("three shared ports lose cycles on one bank");
    wait_idle();
    for (int i = 0; i < 96; i++) random_write($urandom % 16, $urandom % 3);
    wr_rate = 60;
    for (int i = 0; i < 96; i++) random_write($urandom % 16, $urandom % 3);
    wait_idle();
    wr_rate = 100;
    check_all_rows();
  endtask

  // Bank conflicts: vfmacc.vv with all three reads on one bank, beside shared
  // reads that always hit the same bank
  task automatic conflict_test();
    instr_t ins;
    int unsigned start;
    int unsigned reads_before;
    uop_rate = 100;
    rd_rate = 100;
    ins = '{
        id: '0,
        op: FMA_MACC,
        sew: 4,
        widen: 0,
        vs2_wide: 0,
        use_scalar: 0,
        scalar: '0,
        vd: 8,
        vs1: 24,
        vs2: 16,
        lmul: 8,
        vm: 1,
        vl: 128,
        vstart: 0,
        frm: RM_RNE
    };
    fill_group(8, 8, 4);
    fill_group(16, 8, 4);
    fill_group(24, 8, 4);
    wait_idle();
    for (int i = 0; i < 64; i++) rd_q.push_back(2 * (1 + i % 6) + $urandom % 2);
    @(negedge clk);
    start = cycle;
    reads_before = rds_sent;
    issue_instr(ins);
    while (done_q.size() != 0) @(posedge clk);
    $display("conflicts: 16 micro-ops done in %0d cycles, %0d shared reads taken",
             last_done_cycle - start, rds_sent - reads_before);
    if (last_done_cycle - start > 32 + 12) fail("micro-ops starved by shared reads");
    if (rds_sent - reads_before < 12) fail("shared reads starved by micro-ops");
    wait_idle();
    check_all_rows();
  endtask

  // The three shared read ports at full rate, all in bank 0, beside a vfmacc.vv
  // whose even steps read three rows of bank 0. Each such step is turned away
  // while the three ports take bank 0, reads alone in the next cycle, and the
  // shared ports wait for that one cycle only. A second round reads random rows
  // of both banks on all three ports, so nearly every step meets a shared read
  // in its bank and is turned away once.
  task automatic shared_read_test();
    instr_t ins;
    int unsigned start;
    int unsigned sent_before[3];
    int unsigned taken[3];
    int unsigned limit;
    string where;
    $display("shared read test at cycle %0d", cycle);
    uop_rate = 100;
    rd_rate = 100;
    ins = '{
        id: '0,
        op: FMA_MACC,
        sew: 4,
        widen: 0,
        vs2_wide: 0,
        use_scalar: 0,
        scalar: '0,
        vd: 8,
        vs1: 24,
        vs2: 16,
        lmul: 8,
        vm: 1,
        vl: 128,
        vstart: 0,
        frm: RM_RNE
    };
    for (int round = 0; round < 2; round++) begin
      fill_group(8, 8, 4);
      fill_group(16, 8, 4);
      fill_group(24, 8, 4);
      wait_idle();
      for (int i = 0; i < 64; i++) begin
        if (round == 0) begin
          rd_q.push_back(32 + 2 * ($urandom % 16));
          perm_rd_q.push_back(32 + 2 * ($urandom % 16));
          red_rd_q.push_back(32 + 2 * ($urandom % 16));
        end else begin
          rd_q.push_back(32 + $urandom % 32);
          perm_rd_q.push_back(32 + $urandom % 32);
          red_rd_q.push_back(32 + $urandom % 32);
        end
      end
      @(negedge clk);
      start = cycle;
      sent_before = '{rds_sent, perm_rds_sent, red_rds_sent};
      issue_instr(ins);
      while (done_q.size() != 0) @(posedge clk);
      taken = '{
          rds_sent - sent_before[0],
          perm_rds_sent - sent_before[1],
          red_rds_sent - sent_before[2]
      };
      where = (round == 0) ? "in bank 0" : "in both banks";
      limit = (round == 0) ? 24 + 12 : 32 + 12;
      $display("shared reads %s: 16 micro-ops done in %0d cycles, %0d, %0d and %0d reads taken",
               where, last_done_cycle - start, taken[0], taken[1], taken[2]);
      if (last_done_cycle - start > limit) fail("micro-ops starved by three shared reads");
      for (int p = 0; p < 3; p++) begin
        if (taken[p] < 16) fail($sformatf("shared read port %0d starved beside vfmacc.vv", p));
      end
      wait_idle();
      check_all_rows();
    end
  endtask

  // A masked instruction right behind a v0 write. The testbench sends it one
  // cycle earlier than the scoreboard would allow, once behind a shared write
  // of v0 and once behind an FMA write of v0.
  task automatic v0_chain_test();
    instr_t ins;
    instr_t writer;
    int unsigned target;
    uop_rate = 100;
    wr_rate = 100;
    ins = '{
        id: '0,
        op: FMA_MACC,
        sew: 8,
        widen: 0,
        vs2_wide: 0,
        use_scalar: 0,
        scalar: '0,
        vd: 8,
        vs1: 24,
        vs2: 16,
        lmul: 1,
        vm: 0,
        vl: 8,
        vstart: 0,
        frm: RM_RNE
    };
    writer = '{
        id: '0,
        op: FMA_ADD,
        sew: 8,
        widen: 0,
        vs2_wide: 0,
        use_scalar: 1,
        scalar: '0,
        vd: 0,
        vs1: 31,
        vs2: 4,
        lmul: 1,
        vm: 1,
        vl: 8,
        vstart: 0,
        frm: RM_RNE
    };
    for (int pass = 0; pass < 8; pass++) begin
      fill_group(8, 1, 8);
      fill_group(16, 1, 8);
      fill_group(24, 1, 8);
      fill_group(4, 1, 8);
      wait_idle();
      if (pass % 2 == 0) begin
        target = wrs_sent + 1;
        random_write(0);
        while (wrs_sent < target) begin
          @(posedge clk);
          #1;
        end
      end else begin
        writer.scalar = make_scalar(8, 0);
        target = dones_seen + 2;
        issue_instr(writer);
        while (dones_seen < target) begin
          @(posedge clk);
          #1;
        end
      end
      issue_instr(ins);
      wait_idle();
      check_all_rows();
    end
  endtask

  // Reset in mid-traffic, then a shared write in the first cycle after reset
  task automatic reset_test();
    instr_t ins;
    used = '0;
    used[0] = 1'b1;
    $display("reset at cycle %0d", cycle);
    check_reads = 1'b0;
    void'(random_instr(ins));
    issue_instr(ins);
    for (int i = 0; i < 8; i++) random_row_write(1 + $urandom % 31);
    for (int i = 0; i < 8; i++) random_row_write($urandom % 32, 1);
    for (int i = 0; i < 8; i++) random_row_write($urandom % 32, 2);
    for (int i = 0; i < 8; i++) begin
      rd_q.push_back($urandom % NUM_ROWS);
      perm_rd_q.push_back($urandom % NUM_ROWS);
      red_rd_q.push_back($urandom % NUM_ROWS);
    end
    repeat (3 + $urandom % 6) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    in_reset = 1'b1;
    uop_q.delete();
    wr_q.delete();
    rd_q.delete();
    rd_exp_q.delete();
    rd_prog_q.delete();
    done_q.delete();
    perm_rd_q.delete();
    red_rd_q.delete();
    perm_rd_exp_q.delete();
    red_rd_exp_q.delete();
    perm_wr_q.delete();
    red_wr_q.delete();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    check_reads = 1'b1;
    wr_rate = 100;
    random_row_write(5);
    random_row_write(6, 1);
    random_row_write(7, 2);
    wait_idle();
    init_all();
    check_all_rows();
  endtask


  // Integer, extension, narrowing, widening, compare and divide micro-ops through
  // the real ev_ialu and ev_fdiv, mixed with each other on independent registers.
  // Expected values are computed here from the element definitions.
  logic [ROW_BYTES-1:0] mask_seen_q[$];

  always @(posedge clk) begin
    if (rst_n && ialu_mask_valid) mask_seen_q.push_back(ialu_mask_bits & ialu_mask_active);
  end

  function automatic lane_uop_t unit_uop(
      unit_e unit, int unsigned op, int unsigned sew_bytes, int unsigned step, int unsigned steps,
      int unsigned vd, int unsigned vs1, int unsigned vs2, int kind, int unsigned ext = 0,
      bit use_scalar = 0, logic [63:0] scalar = '0, logic [ID_W-1:0] id = '0);
    lane_uop_t u;
    u = '0;
    u.id = id;
    u.last = (step == steps - 1);
    u.unit = unit;
    u.op = UOP_OP_W'(op);
    u.sew = vsew_e'($clog2(sew_bytes));
    u.widen = (kind == 1);
    u.narrow = (kind == 2);
    u.ext = 2'(ext);
    u.step = STEP_W'(step);
    u.vd_row = ROW_IDX_W'(2 * vd + ((kind == 3) ? 0 : step));
    u.vs1_row = ROW_IDX_W'(2 * vs1 + ((kind == 1) ? step / 2 : step));
    if (kind == 1) u.vs2_row = ROW_IDX_W'(2 * vs2 + step / 2);
    else if (kind == 2) u.vs2_row = ROW_IDX_W'(2 * vs2 + 2 * step);
    else u.vs2_row = ROW_IDX_W'(2 * vs2 + (step >> ext));
    u.src_half = (kind == 1 || ext == 1) && step % 2 == 1;
    u.use_scalar = use_scalar;
    u.scalar = scalar;
    u.vm = 1'b1;
    u.vl = VL_W'(VLMAX_MAX);
    u.vstart = '0;
    u.frm = RM_RNE;
    return u;
  endfunction

  task automatic push_unit(unit_e unit, int unsigned op, int unsigned sew_bytes, int unsigned steps,
                           int unsigned vd, int unsigned vs1, int unsigned vs2, int kind,
                           int unsigned ext = 0, bit use_scalar = 0, logic [63:0] scalar = '0);
    for (int unsigned s = 0; s < steps; s++) begin
      uop_q.push_back(
          unit_uop(
          unit, op, sew_bytes, s, steps, vd, vs1, vs2, kind, ext, use_scalar, scalar, next_id));
    end
    next_id++;
  endtask

  task automatic unit_test();
    logic [63:0] a;
    logic [63:0] b;
    logic [ROW_BYTES-1:0] exp_mask[$];
    logic [ROW_BYTES-1:0] row_mask;
    $display("unit test at cycle %0d", cycle);
    uop_rate = 100;
    wr_rate  = 100;
    // full byte enables, so every source byte is known
    for (int unsigned r = 8; r < 28; r++) begin
      if (r < 16 || r >= 20) begin
        for (int unsigned h = 0; h < 2; h++) begin
          logic [ROW_W-1:0] data;
          for (int unsigned w = 0; w < ROW_W / 32; w++) data[w*32+:32] = $urandom;
          wr_q.push_back('{row: ROW_IDX_W'(2 * r + h), data: data, be: '1});
        end
      end
    end
    // exact FP64 operands for the divide, with zero and infinite divisors in some lanes
    for (int unsigned e = 0; e < 8; e++) begin
      logic [63:0] x = $realtobits(real'(1 + $urandom % 1000) / 8.0);
      logic [63:0] y = $realtobits(real'(1 + $urandom % 100) / 4.0);
      if (e % 5 == 1) y = '0;
      if (e % 7 == 3) y = 64'h7ff0_0000_0000_0000;
      wr_q.push_back('{row: ROW_IDX_W'(52 + e / 4), data: ROW_W'(x) << (64 * (e % 4)),
                     be: ROW_BYTES'(8'hff) << (8 * (e % 4))});
      wr_q.push_back('{row: ROW_IDX_W'(54 + e / 4), data: ROW_W'(y) << (64 * (e % 4)),
                     be: ROW_BYTES'(8'hff) << (8 * (e % 4))});
    end
    wait_idle();

    // vadd.vv e32 m2, vdivu.vv e32 m1, vzext.vf2 e16 m2, vfdiv.vv e64 m1,
    // vsext.vf4 e32 m1, vzext.vf8 e64 m2, vnsrl.wv e16 m1, vwaddu.vv e8 m1, vadd.vx e8 m1,
    // vmseq.vv e16 m1
    push_unit(UNIT_IALU, IALU_ADD, 4, 4, 2, 8, 10, 0);
    push_unit(UNIT_FDIV, FDIV_DIVU, 4, 2, 23, 24, 25, 0);
    // the same divide three times more, back to back, fills the FDIV operand queue
    for (int unsigned k = 0; k < 3; k++) push_unit(UNIT_FDIV, FDIV_DIVU, 4, 2, 23, 24, 25, 0);
    push_unit(UNIT_IALU, IALU_ZEXT, 2, 4, 4, 0, 12, 0, 1);
    push_unit(UNIT_FDIV, FDIV_DIV, 8, 2, 30, 27, 26, 0);
    push_unit(UNIT_IALU, IALU_SEXT, 4, 2, 6, 0, 13, 0, 2);
    push_unit(UNIT_IALU, IALU_ZEXT, 8, 4, 16, 0, 14, 0, 3);
    push_unit(UNIT_IALU, IALU_NSRL, 2, 2, 7, 22, 8, 2);
    push_unit(UNIT_IALU, IALU_WADDU, 1, 4, 18, 20, 21, 1);
    push_unit(UNIT_IALU, IALU_ADD, 1, 2, 28, 0, 20, 0, 0, 1, {8{8'h5a}});
    push_unit(UNIT_IALU, IALU_MSEQ, 2, 2, 1, 20, 21, 3);
    mask_seen_q.delete();

    // ev_perm and ev_red write both banks and v0 at full rate while the divides
    // run and their results wait for a bank
    for (int i = 0; i < 40; i++) begin
      random_write((i % 5 == 0) ? i % 2 : 2 * (i % 2 ? 29 : 15) + (i / 2) % 2, 1);
      random_write((i % 7 == 0) ? (i + 1) % 2 : 2 * (i % 3 ? 31 : 15) + i % 2, 2);
    end

    // expected values into the model
    for (int unsigned e = 0; e < 32; e++) begin
      put_elem(2, e, 4, 64'(32'(get_elem(8, e, 4) + get_elem(10, e, 4))));
      // vd = vs2 / vs1 with vs2 in v25 and vs1 in v24
      b = get_elem(24, e % 16, 4);
      if (e < 16)
        put_elem(23, e, 4, (b[31:0] == 0) ? 64'hffff_ffff : 64'(get_elem(25, e, 4) / b[31:0]));
    end
    for (int unsigned e = 0; e < 64; e++) put_elem(4, e, 2, get_elem(12, e, 1));
    for (int unsigned e = 0; e < 16; e++) begin
      a = get_elem(13, e, 1);
      put_elem(6, e, 4, 64'(32'(signed'(a[7:0]))));
    end
    for (int unsigned e = 0; e < 16; e++) put_elem(16, e, 8, get_elem(14, e, 1));
    for (int unsigned e = 0; e < 32; e++) begin
      a = get_elem(8, e, 4);
      b = get_elem(22, e, 2);
      put_elem(7, e, 2, 64'(16'(a[31:0] >> b[4:0])));
    end
    for (int unsigned e = 0; e < 64; e++) begin
      put_elem(18, e, 2, get_elem(20, e, 1) + get_elem(21, e, 1));
      put_elem(28, e, 1, 64'(8'(get_elem(20, e, 1) + 8'h5a)));
    end
    for (int unsigned e = 0; e < 8; e++) begin
      real q = $bitstoreal(get_elem(26, e, 8)) / $bitstoreal(get_elem(27, e, 8));
      put_elem(30, e, 8, $realtobits(q));
    end
    for (int unsigned r = 0; r < 2; r++) begin
      row_mask = '0;
      for (int unsigned k = 0; k < 16; k++) begin
        row_mask[k] = get_elem(20, 16 * r + k, 2) == get_elem(21, 16 * r + k, 2);
      end
      exp_mask.push_back(row_mask);
    end

    wait_idle();
    repeat (300) @(posedge clk);
    check_all_rows();
    if (mask_seen_q.size() != 2) fail($sformatf("%0d mask beats, exp 2", mask_seen_q.size()));
    else begin
      for (int unsigned r = 0; r < 2; r++) begin
        if (mask_seen_q[r] !== exp_mask[r])
          fail($sformatf("mask row %0d %h, exp %h", r, mask_seen_q[r], exp_mask[r]));
      end
    end
  endtask


  // Lane trees of the reduction engines: each lane's result is checked against
  // the reduction of its own active elements, computed here
  function automatic logic [63:0] red_merge(red_op_e op, int unsigned width, logic [63:0] x,
                                            logic [63:0] y);
    logic [63:0] mask;
    logic [63:0] sx;
    logic [63:0] sy;
    mask = (width == 64) ? '1 : (64'd1 << width) - 1;
    sx   = (x ^ (64'd1 << (width - 1))) & mask;
    sy   = (y ^ (64'd1 << (width - 1))) & mask;
    unique case (op)
      RED_MAXU: return (x > y) ? x : y;
      RED_MINU: return (x < y) ? x : y;
      RED_MAX: return (sx > sy) ? x : y;
      RED_MIN: return (sx < sy) ? x : y;
      RED_AND: return x & y;
      RED_OR: return x | y;
      RED_XOR: return x ^ y;
      RED_FMAX: return ($bitstoreal(x) > $bitstoreal(y)) ? x : y;
      RED_FUSUM: return $realtobits($bitstoreal(x) + $bitstoreal(y));
      default: return (x + y) & mask;
    endcase
  endfunction

  task automatic red_case(red_op_e op, vsew_e sew, bit widen, int unsigned rows_log, bit busy_ialu);
    int unsigned rows = 1 << rows_log;
    int unsigned per_word = 8 >> sew;
    int unsigned width = 8 << sew;
    int unsigned ewidth = widen ? 2 * width : width;
    int unsigned credits = RED_LANE_ROWS;
    int unsigned sent = 0;
    int unsigned waited = 0;
    logic [LANE_W-1:0] words[16][NUM_LANES];
    logic [LANE_BYTES-1:0] act[16][NUM_LANES];
    logic [63:0] exp_val[NUM_LANES];
    bit exp_present[NUM_LANES];
    logic [63:0] elem;

    for (int unsigned r = 0; r < rows; r++) begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        words[r][l] = {$urandom, $urandom};
        if (op == RED_FUSUM || op == RED_FMAX) begin
          words[r][l] = $realtobits(real'(int'($urandom_range(2000)) - 1000));
        end
        act[r][l] = LANE_BYTES'($urandom) & LANE_BYTES'((9'd1 << per_word) - 1);
        if ($urandom_range(3) == 0) act[r][l] = LANE_BYTES'((9'd1 << per_word) - 1);
      end
    end
    // one lane without active elements in some cases
    if ($urandom_range(2) == 0) for (int unsigned r = 0; r < rows; r++) act[r][2] = '0;

    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      exp_present[l] = 1'b0;
      exp_val[l] = '0;
      for (int unsigned r = 0; r < rows; r++) begin
        for (int unsigned k = 0; k < per_word; k++) begin
          if (act[r][l][k]) begin
            elem = (words[r][l] >> (k * width)) & ((width == 64) ? '1 : (64'd1 << width) - 1);
            if (widen && op == RED_SUM && elem[width-1]) elem |= ~((64'd1 << width) - 1);
            if (ewidth < 64) elem &= (64'd1 << ewidth) - 1;
            exp_val[l] = exp_present[l] ? red_merge(op, ewidth, exp_val[l], elem) : elem;
            exp_present[l] = 1'b1;
          end
        end
      end
    end

    // a vadd.vv e32 m2 keeps the IALU busy in some cases
    if (busy_ialu) begin
      push_unit(UNIT_IALU, IALU_ADD, 4, 4, 2, 8, 10, 0);
      for (int unsigned e = 0; e < 32; e++) begin
        put_elem(2, e, 4, 64'(32'(get_elem(8, e, 4) + get_elem(10, e, 4))));
      end
    end

    @(negedge clk);
    red_op = op;
    red_sew = sew;
    red_widen = widen;
    red_rows_log = 3'(rows_log);
    fork
      begin
        while (sent < rows) begin
          @(negedge clk);
          red_row_valid = 1'b0;
          if (credits != 0 && $urandom_range(3) != 0) begin
            red_row_valid = 1'b1;
            for (int unsigned l = 0; l < NUM_LANES; l++) begin
              red_row_word[l]   = words[sent][l];
              red_row_active[l] = act[sent][l];
            end
            sent++;
            credits--;
          end
          @(posedge clk);
          if (red_row_taken[0]) credits++;
        end
        @(negedge clk);
        red_row_valid = 1'b0;
      end
      begin
        while (!red_res_valid[0] && waited < 2000) begin
          @(posedge clk);
          waited++;
          if (red_row_taken != '0 && red_row_taken != '1) fail("lanes took rows apart");
        end
      end
    join
    if (red_res_valid != '1)
      fail($sformatf("reduction %s: lane results %b", op.name(), red_res_valid));
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      logic [63:0] got;
      got = red_res_word[l] & ((ewidth == 64) ? '1 : (64'd1 << ewidth) - 1);
      if (red_res_present[l] != exp_present[l] || (exp_present[l] && got != exp_val[l]))
        fail($sformatf(
             "reduction %s sew %0d widen %0d rows %0d lane %0d: %0d %h, exp %0d %h",
             op.name(),
             width,
             widen,
             rows,
             l,
             red_res_present[l],
             got,
             exp_present[l],
             exp_val[l]
             ));
    end
    wait_idle();
  endtask

  task automatic red_test();
    red_op_e ops[] = '{
        RED_SUM,
        RED_SUMU,
        RED_MAXU,
        RED_MAX,
        RED_MINU,
        RED_MIN,
        RED_AND,
        RED_OR,
        RED_XOR
    };
    $display("reduction engine test at cycle %0d", cycle);
    for (int unsigned c = 0; c < 24; c++) begin
      red_op_e op = ops[$urandom_range(ops.size()-1)];
      vsew_e sew = vsew_e'($urandom_range(3));
      bit widen = (op == RED_SUM || op == RED_SUMU) && sew != SEW_64 && $urandom_range(1);
      red_case(op, sew, widen, $urandom_range(4), c % 2 == 0);
    end
    for (int unsigned c = 0; c < 4; c++) begin
      red_case(RED_FMAX, SEW_64, 1'b0, $urandom_range(4), 1'b0);
      red_case(RED_FUSUM, SEW_64, 1'b0, $urandom_range(4), 1'b1);
    end
    wait_idle();
    repeat (50) @(posedge clk);
    check_all_rows();
  endtask

  initial begin
    int unsigned seed = SEED_DEFAULT;
    int unsigned batches = 40;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("batches=%d", batches));
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    $display("seed %0d, %0d batches", seed, batches);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    init_all();
    check_all_rows();

    throughput_test();
    unit_test();
    red_test();
    conflict_test();
    shared_read_test();
    shared_write_test();
    v0_chain_test();
    for (int unsigned b = 0; b < batches; b++) begin
      run_batch(b % 5 == 3);
      if (b == batches / 2) reset_test();
    end

    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("instructions: %0d widening, %0d wide vs2, %0d scalar, %0d masked, %0d vstart > 0",
             n_widen, n_wide_vs2, n_scalar, n_masked, n_vstart);
    $display("operations 0 to 11: %p, NV elements %0d", n_op, n_nv_words);
    $display("PASS: %0d micro-ops, %0d shared writes, %0d shared reads", uops_sent, wrs_sent,
             rds_sent);
    $finish;
  end

  initial begin
    #(TIMEOUT_CYCLES * 10);
    $fatal(1, "FAIL: timeout");
  end

endmodule
