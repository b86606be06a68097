// Replays a trace on the reference model alone and compares it with the trace, so that the
// model is checked against QEMU without the design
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

  function automatic void error(int line_number, string msg, string line);
    tb_error($sformatf("trace line %0d: %s\n  %s", line_number, msg, line));
  endfunction

  // The fflags of the comment are those after the instruction; a program that clears them
  // before each FP instruction gets an exact check of those with +EXACT_FLAGS
  function automatic void check_flags(int line_number, string line, bit fp,
                                      ref logic [4:0] earlier);
    int p = line.len() - 1;
    logic [4:0] after;
    while (p > 0 && line[p] == "\n") p--;
    while (p > 0 && line[p] != " ") p--;
    after = 5'(hex_value(line.substr(p + 1, line.len() - 1)));
    if ((fflags & ~after) != 0 || (after & ~earlier & ~fflags) != 0 || (fp && $test$plusargs(
            "EXACT_FLAGS"
        ) && after != fflags))
      error(line_number, $sformatf("fflags model 0x%02h, trace 0x%02h", fflags, after), line);
    earlier = after;
  endfunction

  task automatic replay();
    string path;
    string line;
    int fd;
    int line_number = 0;
    int count = 0;
    logic [4:0] trace_flags = 0;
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
        r = execute(insn, rs1, rs2, frm, vxrm);
        if (r.kind == RESP_ILLEGAL) error(line_number, "the model answers illegal", line);
        forever begin
          string token = next_token(rest);
          if (token == "") break;
          if (token[0] == "#") begin
            check_flags(line_number, line, insn[6:0] == OPC_OPV && insn[13:12] == 2'b01,
                        trace_flags);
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
              error(line_number, $sformatf("v%0d differs in %0d bytes", reg_number, differ), line);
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
