#!/usr/bin/env python3
"""Reads the reports of one finished layout and fails on a miss: check_layout.py REPORTS_DIR"""
import re
import sys
from pathlib import Path

KEYS = ["setup_slack_WC", "hold_slack_WC", "setup_slack_BC", "hold_slack_BC",
        "routed_nets", "open_nets", "cells", "macros", "cell_area_um2"]


def main():
    reports = Path(sys.argv[1])
    misses = []

    # Figures of the final report step
    figures = {}
    checks = reports / "layout_checks.txt"
    if not checks.exists():
        misses.append("no figures: the final report step did not finish")
    for line in (checks.read_text() if checks.exists() else "").splitlines():
        match = re.fullmatch(r"(\w+) (-?[0-9.]+|-?inf)", line.strip(), re.IGNORECASE)
        if not match:
            misses.append(f"unparsed line in layout_checks.txt: {line!r}")
            continue
        figures[match.group(1)] = float(match.group(2))
    for key in KEYS:
        if key not in figures:
            misses.append(f"no figure {key}")

    # Router DRC report, one block per violation
    drc_text = (reports / "5_route_drc.rpt").read_text()
    figures["drc_violations"] = len(re.findall(r"^\s*violation type", drc_text, re.MULTILINE))
    if drc_text.strip() and figures["drc_violations"] == 0:
        misses.append("unparsed router DRC report")

    for key in ("setup_slack_WC", "hold_slack_WC", "setup_slack_BC", "hold_slack_BC"):
        if key in figures and not figures[key] >= 0:
            misses.append(f"{key} {figures[key]:.1f} ps")
    if figures.get("open_nets", 0) != 0:
        misses.append(f"{figures['open_nets']:g} nets not routed")
    if figures.get("routed_nets", 1) <= 0:
        misses.append("no routed nets")
    if figures["drc_violations"] != 0:
        misses.append(f"{figures['drc_violations']} router DRC violations")

    for key, value in figures.items():
        print(f"{key} {value:g}")

    if misses:
        for miss in misses:
            print(f"MISS {miss}")
        # Failing paths: start point, end point and slack, by corner and check
        paths = reports / "failing_paths.txt"
        if paths.exists():
            group = ""
            for line in paths.read_text().splitlines():
                if line.startswith("corner "):
                    group = line.split(" ", 1)[1]
                elif line.strip() and not line.startswith(("No paths", "-", "Startpoint")):
                    print(f"PATH {group}: {line.strip()}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
