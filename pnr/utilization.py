#!/usr/bin/env python3
"""Core utilization of one unit, in percent: utilization.py NETLIST TOP SYNTH_SUMMARY"""
import math
import re
import sys
from pathlib import Path

# Utilization of a unit with few ports
UTILIZATION = 40

# The pins go on M4 (left and right edges) and M5 (top and bottom), both on a 0.048 um track pitch.
# We let the pins take at most two tracks in three, so the router can still step between them.
TRACK_PITCH = 0.048
PIN_SHARE = 2 / 3
# Space between the core and the die edge on each side (the flow's CORE_MARGIN)
MARGIN = 1.0

DECLARATION = re.compile(r"^\s*(input|output|inout)\b\s*(?:wire\b|logic\b)?\s*"
                         r"(?:\[\s*(-?\d+)\s*:\s*(-?\d+)\s*\])?\s*([^;]*)")


def port_bits(netlist, top):
    bits = 0
    inside = False
    with open(netlist) as lines:
        for line in lines:
            if not inside:
                inside = re.match(rf"^\s*module\s+{re.escape(top)}\b", line) is not None
                continue
            if re.match(r"^\s*endmodule\b", line):
                return bits
            match = DECLARATION.match(line)
            if not match:
                continue
            width = 1
            if match.group(2) is not None:
                width = abs(int(match.group(2)) - int(match.group(3))) + 1
            names = [name for name in re.split(r"[,\s)]+", match.group(4)) if name]
            bits += width * len(names)
    sys.exit(f"utilization.py: module {top} not found in {netlist}")


def main():
    netlist, top, summary = sys.argv[1:4]
    figures = {}
    for line in Path(summary).read_text().splitlines():
        name, _, value = line.partition(" ")
        figures[name] = value
    try:
        area = float(figures["cell_area_um2"]) + float(figures["macro_area_um2"])
    except (KeyError, ValueError):
        sys.exit(f"utilization.py: no cell or macro area in {summary}")

    # Side of a square core that holds the cells at the usual utilization, and side of a die
    # whose edges hold the pins
    pins = port_bits(netlist, top)
    if pins == 0:
        sys.exit(f"utilization.py: no ports found for {top} in {netlist}")
    cell_side = math.sqrt(area / (UTILIZATION / 100))
    pin_side = pins * TRACK_PITCH / PIN_SHARE / 4 - 2 * MARGIN
    if pin_side <= cell_side:
        print(UTILIZATION)
    else:
        print(f"{100 * area / pin_side ** 2:.1f}")


if __name__ == "__main__":
    main()
