#!/usr/bin/env python3
"""Sources of the top-level testbench with one unit swapped: unit_files.py LIST... --drop F... --add F..."""
import argparse
import pathlib
import sys

parser = argparse.ArgumentParser(description=__doc__)
parser.add_argument("lists", nargs="+")
parser.add_argument("--drop", nargs="*", default=[])
parser.add_argument("--add", nargs="*", default=[])
args = parser.parse_args()


def expand(name):
    files = []
    for line in pathlib.Path(name).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("//"):
            continue
        if line.startswith("-f "):
            files += expand(line[3:].strip())
        else:
            files.append(line)
    return files


files = [name for listing in args.lists for name in expand(listing)]
# A dropped file that is not in the lists means the unit table is out of date
absent = [name for name in args.drop if name not in files]
if absent:
    sys.exit(f"unit_files: not in the file lists: {' '.join(absent)}")
kept = [name for name in files if name not in args.drop]
# The netlist and its wrapper go ahead of the top, which instantiates them
top = next((i for i, name in enumerate(kept) if name.endswith("/ev_top.sv")), len(kept))
print("\n".join(kept[:top] + args.add + kept[top:]))
