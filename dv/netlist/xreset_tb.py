#!/usr/bin/env python3
"""Writes the reset-from-X testbench of one unit netlist: xreset_tb.py --unit U --netlist N --top T --out F"""
import argparse
import pathlib
import re
import sys

parser = argparse.ArgumentParser(description=__doc__)
parser.add_argument("--unit", required=True)
parser.add_argument("--netlist", required=True, help="netlist.v of the unit's synth target")
parser.add_argument("--top", required=True, help="top module of that netlist")
parser.add_argument("--outputs", default="dv/netlist/xreset_outputs.list")
parser.add_argument("--out", required=True)
args = parser.parse_args()

# Control outputs of the unit, by netlist port name
checked = []
for line in pathlib.Path(args.outputs).read_text().splitlines():
    line = line.split("#", 1)[0].strip()
    if not line:
        continue
    fields = line.split()
    if len(fields) != 2:
        sys.exit(f"xreset: FAIL, unparsed line in {args.outputs}: {line}")
    if fields[0] == args.unit:
        checked.append(fields[1])
if not checked:
    sys.exit(f"xreset: FAIL, no control outputs of {args.unit} in {args.outputs}")

# Ports of the top module as write_verilog gives them
text = pathlib.Path(args.netlist).read_text()
start = re.search(rf"^module \\?{re.escape(args.top)}\s*\(", text, re.M)
if not start:
    sys.exit(f"xreset: FAIL, no module {args.top} in {args.netlist}")
body = text[start.end():text.index("endmodule", start.end())]
ports = {}
for match in re.finditer(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;", body, re.M):
    direction, high, low, name = match.groups()
    width = abs(int(high) - int(low)) + 1 if high else 1
    ports[name.lstrip("\\")] = (direction, width)
for name in ("clk_i", "rst_ni"):
    if ports.get(name, ("", 0))[0] != "input":
        sys.exit(f"xreset: FAIL, {args.top} has no input {name}")

missing = [name for name in checked if name not in ports or ports[name][0] != "output"]
if missing:
    sys.exit(f"xreset: FAIL, listed outputs missing from {args.top}: {' '.join(missing)}")


def escape(name):
    return name if re.fullmatch(r"[A-Za-z_]\w*", name) else f"\\{name} "


def local(name):
    return "p_" + re.sub(r"\W", "_", name)


decls = []
conns = []
for name, (direction, width) in ports.items():
    if name in ("clk_i", "rst_ni"):
        continue
    vector = f"[{width - 1}:0] " if width > 1 else ""
    if direction == "input":
        decls.append(f"  wire {vector}{local(name)} = {width}'d0;")
    else:
        decls.append(f"  wire {vector}{local(name)};")
    conns.append(f"      .{escape(name)}({local(name)})")
conns = ["      .clk_i(clk)", "      .rst_ni(rst_n)"] + conns

checks = []
for index, name in enumerate(checked):
    checks.append(f"    check({index}, ^{local(name)}, \"{name}\", phase);")
prints = [f"    $display(\"xreset: checked %0s = %b\", \"{name}\", {local(name)});" for name in checked]

tb = f"""// Reset from X of the {args.top} netlist, written by dv/netlist/xreset_tb.py
`timescale 1ns / 10ps
module ev_xreset_unit_tb;

  localparam integer RESET_CYCLES = 1;
  localparam integer CHECK_CYCLES = 16;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1.25 clk = ~clk;

  // Every input other than clock and reset is held at 0
{chr(10).join(decls)}

  {args.top} u_dut (
{("," + chr(10)).join(conns)}
  );

  integer errors = 0;
  integer cycle;
  reg [8*32-1:0] phase;

  task check(input integer index, input parity, input [8*64-1:0] name, input [8*32-1:0] when);
    if (parity !== 1'b0 && parity !== 1'b1) begin
      $display("xreset: %0s has unknown bits %0s", name, when);
      errors = errors + 1;
    end
  endtask

  task check_all;
{chr(10).join(checks)}
  endtask

  initial begin
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) @(posedge clk);
    #0.5;
    phase = "in the last reset cycle";
    check_all;

    rst_n = 1'b1;
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #0.5;
      phase = "after reset";
      check_all;
    end

{chr(10).join(prints)}
    if (errors == 0) $display("xreset: PASS, {len(checked)} control outputs of {args.unit} known");
    else $display("xreset: FAIL, %0d unknown values in {args.unit}", errors);
    $finish;
  end

endmodule
"""
pathlib.Path(args.out).write_text(tb)
print(f"xreset: {args.unit}, {len(checked)} control outputs listed, {len(ports)} ports")
