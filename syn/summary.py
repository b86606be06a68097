#!/usr/bin/env python3
"""Cells per unit and the worst paths of a synthesis run: summary.py <run folder>"""
import collections
import pathlib
import re
import sys

NUMBER = r"[\d.]+(?:[eE][+-]?\d+)?"

folder = pathlib.Path(sys.argv[1])
stat = (folder / "stat.txt").read_text()
timing = (folder / "timing.rpt").read_text()

# Cells per kept module from the hierarchy section, where only the top counts its
# submodules; a flat design has only its own module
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
print("cells per module, the top with everything below it, others their own (cells, area um2, own flops, module)")
for cells, area, name in units:
    print(f"  {int(cells):9d} {float(area):12.1f} {flops.get(name, 0):7d}  {name}")
totals = stat.split("=== design hierarchy ===")[-1]
for count, name in re.findall(rf"^\s+(\d+)\s+{NUMBER}\s+(fake\S+)$", totals, re.M):
    print(f"  {name}: {count} macros")


def unit(pin):
    """The two outer instance levels of a pin, lanes folded, or port"""
    parts = pin.replace("\\", "").split("/")[:-2]
    if not parts:
        return "top" if "/" in pin else "port"
    return re.sub(r"g_lane\[\d\]", "g_lane[*]", "/".join(parts[:2]))


# Worst paths in full: start, end, slack and the cells between them
if "\nendpoints\n" not in timing or "\nsummary\n" not in timing:
    sys.exit("timing.rpt lacks its endpoints or summary section")
full, rest = timing.split("\nendpoints\n", 1)
endpoints = rest.split("\nsummary\n", 1)[0]
rows = []
for path in re.split(r"\n(?=Startpoint: )", full):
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

# One line per endpoint within 1 ns of failing
ends = []
for line in endpoints.splitlines():
    fields = line.split()
    if len(fields) == 5 and re.fullmatch(r"-?[\d.]+", fields[4]):
        ends.append((float(fields[4]), fields[0], fields[2]))
    elif line.strip() == "No paths found.":
        # every endpoint has more than 1 ns of slack
        continue
    elif line.strip() and not line.startswith(("Startpoint", "---")):
        sys.exit(f"unparsed endpoint line: {line}")

print(f"worst slack {worst.group(1)} ps, total negative slack {tns.group(1)} ps, "
      f"{sum(1 for slack, *_ in ends if slack < 0)} failing endpoints")
print("worst paths (slack ps, levels, start, end)")
for slack, start, end, levels in sorted(rows)[:30]:
    print(f"  {slack:8.1f} {levels:4d}  {start}  ->  {end}")

per_unit = collections.defaultdict(list)
for slack, start, end in ends:
    per_unit[unit(end)].append((slack, start, end))
print("endpoints under 1 ns of slack per unit of the endpoint (worst ps, failing, count, unit, worst start)")
for name, items in sorted(per_unit.items(), key=lambda item: min(item[1])[0]):
    slack, start, _ = min(items)
    failing = sum(1 for item in items if item[0] < 0)
    print(f"  {slack:8.1f} {failing:6d} {len(items):6d}  {name}  from {start}")
print("worst paths between units (slack ps, start, end)")
crossing = sorted(item for item in ends if unit(item[1]) != unit(item[2]))
for slack, start, end in crossing[:20]:
    print(f"  {slack:8.1f}  {start}  ->  {end}")
