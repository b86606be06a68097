#!/usr/bin/env python3
"""Writes a wrapper with an RTL unit's ports around its netlist: unit_wrap.py <unit> <out>"""
import argparse
import pathlib
import re
import sys

parser = argparse.ArgumentParser(description=__doc__)
parser.add_argument("--rtl", required=True, help="RTL source of the unit's module")
parser.add_argument("--module", required=True, help="RTL module the wrapper stands in for")
parser.add_argument("--netlist", required=True, help="flattened netlist from sim_netlist.tcl")
parser.add_argument("--netlist-top", required=True, help="module name of the netlist")
parser.add_argument("--lane-param", help="parameter that selects the netlist when 0, RTL otherwise")
parser.add_argument("--rtl-copy", help="where to write the RTL renamed for the other instances")
parser.add_argument("--interfaces", default="rtl/if", help="folder of the interface sources")
parser.add_argument("--out", required=True)
args = parser.parse_args()

rtl = pathlib.Path(args.rtl).read_text()
header = re.search(rf"^module {args.module}\b.*?^\);\n", rtl, re.S | re.M)
if not header:
    sys.exit(f"no port list of {args.module} in {args.rtl}")

# Netlist ports in declaration order; interface members come out as escaped names
# (\sb.alloc_valid) that stand for the same member reference in the wrapper
netlist = pathlib.Path(args.netlist).read_text()
module = re.search(rf"^module \\?{re.escape(args.netlist_top)}\s*\((.*?)\);", netlist, re.S | re.M)
if not module:
    sys.exit(f"no module {args.netlist_top} in {args.netlist}")
body = netlist[module.end():]
body = body[: body.index("endmodule")]
ports = []
widths = {}
directions = {}
for match in re.finditer(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;", body, re.M):
    direction, high, low, port = match.groups()
    ports.append(port)
    widths[port] = abs(int(high) - int(low)) + 1 if high else 1
    directions[port] = direction

# Interface members that are unpacked arrays come out as one vector with element 0
# in the top bits, which is the order of a left-to-right stream
unpacked = set()
for source in pathlib.Path(args.interfaces).glob("*.sv"):
    text = source.read_text()
    for block in re.finditer(r"^interface (\w+);(.*?)^endinterface", text, re.S | re.M):
        for member in re.finditer(r"^\s*logic\b[^;]*?\b(\w+)\s*\[[^\]]+\]\s*;", block.group(2), re.M):
            unpacked.add((block.group(1), member.group(1)))
port_types = dict((name, kind) for kind, name in
                  re.findall(r"^\s*(ev_\w+_if)\.\w+\s+(\w+)\s*,?\s*$", header.group(0), re.M))
if not ports:
    sys.exit(f"no ports in {args.netlist_top}")
unmapped = [port for port in ports if not re.fullmatch(r"\\?[A-Za-z_]\w*(\[\d+\])?(\.\w+)*", port)]
if unmapped:
    sys.exit(f"ports with no member reference: {' '.join(unmapped)}")

width = max(len(port) for port in ports)
lines = []
streams = []
for index, port in enumerate(ports):
    target = port.lstrip("\\")
    if "." in target and (port_types.get(target.split(".")[0]), target.split(".")[1]) in unpacked:
        if directions[port] != "input":
            sys.exit(f"unpacked interface member {target} is an output of the netlist")
        flat = re.sub(r"\W", "_", target) + "_flat"
        streams.append(f"  logic [{widths[port] - 1}:0] {flat};\n  assign {flat} = {{>>{{{target}}}}};\n")
        target = flat
    name = port + " " if port.startswith("\\") else port
    comma = "," if index < len(ports) - 1 else ""
    lines.append(f"      .{name:<{width + 1}}({target}){comma}")
instance = f"  {args.netlist_top} u_netlist (\n" + "\n".join(lines) + "\n  );\n"

out = [f"// {args.module} replaced by its netlist, written by syn/netlist/unit_wrap.py\n",
       header.group(0), "\n"] + streams + (["\n"] if streams else [])
if args.lane_param:
    # Only the instance with the parameter at 0 was synthesized; the others stay RTL
    if not args.rtl_copy:
        sys.exit("--lane-param needs --rtl-copy")
    copy = re.sub(rf"^module {args.module}\b", f"module {args.module}_rtl", rtl, count=1, flags=re.M)
    pathlib.Path(args.rtl_copy).write_text(copy)
    names = re.findall(r"^\s*(?:input|output)\s+\w+(?:\s+\w+)?\s*(?:\[[^\]]*\]\s*)*(\w+)\s*,?\s*$"
                       r"|^\s*ev_\w+_if\.\w+\s+(\w+)\s*,?\s*$", header.group(0), re.M)
    names = [a or b for a, b in names]
    rtl_lines = [f"        .{name:<{width}}({name}){',' if i < len(names) - 1 else ''}"
                 for i, name in enumerate(names)]
    out.append(f"  if ({args.lane_param} == 0) begin : g_netlist\n")
    out.append("\n".join("  " + line for line in instance.rstrip("\n").split("\n")) + "\n")
    out.append("  end else begin : g_rtl\n")
    out.append(f"    {args.module}_rtl #(\n        .{args.lane_param}({args.lane_param})\n"
               f"    ) u_rtl (\n" + "\n".join(rtl_lines) + "\n    );\n")
    out.append("  end\n")
else:
    out.append(instance)
out.append("\nendmodule\n")
pathlib.Path(args.out).write_text("".join(out))
print(f"unit_wrap: {args.module} -> {args.netlist_top}, {len(ports)} ports")
