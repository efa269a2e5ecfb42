#!/usr/bin/env python3
"""Core utilization of one unit, lowered where its port bits need a longer die edge."""

import math
import re
import sys
from pathlib import Path

# Utilization of a unit whose die edge holds its pins
UTILIZATION = 45.0

# Edge length per pin position. The router's pin grid on ASAP7 gives about
# 9.5 positions per micrometre of die edge, and 8 leaves room for the corners
# and for pins that the placer cannot put side by side.
EDGE_PER_PIN_UM = 1 / 8

# Smallest core side. The power grid needs room for its straps on M6, and a
# core of a few micrometres has none.
CORE_SIDE_MIN_UM = 10.0


def port_bits(netlist, unit):
    text = netlist.read_text()
    match = re.search(r"^module\s+%s\s*\(.*?\);(.*?)^\s*(wire|endmodule|\S+\s+\S+\s*\()" % re.escape(unit),
                      text, re.S | re.M)
    if not match:
        sys.exit(f"floorplan: module {unit} not found in {netlist}")
    bits = 0
    for line in match.group(1).splitlines():
        port = re.match(r"\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?\S+;", line)
        if port:
            bits += abs(int(port.group(2)) - int(port.group(3))) + 1 if port.group(2) else 1
    if bits == 0:
        sys.exit(f"floorplan: no port of {unit} found in {netlist}")
    return bits


def cell_area(results):
    if not results.exists():
        sys.exit(f"floorplan: no {results}")
    match = re.search(r"^area\s+([0-9.]+)\s*$", results.read_text(), re.M)
    if not match:
        sys.exit(f"floorplan: no area in {results}")
    return float(match.group(1))


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: floorplan.py NETLIST UNIT CORE_MARGIN_UM")
    netlist = Path(sys.argv[1])
    unit = sys.argv[2]
    margin = float(sys.argv[3])
    if not netlist.exists():
        sys.exit(f"floorplan: no {netlist}")
    bits = port_bits(netlist, unit)
    area = cell_area(netlist.parent / "results.txt")

    # Take the larger of the core that the pins need and the smallest core
    core_side = max(bits * EDGE_PER_PIN_UM / 4 - 2 * margin, CORE_SIDE_MIN_UM)
    utilization = min(UTILIZATION, 100 * area / core_side**2)
    print(f"{math.floor(utilization * 10) / 10:.1f}")


if __name__ == "__main__":
    main()
