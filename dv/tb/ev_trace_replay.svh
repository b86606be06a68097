// Replay of a trace given by +TRACE=<file> (format in the verification plan)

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
        u_issue.frm = 3'(hex_value(frm_text));
        u_issue.vxrm = 2'(hex_value(vxrm_text));
        u_issue.issue(insn, rs1, rs2);
        number++;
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
          end else if (token[0] == "v") begin
            int eq = 0;
            int reg_number;
            byte unsigned bytes[$];
            while (eq < token.len() && token[eq] != "=") eq++;
            reg_number = token.substr(1, eq - 1).atoi();
            hex_bytes(token.substr(eq + 1, token.len() - 1), bytes);
            if (!dumped) dump_and_check($sformatf("trace line %0d", line_number));
            dumped = 1;
            // register values are written most significant byte first
            foreach (bytes[k]) begin
              int b = bytes.size() - 1 - k;
              longint unsigned pa = PA_DUMP + 64'(reg_number * VLENB + b);
              if (b < VLENB && bus_read(pa) != bytes[k])
                tb_error($sformatf("trace line %0d: v%0d byte %0d is 0x%02h, trace 0x%02h",
                                   line_number, reg_number, b, bus_read(pa), bytes[k]));
            end
          end else if (token[0] == "m") begin
            int eq = 0;
            longint unsigned va;
            byte unsigned bytes[$];
            while (eq < token.len() && token[eq] != "=") eq++;
            va = hex_value(token.substr(1, eq - 1));
            hex_bytes(token.substr(eq + 1, token.len() - 1), bytes);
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
