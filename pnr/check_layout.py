#!/usr/bin/env python3
"""Reads the reports of one finished layout and fails on a miss: check_layout.py REPORTS_DIR"""
import math
import re
import sys
from pathlib import Path

# The stated clock, 425 MHz
CLOCK_PERIOD_PS = 2353

SLACKS = ["setup_slack_WC", "hold_slack_WC", "setup_slack_BC", "hold_slack_BC"]
COUNTS = {
    "inputs_without_delay": "input ports without both a min and a max delay",
    "outputs_without_delay": "output ports without both a min and a max delay",
    "unclocked_register_pins": "register clock pins that no clock reaches",
    "unconstrained_endpoints": "unconstrained endpoints",
    "max_slew_violations": "max slew violations",
    "max_capacitance_violations": "max capacitance violations",
    "max_fanout_violations": "max fanout violations",
    "open_nets": "nets not routed",
}
KEYS = SLACKS + ["clocks", "clock_period_ps"] + list(COUNTS) + [
    "routed_nets", "cells", "macros", "cell_area_um2"]
NUMBER = r"-?[0-9]+(?:\.[0-9]+)?|-?inf"


def main():
    reports = Path(sys.argv[1])
    misses = []

    # Figures of the final report step
    figures = {}
    failed = set()
    checks = reports / "layout_checks.txt"
    if not checks.exists():
        misses.append("no figures: the final report step did not finish")
    for line in (checks.read_text() if checks.exists() else "").splitlines():
        error = re.fullmatch(r"(\w+) error (.*)", line.strip())
        match = re.fullmatch(rf"(\w+) ({NUMBER})", line.strip(), re.IGNORECASE)
        if error:
            failed.add(error.group(1))
            misses.append(f"query of {error.group(1)} failed: {error.group(2)}")
        elif not match:
            misses.append(f"unparsed line in layout_checks.txt: {line!r}")
        elif match.group(1) in figures:
            misses.append(f"figure {match.group(1)} given twice")
        else:
            figures[match.group(1)] = float(match.group(2))
    for key in KEYS:
        if key not in figures and key not in failed:
            misses.append(f"no figure {key}")

    # Router DRC report, one block per violation
    drc = reports / "5_route_drc.rpt"
    if drc.exists():
        drc_text = drc.read_text()
        figures["drc_violations"] = len(re.findall(r"^\s*violation type", drc_text, re.MULTILINE))
        if drc_text.strip() and figures["drc_violations"] == 0:
            misses.append("unparsed router DRC report")
    else:
        misses.append("no router DRC report")

    # The slack of a timed path stays below one period. A larger one, such as the timer's
    # infinity, means that nothing was timed.
    for key in SLACKS:
        if key in figures and not (math.isfinite(figures[key]) and figures[key] < CLOCK_PERIOD_PS):
            misses.append(f"{key} {figures[key]:g} ps is not the slack of a timed path")
        elif key in figures and figures[key] < 0:
            misses.append(f"{key} {figures[key]:.1f} ps")
    if "clocks" in figures and figures["clocks"] != 1:
        misses.append(f"{figures['clocks']:g} clocks where clk alone is stated")
    if "clock_period_ps" in figures and figures["clock_period_ps"] != CLOCK_PERIOD_PS:
        misses.append(f"clock period {figures['clock_period_ps']:g} ps, not {CLOCK_PERIOD_PS} ps")
    for key, text in COUNTS.items():
        if key in figures and figures[key] != 0:
            misses.append(f"{figures[key]:g} {text}")
    if figures.get("routed_nets", 1) <= 0:
        misses.append("no routed nets")
    if figures.get("drc_violations", 0) != 0:
        misses.append(f"{figures['drc_violations']} router DRC violations")

    for key, value in figures.items():
        print(f"{key} {value:g}")

    if misses:
        for miss in misses:
            print(f"MISS {miss}")
        # Failing paths (start point, end point and slack) by corner and check, then the objects
        # behind each broken constraint check or limit
        paths = reports / "failing_paths.txt"
        if paths.exists():
            group = ""
            for line in paths.read_text().splitlines():
                if line.startswith(("corner ", "check ")):
                    group = line.split(" ", 1)[1]
                elif line.strip() and not line.startswith(
                        ("No paths", "-", "Startpoint", "max ", "Pin ")):
                    print(f"PATH {group}: {line.strip()}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
