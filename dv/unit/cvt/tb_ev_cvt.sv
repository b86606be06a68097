// ev_cvt unit testbench: SoftFloat word vectors with random active masks
module tb_ev_cvt;
  import ev_pkg::*;

  localparam longint LATENCY = 3;
  localparam int SHOW_FAILS = 10;
  localparam int MAX_BUBBLE_PERCENT = 10;

  typedef logic [31:0] tag_t;

  typedef struct {
    string                    name;
    cvt_op_e                  op;
    vsew_e                    sew;
    logic                     widen;
    logic                     narrow;
    logic [2:0]               rm;
    logic [63:0]              vs1;
    logic [127:0]             vs2;
    logic [7:0]               v0;
    logic [7:0]               active;
    logic [63:0]              result;
    logic [7:0]               mask;
    logic [7:0][FFLAGS_W-1:0] flags;
    longint                   issue_cycle;
    int                       line;
  } vector_t;

  logic clk;
  logic rst_n;
  logic in_valid;
  cvt_op_e in_op;
  vsew_e in_sew;
  logic in_widen;
  logic in_vs2_wide;
  logic in_narrow;
  logic [2:0] in_rm;
  logic [63:0] in_vs1;
  logic [127:0] in_vs2;
  logic [63:0] in_vd;
  logic [7:0] in_active;
  logic [7:0] in_v0;
  tag_t in_tag;
  logic out_valid;
  logic [63:0] out_result;
  logic [7:0] out_mask;
  logic [FFLAGS_W-1:0] out_fflags;
  tag_t out_tag;

  ev_cvt #(
      .tag_t(tag_t)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .in_valid_i   (in_valid),
      .in_op_i      (in_op),
      .in_sew_i     (in_sew),
      .in_widen_i   (in_widen),
      .in_vs2_wide_i(in_vs2_wide),
      .in_narrow_i  (in_narrow),
      .in_rm_i      (in_rm),
      .in_vs1_i     (in_vs1),
      .in_vs2_i     (in_vs2),
      .in_vd_i      (in_vd),
      .in_active_i  (in_active),
      .in_v0_i      (in_v0),
      .in_tag_i     (in_tag),
      .out_valid_o  (out_valid),
      .out_result_o (out_result),
      .out_mask_o   (out_mask),
      .out_fflags_o (out_fflags),
      .out_tag_o    (out_tag)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int passed[string];
  int failed[string];
  int shown;
  longint cycle = 0;
  vector_t driven[int];
  vector_t pending[$];
  int protocol_errors;
  int reset_cycles;
  int dropped;
  int file;

  always_ff @(posedge clk) cycle <= cycle + 1;

  function automatic bit is_compare(cvt_op_e op);
    return op inside {CVT_MFEQ, CVT_MFNE, CVT_MFLT, CVT_MFLE, CVT_MFGT, CVT_MFGE};
  endfunction

  function automatic int dest_width(vector_t v);
    int sew_bits = 8 << v.sew;
    return v.widen ? 2 * sew_bits : sew_bits;
  endfunction

  // Every active slot of the destination, and the flags ORed over them
  function automatic void compare(vector_t v, logic [63:0] seen, logic [7:0] seen_mask,
                                  logic [FFLAGS_W-1:0] seen_flags);
    int w = dest_width(v);
    int slots = 64 / w;
    logic [63:0] slot_mask = (w == 64) ? '1 : (64'd1 << w) - 1;
    logic [FFLAGS_W-1:0] expected_flags = '0;
    bit ok = 1;
    int checked = 0;
    for (int k = 0; k < slots; k++) begin
      if (!v.active[k]) continue;
      checked++;
      expected_flags |= v.flags[k];
      if (is_compare(v.op)) begin
        if (seen_mask[k] !== v.mask[k]) ok = 0;
      end else if (((seen >> (k * w)) & slot_mask) !== ((v.result >> (k * w)) & slot_mask)) begin
        ok = 0;
      end
    end
    if (seen_flags !== expected_flags) ok = 0;
    if (ok) begin
      passed[v.name] += checked;
    end else begin
      failed[v.name]++;
      if (shown < SHOW_FAILS) begin
        shown++;
        $display(
            "MISMATCH %s line %0d rm %0d active %b: vs2 %h vs1 %h v0 %h expected %h mask %b flags %h seen %h mask %b flags %h",
            v.name, v.line, v.rm, v.active, v.vs2, v.vs1, v.v0, v.result, v.mask, expected_flags,
            seen, seen_mask, seen_flags);
      end
    end
  endfunction

  function automatic bit read_vector(int fd, int line, output vector_t v);
    string name;
    string text;
    int op;
    int sew;
    int widen;
    int narrow;
    int rm;
    int fields;
    int flags[8];
    do begin
      if ($fgets(text, fd) == 0) return 0;
    end while (text.len() == 0 || text[0] == "#" || text[0] == "\n");
    fields = $sscanf(
        text,
        "%s %d %d %d %d %d %h %h %h %h %h %h %h %h %h %h %h %h %h",
        name,
        op,
        sew,
        widen,
        narrow,
        rm,
        v.vs1,
        v.vs2,
        v.v0,
        v.result,
        v.mask,
        flags[0],
        flags[1],
        flags[2],
        flags[3],
        flags[4],
        flags[5],
        flags[6],
        flags[7]
    );
    if (fields != 19) $fatal(1, "unparsed vector line %0d (%0d fields)", line, fields);
    v.name = name;
    v.op = cvt_op_e'(op);
    v.sew = vsew_e'(sew);
    v.widen = 1'(widen);
    v.narrow = 1'(narrow);
    v.rm = 3'(rm);
    for (int k = 0; k < 8; k++) v.flags[k] = FFLAGS_W'(flags[k]);
    v.line = line;
    return 1;
  endfunction

  task automatic drive_idle();
    in_valid <= 1'b0;
    in_op <= cvt_op_e'($urandom_range(21, 0));
    in_sew <= vsew_e'($urandom_range(3, 0));
    in_widen <= 1'($urandom);
    in_vs2_wide <= 1'($urandom);
    in_narrow <= 1'($urandom);
    in_rm <= 3'($urandom_range(4, 0));
    in_vs1 <= {$urandom, $urandom};
    in_vs2 <= {$urandom, $urandom, $urandom, $urandom};
    in_vd <= {$urandom, $urandom};
    in_active <= 8'($urandom);
    in_v0 <= 8'($urandom);
    in_tag <= '1;
  endtask

  task automatic drive(vector_t v);
    in_valid <= 1'b1;
    in_op <= v.op;
    in_sew <= v.sew;
    in_widen <= v.widen;
    in_vs2_wide <= 1'b0;
    in_narrow <= v.narrow;
    in_rm <= v.rm;
    in_vs1 <= v.vs1;
    in_vs2 <= v.vs2;
    in_vd <= {$urandom, $urandom};
    in_active <= v.active;
    in_v0 <= v.v0;
    in_tag <= tag_t'(v.line);
  endtask

  // Results come exactly LATENCY cycles after issue, in order, with their tag; a
  // reset drops what is in flight and out_valid is low from its second cycle on
  always @(posedge clk) begin
    vector_t v;
    if (!rst_n) begin
      reset_cycles++;
      dropped += pending.size();
      pending.delete();
      if (reset_cycles >= 2 && out_valid !== 1'b0) begin
        protocol_errors++;
        $display("PROTOCOL out_valid high in reset at cycle %0d", cycle);
      end
    end else begin
      reset_cycles = 0;
    end
    if (rst_n && in_valid) begin
      v = driven[int'(in_tag)];
      driven.delete(int'(in_tag));
      v.issue_cycle = cycle;
      pending.push_back(v);
    end
    if (rst_n && out_valid) begin
      if (pending.size() == 0) begin
        protocol_errors++;
        if (protocol_errors <= SHOW_FAILS)
          $display("PROTOCOL out_valid with nothing issued at cycle %0d", cycle);
      end else begin
        v = pending.pop_front();
        if (cycle - v.issue_cycle != LATENCY || out_tag !== tag_t'(v.line)) begin
          protocol_errors++;
          if (protocol_errors <= SHOW_FAILS) begin
            $display("PROTOCOL line %0d: latency %0d tag %h", v.line, cycle - v.issue_cycle,
                     out_tag);
          end
        end
        compare(v, out_result, out_mask, out_fflags);
      end
    end
    if (rst_n && pending.size() != 0 && cycle - pending[0].issue_cycle > LATENCY) begin
      protocol_errors++;
      if (protocol_errors <= SHOW_FAILS) $display("PROTOCOL line %0d: no result", pending[0].line);
      void'(pending.pop_front());
    end
  end

  initial begin
    string path;
    vector_t v;
    int line;
    int errors;
    int total;
    int bubble_percent;
    int reset_every;
    bit all_active;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors=FILE given");
    if (!$value$plusargs("bubbles=%d", bubble_percent)) bubble_percent = 5;
    if (!$value$plusargs("reset_every=%d", reset_every)) reset_every = 0;
    all_active = $test$plusargs("all_active");
    if (bubble_percent > MAX_BUBBLE_PERCENT) bubble_percent = MAX_BUBBLE_PERCENT;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);

    rst_n = 1'b0;
    drive_idle();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    line = 0;
    while (1) begin
      @(posedge clk);
      // A reset in mid-traffic, with an operation in the first cycle after it
      if (reset_every != 0 && line != 0 && line % reset_every == 0 && rst_n) begin
        rst_n <= 1'b0;
        drive_idle();
        repeat ($urandom_range(3, 1)) @(posedge clk);
        rst_n <= 1'b1;
      end else if ($urandom_range(99, 0) < bubble_percent) begin
        drive_idle();
        continue;
      end
      line++;
      if (!read_vector(file, line, v)) begin
        line--;
        break;
      end
      v.active = (all_active || $urandom_range(1, 0) == 0) ? 8'hFF : 8'($urandom);
      drive(v);
      driven[v.line] = v;
    end
    drive_idle();
    $fclose(file);
    repeat (LATENCY + 3) @(posedge clk);

    if (line == 0) $fatal(1, "no vectors in %s", path);
    errors = protocol_errors;
    total  = 0;
    foreach (failed[key]) begin
      $display("%s: %0d words failed", key, failed[key]);
      errors += failed[key];
    end
    foreach (passed[key]) total += passed[key];
    if (dropped != 0) $display("ev_cvt: %0d words in flight at a reset were not checked", dropped);
    $display("ev_cvt: %0d elements in %0d words passed, %0d words failed, %0d protocol errors",
             total, line - dropped, errors - protocol_errors, protocol_errors);
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $finish;
  end

endmodule
