#!/usr/bin/env python3
"""RTL line and branch coverage and cover points from merged Verilator coverage data."""
import argparse
import collections
import fnmatch
import os
import re
import sys

TARGET_PERCENT = 90.0
CODE_TYPES = ("line", "branch")
# Verilator files some arms as line points named after the arm, not as branch points: every case
# item, the first arm of an if/else-if chain and some if/else pairs. Every arm counts as a branch.
ARM_NAMES = ("if", "else", "elsif", "cond_then", "cond_else", "case")
PLAN_PREFIX = "cov_"
# Each block has its own benches, merged data and figures. The library wrappers of rtl/lib count in
# both, each time as that block's own benches reach them.
BLOCKS = (("planner", ("rtl/flagship.f", "rtl/reduced.f")),
          ("polar", ("rtl/polar_decoder.f",)))
CPU_PATTERN = re.compile(r"([0-9.]+) cpu s")
VERDICTS = {"builds": ("BUILD", "BUILD-FAIL"), "runs": ("PASS", "FAIL", "KNOWN")}


def parse_lines(spec):
    lines = set()
    for part in spec.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path):
    """Points keyed by source position, summed over instances and builds."""
    points = {}
    with open(path) as data:
        for row in data:
            if row.startswith("#") or not row.strip():
                continue
            if not row.startswith("C '"):
                raise ValueError("unparsed coverage line: " + row[:80])
            key, count = row[3:].rstrip("\n").rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01")[1:])
            ident = (fields.get("f", ""), int(fields.get("l", 0)), int(fields.get("n", 0)),
                     fields.get("t", ""), fields.get("o", ""), fields.get("bin", ""),
                     fields.get("page", "").split("/")[0])
            point = points.setdefault(ident, {"count": 0, "lines": set(), "name": ""})
            point["count"] += int(count)
            lines = parse_lines(fields.get("S", ""))
            if not lines and ident[3] == "line":
                lines = {ident[1]}
            point["lines"] |= lines
            point["name"] = fields.get("h", "")
    return points


def read_exclusions(path):
    exclusions = []
    with open(path) as listing:
        for number, row in enumerate(listing, 1):
            if not row.strip() or row.lstrip().startswith("#"):
                continue
            parts = [part.strip() for part in row.split("|")]
            match = re.fullmatch(r"(\S+):(\d+)(?:-(\d+))?(?:\s+(\w+))?", parts[0])
            entry = {"where": parts[0], "row": number, "problem": ""}
            if len(parts) != 3 or not match or not parts[1] or not parts[2]:
                entry["problem"] = "not of the form file:first[-last] [point] | text | reason"
                exclusions.append(entry)
                continue
            entry.update(file=match.group(1), first=int(match.group(2)),
                         last=int(match.group(3) or match.group(2)), point=match.group(4) or "",
                         text=parts[1],
                         reason=parts[2], used=0)
            exclusions.append(entry)
    return exclusions


def check_exclusion_text(entry):
    """The text must still sit on the first line, so a shifted exclusion cannot hide new code."""
    if entry["problem"]:
        return
    if not os.path.isfile(entry["file"]):
        entry["problem"] = "file not found"
        return
    with open(entry["file"]) as source:
        text = source.read().split("\n")
    if entry["first"] > len(text) or entry["last"] < entry["first"]:
        entry["problem"] = "line range outside the file"
    elif " ".join(entry["text"].split()) not in " ".join(text[entry["first"] - 1].split()):
        entry["problem"] = "text not found on line %d" % entry["first"]


def block_of(path):
    return "polar" if path.startswith(("rtl/polar/", "dv/polar/")) else "planner"


def counts_in(block, path):
    return path.startswith("rtl/") and (block_of(path) == block or path.startswith("rtl/lib/"))


def unit_of(path):
    parts = path.split("/")
    if parts[1] == "polar":
        return "/".join(parts[1:3]) if len(parts) > 3 else "polar"
    return parts[1] if len(parts) > 2 else "top"


def ranges(numbers):
    numbers = sorted(numbers)
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(str(a) if a == b else "%d-%d" % (a, b) for a, b in spans)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def read_plan(path):
    """Expected cover points: label, file, and the build, test and seed meant to hit it."""
    plan = []
    with open(path) as listing:
        for number, row in enumerate(listing, 1):
            if not row.strip() or row.lstrip().startswith("#"):
                continue
            fields = row.split()
            entry = {"row": number, "problem": ""}
            if len(fields) != 5:
                entry.update(label=fields[0], where="", test="",
                             problem="not of the form label file build test seed")
            else:
                entry.update(label=fields[0], where=fields[1], test=" ".join(fields[2:]))
            plan.append(entry)
    return plan


def plan_points(points):
    """Labelled cover properties and covergroup bins, keyed by file and name."""
    found = collections.defaultdict(int)
    for ident, point in points.items():
        path, kind, name = ident[0], ident[3], ident[4]
        if kind == "user" and name.startswith(PLAN_PREFIX):
            found[(path, name)] += point["count"]
        elif kind == "covergroup":
            found[(path, point["name"])] += point["count"]
    return found


