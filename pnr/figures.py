#!/usr/bin/env python3
"""Table of the layout figures of every unit: figures.py PNR_DIR"""
import re
import sys
from pathlib import Path

COLUMNS = [("cells", "cells"), ("macros", "macros"), ("cell_area_um2", "area"),
           ("setup_slack_WC", "setup_WC"), ("hold_slack_WC", "hold_WC"),
           ("setup_slack_BC", "setup_BC"), ("hold_slack_BC", "hold_BC"),
           ("clock_period_ps", "period"), ("drc_violations", "drc"), ("routed_nets", "routed"),
           ("open_nets", "open")]

out = Path(sys.argv[1])
summary = (out / "summary.txt").read_text() if (out / "summary.txt").exists() else ""

print(" ".join(f"{name:>9}" for name in ["build", "unit"] + [title for _, title in COLUMNS])
      + "    layout     equiv")
for build_dir in sorted(path for path in out.iterdir() if path.is_dir() and path.name != "src"):
    for unit_dir in sorted(build_dir.glob("cal_*")):
        figures = {}
        layout = unit_dir / "layout.txt"
        if layout.exists():
            for line in layout.read_text().splitlines():
                match = re.fullmatch(r"(\w+) (\S+)", line)
                if match:
                    figures[match.group(1)] = match.group(2)
        checks = re.search(rf"^(PASS|FAIL) layout {build_dir.name} {unit_dir.name}\b", summary,
                           re.MULTILINE)
        equiv = re.search(rf"^(PASS|FAIL) equiv {build_dir.name} {unit_dir.name}\b", summary,
                          re.MULTILINE)
        row = [build_dir.name, unit_dir.name.removeprefix("cal_")]
        row += [figures.get(key, "-") for key, _ in COLUMNS]
        row.append(checks.group(1) if checks else "-")
        row.append(equiv.group(1) if equiv else "-")
        print(" ".join(f"{value:>9}" for value in row))
