// Replays a trace on the reference model alone and compares it with the trace, so that the
// model is checked against Spike without the design
module ev_model_trace;
  import ev_tb_pkg::*;
  import ev_ref_mem_pkg::*;
  import ev_ref_model_pkg::*;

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
    line  = (i < line.len()) ? line.substr(i, line.len() - 1) : "";
    return (i > start) ? token : "";
  endfunction

  function automatic logic [63:0] hex_value(string text);
    logic [63:0] value = 0;
    if (text.len() > 2 && text.substr(0, 1) == "0x") text = text.substr(2, text.len() - 1);
    void'($sscanf(text, "%h", value));
    return value;
  endfunction

  function automatic byte unsigned hex_byte(string text, int index);
    int value;
    void'($sscanf(text.substr(2 * index, 2 * index + 1), "%h", value));
    return 8'(value);
  endfunction

  function automatic string register_text(int reg_number);
    string text = "";
    for (int k = VLENB - 1; k >= 0; k--) text = {text, $sformatf("%02h", vrf[reg_number][k])};
    return text;
  endfunction

  function automatic void error(int line_number, string msg, string line);
    tb_error($sformatf("trace line %0d: %s\n  %s", line_number, msg, line));
  endfunction

  // The comment gives fflags and vxsat before and after the instruction. A flag the model raises
  // must be set after, a flag that rises in the trace must come from the model, and where the
  // flags were clear before, the two must be equal.
  function automatic void check_flags(int line_number, string line);
    int flags_before = trace_comment_value(line, "fflags", 0);
    int flags_after = trace_comment_value(line, "fflags", 1);
    int sat_before = trace_comment_value(line, "vxsat", 0);
    int sat_after = trace_comment_value(line, "vxsat", 1);
    if (flags_before < 0 || flags_after < 0 || sat_before < 0 || sat_after < 0) begin
      error(line_number, "no fflags or vxsat in the trace comment", line);
      return;
    end
    if (flags_differ(fflags, 5'(flags_before), 5'(flags_after)))
      error(line_number, $sformatf(
            "fflags: model raised 0x%02h, trace 0x%02h to 0x%02h", fflags, flags_before, flags_after
            ), line);
    if (flags_differ(5'(vxsat), 5'(sat_before), 5'(sat_after)))
      error(line_number, $sformatf(
            "vxsat: model raised %0d, trace %0d to %0d", vxsat, sat_before, sat_after), line);
  endfunction

  task automatic replay();
    string path;
    string line;
    int fd;
    int line_number = 0;
    int count = 0;
    if (!$value$plusargs("TRACE=%s", path)) begin
      $display("FAIL model_trace: no +TRACE=<file>");
      $finish;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL model_trace: cannot open %s", path);
      $finish;
    end
    clear_all();
    reset_state();
    clear_flags();
    while ($fgets(
        line, fd
    ) > 0) begin
      string rest = line;
      string word = next_token(rest);
      line_number++;
      if (word == "" || word[0] == "#") continue;
      if (word == "mem") begin
        longint unsigned va = hex_value(next_token(rest));
        string data = next_token(rest);
        for (int k = 0; 2 * k + 1 < data.len(); k++) begin
          logic [3:0] cause;
          void'(translate(va + 64'(k), 0, cause));
          if (cause != 0) map_4k((va + 64'(k)) & ~64'hFFF, (va + 64'(k)) & ~64'hFFF);
          preload(va + 64'(k), hex_byte(data, k));
        end
      end else begin
        logic [31:0] insn = 32'(hex_value(word));
        logic [63:0] rs1 = hex_value(next_token(rest));
        logic [63:0] rs2 = hex_value(next_token(rest));
        logic [2:0] frm = 3'(hex_value(next_token(rest)));
        logic [1:0] vxrm = 2'(hex_value(next_token(rest)));
        resp_t r;
        count++;
        fflags = 0;
        vxsat = 0;
        r = execute(insn, rs1, rs2, frm, vxrm);
        if (r.kind == RESP_ILLEGAL) error(line_number, "the model answers illegal", line);
        forever begin
          string token = next_token(rest);
          if (token == "") break;
          if (token[0] == "#") begin
            // Spike refused the instruction, so its comment holds the flags from before it
            if (text_find(line, "not run on Spike") < 0) check_flags(line_number, line);
            break;
          end
          if (token.substr(0, 1) == "x=") begin
            if (r.value != hex_value(token.substr(2, token.len() - 1)))
              error(line_number, $sformatf("value 0x%0h, trace %s", r.value, token), line);
          end else if (token[0] == "v") begin
            int eq = 0;
            int reg_number;
            int differ = 0;
            string data;
            while (token[eq] != "=") eq++;
            reg_number = token.substr(1, eq - 1).atoi();
            data = token.substr(eq + 1, token.len() - 1);
            for (int k = 0; k < VLENB; k++)
            if (vrf[reg_number][VLENB-1-k] != hex_byte(
                    data, k
                ) || !vrf_known[reg_number][VLENB-1-k])
              differ++;
            if (differ != 0)
              error(line_number, $sformatf(
                    "v%0d differs in %0d bytes\n  model %s\n  trace %s",
                    reg_number,
                    differ,
                    register_text(
                        reg_number
                    ),
                    data
                    ), line);
          end else if (token[0] == "m") begin
            int eq = 0;
            longint unsigned va;
            string data;
            while (token[eq] != "=") eq++;
            va   = hex_value(token.substr(1, eq - 1));
            data = token.substr(eq + 1, token.len() - 1);
            for (int k = 0; 2 * k + 1 < data.len(); k++)
            if (model_read(va + 64'(k)) != hex_byte(data, k))
              error(line_number, $sformatf(
                    "byte at 0x%0h: model 0x%02h, trace 0x%02h",
                    va + 64'(k),
                    model_read(
                        va + 64'(k)
                    ),
                    hex_byte(
                        data, k
                    )
                    ), line);
          end else begin
            error(line_number, $sformatf("unparsed field %s", token), line);
          end
        end
      end
    end
    $fclose(fd);
    if (count == 0) tb_error("no instruction in the trace");
    if (error_count == 0) $display("PASS model_trace %s: %0d instructions", path, count);
    else $display("FAIL model_trace %s: %0d errors in %0d instructions", path, error_count, count);
    $finish;
  endtask

  initial replay();
endmodule
