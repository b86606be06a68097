#!/usr/bin/env python3
"""Cells per unit and the worst paths of a synthesis run: summary.py <run folder>"""
import pathlib
import re
import sys

NUMBER = r"[\d.]+(?:[eE][+-]?\d+)?"

folder = pathlib.Path(sys.argv[1])
stat = (folder / "stat.txt").read_text()
timing = (folder / "timing.rpt").read_text()

# Cells per kept module, submodules included, from the hierarchy section; a
# flat design has only its own module
flops = {}
local = {}
for match in re.finditer(r"=== (\S+) ===\n(.*?)(?==== |\Z)", stat, re.S):
    name, body = match.groups()
    flops[name] = sum(int(n) for n in re.findall(rf"^\s+(\d+)\s+{NUMBER}\s+DFF\S+$", body, re.M))
    cells = re.search(rf"^\s+(\d+)\s+({NUMBER})\s+cells$", body, re.M)
    if cells:
        local[name] = (cells.group(1), cells.group(2))
if "=== design hierarchy ===" in stat:
    block = stat.split("=== design hierarchy ===")[1].split("Count including")[1]
    units = re.findall(rf"^\s+(\d+)\s+({NUMBER})\s+(\S+)$", block, re.M)
else:
    units = [(cells, area, name) for name, (cells, area) in local.items()]
if not units:
    sys.exit("no cell counts in stat.txt")
print("cells per unit, submodules included (cells, area um2, own flops, module)")
for cells, area, name in units:
    print(f"  {int(cells):9d} {float(area):12.1f} {flops.get(name, 0):7d}  {name}")
for count, name in re.findall(rf"^\s+(\d+)\s+{NUMBER}\s+(fake\S+)$", stat, re.M):
    print(f"  {name}: {count} macros")

# Paths: start, end, slack and the number of cells between them
paths = re.split(r"\n(?=Startpoint: )", timing)
rows = []
for path in paths:
    start = re.search(r"Startpoint: (\S+)", path)
    end = re.search(r"Endpoint: (\S+)", path)
    slack = re.search(r"^\s*(-?[\d.]+)\s+slack", path, re.M)
    if not (start and end and slack):
        continue
    arrival = path.split("data arrival time")[0]
    levels = len(re.findall(r"^\s+[\d.-]+\s+[\d.-]+ [\^v] \S+/\S+ \((?!DFF)\S+\)$", arrival, re.M))
    rows.append((float(slack.group(1)), start.group(1), end.group(1), levels))
if not rows:
    sys.exit("no timing paths found in timing.rpt")
worst = re.search(r"worst slack (?:max )?(-?[\d.]+)", timing)
tns = re.search(r"tns (?:max )?(-?[\d.]+)", timing)
if not (worst and tns):
    sys.exit("no worst slack or tns in timing.rpt")
failing = sum(1 for slack, *_ in rows if slack < 0)
print(f"worst slack {worst.group(1)} ps, total negative slack {tns.group(1)} ps, "
      f"{failing} of the {len(rows)} reported endpoints fail")
print("worst paths (slack ps, levels, start, end)")
for slack, start, end, levels in sorted(rows)[:40]:
    print(f"  {slack:8.1f} {levels:4d}  {start}  ->  {end}")
