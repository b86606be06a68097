// ev_ialu unit testbench: directed and weighted random words against the reference package
module tb_ev_ialu;
  import ev_pkg::*;
  import ev_ialu_ref_pkg::*;

  localparam int LATENCY = 4;
  localparam int SHOW_FAILS = 10;

  typedef logic [31:0] tag_t;

  typedef struct {
    ialu_req_t req;
    ialu_rsp_t rsp;
    tag_t      tag;
    longint    issue_cycle;
  } item_t;

  logic clk;
  logic rst_n;
  logic in_valid;
  ialu_op_e in_op;
  vsew_e in_sew;
  logic in_widen;
  logic in_vs2_wide;
  logic in_narrow;
  logic [1:0] in_ext;
  logic in_vm;
  logic [1:0] in_vxrm;
  logic [63:0] in_vs1;
  logic [127:0] in_vs2;
  logic [63:0] in_vd;
  logic [7:0] in_active;
  logic [7:0] in_v0;
  tag_t in_tag;
  logic out_valid;
  logic [63:0] out_result;
  logic [7:0] out_mask;
  logic out_vxsat;
  tag_t out_tag;

  ev_ialu #(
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
      .in_ext_i     (in_ext),
      .in_vm_i      (in_vm),
      .in_vxrm_i    (in_vxrm),
      .in_vs1_i     (in_vs1),
      .in_vs2_i     (in_vs2),
      .in_vd_i      (in_vd),
      .in_active_i  (in_active),
      .in_v0_i      (in_v0),
      .in_tag_i     (in_tag),
      .out_valid_o  (out_valid),
      .out_result_o (out_result),
      .out_mask_o   (out_mask),
      .out_vxsat_o  (out_vxsat),
      .out_tag_o    (out_tag)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  item_t pending[$];
  int passed[string];
  int failed[string];
  int errors = 0;
  int total_passed = 0;
  logic [63:0] stimulus_sum = '0;
  int total_failed = 0;
  int shown = 0;
  tag_t next_tag = 0;
  bit in_reset = 1'b1;
  item_t staged;

  // Operand values weighted toward the edges of a w-bit element
  function automatic logic [63:0] edge_value(int w);
    logic [63:0] ones;
    logic [63:0] value;
    ones  = (w == 64) ? '1 : ((64'd1 << w) - 1);
    value = {$urandom, $urandom};
    case ($urandom_range(
        0, 15
    ))
      0: value = 0;
      1: value = 1;
      2: value = ones;
      3: value = ones >> 1;
      4: value = (ones >> 1) + 1;
      5: value = (ones >> 1) + 2;
      6: value = (ones >> 1) - 1;
      7: value = ones - 1;
      8: value = $urandom_range(0, 15);
      9: value = ones - $urandom_range(0, 15);
      10: value = ((ones >> 1) + 1) | $urandom_range(0, 3);
      11: value = value >> $urandom_range(0, 63);
      default: ;
    endcase
    return value & ones;
  endfunction

  // A word of w-bit slots; only the low `used` bits of each slot get edge values
  function automatic logic [63:0] edge_word(int w, int used);
    logic [63:0] word;
    word = {$urandom, $urandom};
    for (int k = 0; k < 64 / w; k++) begin
      logic [63:0] value;
      value = edge_value(used);
      for (int b = 0; b < used; b++) word[k*w+b] = value[b];
    end
    return word;
  endfunction

  function automatic logic [63:0] set_slot(logic [63:0] word, int k, int w, logic [63:0] value);
    for (int b = 0; b < w; b++) word[k*w+b] = value[b];
    return word;
  endfunction

  function automatic bit is_widening(ialu_op_e op);
    return op inside {IALU_WADDU, IALU_WADD, IALU_WSUBU, IALU_WSUB, IALU_WMUL, IALU_WMULU,
                      IALU_WMULSU, IALU_WMACC, IALU_WMACCU, IALU_WMACCSU, IALU_WMACCUS};
  endfunction

  function automatic bit is_narrowing(ialu_op_e op);
    return op inside {IALU_NSRL, IALU_NSRA, IALU_NCLIPU, IALU_NCLIP};
  endfunction

  function automatic ialu_req_t random_req(ialu_op_e op);
    ialu_req_t req;
    int sew;
    req.op       = op;
    req.widen    = is_widening(op);
    req.narrow   = is_narrowing(op);
    req.vs2_wide = 1'b0;
    req.ext      = 2'd0;
    if (req.widen || req.narrow) begin
      req.sew = vsew_e'($urandom_range(0, 2));
    end else if (op inside {IALU_ZEXT, IALU_SEXT}) begin
      req.sew = vsew_e'($urandom_range(1, 3));
      req.ext = 2'($urandom_range(1, int'(req.sew)));
    end else begin
      req.sew = vsew_e'($urandom_range(0, 3));
    end
    sew = bits_of(req.sew);
    if (req.widen && op inside {IALU_WADDU, IALU_WADD, IALU_WSUBU, IALU_WSUB}) begin
      req.vs2_wide = 1'($urandom_range(0, 1));
    end
    req.vm   = 1'($urandom_range(0, 1));
    req.vxrm = 2'($urandom_range(0, 3));
    req.v0   = 8'($urandom);
    case ($urandom_range(
        0, 3
    ))
      0: req.active = '1;
      1: req.active = 8'($urandom);
      default: req.active = 8'($urandom) | 8'($urandom);
    endcase
    if (req.widen) begin
      req.vs1 = edge_word(2 * sew, sew);
      req.vs2 = {64'($urandom), 32'($urandom), 32'($urandom)};
      req.vs2[63:0] = req.vs2_wide ? edge_word(2 * sew, 2 * sew) : edge_word(2 * sew, sew);
      req.vd = edge_word(2 * sew, 2 * sew);
    end else if (req.narrow) begin
      req.vs1 = edge_word(sew, sew);
      req.vs2 = {edge_word(2 * sew, 2 * sew), edge_word(2 * sew, 2 * sew)};
      req.vd  = edge_word(sew, sew);
    end else if (op inside {IALU_ZEXT, IALU_SEXT}) begin
      req.vs1 = edge_word(sew, sew);
      req.vs2 = {64'($urandom), 32'($urandom), 32'($urandom)};
      req.vs2[63:0] = edge_word(sew, sew >> req.ext);
      req.vd = edge_word(sew, sew);
    end else begin
      req.vs1 = edge_word(sew, sew);
      req.vs2 = {64'($urandom), 32'($urandom), 32'($urandom)};
      req.vs2[63:0] = edge_word(sew, sew);
      req.vd = edge_word(sew, sew);
    end
    // Scalar forms: one value in every vs1 slot
    if ($urandom_range(0, 3) == 0 && !req.widen) begin
      logic [63:0] scalar;
      scalar = edge_value(sew);
      for (int k = 0; k < 64 / sew; k++) req.vs1 = set_slot(req.vs1, k, sew, scalar);
    end
    return req;
  endfunction

  function automatic string op_key(ialu_req_t req);
    return $sformatf("%s.e%0d", req.op.name(), bits_of(req.sew));
  endfunction

  // Inputs change on the falling edge, away from the sampling edge
  task automatic drive(ialu_req_t req);
    in_valid    = 1'b1;
    in_op       = req.op;
    in_sew      = req.sew;
    in_widen    = req.widen;
    in_vs2_wide = req.vs2_wide;
    in_narrow   = req.narrow;
    in_ext      = req.ext;
    in_vm       = req.vm;
    in_vxrm     = req.vxrm;
    in_vs1      = req.vs1;
    in_vs2      = req.vs2;
    in_vd       = req.vd;
    in_active   = req.active;
    in_v0       = req.v0;
    in_tag      = next_tag;
    staged.req  = req;
    staged.rsp  = model(req);
    staged.tag  = next_tag;
    next_tag++;
    stimulus_sum = stimulus_sum ^ req.vs1 ^ req.vs2[63:0] ^ req.vd;
    @(negedge clk);
    in_valid = 1'b0;
    in_op    = ialu_op_e'($urandom_range(0, 62));
    in_vs1   = {$urandom, $urandom};
    in_tag   = '1;
  endtask

  task automatic idle(int cycles);
    in_valid = 1'b0;
    repeat (cycles) @(negedge clk);
  endtask

  // Compare each active slot; mask-producing operations compare out_mask_o
  function automatic void check(item_t item);
    string key;
    bit ok;
    logic [63:0] keep;
    key = op_key(item.req);
    ok = (out_tag === item.tag) && (out_vxsat === item.rsp.vxsat)
        && (cycle - item.issue_cycle == LATENCY);
    keep = '0;
    for (int k = 0; k < item.rsp.slots; k++) begin
      if (item.req.active[k]) begin
        for (int b = 0; b < item.rsp.dest_w; b++) keep[k*item.rsp.dest_w+b] = 1'b1;
      end
    end
    if (item.rsp.mask_op) begin
      ok = ok && ((out_mask & item.req.active) === (item.rsp.mask & item.req.active));
    end else begin
      ok = ok && ((out_result & keep) === (item.rsp.result & keep));
    end
    if (ok) begin
      passed[key] = passed[key] + 1;
      total_passed++;
    end else begin
      failed[key] = failed[key] + 1;
      total_failed++;
      errors++;
      if (shown < SHOW_FAILS) begin
        shown++;
        $display("MISMATCH %s vxrm=%0d vm=%0d wide=%0d ext=%0d vs1=%h vs2=%h vd=%h act=%h v0=%h",
                 key, item.req.vxrm, item.req.vm, item.req.vs2_wide, item.req.ext, item.req.vs1,
                 item.req.vs2, item.req.vd, item.req.active, item.req.v0);
        $display("  expected result=%h mask=%h vxsat=%0d tag=%0d", item.rsp.result & keep,
                 item.rsp.mask & item.req.active, item.rsp.vxsat, item.tag);
        $display("  seen     result=%h mask=%h vxsat=%0d tag=%0d latency=%0d", out_result & keep,
                 out_mask & item.req.active, out_vxsat, out_tag, cycle - item.issue_cycle);
      end
    end
  endfunction

  // Input and output monitor
  always @(posedge clk) begin
    if (in_valid && rst_n) begin
      item_t item;
      item = staged;
      item.issue_cycle = cycle;
      pending.push_back(item);
    end
    if (out_valid && !in_reset) begin
      if (pending.size() == 0) begin
        $display("ERROR: result with nothing pending at cycle %0d", cycle);
        errors++;
      end else begin
        check(pending.pop_front());
      end
    end
    if (pending.size() > 0 && cycle - pending[0].issue_cycle > LATENCY && !in_reset) begin
      $display("ERROR: no result for tag %0d", pending[0].tag);
      errors++;
      void'(pending.pop_front());
    end
  end

  // Directed cases
  task automatic directed();
    ialu_req_t req;
    // Every shift amount of the narrowing and scaling shifts under every vxrm
    for (int s = 0; s < 3; s++) begin
      for (int mode = 0; mode < 4; mode++) begin
        for (int amount = 0; amount < 2 * (8 << s); amount++) begin
          for (int o = 0; o < 4; o++) begin
            ialu_op_e op;
            op = (o == 0) ? IALU_NCLIPU : (o == 1) ? IALU_NCLIP : (o == 2) ? IALU_NSRL : IALU_NSRA;
            req = random_req(op);
            req.sew = vsew_e'(s);
            req.vxrm = 2'(mode);
            req.vs2 = {edge_word(16 << s, 16 << s), edge_word(16 << s, 16 << s)};
            req.vs1 = {$urandom, $urandom};
            for (int k = 0; k < 8 >> s; k++) req.vs1[k*(8<<s)+:6] = 6'(amount);
            drive(req);
          end
        end
      end
    end
    for (int s = 0; s < 4; s++) begin
      for (int mode = 0; mode < 4; mode++) begin
        for (int amount = 0; amount < (8 << s); amount++) begin
          for (int o = 0; o < 2; o++) begin
            req = random_req(o == 0 ? IALU_SSRL : IALU_SSRA);
            req.sew = vsew_e'(s);
            req.vxrm = 2'(mode);
            req.vs2[63:0] = edge_word(8 << s, 8 << s);
            for (int k = 0; k < 8 >> s; k++) req.vs1[k*(8<<s)+:6] = 6'(amount);
            drive(req);
          end
        end
      end
    end
    // Most negative times most negative in vsmul and vmulh
    for (int s = 0; s < 4; s++) begin
      for (int mode = 0; mode < 4; mode++) begin
        for (int o = 0; o < 3; o++) begin
          req = random_req(o == 0 ? IALU_SMUL : o == 1 ? IALU_MULH : IALU_MULHSU);
          req.sew = vsew_e'(s);
          req.vxrm = 2'(mode);
          req.active = '1;
          for (int k = 0; k < 8 >> s; k++) begin
            req.vs1 = set_slot(req.vs1, k, 8 << s, 64'(1) << ((8 << s) - 1));
            req.vs2[63:0] = set_slot(req.vs2[63:0], k, 8 << s, 64'(1) << ((8 << s) - 1));
          end
          drive(req);
          req.active = 8'($urandom) & ~8'h1;
          drive(req);
        end
      end
    end
  endtask

  // Reset in mid-traffic, then an operation in the first cycle after it
  task automatic reset_mid_traffic();
    ialu_req_t req;
    for (int i = 0; i < 3; i++) drive(random_req(ialu_op_e'($urandom_range(0, 62))));
    in_reset = 1'b1;
    rst_n = 1'b0;
    @(negedge clk);
    pending.delete();
    repeat (3) begin
      @(negedge clk);
      if (out_valid !== 1'b0) begin
        $display("ERROR: out_valid during reset at cycle %0d", cycle);
        errors++;
      end
    end
    rst_n = 1'b1;
    in_reset = 1'b0;
    req = random_req(IALU_MACC);
    drive(req);
    drive(random_req(IALU_NCLIP));
    idle(LATENCY + 2);
  endtask

  int random_count;
  int seed;
  int reset_every;

  initial begin
    if (!$value$plusargs("count=%d", random_count)) random_count = 100000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    reset_every = 20000;
    void'($urandom(seed));
    in_valid = 1'b0;
    in_tag = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;

    directed();
    idle(LATENCY + 2);

    for (int i = 0; i < random_count; i++) begin
      ialu_op_e op;
      op = ialu_op_e'($urandom_range(0, 62));
      drive(random_req(op));
      if ($urandom_range(0, 9) == 0) idle($urandom_range(1, 3));
      if (i % reset_every == reset_every / 2) reset_mid_traffic();
    end
    idle(LATENCY + 2);

    foreach (failed[key]) $display("FAILED %s: %0d", key, failed[key]);
    $display("ev_ialu: seed %0d, operand checksum %h", seed, stimulus_sum);
    $display("ev_ialu: %0d operations in %0d op/SEW pairs, %0d passed, %0d failed, %0d errors",
             total_passed + total_failed, passed.num(), total_passed, total_failed, errors);
    if (errors == 0 && pending.size() == 0 && total_passed > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
