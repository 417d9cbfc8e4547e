#!/usr/bin/env python3
# =============================================================================
# die_area.py : square die for a unit netlist on ASAP7
# =============================================================================

"""Print DIE_AREA and CORE_AREA corners (um) for a flat netlist.

The die is the largest of three squares: one that holds the cells at the given
utilization, one whose edge holds every port bit at the given pin pitch, and
one with the given smallest core edge.
"""

import argparse
import math
import re
import sys
from pathlib import Path


def lef_sizes(lef_files):
    sizes = {}
    for path in lef_files:
        name = None
        for line in Path(path).read_text().splitlines():
            words = line.split()
            if len(words) >= 2 and words[0] == "MACRO":
                name = words[1]
            elif name and len(words) >= 4 and words[0] == "SIZE" and words[2] == "BY":
                sizes[name] = (float(words[1]), float(words[3]))
                name = None
    return sizes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("lef", nargs="+")
    parser.add_argument("--utilization", type=float, default=0.45)
    parser.add_argument("--macro-halo", type=float, default=2.0)
    parser.add_argument("--pin-pitch", type=float, default=0.096)
    parser.add_argument("--margin", type=float, default=2.0)
    parser.add_argument("--min-core", type=float, default=10.0)
    args = parser.parse_args()

    sizes = lef_sizes(args.lef)
    text = Path(args.netlist).read_text()

    # Port bits of the top module
    port_bits = 0
    for match in re.finditer(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?([^;]+);", text, re.M):
        names = [n for n in match.group(4).split(",") if n.strip()]
        width = abs(int(match.group(2)) - int(match.group(3))) + 1 if match.group(2) else 1
        port_bits += width * len(names)

    # Cell and macro area
    cell_area = 0.0
    macro_area = 0.0
    unknown = set()
    for match in re.finditer(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[\w$\[\]./]+)\s*\(", text, re.M):
        cell = match.group(1)
        if cell == "module":
            continue
        if cell not in sizes:
            unknown.add(cell)
            continue
        width, height = sizes[cell]
        if cell.startswith("fake"):
            halo = 2 * args.macro_halo
            macro_area += (width + halo) * (height + halo)
        else:
            cell_area += width * height
    if unknown:
        sys.exit(f"die_area.py: cells without a LEF size: {' '.join(sorted(unknown))}")

    by_cells = math.sqrt(cell_area / args.utilization + macro_area * 1.3)
    by_pins = port_bits * args.pin_pitch * 1.25 / 4
    core = math.ceil(max(by_cells, by_pins, args.min_core))
    die = core + 2 * args.margin
    print(f"0 0 {die} {die} {args.margin} {args.margin} {core + args.margin} {core + args.margin}")


if __name__ == "__main__":
    main()
