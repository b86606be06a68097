// Unit testbench of ev_perm: random instructions of every operation against an
// element-level model, lane mask assembly alone and in credited streams under a
// starved write port, and the gather row rate
module tb_ev_perm;
  import ev_pkg::*;

  localparam int unsigned NUM_RANDOM = 3000;
  localparam int unsigned NUM_MASK_RUNS = 300;
  localparam int unsigned NUM_STREAM_RUNS = 40;
  localparam int unsigned STREAM_WATCHDOG = 40000;
  localparam int unsigned WATCHDOG = 5000;
  localparam int unsigned RATE_GATHERS = 8;
  localparam int unsigned NUM_REPORT_RUNS = 300;
  localparam int unsigned NUM_VALUE_RUNS = 256;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ev_perm_if instr ();
  ev_sb_if sb ();
  ev_mask_if ialu_mask ();
  ev_mask_if cvt_mask ();
  ev_vrf_rd_if vrf_rd ();
  ev_vrf_wr_if vrf_wr ();
  ev_prog_if prog ();
  ev_done_if done ();
  ev_val_if val ();

  logic alloc_valid;
  logic [ID_W-1:0] alloc_id;
  logic [ROW_IDX_W-1:0] alloc_base;
  logic ialu_credit;
  logic cvt_credit;
  logic busy;

  ev_perm dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .instr        (instr),
      .alloc_valid_i(alloc_valid),
      .alloc_id_i   (alloc_id),
      .alloc_base_i (alloc_base),
      .sb           (sb),
      .ialu_mask    (ialu_mask),
      .cvt_mask     (cvt_mask),
      .vrf_rd       (vrf_rd),
      .vrf_wr       (vrf_wr),
      .prog         (prog),
      .done         (done),
      .val          (val),
      .ialu_credit_o(ialu_credit),
      .cvt_credit_o (cvt_credit),
      .busy_o       (busy)
  );

  // Scoreboard: one limit for every row of every ID, which either stays open
  // or climbs from zero after each issue so that reads and writes must wait
  logic [ROW_LIM_W-1:0] lim_q;
  bit lim_climb;
  int port_errors = 0;

  for (genvar i = 0; i < NUM_IDS; i++) begin : g_lim
    assign sb.src_lim[i] = {NUM_SRC{lim_q}};
    assign sb.dst_lim[i] = lim_q;
  end

  // A climbing limit starts at zero a cycle before its instruction is issued,
  // as ev_sb's limits of a new ID do, because ev_perm reads them a cycle late
  bit lim_zero;

  always @(posedge clk) begin
    if (lim_zero) lim_q <= '0;
    else if (!lim_climb) lim_q <= ROW_LIM_W'(NUM_ROWS);
    else if (lim_q != ROW_LIM_W'(NUM_ROWS) && $urandom_range(0, 1) == 0) lim_q <= lim_q + 1'b1;
    if (rst_n && vrf_rd.req_valid && vrf_rd.req_ready && {1'b0, vrf_rd.req_row} >= lim_q) begin
      $display("ERROR: read of row %0d above the limit %0d", vrf_rd.req_row, lim_q);
      port_errors <= port_errors + 1;
    end
    if (rst_n && vrf_wr.valid && vrf_wr.ready && {1'b0, vrf_wr.row} >= lim_q) begin
      $display("ERROR: write of row %0d above the limit %0d", vrf_wr.row, lim_q);
      port_errors <= port_errors + 1;
    end
  end

  // Register file with random port stalls and read latency
  logic [ROW_W-1:0] vrf[NUM_ROWS];
  int stall_pct;
  int max_latency;
  logic rd_ready_q;
  logic wr_ready_q;
  bit starve = 1'b0;

  typedef struct {
    int due;
    logic [ROW_W-1:0] data;
  } rd_resp_t;
  rd_resp_t rd_pipe[$];
  int cycle;

  assign vrf_rd.req_ready = rd_ready_q;
  assign vrf_wr.ready = wr_ready_q;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rd_ready_q <= ($urandom_range(0, 99) >= stall_pct);
    wr_ready_q <= !starve && ($urandom_range(0, 99) >= stall_pct);
    if (vrf_rd.req_valid && vrf_rd.req_ready) begin
      rd_resp_t r;
      r.due = cycle + $urandom_range(1, max_latency);
      if (rd_pipe.size() > 0 && rd_pipe[$].due > r.due) r.due = rd_pipe[$].due;
      r.data = vrf[vrf_rd.req_row];
      rd_pipe.push_back(r);
    end
    if (vrf_wr.valid && vrf_wr.ready) begin
      for (int b = 0; b < ROW_BYTES; b++) begin
        if (vrf_wr.be[b]) vrf[vrf_wr.row][8*b+:8] <= vrf_wr.data[8*b+:8];
      end
    end
  end

  always_comb begin
    vrf_rd.resp_valid = 1'b0;
    vrf_rd.resp_data  = '0;
    if (rd_pipe.size() > 0 && rd_pipe[0].due <= cycle) begin
      vrf_rd.resp_valid = 1'b1;
      vrf_rd.resp_data  = rd_pipe[0].data;
    end
  end

  always @(posedge clk) begin
    if (vrf_rd.resp_valid) void'(rd_pipe.pop_front());
  end

  // Done, progress and values
  int done_seen[NUM_IDS];
  string current;
  logic [XLEN-1:0] values[$];
  int errors;

  always @(posedge clk) begin
    if (rst_n && done.valid) begin
      if ($test$plusargs("trace")) $display("%0d done id %0d", cycle, done.id);
      done_seen[done.id] <= done_seen[done.id] + 1;
      if (!done.last) begin
        $display("ERROR: done without last for id %0d", done.id);
        port_errors <= port_errors + 1;
      end
    end
    if (rst_n && val.valid) values.push_back(val.value);
    if ($test$plusargs("trace") && rst_n && |dut.job_valid)
      $display(
          "%0d job %b id0 %0d last0 %b row0 %0d",
          cycle,
          dut.job_valid,
          dut.job[0].id,
          dut.job[0].last,
          dut.job[0].row
      );
    if ($test$plusargs("trace") && rst_n && cvt_mask.valid)
      $display(
          "%0d cvt beat id %0d step %0d last %b masm valid %b job %b",
          cycle,
          cvt_mask.id,
          cvt_mask.step,
          cvt_mask.last,
          dut.u_cvt_masm.mask.valid,
          dut.u_cvt_masm.job_valid_o
      );
    if ($test$plusargs("trace") && rst_n && ialu_mask.valid)
      $display(
          "%0d beat id %0d step %0d last %b", cycle, ialu_mask.id, ialu_mask.step, ialu_mask.last
      );
  end

  // Element access on a register image
  typedef logic [ROW_W-1:0] image_t[NUM_ROWS];

  function automatic int ebytes(vsew_e sew);
    return 1 << sew;
  endfunction

  function automatic logic [63:0] get_elem(const ref image_t img, input int vreg, vsew_e sew,
                                           int i);
    logic [63:0] v;
    int byte_addr;
    v = '0;
    for (int b = 0; b < ebytes(sew); b++) begin
      byte_addr = vreg * VLENB + i * ebytes(sew) + b;
      v[8*b+:8] = img[byte_addr/ROW_BYTES][8*(byte_addr%ROW_BYTES)+:8];
    end
    return v;
  endfunction

  function automatic void set_elem(ref image_t img, input int vreg, input vsew_e sew, input int i,
                                   input logic [63:0] v);
    int byte_addr;
    for (int b = 0; b < ebytes(sew); b++) begin
      byte_addr = vreg * VLENB + i * ebytes(sew) + b;
      img[byte_addr/ROW_BYTES][8*(byte_addr%ROW_BYTES)+:8] = v[8*b+:8];
    end
  endfunction

  function automatic logic get_bit(const ref image_t img, input int vreg, int i);
    return img[vreg*2+i/ROW_W][i%ROW_W];
  endfunction

  function automatic void set_bit(ref image_t img, input int vreg, input int i, input logic v);
    img[vreg*2+i/ROW_W][i%ROW_W] = v;
  endfunction

  function automatic int lmul_regs(vlmul_e lmul);
    return lmul[2] ? 1 : (1 << lmul[1:0]);
  endfunction

  function automatic int vlmax_of(vsew_e sew, vlmul_e lmul);
    int per_reg;
    per_reg = VLENB >> sew;
    return lmul[2] ? (per_reg >> (8 - int'(lmul))) : (per_reg << lmul[1:0]);
  endfunction

  function automatic logic [63:0] trunc(logic [63:0] v, vsew_e sew);
    return (sew == SEW_64) ? v : (v & ((64'd1 << (8 << sew)) - 1));
  endfunction

  // Element-level model of one instruction
  function automatic void model(perm_instr_t in, ref image_t img, output logic [63:0] value);
    image_t old;
    int vlmax;
    int vl;
    int vstart;
    int off;
    int count;
    int first;
    logic act;
    logic [63:0] idx;
    logic a;
    logic b;
    logic r;
    old = img;
    vlmax = vlmax_of(in.sew, in.vlmul);
    vl = int'(in.vl);
    vstart = int'(in.vstart);
    off = (in.scalar > 64'd100000) ? 100000 : int'(in.scalar);
    value = '0;
    count = 0;
    first = -1;
    for (int i = 0; i < vl; i++) begin
      act = in.vm || get_bit(old, 0, i);
      if (act && get_bit(old, in.vs2, i) && first < 0) first = i;
      if (act && get_bit(old, in.vs2, i)) count++;
    end
    unique case (in.op)
      PERM_SLIDEUP: begin
        for (int i = (vstart > off ? vstart : off); i < vl; i++) begin
          if (in.vm || get_bit(old, 0, i))
            set_elem(img, in.vd, in.sew, i, get_elem(old, in.vs2, in.sew, i - off));
        end
      end
      PERM_SLIDEDOWN: begin
        for (int i = vstart; i < vl; i++) begin
          if (in.vm || get_bit(old, 0, i)) begin
            set_elem(img, in.vd, in.sew, i, (i + off < vlmax) ? get_elem(
                     old, in.vs2, in.sew, i + off) : 64'd0);
          end
        end
      end
      PERM_SLIDE1UP: begin
        for (int i = vstart; i < vl; i++) begin
          if (in.vm || get_bit(old, 0, i)) begin
            set_elem(img, in.vd, in.sew, i, (i == 0) ? in.scalar : get_elem(
                     old, in.vs2, in.sew, i - 1));
          end
        end
      end
      PERM_SLIDE1DOWN: begin
        for (int i = vstart; i < vl; i++) begin
          if (in.vm || get_bit(old, 0, i)) begin
            set_elem(img, in.vd, in.sew, i, (i == vl - 1) ? in.scalar : get_elem(
                     old, in.vs2, in.sew, i + 1));
          end
        end
      end
      PERM_RGATHER, PERM_RGATHER_X, PERM_RGATHEREI16: begin
        for (int i = vstart; i < vl; i++) begin
          if (in.vm || get_bit(old, 0, i)) begin
            if (in.op == PERM_RGATHER) idx = get_elem(old, in.vs1, in.sew, i);
            else if (in.op == PERM_RGATHER_X) idx = in.scalar;
            else idx = get_elem(old, in.vs1, SEW_16, i);
            set_elem(img, in.vd, in.sew, i, (idx < 64'(vlmax)) ? get_elem(
                     old, in.vs2, in.sew, int'(idx)) : 64'd0);
          end
        end
      end
      PERM_COMPRESS: begin
        int j;
        j = 0;
        for (int i = 0; i < vl; i++) begin
          if (get_bit(old, in.vs1, i)) begin
            set_elem(img, in.vd, in.sew, j, get_elem(old, in.vs2, in.sew, i));
            j++;
          end
        end
      end
      PERM_MAND, PERM_MNAND, PERM_MANDN, PERM_MXOR, PERM_MOR, PERM_MNOR, PERM_MORN, PERM_MXNOR:
      begin
        for (int i = vstart; i < vl; i++) begin
          a = get_bit(old, in.vs2, i);
          b = get_bit(old, in.vs1, i);
          unique case (in.op)
            PERM_MAND: r = a & b;
            PERM_MNAND: r = !(a & b);
            PERM_MANDN: r = a & !b;
            PERM_MXOR: r = a ^ b;
            PERM_MOR: r = a | b;
            PERM_MNOR: r = !(a | b);
            PERM_MORN: r = a | !b;
            default: r = !(a ^ b);
          endcase
          set_bit(img, in.vd, i, r);
        end
      end
      PERM_CPOP: value = 64'(count);
      PERM_FIRST: value = (first < 0) ? '1 : 64'(first);
      PERM_MSBF, PERM_MSIF, PERM_MSOF: begin
        for (int i = 0; i < vl; i++) begin
          if (in.vm || get_bit(old, 0, i)) begin
            if (in.op == PERM_MSBF) r = (first < 0) || (i < first);
            else if (in.op == PERM_MSIF) r = (first < 0) || (i <= first);
            else r = (i == first);
            set_bit(img, in.vd, i, r);
          end
        end
      end
      PERM_IOTA: begin
        int c;
        c = 0;
        for (int i = 0; i < vl; i++) begin
          if (in.vm || get_bit(old, 0, i)) begin
            set_elem(img, in.vd, in.sew, i, trunc(64'(c), in.sew));
            if (get_bit(old, in.vs2, i)) c++;
          end
        end
      end
      PERM_ID: begin
        for (int i = vstart; i < vl; i++) begin
          if (in.vm || get_bit(old, 0, i)) set_elem(img, in.vd, in.sew, i, trunc(64'(i), in.sew));
        end
      end
      PERM_MV_X_S: begin
        value = get_elem(old, in.vs2, in.sew, 0);
        for (int bit_pos = 8 << in.sew; bit_pos < 64; bit_pos++) begin
          value[bit_pos] = value[(8<<in.sew)-1];
        end
      end
      PERM_FMV_F_S: begin
        value = get_elem(old, in.vs2, in.sew, 0);
        for (int bit_pos = 8 << in.sew; bit_pos < 64; bit_pos++) value[bit_pos] = 1'b1;
      end
      PERM_MV_S_X, PERM_FMV_S_F: begin
        if (vstart < vl) set_elem(img, in.vd, in.sew, 0, in.scalar);
      end
      PERM_MV_NR: begin
        for (int i = vstart; i < vl; i++)
        set_elem(img, in.vd, in.sew, i, get_elem(old, in.vs2, in.sew, i));
      end
      default: ;
    endcase
  endfunction

  // Random legal instruction
  function automatic logic overlap(int a, int an, int b, int bn);
    return (a < b + bn) && (b < a + an);
  endfunction

  function automatic perm_instr_t random_instr(int id);
    perm_instr_t in;
    int regs;
    int idx_regs;
    int vlmax;
    int pick;
    bit ok;
    perm_op_e ops[] = '{
        PERM_SLIDEUP,
        PERM_SLIDEDOWN,
        PERM_SLIDE1UP,
        PERM_SLIDE1DOWN,
        PERM_RGATHER,
        PERM_RGATHER_X,
        PERM_RGATHEREI16,
        PERM_COMPRESS,
        PERM_MAND,
        PERM_MNAND,
        PERM_MANDN,
        PERM_MXOR,
        PERM_MOR,
        PERM_MNOR,
        PERM_MORN,
        PERM_MXNOR,
        PERM_CPOP,
        PERM_FIRST,
        PERM_MSBF,
        PERM_MSIF,
        PERM_MSOF,
        PERM_IOTA,
        PERM_ID,
        PERM_MV_X_S,
        PERM_MV_S_X,
        PERM_FMV_F_S,
        PERM_FMV_S_F,
        PERM_MV_NR
    };
    do begin
      ok = 0;
      in = '0;
      in.id = ID_W'(id);
      in.op = ops[$urandom_range(0, ops.size()-1)];
      in.sew = vsew_e'($urandom_range(0, 3));
      pick = $urandom_range(0, 6);
      in.vlmul = (pick < 4) ? vlmul_e'(pick) : vlmul_e'(pick + 1);
      if (in.vlmul[2] && ({1'b0, in.sew[1:0]} + (3'd0 - in.vlmul) > 3'd3)) continue;
      regs = lmul_regs(in.vlmul);
      vlmax = vlmax_of(in.sew, in.vlmul);
      in.vm = $urandom_range(0, 1);
      in.vd = REG_IDX_W'($urandom_range(0, 31 / regs) * regs);
      in.vs2 = REG_IDX_W'($urandom_range(0, 31 / regs) * regs);
      in.vs1 = REG_IDX_W'($urandom_range(0, 31 / regs) * regs);
      in.vl = VL_W'(($urandom_range(0, 3) == 0) ? vlmax : $urandom_range(0, vlmax));
      in.vstart = ($urandom_range(0, 2) == 0) ? VSTART_W'($urandom_range(0, vlmax)) : '0;
      in.scalar = {$urandom, $urandom};
      unique case ($urandom_range(
          0, 3
      ))
        0: in.scalar = 64'($urandom_range(0, 3));
        1: in.scalar = 64'($urandom_range(0, vlmax + 2));
        2: in.scalar = 64'(vlmax - $urandom_range(0, 1));
        default: ;
      endcase
      ok = 1;
      idx_regs = regs;
      unique case (in.op)
        PERM_SLIDEUP, PERM_SLIDE1UP, PERM_RGATHER, PERM_RGATHER_X:
        ok = !overlap(in.vd, regs, in.vs2, regs) &&
            !(in.op == PERM_RGATHER && overlap(in.vd, regs, in.vs1, regs));
        PERM_RGATHEREI16: begin
          int emul_log;
          emul_log = (in.vlmul[2] ? int'(in.vlmul) - 8 : int'(in.vlmul)) + 1 - int'(in.sew);
          if (emul_log > 3) ok = 0;
          idx_regs = (emul_log > 0) ? (1 << emul_log) : 1;
          in.vs1   = REG_IDX_W'($urandom_range(0, 31 / idx_regs) * idx_regs);
          if (overlap(in.vd, regs, in.vs2, regs) || overlap(in.vd, regs, in.vs1, idx_regs)) ok = 0;
        end
        PERM_COMPRESS: begin
          in.vm = 1;
          in.vstart = '0;
          if (overlap(in.vd, regs, in.vs2, regs) || overlap(in.vd, regs, in.vs1, 1)) ok = 0;
        end
        PERM_MAND, PERM_MNAND, PERM_MANDN, PERM_MXOR, PERM_MOR, PERM_MNOR, PERM_MORN, PERM_MXNOR: begin
          in.vm  = 1;
          in.vd  = REG_IDX_W'($urandom_range(0, 31));
          in.vs1 = REG_IDX_W'($urandom_range(0, 31));
          in.vs2 = REG_IDX_W'($urandom_range(0, 31));
        end
        PERM_CPOP, PERM_FIRST: begin
          in.vstart = '0;
          in.vs2 = REG_IDX_W'($urandom_range(0, 31));
        end
        PERM_MSBF, PERM_MSIF, PERM_MSOF: begin
          in.vstart = '0;
          in.vd = REG_IDX_W'($urandom_range(1, 31));
          in.vs2 = REG_IDX_W'($urandom_range(0, 31));
          if (in.vd == in.vs2) ok = 0;
        end
        PERM_IOTA: begin
          in.vstart = '0;
          in.vs2 = REG_IDX_W'($urandom_range(0, 31));
          if (overlap(in.vd, regs, in.vs2, 1)) ok = 0;
        end
        PERM_MV_X_S, PERM_FMV_F_S: begin
          in.vm  = 1;
          in.vs2 = REG_IDX_W'($urandom_range(0, 31));
          if (in.op == PERM_FMV_F_S && in.sew == SEW_8) ok = 0;
        end
        PERM_MV_S_X, PERM_FMV_S_F: begin
          in.vm = 1;
          in.vlmul = LMUL_1;
          in.vd = REG_IDX_W'($urandom_range(0, 31));
          in.scalar = trunc(in.scalar, in.sew);
        end
        PERM_MV_NR: begin
          in.vm = 1;
          pick = $urandom_range(0, 3);
          in.vlmul = vlmul_e'(pick);
          regs = 1 << pick;
          in.vd = REG_IDX_W'($urandom_range(0, 31 / regs) * regs);
          in.vs2 = REG_IDX_W'($urandom_range(0, 31 / regs) * regs);
          in.vl = VL_W'(vlmax_of(in.sew, in.vlmul));
          in.vstart = ($urandom_range(0, 2) == 0) ? VSTART_W'($urandom_range(0, int'(in.vl))) : '0;
        end
        default: ;
      endcase
      if (in.op inside {PERM_SLIDE1UP, PERM_SLIDE1DOWN}) in.scalar = trunc(in.scalar, in.sew);
      // masked instructions never write v0 as a vector or mask destination
      if (!in.vm && in.vd == 0) ok = 0;
      if (!in.vm && in.op inside {PERM_SLIDEUP, PERM_SLIDE1UP, PERM_RGATHER, PERM_RGATHER_X,
                                  PERM_RGATHEREI16, PERM_IOTA} && overlap(
              0, 1, in.vd, regs
          ))
        ok = 0;
    end while (!ok);
    return in;
  endfunction

  // Drivers
  task automatic reset_dut();
    rst_n <= 1'b0;
    instr.valid <= 1'b0;
    alloc_valid <= 1'b0;
    ialu_mask.valid <= 1'b0;
    cvt_mask.valid <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic fill_vrf();
    for (int r = 0; r < NUM_ROWS; r++) begin
      for (int w = 0; w < ROW_W / 32; w++) vrf[r][32*w+:32] = $urandom;
      // sparse masks and small gather indices now and then
      if ($urandom_range(0, 3) == 0) begin
        for (int w = 0; w < ROW_W / 32; w++) vrf[r][32*w+:32] &= $urandom;
      end
      if ($urandom_range(0, 3) == 0) begin
        for (int w = 0; w < ROW_BYTES; w++) vrf[r][8*w+:8] &= 8'h0f;
      end
    end
  endtask

  // The simulator may drop an NBA that a later NBA of the same time step
  // overrides, so back-to-back issues keep valid up
  task automatic issue(perm_instr_t in, bit more = 1'b0);
    instr.valid <= 1'b1;
    instr.instr <= in;
    @(posedge clk);
    while (!instr.ready) @(posedge clk);
    if (!more) instr.valid <= 1'b0;
  endtask

  task automatic wait_done(int id, int seen_before);
    int start_cycle;
    start_cycle = cycle;
    while (done_seen[id] == seen_before) begin
      @(posedge clk);
      if (cycle - start_cycle > WATCHDOG) begin
        $display("ERROR: watchdog, id %0d never done: %s", id, current);
        $display("  engine state %0d, mask writer in flight %0d, heads %b, reads out %0d",
                 dut.u_eng.state_q, dut.u_mwr.fl_count_q, dut.u_mwr.head_valid,
                 dut.u_eng.reads_out_q);
        $finish;
      end
    end
  endtask

  function automatic int compare(const ref image_t want, input string what);
    int bad;
    bad = 0;
    for (int r = 0; r < NUM_ROWS; r++) begin
      if (vrf[r] !== want[r]) begin
        if (bad < 4) $display("ERROR: %s row %0d\n  want %h\n  seen %h", what, r, want[r], vrf[r]);
        bad++;
      end
    end
    return bad;
  endfunction

  // Random instructions, one at a time, with stalls
  task automatic run_random();
    image_t want;
    perm_instr_t in;
    logic [63:0] value;
    int seen_before;
    for (int n = 0; n < NUM_RANDOM; n++) begin
      stall_pct   = $urandom_range(0, 2) * 25;
      max_latency = $urandom_range(1, 4);
      lim_climb   = $urandom_range(0, 3) == 0;
      fill_vrf();
      in   = random_instr(n % NUM_IDS);
      want = vrf;
      model(in, want, value);
      values.delete();
      current = $sformatf(
          "id %0d %s sew %0d lmul %0d vm %0d vl %0d vstart %0d vd %0d vs2 %0d vs1 %0d x %0h",
          in.id,
          in.op.name(),
          in.sew,
          in.vlmul,
          in.vm,
          in.vl,
          in.vstart,
          in.vd,
          in.vs2,
          in.vs1,
          in.scalar
      );
      seen_before = done_seen[in.id];
      if ($test$plusargs("trace")) $display("%0d issue %s", cycle, current);
      if (lim_climb) begin
        lim_zero <= 1'b1;
        @(posedge clk);
        lim_zero <= 1'b0;
      end
      issue(in);
      wait_done(in.id, seen_before);
      repeat (2) @(posedge clk);
      if (compare(want, current) != 0) begin
        errors++;
      end
      if (in.op inside {PERM_CPOP, PERM_FIRST, PERM_MV_X_S, PERM_FMV_F_S}) begin
        if (values.size() != 1 || values[0] !== value) begin
          $display("ERROR: %s value want %h seen %p", in.op.name(), value, values);
          errors++;
        end
      end else if (values.size() != 0) begin
        $display("ERROR: %s sent a value", in.op.name());
        errors++;
      end
      if (errors > 10) break;
    end
  endtask

  // Lane compare beats into the mask assembly
  task automatic run_masks();
    image_t want;
    int id;
    int vd;
    int steps;
    int per_row;
    vsew_e sew;
    logic [ROW_BYTES-1:0] bits;
    logic [ROW_BYTES-1:0] active;
    int seen_before;
    bit use_cvt;
    int gap;
    lim_climb = 0;
    for (int n = 0; n < NUM_MASK_RUNS; n++) begin
      stall_pct   = $urandom_range(0, 2) * 25;
      max_latency = $urandom_range(1, 4);
      fill_vrf();
      want = vrf;
      id = $urandom_range(0, NUM_IDS - 1);
      vd = $urandom_range(0, 31);
      sew = vsew_e'($urandom_range(0, 3));
      steps = 2 << $urandom_range(0, 3);
      per_row = ROW_BYTES >> sew;
      use_cvt = $urandom_range(0, 1);
      alloc_valid <= 1'b1;
      alloc_id <= ID_W'(id);
      alloc_base <= ROW_IDX_W'(vd * 2);
      @(posedge clk);
      alloc_valid <= 1'b0;
      seen_before = done_seen[id];
      for (int s = 0; s < steps; s++) begin
        bits   = ROW_BYTES'({$urandom, $urandom});
        active = ROW_BYTES'({$urandom, $urandom});
        for (int k = 0; k < per_row; k++) begin
          if (active[k]) set_bit(want, vd, s * per_row + k, bits[k]);
        end
        if (use_cvt) begin
          cvt_mask.valid <= 1'b1;
          cvt_mask.id <= ID_W'(id);
          cvt_mask.last <= (s == steps - 1);
          cvt_mask.step <= STEP_W'(s);
          cvt_mask.sew <= sew;
          cvt_mask.bits <= bits;
          cvt_mask.active <= active;
        end else begin
          ialu_mask.valid <= 1'b1;
          ialu_mask.id <= ID_W'(id);
          ialu_mask.last <= (s == steps - 1);
          ialu_mask.step <= STEP_W'(s);
          ialu_mask.sew <= sew;
          ialu_mask.bits <= bits;
          ialu_mask.active <= active;
        end
        @(posedge clk);
        gap = $urandom_range(0, 1);
        if (gap != 0 || s == steps - 1) begin
          ialu_mask.valid <= 1'b0;
          cvt_mask.valid  <= 1'b0;
        end
        repeat (gap) @(posedge clk);
      end
      wait_done(id, seen_before);
      repeat (2) @(posedge clk);
      if (compare(
              want, $sformatf("mask assembly sew %0d steps %0d vd %0d", sew, steps, vd)
          ) != 0) begin
        errors++;
      end
      if (errors > 10) break;
    end
  endtask

  // Lane compare streams. Each lane unit is modelled as an in-order pipeline of
  // fixed latency whose sequencer sends a step that hands a row over only with a
  // credit (the last step, and step 8 at SEW 8). Both units send back to back
  // while the write port is shut for long stretches, as a stream of LSU writes
  // would do, so the job queues fill and the credits run out.
  typedef struct {
    int                   due;
    logic [ID_W-1:0]      id;
    logic                 last;
    logic [STEP_W-1:0]    step;
    vsew_e                sew;
    logic [ROW_BYTES-1:0] bits;
    logic [ROW_BYTES-1:0] active;
  } beat_t;

  typedef struct {
    int    id;
    int    vd;
    vsew_e sew;
    int    steps;
  } stream_instr_t;

  beat_t ialu_line[$];
  beat_t cvt_line[$];
  int lane_credits[2];
  int lane_latency;
  bit stream_on = 1'b0;
  int credit_stalls;
  int queue_full_cycles;

  // The earlier tests send their beats without credits, so the count only
  // starts with the streams, from an idle unit
  always @(posedge clk) begin
    if (!rst_n || !stream_on) begin
      lane_credits[0] = int'(ev_perm_pkg::MASK_CREDITS);
      lane_credits[1] = int'(ev_perm_pkg::MASK_CREDITS);
    end else begin
      if (ialu_credit) lane_credits[0]++;
      if (cvt_credit) lane_credits[1]++;
      if (lane_credits[0] > int'(ev_perm_pkg::MASK_CREDITS) ||
          lane_credits[1] > int'(ev_perm_pkg::MASK_CREDITS)) begin
        $display("ERROR: more credits returned than taken");
        port_errors <= port_errors + 1;
      end
      if (dut.u_mwr.jq_count[0] == ev_perm_pkg::MJOB_DEPTH ||
          dut.u_mwr.jq_count[1] == ev_perm_pkg::MJOB_DEPTH)
        queue_full_cycles <= queue_full_cycles + 1;
    end
  end

  always @(posedge clk) begin
    if (stream_on) begin
      if (ialu_line.size() > 0 && ialu_line[0].due <= cycle) begin
        ialu_mask.valid <= 1'b1;
        ialu_mask.id <= ialu_line[0].id;
        ialu_mask.last <= ialu_line[0].last;
        ialu_mask.step <= ialu_line[0].step;
        ialu_mask.sew <= ialu_line[0].sew;
        ialu_mask.bits <= ialu_line[0].bits;
        ialu_mask.active <= ialu_line[0].active;
        void'(ialu_line.pop_front());
      end else begin
        ialu_mask.valid <= 1'b0;
      end
      if (cvt_line.size() > 0 && cvt_line[0].due <= cycle) begin
        cvt_mask.valid <= 1'b1;
        cvt_mask.id <= cvt_line[0].id;
        cvt_mask.last <= cvt_line[0].last;
        cvt_mask.step <= cvt_line[0].step;
        cvt_mask.sew <= cvt_line[0].sew;
        cvt_mask.bits <= cvt_line[0].bits;
        cvt_mask.active <= cvt_line[0].active;
        void'(cvt_line.pop_front());
      end else begin
        cvt_mask.valid <= 1'b0;
      end
    end
  end

  task automatic stream_source(int src, stream_instr_t list[$], ref image_t want);
    beat_t beat;
    bit hands_row;
    foreach (list[n]) begin
      for (int s = 0; s < list[n].steps; s++) begin
        @(posedge clk);
        beat.id = ID_W'(list[n].id);
        beat.last = (s == list[n].steps - 1);
        beat.step = STEP_W'(s);
        beat.sew = list[n].sew;
        beat.bits = ROW_BYTES'({$urandom, $urandom});
        beat.active = ROW_BYTES'({$urandom, $urandom});
        hands_row = beat.last || (list[n].sew == SEW_8 && s == 8);
        if (hands_row && lane_credits[src] == 0) begin
          credit_stalls++;
          while (lane_credits[src] == 0) @(posedge clk);
        end
        if (hands_row) lane_credits[src]--;
        for (int k = 0; k < (ROW_BYTES >> list[n].sew); k++) begin
          if (beat.active[k])
            set_bit(want, list[n].vd, s * (ROW_BYTES >> list[n].sew) + k, beat.bits[k]);
        end
        beat.due = cycle + lane_latency;
        if (src == 0) ialu_line.push_back(beat);
        else cvt_line.push_back(beat);
        repeat ($urandom_range(0, 3) == 0) @(posedge clk);
      end
    end
  endtask

  task automatic run_mask_streams();
    image_t want;
    int ids[$];
    int regs[$];
    int seen_before[NUM_IDS];
    stream_instr_t list[2][$];
    stream_instr_t one;
    int start_cycle;
    bit finished;
    lim_climb = 0;
    credit_stalls = 0;
    queue_full_cycles = 0;
    for (int n = 0; n < NUM_STREAM_RUNS; n++) begin
      stall_pct = $urandom_range(0, 2) * 25;
      max_latency = $urandom_range(1, 4);
      lane_latency = $urandom_range(2, 12);
      while (busy) @(posedge clk);
      fill_vrf();
      want = vrf;
      ids.delete();
      regs.delete();
      for (int i = 0; i < NUM_IDS; i++) ids.push_back(i);
      for (int r = 0; r < NUM_VREGS; r++) regs.push_back(r);
      ids.shuffle();
      regs.shuffle();
      list[0].delete();
      list[1].delete();
      for (int i = 0; i < NUM_IDS; i++) begin
        one.id = ids[i];
        one.vd = regs[i];
        one.sew = vsew_e'($urandom_range(0, 3));
        one.steps = 1 << $urandom_range(0, 4);
        list[$urandom_range(0, 1)].push_back(one);
        seen_before[ids[i]] = done_seen[ids[i]];
        alloc_valid <= 1'b1;
        alloc_id <= ID_W'(one.id);
        alloc_base <= ROW_IDX_W'(one.vd * 2);
        @(posedge clk);
      end
      alloc_valid <= 1'b0;
      stream_on = 1'b1;
      @(posedge clk);
      finished = 1'b0;
      fork
        begin
          fork
            stream_source(0, list[0], want);
            stream_source(1, list[1], want);
          join
          finished = 1'b1;
        end
        begin
          while (!finished) begin
            starve = 1'b1;
            repeat ($urandom_range(50, 400)) @(posedge clk);
            starve = 1'b0;
            repeat ($urandom_range(5, 60)) @(posedge clk);
          end
        end
      join
      start_cycle = cycle;
      for (int i = 0; i < NUM_IDS; i++) begin
        while (done_seen[i] == seen_before[i]) begin
          @(posedge clk);
          if (cycle - start_cycle > STREAM_WATCHDOG) begin
            $display("ERROR: watchdog, mask stream id %0d never done", i);
            $finish;
          end
        end
        if (done_seen[i] != seen_before[i] + 1) begin
          $display("ERROR: mask stream id %0d done %0d times", i, done_seen[i] - seen_before[i]);
          errors++;
        end
      end
      stream_on = 1'b0;
      ialu_mask.valid <= 1'b0;
      cvt_mask.valid  <= 1'b0;
      repeat (2) @(posedge clk);
      if (compare(want, $sformatf("mask stream run %0d", n)) != 0) errors++;
      if (errors > 10) break;
    end
    $display("mask streams: %0d credit stalls, %0d cycles with a full job queue", credit_stalls,
             queue_full_cycles);
    if (credit_stalls == 0 || queue_full_cycles == 0) begin
      $display("ERROR: the mask streams never ran out of credits");
      errors++;
    end
  endtask

  // Engine rows that end beside a mask job. A slide at a small vl has tail rows without
  // enabled bytes, which leave without the write port, so its last row can go in the cycle the
  // mask writer writes the last row of a lane mask job. The report of that job then holds the
  // engine's progress report back into its drain. The ports never stall here, so the timing
  // is fixed, and the mask beats start a swept number of cycles after the slide is issued.
  // The cycles spent draining with a report held are counted through the hierarchy.
  int drain_held_cycles;

  always @(posedge clk) begin
    if (rst_n && dut.u_eng.state_q == 4'd10 && dut.u_eng.wr_pend_q)
      drain_held_cycles <= drain_held_cycles + 1;
  end

  task automatic run_report_collisions();
    image_t want;
    perm_instr_t in;
    logic [63:0] value;
    logic [ROW_BYTES-1:0] bits;
    logic [ROW_BYTES-1:0] active;
    int mask_id;
    int seen_slide;
    int seen_mask;
    int delay;
    int steps;
    lim_climb = 0;
    drain_held_cycles = 0;
    for (int n = 0; n < NUM_REPORT_RUNS; n++) begin
      stall_pct   = 0;
      max_latency = 1;
      fill_vrf();
      want = vrf;

      in = '0;
      in.id = ID_W'(n % NUM_IDS);
      in.op = $urandom_range(0, 1) ? PERM_SLIDEDOWN : PERM_SLIDEUP;
      in.sew = SEW_64;
      in.vlmul = $urandom_range(0, 1) ? LMUL_2 : LMUL_1;
      in.vm = 1'b1;
      in.vd = 5'd2;
      in.vs2 = 5'd4;
      in.vl = VL_W'($urandom_range(1, 4));
      in.scalar = 64'($urandom_range(0, 3));
      model(in, want, value);
      mask_id = (n + 1) % NUM_IDS;
      seen_slide = done_seen[in.id];
      seen_mask = done_seen[mask_id];
      current = $sformatf("report collision run %0d, %s vl %0d lmul %0d", n, in.op.name(), in.vl,
                          in.vlmul);

      alloc_valid <= 1'b1;
      alloc_id <= ID_W'(mask_id);
      alloc_base <= ROW_IDX_W'(16);
      @(posedge clk);
      alloc_valid <= 1'b0;
      delay = n % 24;
      steps = 2 << $urandom_range(0, 2);
      fork
        issue(in);
        begin
          repeat (delay) @(posedge clk);
          for (int s = 0; s < steps; s++) begin
            bits   = ROW_BYTES'({$urandom, $urandom});
            active = ROW_BYTES'({$urandom, $urandom});
            for (int k = 0; k < ROW_BYTES; k++) begin
              if (active[k]) set_bit(want, 8, s * ROW_BYTES + k, bits[k]);
            end
            ialu_mask.valid <= 1'b1;
            ialu_mask.id <= ID_W'(mask_id);
            ialu_mask.last <= (s == steps - 1);
            ialu_mask.step <= STEP_W'(s);
            ialu_mask.sew <= SEW_8;
            ialu_mask.bits <= bits;
            ialu_mask.active <= active;
            @(posedge clk);
          end
          ialu_mask.valid <= 1'b0;
        end
      join
      wait_done(in.id, seen_slide);
      wait_done(mask_id, seen_mask);
      repeat (2) @(posedge clk);
      if (compare(want, current) != 0) errors++;
      if (errors > 10) break;
    end
    $display("report collisions: %0d drain cycles with the progress report held",
             drain_held_cycles);
    if (drain_held_cycles == 0) begin
      $display("ERROR: no slide drained behind a mask job report");
      errors++;
    end
  endtask

  // Scalar answers beside a mask job. vmv.x.s, vfmv.f.s, vcpop.m and vfirst.m send their
  // value and done in one cycle, which waits while the mask writer reports. Both read through
  // the one read port and answer a fixed number of cycles after their read, so with open ports
  // the report never falls on the value's cycle. We shut the write port for 0 to 31 cycles from
  // the first mask beat, which moves the mask job's write and report across that cycle. Each
  // group of 32 runs keeps its operation and beat count, so that it sweeps the cycle once. The
  // cycles with a value held are counted through the hierarchy.
  localparam logic [3:0] ENG_SEND = 4'd9;
  int send_held_cycles;

  always @(posedge clk) begin
    if (rst_n && dut.u_eng.state_q == ENG_SEND && !dut.u_eng.report_grant_i)
      send_held_cycles <= send_held_cycles + 1;
  end

  task automatic run_value_collisions();
    image_t want;
    perm_instr_t in;
    logic [63:0] value;
    logic [ROW_BYTES-1:0] bits;
    logic [ROW_BYTES-1:0] active;
    perm_op_e ops[] = '{PERM_MV_X_S, PERM_FMV_F_S, PERM_CPOP, PERM_FIRST};
    int mask_id;
    int seen_value;
    int seen_mask;
    int shut;
    int steps;
    lim_climb = 0;
    send_held_cycles = 0;
    for (int n = 0; n < NUM_VALUE_RUNS; n++) begin
      stall_pct   = 0;
      max_latency = 1;
      fill_vrf();
      want = vrf;

      in = '0;
      in.id = ID_W'(n % NUM_IDS);
      in.op = ops[(n/32)%ops.size()];
      in.sew = vsew_e'($urandom_range((in.op == PERM_FMV_F_S) ? 1 : 0, 3));
      in.vlmul = LMUL_1;
      in.vm = 1'b1;
      in.vs2 = 5'd4;
      in.vl = VL_W'($urandom_range(1, vlmax_of(in.sew, in.vlmul)));
      model(in, want, value);
      values.delete();
      mask_id = (n + 1) % NUM_IDS;
      seen_value = done_seen[in.id];
      seen_mask = done_seen[mask_id];
      shut = n % 32;
      current = $sformatf(
          "value collision run %0d, %s sew %0d vl %0d, write port shut %0d",
          n,
          in.op.name(),
          in.sew,
          in.vl,
          shut
      );

      alloc_valid <= 1'b1;
      alloc_id <= ID_W'(mask_id);
      alloc_base <= ROW_IDX_W'(16);
      @(posedge clk);
      alloc_valid <= 1'b0;
      steps = 2 << ((n / 32) % 3);
      fork
        begin
          starve = 1'b1;
          repeat (shut) @(posedge clk);
          starve = 1'b0;
        end
        begin
          repeat (steps + 2) @(posedge clk);
          issue(in);
        end
        begin
          for (int s = 0; s < steps; s++) begin
            bits   = ROW_BYTES'({$urandom, $urandom});
            active = ROW_BYTES'({$urandom, $urandom});
            for (int k = 0; k < ROW_BYTES; k++) begin
              if (active[k]) set_bit(want, 8, s * ROW_BYTES + k, bits[k]);
            end
            ialu_mask.valid <= 1'b1;
            ialu_mask.id <= ID_W'(mask_id);
            ialu_mask.last <= (s == steps - 1);
            ialu_mask.step <= STEP_W'(s);
            ialu_mask.sew <= SEW_8;
            ialu_mask.bits <= bits;
            ialu_mask.active <= active;
            @(posedge clk);
          end
          ialu_mask.valid <= 1'b0;
        end
      join
      wait_done(in.id, seen_value);
      wait_done(mask_id, seen_mask);
      repeat (2) @(posedge clk);
      if (compare(want, current) != 0) errors++;
      if (values.size() != 1 || values[0] !== value) begin
        $display("ERROR: %s value want %h seen %p", current, value, values);
        errors++;
      end
      if (errors > 10) break;
    end
    $display("value collisions: %0d cycles with a value held", send_held_cycles);
    if (send_held_cycles == 0) begin
      $display("ERROR: no value waited behind a mask job report");
      errors++;
    end
  endtask

  // Gather rate: back-to-back vrgather.vv, SEW 64, LMUL 8, indices inside
  // their own row, no stalls and a read latency of one cycle
  task automatic run_rate();
    perm_instr_t in;
    int start_cycle;
    int cycles;
    int seen_before;
    real rate;
    stall_pct   = 0;
    max_latency = 1;
    lim_climb   = 0;
    fill_vrf();
    for (int r = 16; r < 32; r++) begin
      for (int k = 0; k < 4; k++) vrf[r][64*k+:64] = 64'((r - 16) * 4 + $urandom_range(0, 3));
    end
    start_cycle = cycle;
    for (int n = 0; n < RATE_GATHERS; n++) begin
      in = '0;
      in.id = ID_W'(n);
      in.op = PERM_RGATHER;
      in.sew = SEW_64;
      in.vlmul = LMUL_8;
      in.vm = 1'b1;
      in.vd = 5'd0 + 5'd24 * REG_IDX_W'(n % 2);
      in.vs1 = 5'd8;
      in.vs2 = 5'd16;
      in.vl = VL_W'(64);
      seen_before = done_seen[in.id];
      if ($test$plusargs("trace")) $display("%0d issue %s", cycle, current);
      issue(in, n != RATE_GATHERS - 1);
    end
    wait_done(RATE_GATHERS - 1, 0);
    cycles = cycle - start_cycle;
    rate   = real'(RATE_GATHERS * 64) / real'(cycles);
    $display("gather rate: %0d elements in %0d cycles, %0.2f elements per cycle",
             RATE_GATHERS * 64, cycles, rate);
    if (rate < 0.75) begin
      $display("ERROR: gather rate below 0.75 elements per cycle");
      errors++;
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    lim_climb = 0;
    stall_pct = 0;
    max_latency = 1;
    for (int i = 0; i < NUM_IDS; i++) done_seen[i] = 0;
    reset_dut();
    run_random();
    $display("random done, %0d errors", errors);
    run_masks();
    $display("masks done, %0d errors", errors);
    run_mask_streams();
    $display("mask streams done, %0d errors", errors);
    run_report_collisions();
    $display("report collisions done, %0d errors", errors);
    run_value_collisions();
    $display("value collisions done, %0d errors", errors);
    for (int i = 0; i < NUM_IDS; i++) done_seen[i] = 0;
    run_rate();
    errors += port_errors;
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
