// ev_fdiv unit testbench: word vectors from gen_vectors.py or Spike's estimate
// file, with random input gaps, output backpressure and a reset in mid-traffic
module tb_ev_fdiv;
  import ev_pkg::*;

  localparam int WATCHDOG = 200;

  typedef logic [31:0] tag_t;

  typedef struct {
    fdiv_op_e    op;
    vsew_e       sew;
    logic [2:0]  rm;
    logic [63:0] vs1;
    logic [63:0] vs2;
    logic [7:0]  active;
    logic [63:0] result;
    logic [4:0]  flags;
    string       name;
    int          line;
    longint      issued;
  } vector_t;

  logic clk = 1'b0;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  fdiv_op_e in_op;
  vsew_e in_sew;
  logic [2:0] in_rm;
  logic [63:0] in_vs1;
  logic [63:0] in_vs2;
  logic [7:0] in_active;
  tag_t in_tag;
  logic out_valid;
  logic out_ready;
  logic [63:0] out_result;
  logic [FFLAGS_W-1:0] out_fflags;
  tag_t out_tag;

  ev_fdiv #(
      .tag_t(tag_t)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .in_valid_i  (in_valid),
      .in_ready_o  (in_ready),
      .in_op_i     (in_op),
      .in_sew_i    (in_sew),
      .in_rm_i     (in_rm),
      .in_vs1_i    (in_vs1),
      .in_vs2_i    (in_vs2),
      .in_active_i (in_active),
      .in_tag_i    (in_tag),
      .out_valid_o (out_valid),
      .out_soon_o  (),
      .out_ready_i (out_ready),
      .out_result_o(out_result),
      .out_fflags_o(out_fflags),
      .out_tag_o   (out_tag)
  );

  always #5 clk = ~clk;

  vector_t pending[$];
  int passed;
  longint elements;
  int failed;
  int dropped;
  int idle_cycles;
  int ready_percent;
  int gap_percent;
  int show_fails;
  longint cycle;
  bit latency_taken;
  // Fewest and most cycles from the input to the output handshake, per op and SEW
  longint latency_min[string];
  longint latency_max[string];

  function automatic logic [7:0] slots_of(vsew_e sew);
    return 8'hff >> (8 - (8 >> sew));
  endfunction

  function automatic logic [63:0] active_bits(vsew_e sew, logic [7:0] active);
    logic [63:0] mask = '0;
    int width = 8 << sew;
    for (int k = 0; k < 64 / width; k++) begin
      if (active[k]) mask |= ((width == 64) ? '1 : ((64'd1 << width) - 1)) << (k * width);
    end
    return mask;
  endfunction

  // Early out: a divide word whose every active slot has a NaN, infinite or zero
  // operand must finish in the early-out latency of the specification
  localparam int unsigned EARLY_LATENCY = 5;

  function automatic bit fp_special(logic [63:0] word, vsew_e sew, int k);
    int width = 8 << sew;
    int exp_w = (sew == SEW_16) ? 5 : (sew == SEW_32) ? 8 : 11;
    logic [63:0] elem = (word >> (k * width)) & ((width == 64) ? '1 : ((64'd1 << width) - 1));
    logic [63:0] exp_mask = ((64'd1 << exp_w) - 1) << (width - 1 - exp_w);
    logic [63:0] body = elem & ~(64'd1 << (width - 1));
    return ((elem & exp_mask) == exp_mask) || (body == '0);
  endfunction

  function automatic bit all_special(vector_t v);
    bit any = 0;
    if (!(v.op inside {FDIV_DIV, FDIV_RDIV}) || v.sew == SEW_8) return 0;
    for (int k = 0; k < (8 >> v.sew); k++) begin
      if (!v.active[k]) continue;
      any = 1;
      if (!fp_special(v.vs1, v.sew, k) && !fp_special(v.vs2, v.sew, k)) return 0;
    end
    return any;
  endfunction

  // Backpressure and checker; the testbench drives and samples on the falling edge
  always @(negedge clk) begin
    out_ready = $urandom_range(99, 0) < ready_percent;
    #1;
    // latency up to the first cycle the result can be taken
    if (rst_n && out_valid && !latency_taken && pending.size() != 0) begin
      string  key;
      longint took;
      key  = $sformatf("%s sew %0d", pending[0].op.name(), 8 << pending[0].sew);
      took = cycle - pending[0].issued;
      if (!latency_min.exists(key) || took < latency_min[key]) latency_min[key] = took;
      if (!latency_max.exists(key) || took > latency_max[key]) latency_max[key] = took;
      latency_taken = 1;
      if (all_special(pending[0]) && took > EARLY_LATENCY) begin
        failed++;
        $display("MISMATCH line %0d %s: special operands took %0d cycles, early out is %0d",
                 pending[0].line, pending[0].name, took, EARLY_LATENCY);
      end
    end
    if (rst_n && out_valid && out_ready) latency_taken = 0;
    if (rst_n && out_valid && out_ready) begin
      vector_t v;
      logic [63:0] mask;
      if (pending.size() == 0) begin
        failed++;
        $display("MISMATCH result with no word in flight, tag %0d", out_tag);
      end else begin
        v = pending.pop_front();
        mask = active_bits(v.sew, v.active);
        if (out_tag != tag_t'(v.line) || ((out_result ^ v.result) & mask) != '0
            || out_fflags != v.flags) begin
          failed++;
          if (failed <= show_fails) begin
            $display(
                "MISMATCH line %0d %s rm %0d vs1 %016x vs2 %016x active %02x: expected %016x flags %02x, seen %016x flags %02x tag %0d",
                v.line, v.name, v.rm, v.vs1, v.vs2, v.active, v.result & mask, v.flags,
                out_result & mask, out_fflags, out_tag);
          end
        end else begin
          passed++;
          elements += $countones(v.active & slots_of(v.sew));
        end
      end
    end
  end

  always @(posedge clk)
    if ($test$plusargs("trace"))
      $display(
          "%0t st=%0d rdy=%b iv=%b tag=%0d ov=%b or=%b otag=%0d",
          $time,
          dut.state_q,
          in_ready,
          in_valid,
          in_tag,
          out_valid,
          out_ready,
          out_tag
      );

  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog
  always @(negedge clk) begin
    if (!rst_n || out_valid || pending.size() == 0) begin
      idle_cycles <= 0;
    end else begin
      idle_cycles <= idle_cycles + 1;
      if (idle_cycles > WATCHDOG) begin
        $display("ERROR: no result within %0d cycles, line %0d", WATCHDOG, pending[0].line);
        $display("%0d passed, %0d failed (watchdog)", passed, failed + 1);
        $finish;
      end
    end
  end

  // The reset rule: nothing is accepted while in reset
  always @(negedge clk) begin
    if (!rst_n && in_ready) begin
      failed++;
      $display("MISMATCH in_ready asserted during reset");
    end
  end

  // Next vector line; blank lines and lines starting with # are skipped
  function automatic bit read_vector(int file, inout int line, output vector_t v);
    string text;
    int op;
    int sew;
    int code;
    string name;
    forever begin
      if ($fgets(text, file) == 0) return 0;
      line++;
      if (text.len() > 1 && text[0] != "#") break;
    end
    code = $sscanf(
        text,
        "%d %d %d %h %h %h %h %h %s",
        op,
        sew,
        v.rm,
        v.vs1,
        v.vs2,
        v.active,
        v.result,
        v.flags,
        name
    );
    if (code != 9) $fatal(1, "line %0d: unparsed vector line: %s", line, text);
    v.op   = fdiv_op_e'(op);
    v.sew  = vsew_e'(sew);
    v.name = name;
    v.line = line;
    return 1;
  endfunction

  task automatic drive_idle();
    in_valid  = 1'b0;
    in_op     = fdiv_op_e'($urandom_range(8, 0));
    in_vs1    = {$urandom, $urandom};
    in_vs2    = {$urandom, $urandom};
    in_active = 8'($urandom);
  endtask

  initial begin
    string path;
    int file;
    int line;
    int reset_at;
    bit after_reset;
    vector_t v;

    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "+vectors=<file> missing");
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 20;
    if (!$value$plusargs("show=%d", show_fails)) show_fails = 10;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);

    rst_n = 1'b0;
    out_ready = 1'b0;
    drive_idle();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    line = 0;
    after_reset = 1;
    while (read_vector(
        file, line, v
    )) begin
      // the first offer comes in the first cycle after reset; an offer held
      // through a reset in mid-traffic stays up in its first cycle too
      while ($urandom_range(
          99, 0
      ) < gap_percent && !after_reset) begin
        drive_idle();
        @(negedge clk);
      end
      after_reset = 0;
      in_valid    = 1'b1;
      in_op       = v.op;
      in_sew      = v.sew;
      in_rm       = v.rm;
      in_vs1      = v.vs1;
      in_vs2      = v.vs2;
      in_active   = v.active;
      in_tag      = tag_t'(line);
      // let in_ready settle before sampling it
      #1;
      while (!(in_ready && rst_n)) begin
        @(negedge clk);
        if (line == reset_at && rst_n && $urandom_range(3, 0) == 0) begin
          // reset in mid-traffic: the word in flight is lost, the offer stays
          rst_n = 1'b0;
          repeat (3) @(negedge clk);
          dropped += pending.size();
          pending.delete();
          rst_n = 1'b1;
          reset_at = -1;
        end
        #1;
      end
      v.issued = cycle;
      pending.push_back(v);
      @(negedge clk);
      drive_idle();
    end
    if (line == 0) $fatal(1, "no vectors in %s", path);
    while (pending.size() != 0) @(negedge clk);
    repeat (4) @(negedge clk);
    foreach (latency_min[key]) begin
      $display("latency %s: %0d to %0d cycles", key, latency_min[key], latency_max[key]);
    end
    $display("%0d passed, %0d failed, %0d dropped by the reset (%0d active elements checked)",
             passed, failed, dropped, elements);
    $finish;
  end

endmodule
