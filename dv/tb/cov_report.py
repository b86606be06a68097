#!/usr/bin/env python3
"""Sums Verilator coverage data files and prints the bins hit per cover point and cross."""
import collections
import re
import sys

FIELD = re.compile("\x01([^\x02]+)\x02([^\x01]*)")
RECORD = re.compile(r"^C '(.*)' (\d+)$")


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: cov_report.py <coverage.dat>...")
    counts = collections.OrderedDict()
    for path in sys.argv[1:]:
        with open(path, errors="replace") as data:
            for line in data:
                line = line.rstrip("\n")
                if line.startswith("#") or not line:
                    continue
                match = RECORD.match(line)
                if not match:
                    sys.exit(f"{path}: unparsed line: {line[:80]}")
                fields = dict(FIELD.findall(match.group(1)))
                if fields.get("t") != "covergroup":
                    continue
                name = fields.get("h")
                if not name:
                    sys.exit(f"{path}: covergroup record without a name")
                counts[name] = counts.get(name, 0) + int(match.group(2))
    if not counts:
        sys.exit("no covergroup records in the coverage data")

    points = collections.OrderedDict()
    for name, count in counts.items():
        point, _, bin_name = name.rpartition(".")
        points.setdefault(point, []).append((bin_name, count))
    print(f"coverage of {len(sys.argv) - 1} runs (bins hit / bins)")
    for point, bins in points.items():
        missed = [name for name, count in bins if count == 0]
        print(f"{point:40s} {len(bins) - len(missed):4d} / {len(bins):4d}")
        if missed and len(missed) <= 12:
            print(f"    not hit: {' '.join(missed)}")
        elif missed:
            print(f"    not hit: {' '.join(missed[:12])} and {len(missed) - 12} more")


if __name__ == "__main__":
    main()