def plan_matches(entry, found):
    return sorted(key for key in found
                  if key[0] == entry["where"] and fnmatch.fnmatchcase(key[1], entry["label"]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, action="append", metavar="BLOCK=FILE")
    parser.add_argument("--benches", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--builds", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--run-data", required=True)
    args = parser.parse_args()

    out = []

    def say(text=""):
        out.append(text)
        print(text)

    tally = {"passed": 0, "failed": 0}

    def verdict(ok, text=None):
        tally["passed" if ok else "failed"] += 1
        if text is not None:
            say(text)

    with open(args.benches) as listing:
        bench_block = dict(row.split()[:2] for row in listing if row.strip())
    data_files = dict(item.split("=", 1) for item in args.data)

    # Builds and runs, with their CPU time (user and system) per block
    cpu = collections.defaultdict(float)
    verdicts = collections.defaultdict(collections.Counter)
    for kind, path in (("builds", args.builds), ("runs", args.runs)):
        with open(path) as rows:
            for row in rows:
                if not row.strip():
                    continue
                fields = row.split()
                block = bench_block.get(fields[1], "") if len(fields) > 1 else ""
                if not block or fields[0] not in VERDICTS[kind]:
                    verdict(False, "FAIL unparsed line of %s: %s" % (path, row.rstrip()))
                    continue
                seconds = CPU_PATTERN.search(row)
                cpu[(block, kind)] += float(seconds.group(1)) if seconds else 0.0
                if kind == "builds":
                    if fields[0] == "BUILD-FAIL":
                        verdict(False, row.rstrip())
                else:
                    verdicts[block][fields[0]] += 1

    exclusions = read_exclusions(args.exclusions)
    for entry in exclusions:
        check_exclusion_text(entry)
    excluded_lines = collections.defaultdict(set)
    for entry in exclusions:
        if not entry["problem"] and not entry["point"]:
            excluded_lines[entry["file"]].update(range(entry["first"], entry["last"] + 1))

    plan = read_plan(args.plan)
    with open(args.tests) as listing:
        listed_tests = {" ".join(row.split()[:3]) for row in listing if row.strip()}
    run_points = {}

    for block, file_lists in BLOCKS:
        say()
        say("== %s" % block)
        counts = verdicts[block]
        runs_failed = sum(counts.values()) - counts["PASS"] - counts["KNOWN"]
        tally["passed"] += counts["PASS"]
        tally["failed"] += runs_failed
        say("runs: %d passed, %d failed, %d failing as listed known issues; only passing runs merged"
            % (counts["PASS"], runs_failed, counts["KNOWN"]))
        if block not in data_files or not os.path.isfile(data_files[block]):
            verdict(False, "FAIL no merged coverage data for %s" % block)
            continue
        points = read_points(data_files[block])

        # RTL lines and branches, after exclusions. A range without a point name also removes its
        # source lines.
        line_hits = {}
        branches = {}
        for ident, point in points.items():
            path, line, _, kind, name = ident[:5]
            if kind not in CODE_TYPES or not counts_in(block, path):
                continue
            hit_exclusion = False
            for entry in exclusions:
                if not entry["problem"] and entry["file"] == path and \
                        entry["first"] <= line <= entry["last"] and entry["point"] in ("", name):
                    entry["used"] += 1
                    hit_exclusion = True
            if hit_exclusion:
                continue
            for source_line in point["lines"] - excluded_lines[path]:
                key = (path, source_line)
                line_hits[key] = line_hits.get(key, False) or point["count"] > 0
            if kind == "branch" or name in ARM_NAMES:
                branches[ident] = point["count"] > 0

        # Every unit of the block's shipped file lists must have been measured
        listed_units = set()
        for listing in file_lists:
            with open(listing) as names:
                listed_units.update(unit_of(name.strip()) for name in names
                                    if name.strip().startswith("rtl/")
                                    and counts_in(block, name.strip()))

        units = collections.defaultdict(lambda: [0, 0, 0, 0])
        for (path, _), hit in line_hits.items():
            units[unit_of(path)][0] += hit
            units[unit_of(path)][1] += 1
        for ident, hit in branches.items():
            units[unit_of(ident[0])][2] += hit
            units[unit_of(ident[0])][3] += 1

        say()
        say("%-14s %16s %16s" % ("unit", "lines", "branches"))
        totals = [0, 0, 0, 0]
        for unit in sorted(units):
            figures = units[unit]
            totals = [a + b for a, b in zip(totals, figures)]
            say("%-14s %6d/%-5d %5.1f%% %6d/%-5d %5.1f%%"
                % (unit, figures[0], figures[1], percent(figures[0], figures[1]),
                   figures[2], figures[3], percent(figures[2], figures[3])))
        for unit in sorted(listed_units - set(units)):
            verdict(False, "FAIL %s not measured" % unit)
        line_percent = percent(totals[0], totals[1])
        branch_percent = percent(totals[2], totals[3])
        say("%-14s %6d/%-5d %5.1f%% %6d/%-5d %5.1f%%"
            % ("total " + block, totals[0], totals[1], line_percent, totals[2], totals[3],
               branch_percent))

        for what, value, total in (("line", line_percent, totals[1]),
                                   ("branch", branch_percent, totals[3])):
            if total and value >= TARGET_PERCENT:
                verdict(True)
            else:
                verdict(False, "FAIL %s %s coverage %.1f%% of %d, target %.0f%%"
                        % (block, what, value, total, TARGET_PERCENT))

        # Gaps
        say()
        gaps = collections.defaultdict(set)
        for (path, line), hit in line_hits.items():
            if not hit:
                gaps[path].add(line)
        say("unreached RTL lines:")
        for path in sorted(gaps):
            say("  %s:%s" % (path, ranges(gaps[path])))
        say("untaken RTL branches:")
        for ident in sorted(branches):
            if not branches[ident]:
                say("  %s:%d %s" % (ident[0], ident[1], ident[4]))

        # Cover points of the test plan. Every expected point must be in the data and hit, and
        # every labelled point or covergroup bin in the data must be expected. Each point is also
        # looked up in the data of the run named for it, which is only reported.
        say()
        found = {key: hits for key, hits in plan_points(points).items()
                 if block_of(key[0]) == block}
        claimed = set()
        unhit = []
        say("cover points of the test plan (hits, then hits in the named run):")
        for entry in plan:
            if entry["problem"]:
                if block == BLOCKS[0][0]:
                    verdict(False, "  FAIL row %d of the plan: %s" % (entry["row"], entry["problem"]))
                continue
            if block_of(entry["where"]) != block:
                continue
            if entry["test"] not in listed_tests:
                verdict(False, "  FAIL %s: test %s is not in the test lists"
                        % (entry["label"], entry["test"]))
            matches = plan_matches(entry, found)
            if not matches:
                unhit.append(entry["label"])
                verdict(False, "  FAIL missing  %s (%s), not in the coverage data"
                        % (entry["label"], entry["where"]))
                continue
            if entry["test"] not in run_points:
                name = "_".join(entry["test"].split()) + ".dat"
                path = os.path.join(args.run_data, name)
                run_points[entry["test"]] = plan_points(read_points(path)) \
                    if os.path.isfile(path) else None
            own = run_points[entry["test"]]
            for key in matches:
                claimed.add(key)
                own_hits = "no run data" if own is None else str(own.get(key, 0))
                if found[key] > 0:
                    verdict(True, "  %8d %11s  %s (%s)" % (found[key], own_hits, key[1], key[0]))
                else:
                    unhit.append(key[1])
                    verdict(False, "  FAIL %3d %11s  %s (%s), meant for %s"
                            % (0, own_hits, key[1], key[0], entry["test"]))
        for key in sorted(set(found) - claimed):
            verdict(False, "  FAIL %s (%s) is in the data but not in the plan" % (key[1], key[0]))
        if unhit:
            say("unhit or missing cover points: %s" % " ".join(unhit))

        # Other cover properties, such as the unlabelled port-level ones of the testbench
        say()
        others = sorted((ident, point) for ident, point in points.items()
                        if ident[3] == "user" and not ident[4].startswith(PLAN_PREFIX)
                        and block_of(ident[0]) == block)
        say("other cover points:" if others else "other cover points: none")
        for ident, point in others:
            label = point["name"] or " ".join(filter(None, (ident[4], ident[5])))
            if point["count"] > 0:
                verdict(True, "  %8d  %s (%s:%d)" % (point["count"], label, ident[0], ident[1]))
            else:
                verdict(False, "  FAIL 0  %s (%s:%d)" % (label, ident[0], ident[1]))

    # Exclusions, over both blocks
    say()
    for entry in exclusions:
        if not entry["problem"] and entry["used"] == 0:
            entry["problem"] = "matches no coverage point"
    good = [entry for entry in exclusions if not entry["problem"]]
    say("exclusions: %d in use" % len(good))
    for entry in exclusions:
        if entry["problem"]:
            verdict(False, "FAIL exclusion %s (row %d): %s" % (entry["where"], entry["row"],
                                                               entry["problem"]))
        else:
            verdict(True)

    say()
    say("CPU seconds (user and system) of the coverage step:")
    say("%-10s %10s %10s" % ("block", "builds", "runs"))
    for block in sorted({block for block, _ in cpu}):
        say("%-10s %10.0f %10.0f" % (block, cpu[(block, "builds")], cpu[(block, "runs")]))

    say()
    say("%d passed, %d failed" % (tally["passed"], tally["failed"]))
    with open(args.report, "w") as report:
        report.write("\n".join(out) + "\n")
    return 1 if tally["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
