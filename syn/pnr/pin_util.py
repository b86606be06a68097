#!/usr/bin/env python3
"""Core utilization for a block: pin_util.py <synth_stat.txt> <set utilization>"""
import math
import pathlib
import re
import sys

# place_pins takes every second M4 and M5 track around the die, which gave
# 2,588 positions on a 63.66 µm die and 3,068 on a 75.12 µm one
POSITIONS_PER_UM = 40.6
SPARE = 1.05
CORE_MARGIN_UM = 2.0


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: pin_util.py <synth_stat.txt> <set utilization>")
    stat = pathlib.Path(sys.argv[1])
    ceiling = int(sys.argv[2])

    # Synthesis itself runs before its statistics exist and does not use
    # the figure, so the set utilization stands until then
    if not stat.exists():
        print(ceiling)
        return

    text = stat.read_text(errors="replace")
    bits = re.search(r"^\s+(\d+)\s+-\s+port bits$", text, re.M)
    area = re.search(r"^\s+Chip area for module '[^']*': ([\d.]+)$", text, re.M)
    if not bits or not area:
        sys.exit(f"{stat} has no port bit count or chip area")
    bits = int(bits.group(1))
    area = float(area.group(1))

    # Largest core side whose die still leaves too few positions for the
    # port bits, and the utilization that makes the core that size
    die = SPARE * bits / POSITIONS_PER_UM
    core = die - 2 * CORE_MARGIN_UM
    if core <= 0:
        print(ceiling)
        return
    fitting = math.floor(100 * area / core**2)
    print(max(1, min(ceiling, fitting)))


main()
