// ev_fma unit testbench: SoftFloat word vectors against the unit and the reference model
module tb_ev_fma;
  import ev_pkg::*;
  import ev_fp_ref_pkg::*;

  localparam longint LATENCY = 5;
  localparam int SHOW_FAILS = 8;
  localparam int MAX_BUBBLE_PERCENT = 10;

  typedef logic [31:0] tag_t;

  typedef struct {
    string       name;
    fp_fmt_e     fmt;
    logic [2:0]  rm;
    logic        a_narrow;
    logic        b_narrow;
    logic        c_narrow;
    logic        b_one;
    logic        mul_only;
    logic        neg_prod;
    logic        neg_addend;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] c;
    logic [63:0] result;
    logic [3:0][FFLAGS_W-1:0] flags;
    longint      issue_cycle;
    int          line;
  } vector_t;

  logic clk;
  logic rst_n;
  logic in_valid;
  fp_fmt_e in_fmt;
  logic in_a_narrow;
  logic in_b_narrow;
  logic in_c_narrow;
  logic [LANE_W-1:0] in_a;
  logic [LANE_W-1:0] in_b;
  logic [LANE_W-1:0] in_c;
  logic in_b_one;
  logic in_mul_only;
  logic in_neg_prod;
  logic in_neg_addend;
  logic [2:0] in_rm;
  tag_t in_tag;
  logic out_valid;
  logic [LANE_W-1:0] out_result;
  logic [3:0][FFLAGS_W-1:0] out_fflags;
  tag_t out_tag;

  ev_fma #(
      .tag_t(tag_t)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .in_valid_i     (in_valid),
      .in_fmt_i       (in_fmt),
      .in_a_narrow_i  (in_a_narrow),
      .in_b_narrow_i  (in_b_narrow),
      .in_c_narrow_i  (in_c_narrow),
      .in_a_i         (in_a),
      .in_b_i         (in_b),
      .in_c_i         (in_c),
      .in_b_one_i     (in_b_one),
      .in_mul_only_i  (in_mul_only),
      .in_neg_prod_i  (in_neg_prod),
      .in_neg_addend_i(in_neg_addend),
      .in_rm_i        (in_rm),
      .in_tag_i       (in_tag),
      .out_valid_o    (out_valid),
      .out_result_o   (out_result),
      .out_fflags_o   (out_fflags),
      .out_tag_o      (out_tag)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Pass and fail counts per checked model and per format/op
  int passed[string];
  int failed[string];
  int shown[string];
  longint cycle = 0;
  vector_t driven[$];
  vector_t pending[$];
  int protocol_errors;
  int reset_cycles;
  int reset_at;
  int dropped;
  bit check_rtl;
  bit check_ref;
  int bubble_percent;
  int file;

  always_ff @(posedge clk) cycle <= cycle + 1;

  function automatic int slots_of(fp_fmt_e fmt);
    case (fmt)
      FMT_FP16: return 4;
      FMT_FP32: return 2;
      default:  return 1;
    endcase
  endfunction

  function automatic logic [63:0] slot_bits(logic [63:0] word, fp_fmt_e fmt, int k);
    int w = 64 / slots_of(fmt);
    logic [63:0] mask = (w == 64) ? {64{1'b1}} : ((64'd1 << w) - 1);
    return (word >> (k * w)) & mask;
  endfunction

  // Compare one word slot by slot and count elements
  function automatic void compare(string model, vector_t v, logic [63:0] seen,
                                  logic [3:0][FFLAGS_W-1:0] seen_flags);
    string key = {model, " ", v.name};
    for (int k = 0; k < slots_of(v.fmt); k++) begin
      logic [63:0] expected = slot_bits(v.result, v.fmt, k);
      logic [63:0] got = slot_bits(seen, v.fmt, k);
      if (got === expected && seen_flags[k] === v.flags[k]) begin
        passed[key]++;
      end else begin
        failed[key]++;
        if (shown[key] < SHOW_FAILS) begin
          shown[key]++;
          $display("MISMATCH %s %s slot %0d rm %0d line %0d: a %h b %h c %h expected %h flags %h seen %h flags %h",
                   model, v.name, k, v.rm, v.line, slot_bits(v.a, v.fmt, k),
                   slot_bits(v.b, v.fmt, k), slot_bits(v.c, v.fmt, k), expected, v.flags[k],
                   got, seen_flags[k]);
        end
      end
    end
  endfunction

  function automatic void check_model(vector_t v);
    fp_word_result_t r;
    r = fp_word(v.fmt, v.a, v.b, v.c, v.a_narrow, v.b_narrow, v.c_narrow, v.b_one, v.mul_only,
                v.neg_prod, v.neg_addend, v.rm);
    for (int k = slots_of(v.fmt); k < 4; k++) r.flags[k] = v.flags[k];
    compare("ev_fp_ref_pkg", v, r.bits, r.flags);
  endfunction

  // The same vectors through the single-operation functions of the model
  function automatic void check_ops(vector_t v);
    fp_fmt_e narrow = (v.fmt == FMT_FP64) ? FMT_FP32 : FMT_FP16;
    logic [63:0] bits = '0;
    logic [3:0][FFLAGS_W-1:0] flags = v.flags;
    int w = 64 / slots_of(v.fmt);
    for (int k = 0; k < slots_of(v.fmt); k++) begin
      logic [63:0] a = slot_bits(v.a, v.fmt, k);
      logic [63:0] b = slot_bits(v.b, v.fmt, k);
      logic [63:0] c = slot_bits(v.c, v.fmt, k);
      logic [FFLAGS_W-1:0] slot_flags = '0;
      fp_result_t r;
      if (v.a_narrow) begin
        r = fp_widen(narrow, a);
        a = r.bits;
        slot_flags |= r.flags;
      end
      if (v.b_narrow) begin
        r = fp_widen(narrow, b);
        b = r.bits;
        slot_flags |= r.flags;
      end
      if (v.c_narrow) begin
        r = fp_widen(narrow, c);
        c = r.bits;
        slot_flags |= r.flags;
      end
      if (v.b_one) r = v.neg_addend ? fp_sub(v.fmt, a, c, v.rm) : fp_add(v.fmt, a, c, v.rm);
      else if (v.mul_only) r = fp_mul(v.fmt, a, b, v.rm);
      else r = fp_fma(v.fmt, a, b, c, v.neg_prod, v.neg_addend, v.rm);
      bits |= r.bits << (k * w);
      flags[k] = slot_flags | r.flags;
    end
    compare("ev_fp_ref_ops", v, bits, flags);
  endfunction

  // Read one vector line; returns 0 at the end of the file
  function automatic bit read_vector(int fd, int line, output vector_t v);
    string fmt_name;
    string op_name;
    int code;
    int fields;
    int rm;
    int narrow_a;
    int narrow_b;
    int narrow_c;
    int b_one;
    int mul_only;
    int neg_prod;
    int neg_addend;
    int flags[4];
    string text;
    do begin
      if ($fgets(text, fd) == 0) return 0;
    end while (text.len() == 0 || text[0] == "#" || text[0] == "\n");
    fields = $sscanf(text, "%s %s %d %d %d %d %d %d %d %d %d %h %h %h %h %h %h %h %h",
                     fmt_name, op_name, code, rm, narrow_a, narrow_b, narrow_c, b_one,
                     mul_only, neg_prod, neg_addend, v.a, v.b, v.c, v.result, flags[0],
                     flags[1], flags[2], flags[3]);
    if (fields != 19) $fatal(1, "unparsed vector line %0d (%0d fields)", line, fields);
    v.name = {fmt_name, " ", op_name};
    v.fmt = fp_fmt_e'(code);
    v.rm = 3'(rm);
    v.a_narrow = 1'(narrow_a);
    v.b_narrow = 1'(narrow_b);
    v.c_narrow = 1'(narrow_c);
    v.b_one = 1'(b_one);
    v.mul_only = 1'(mul_only);
    v.neg_prod = 1'(neg_prod);
    v.neg_addend = 1'(neg_addend);
    for (int k = 0; k < 4; k++) v.flags[k] = FFLAGS_W'(flags[k]);
    v.line = line;
    return 1;
  endfunction

  task automatic drive_idle();
    in_valid <= 1'b0;
    in_fmt <= fp_fmt_e'($urandom_range(2, 0));
    in_a <= {$urandom, $urandom};
    in_b <= {$urandom, $urandom};
    in_c <= {$urandom, $urandom};
    in_rm <= 3'($urandom_range(4, 0));
    in_a_narrow <= 1'($urandom);
    in_b_narrow <= 1'($urandom);
    in_c_narrow <= 1'($urandom);
    in_b_one <= 1'($urandom);
    in_mul_only <= 1'($urandom);
    in_neg_prod <= 1'($urandom);
    in_neg_addend <= 1'($urandom);
    in_tag <= '1;
  endtask

  task automatic drive(vector_t v);
    in_valid <= 1'b1;
    in_fmt <= v.fmt;
    in_rm <= v.rm;
    in_a_narrow <= v.a_narrow;
    in_b_narrow <= v.b_narrow;
    in_c_narrow <= v.c_narrow;
    in_b_one <= v.b_one;
    in_mul_only <= v.mul_only;
    in_neg_prod <= v.neg_prod;
    in_neg_addend <= v.neg_addend;
    in_a <= v.a;
    in_b <= v.b;
    in_c <= v.c;
    in_tag <= tag_t'(v.line);
  endtask

  // Results: exactly LATENCY cycles after issue, in order, with the issue tag
  // A reset drops every operation in flight; out_valid must be low from the
  // second reset cycle on
  always @(posedge clk) begin
    vector_t v;
    if (!rst_n) begin
      reset_cycles++;
      foreach (driven[k]) dropped += slots_of(driven[k].fmt);
      foreach (pending[k]) dropped += slots_of(pending[k].fmt);
      driven.delete();
      pending.delete();
      if (reset_cycles >= 2 && out_valid !== 1'b0) begin
        protocol_errors++;
        if (protocol_errors <= SHOW_FAILS) $display("PROTOCOL out_valid high in reset at cycle %0d", cycle);
      end
    end else begin
      reset_cycles = 0;
    end
    if (rst_n && in_valid) begin
      v = driven.pop_front();
      v.issue_cycle = cycle;
      pending.push_back(v);
    end
    if (rst_n && out_valid && check_rtl) begin
      if (pending.size() == 0) begin
        protocol_errors++;
        if (protocol_errors <= SHOW_FAILS) $display("PROTOCOL out_valid with nothing issued at cycle %0d", cycle);
      end else begin
        v = pending.pop_front();
        if (cycle - v.issue_cycle != LATENCY || out_tag !== tag_t'(v.line)) begin
          protocol_errors++;
          if (protocol_errors <= SHOW_FAILS) begin
            $display("PROTOCOL line %0d: latency %0d tag %h, expected latency %0d tag %h",
                     v.line, cycle - v.issue_cycle, out_tag, LATENCY, tag_t'(v.line));
          end
        end
        compare("ev_fma", v, out_result, out_fflags);
      end
    end
    if (rst_n && check_rtl && pending.size() != 0 && cycle - pending[0].issue_cycle > LATENCY) begin
      protocol_errors++;
      if (protocol_errors <= SHOW_FAILS) $display("PROTOCOL line %0d: no result after %0d cycles", pending[0].line, LATENCY);
      void'(pending.pop_front());
    end
  end

  function automatic void summary(string model);
    int total_passed = 0;
    int total_failed = 0;
    foreach (passed[key]) begin
      if (key.substr(0, model.len() - 1) == model && key[model.len()] == " ") begin
        total_passed += passed[key];
      end
    end
    foreach (failed[key]) begin
      if (key.substr(0, model.len() - 1) == model && key[model.len()] == " ") begin
        total_failed += failed[key];
        $display("%s: %0d failed of %0d", key, failed[key], failed[key] + passed[key]);
      end
    end
    if (model == "ev_fma") begin
      total_failed += protocol_errors;
      if (dropped != 0) $display("ev_fma: %0d elements in flight at the reset were not checked", dropped);
    end
    $display("%s: %0d passed, %0d failed", model, total_passed, total_failed);
  endfunction

  initial begin
    string path;
    string mode;
    vector_t v;
    int line;
    int errors;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors=FILE given");
    if (!$value$plusargs("check=%s", mode)) mode = "both";
    if (!$value$plusargs("bubbles=%d", bubble_percent)) bubble_percent = 5;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    if (bubble_percent > MAX_BUBBLE_PERCENT) bubble_percent = MAX_BUBBLE_PERCENT;
    check_rtl = (mode == "rtl" || mode == "both");
    check_ref = (mode == "ref" || mode == "both");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);

    rst_n = 1'b0;
    drive_idle();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // one vector per cycle, with a few random bubbles
    line = 0;
    while (1) begin
      @(posedge clk);
      if ($urandom_range(99, 0) < bubble_percent) begin
        drive_idle();
        continue;
      end
      if (line == reset_at && check_rtl && rst_n) begin
        reset_at = -1;
        rst_n <= 1'b0;
        drive_idle();
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        continue;
      end
      line++;
      if (!read_vector(file, line, v)) begin
        line--;
        break;
      end
      if (check_ref) begin
        check_model(v);
        check_ops(v);
      end
      if (check_rtl) begin
        drive(v);
        driven.push_back(v);
      end
    end
    drive_idle();
    $fclose(file);
    repeat (LATENCY + 3) @(posedge clk);

    if (line == 0) $fatal(1, "no vectors in %s", path);
    errors = 0;
    if (check_ref) begin
      summary("ev_fp_ref_pkg");
      summary("ev_fp_ref_ops");
      foreach (failed[key]) errors += (key.substr(0, 8) == "ev_fp_ref") ? failed[key] : 0;
    end
    if (check_rtl) begin
      summary("ev_fma");
      foreach (failed[key]) errors += (key.substr(0, 5) == "ev_fma") ? failed[key] : 0;
      errors += protocol_errors;
    end
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $finish;
  end

endmodule
