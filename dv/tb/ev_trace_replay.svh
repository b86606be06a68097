// Replay of a trace given by +TRACE=<file> against the design and the reference model

  function automatic string next_token(inout string line);
    int i = 0;
    int start;
    string token;
    while (i < line.len() && (line[i] == " " || line[i] == "\t")) i++;
    start = i;
    while (i < line.len() && line[i] != " " && line[i] != "\t" && line[i] != "\n" &&
           line[i] != "\r")
      i++;
    token = line.substr(start, i - 1);
    line = (i < line.len()) ? line.substr(i, line.len() - 1) : "";
    return (i > start) ? token : "";
  endfunction

  function automatic logic [63:0] hex_value(string text);
    logic [63:0] value = 0;
    if (text.len() > 2 && (text.substr(0, 1) == "0x" || text.substr(0, 1) == "0X"))
      text = text.substr(2, text.len() - 1);
    void'($sscanf(text, "%h", value));
    return value;
  endfunction

  // Hex digits, lowest address first, into bytes
  function automatic void hex_bytes(string text, ref byte unsigned bytes[$]);
    bytes.delete();
    if (text.len() > 2 && text.substr(0, 1) == "0x") text = text.substr(2, text.len() - 1);
    for (int i = 0; i + 1 < text.len(); i += 2) begin
      int value;
      void'($sscanf(text.substr(i, i + 1), "%h", value));
      bytes.push_back(8'(value));
    end
  endfunction

  // Mnemonic from the trace comment ("# <pc>: <mnemonic> <operands>"), empty if there is none
  function automatic string trace_mnemonic(string line);
    int hash = 0;
    string rest;
    while (hash < line.len() && line[hash] != "#") hash++;
    if (hash + 1 >= line.len()) return "";
    rest = line.substr(hash + 1, line.len() - 1);
    void'(next_token(rest));
    return next_token(rest);
  endfunction

  // A byte that the model's memory holds or lists among the values an unordered store may leave
  function automatic bit model_allows(longint unsigned pa, byte unsigned value);
    if (undecided.exists(pa)) foreach (undecided[pa][k]) if (undecided[pa][k] == value) return 1;
    return value == model_read(pa);
  endfunction

  // Register as hex digits, most significant byte first, xx where the model does not know it
  function automatic string model_register_text(int reg_number);
    string text = "";
    for (int b = VLENB - 1; b >= 0; b--)
    text = {
      text,
      ev_ref_model_pkg::vrf_known[reg_number][b] ? $sformatf("%02h", ev_ref_model_pkg::vrf[reg_number][b]) : "xx"
    };
    return text;
  endfunction

  function automatic string design_register_text(int reg_number);
    string text = "";
    for (int b = VLENB - 1; b >= 0; b--)
    text = {text, $sformatf("%02h", bus_read(PA_DUMP + 64'(reg_number * VLENB + b)))};
    return text;
  endfunction

  // The fflags and vxsat that the design and the model raised for one instruction, against those
  // of the trace comment. The totals of the test are kept for the end-of-test check.
  task automatic trace_flags(input int line_number, input string line, input bit compare,
                             input logic [4:0] design_total, input int design_sat_total,
                             input logic [4:0] model_total, input bit model_sat_total,
                             input bit model_unknown);
    logic [4:0] design_flags;
    bit design_sat;
    logic [4:0] model_flags;
    bit model_sat;
    int flags_before;
    int flags_after;
    int sat_before;
    int sat_after;
    wait_drained();
    design_flags = u_issue.fflags_seen;
    design_sat = u_issue.vxsat_seen != 0;
    model_flags = ev_ref_model_pkg::fflags;
    model_sat = ev_ref_model_pkg::vxsat;
    u_issue.fflags_seen = design_total | design_flags;
    u_issue.vxsat_seen = design_sat_total + u_issue.vxsat_seen;
    if (compare) begin
      flags_before = trace_comment_value(line, "fflags", 0);
      flags_after = trace_comment_value(line, "fflags", 1);
      sat_before = trace_comment_value(line, "vxsat", 0);
      sat_after = trace_comment_value(line, "vxsat", 1);
      if (flags_before < 0 || flags_after < 0 || sat_before < 0 || sat_after < 0) begin
        tb_error($sformatf("trace line %0d: no fflags or vxsat in the comment", line_number));
      end else begin
        if (flags_differ(design_flags, 5'(flags_before), 5'(flags_after)))
          tb_error($sformatf("trace line %0d: fflags raised 0x%02h, trace 0x%02h to 0x%02h",
                             line_number, design_flags, flags_before, flags_after));
        if (flags_differ(5'(design_sat), 5'(sat_before), 5'(sat_after)))
          tb_error($sformatf("trace line %0d: vxsat raised %0d, trace %0d to %0d", line_number,
                             design_sat, sat_before, sat_after));
        if (!ev_ref_model_pkg::fflags_unknown &&
            flags_differ(model_flags, 5'(flags_before), 5'(flags_after)))
          tb_error($sformatf({"trace line %0d: Spike and the reference model differ on fflags,",
                              " model raised 0x%02h, Spike 0x%02h to 0x%02h"}, line_number,
                             model_flags, flags_before, flags_after));
        if (!ev_ref_model_pkg::fflags_unknown &&
            flags_differ(5'(model_sat), 5'(sat_before), 5'(sat_after)))
          tb_error($sformatf({"trace line %0d: Spike and the reference model differ on vxsat,",
                              " model raised %0d, Spike %0d to %0d"}, line_number, model_sat,
                             sat_before, sat_after));
      end
    end
    ev_ref_model_pkg::fflags = model_total | model_flags;
    ev_ref_model_pkg::vxsat = model_sat_total | model_sat;
    ev_ref_model_pkg::fflags_unknown = model_unknown | ev_ref_model_pkg::fflags_unknown;
  endtask

  function automatic void trace_map(longint unsigned va, longint unsigned pa);
    logic [3:0] cause;
    void'(translate(va, 0, cause));
    if (cause != 0) map_4k(va & ~64'hFFF, pa & ~64'hFFF);
  endfunction

  task automatic test_trace();
    string path;
    string line;
    int fd;
    int number = 0;
    int line_number = 0;
    int unparsed = 0;
    string refused = "";
    int refused_count = 0;
    if (!$value$plusargs("TRACE=%s", path)) begin
      tb_error("trace: no +TRACE=<file> given");
      return;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("trace: cannot open %s", path));
      return;
    end
    init_registers();
    u_issue.mode = MODE_STEP;
    while ($fgets(line, fd) > 0) begin
      string word;
      string rest = line;
      line_number++;
      word = next_token(rest);
      if (word == "" || word[0] == "#") continue;
      if (word == "map") begin
        longint unsigned va = hex_value(next_token(rest));
        longint unsigned pa = hex_value(next_token(rest));
        trace_map(va, pa);
      end else if (word == "mem") begin
        longint unsigned va = hex_value(next_token(rest));
        byte unsigned bytes[$];
        hex_bytes(next_token(rest), bytes);
        foreach (bytes[k]) begin
          trace_map(va + 64'(k), va + 64'(k));
          preload_va(va + 64'(k), bytes[k]);
        end
      end else begin
        logic [31:0] insn = 32'(hex_value(word));
        logic [63:0] rs1 = hex_value(next_token(rest));
        logic [63:0] rs2 = hex_value(next_token(rest));
        string frm_text = next_token(rest);
        string vxrm_text = next_token(rest);
        string token;
        bit dumped = 0;
        // Spike refuses some instructions that the unit runs, and the trace says so
        bit spike_ran = text_find(line, "not run on Spike") < 0;
        bit arithmetic = insn[6:0] == OPC_OPV && insn[14:12] != 3'b111;
        logic [4:0] design_total = 0;
        int design_sat_total = 0;
        logic [4:0] model_total = 0;
        bit model_sat_total = 0;
        bit model_unknown = 0;
        u_issue.frm = 3'(hex_value(frm_text));
        u_issue.vxrm = 2'(hex_value(vxrm_text));
        if (arithmetic) begin
          wait_drained();
          design_total = u_issue.fflags_seen;
          design_sat_total = u_issue.vxsat_seen;
          model_total = ev_ref_model_pkg::fflags;
          model_sat_total = ev_ref_model_pkg::vxsat;
          model_unknown = ev_ref_model_pkg::fflags_unknown;
          u_issue.fflags_seen = 0;
          u_issue.vxsat_seen = 0;
          ev_ref_model_pkg::fflags = 0;
          ev_ref_model_pkg::vxsat = 0;
          ev_ref_model_pkg::fflags_unknown = 0;
        end
        u_issue.issue(insn, rs1, rs2);
        number++;
        if (arithmetic)
          trace_flags(line_number, line, spike_ran && trace_comment_value(line, "fflags", 1) >= 0,
                      design_total, design_sat_total, model_total, model_sat_total, model_unknown);
        // the model agrees with an illegal answer only for an instruction the unit does not execute
        if (u_issue.last_resp.kind == RESP_ILLEGAL) begin
          string name = trace_mnemonic(line);
          tb_error($sformatf("trace line %0d: 0x%08h %s answered illegal, not executed by the unit",
                             line_number, insn, name));
          refused = {refused, $sformatf(" %0d:%s", line_number, name)};
          refused_count++;
        end
        forever begin
          token = next_token(rest);
          if (token == "") break;
          if (token[0] == "#") break;
          if (token.substr(0, 1) == "x=") begin
            logic [63:0] value = hex_value(token.substr(2, token.len() - 1));
            if (u_issue.last_resp.value != value)
              tb_error($sformatf("trace line %0d: value 0x%0h, trace 0x%0h", line_number,
                                 u_issue.last_resp.value, value));
            if (u_issue.last_expected.value != value)
              tb_error($sformatf({"trace line %0d: Spike and the reference model differ on the",
                                  " value, model 0x%0h, Spike 0x%0h"}, line_number,
                                 u_issue.last_expected.value, value));
          end else if (token[0] == "v") begin
            int eq = 0;
            int reg_number;
            int model_differ = 0;
            int design_differ = 0;
            byte unsigned bytes[$];
            string trace_text;
            while (eq < token.len() && token[eq] != "=") eq++;
            reg_number = token.substr(1, eq - 1).atoi();
            trace_text = token.substr(eq + 1, token.len() - 1);
            hex_bytes(trace_text, bytes);
            // register values are written most significant byte first, and a written trace
            // may give the low bytes only
            foreach (bytes[k]) begin
              int b = bytes.size() - 1 - k;
              if (b < VLENB && ev_ref_model_pkg::vrf_known[reg_number][b] &&
                  ev_ref_model_pkg::vrf[reg_number][b] != bytes[k])
                model_differ++;
            end
            if (model_differ != 0)
              tb_error($sformatf({"trace line %0d: Spike and the reference model differ in %0d",
                                  " bytes of v%0d\n  model %s\n  Spike %s"}, line_number,
                                 model_differ, reg_number, model_register_text(reg_number),
                                 trace_text));
            if (!dumped) dump_and_check($sformatf("trace line %0d", line_number));
            dumped = 1;
            foreach (bytes[k]) begin
              int b = bytes.size() - 1 - k;
              if (b < VLENB && bus_read(PA_DUMP + 64'(reg_number * VLENB + b)) != bytes[k])
                design_differ++;
            end
            if (design_differ != 0)
              tb_error($sformatf({"trace line %0d: v%0d differs from Spike in %0d bytes\n",
                                  "  design %s\n  Spike  %s"}, line_number, reg_number,
                                 design_differ, design_register_text(reg_number), trace_text));
          end else if (token[0] == "m") begin
            int eq = 0;
            longint unsigned va;
            byte unsigned bytes[$];
            while (eq < token.len() && token[eq] != "=") eq++;
            va = hex_value(token.substr(1, eq - 1));
            hex_bytes(token.substr(eq + 1, token.len() - 1), bytes);
            foreach (bytes[k])
            if (!model_allows(va_to_pa(va + 64'(k)), bytes[k]))
              tb_error($sformatf({"trace line %0d: Spike and the reference model differ on the",
                                  " byte at 0x%0h, model 0x%02h, Spike 0x%02h"}, line_number,
                                 va + 64'(k), model_read(va_to_pa(va + 64'(k))), bytes[k]));
            wait_drained();
            foreach (bytes[k])
            if (bus_read(va_to_pa(va + 64'(k))) != bytes[k])
              tb_error($sformatf("trace line %0d: byte at 0x%0h is 0x%02h, trace 0x%02h",
                                 line_number, va + 64'(k), bus_read(va_to_pa(va + 64'(k))),
                                 bytes[k]));
          end else begin
            unparsed++;
            tb_error($sformatf("trace line %0d: unparsed field %s", line_number, token));
          end
        end
      end
    end
    $fclose(fd);
    tb_info($sformatf("trace: %0d instructions replayed from %s", number, path));
    if (refused_count > 0)
      tb_info($sformatf("trace: %0d answered illegal (line:instruction):%s", refused_count, refused));
    if (number == 0) tb_error("trace: no instruction in the trace");
  endtask
