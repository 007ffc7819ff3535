#!/usr/bin/env python3
"""Table of routed layouts from the flow's reports."""

import argparse
import json
import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class MissingSection(Exception):
    pass


def read_summary(path):
    if not path.is_file():
        raise MissingSection(f"{path} is missing")
    fields = {}

    def put(key, value):
        if key in fields:
            raise MissingSection(f"{path}: {key} given twice")
        fields[key] = value

    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "routed" and len(words) == 2:
            put("routed", words[1] == "1")
        elif words[0] == "area" and len(words) == 2:
            put("area", float(words[1]))
        elif words[0] == "die" and len(words) == 3:
            put("die", (float(words[1]), float(words[2])))
        elif words[0] == "corner" and len(words) == 6 and words[2] == "setup" and words[4] == "hold":
            put(f"{words[1]} setup", slack(path, words[1], words[3]))
            put(f"{words[1]} hold", slack(path, words[1], words[5]))
        else:
            raise MissingSection(f"{path}: unparsed line '{line}'")
    needed = ["routed", "area", "die"] + [f"{c} {k}" for c in CORNERS for k in ("setup", "hold")]
    for key in needed:
        if key not in fields:
            raise MissingSection(f"{path}: no {key}")
    return fields


def slack(path, corner, text):
    # A corner with no timed path reports a huge or undefined slack, which
    # must not pass. A slack printed as -0.0 was negative before rounding.
    value = float(text)
    if not math.isfinite(value) or abs(value) >= 1e6:
        raise MissingSection(f"{path}: corner {corner} has no timed path ({text})")
    return value


def negative(value):
    return value < 0 or math.copysign(1.0, value) < 0


def count_drc(path, metrics):
    # The router writes one block per violation, each opened by its type, and
    # caps the report, so its own count in the step's metrics must agree
    if not path.is_file():
        raise MissingSection(f"{path} is missing")
    if not metrics.is_file():
        raise MissingSection(f"{metrics} is missing")
    listed = sum(1 for line in path.read_text().splitlines() if line.startswith("violation type"))
    counts = json.loads(metrics.read_text())
    try:
        counted = int(counts["detailedroute__route__drc_errors"]) + int(counts["detailedroute__route__drc_errors_not_counted"])
    except (KeyError, TypeError, ValueError):
        raise MissingSection(f"{metrics}: no violation count of the router")
    if listed != counted and not (counted > listed > 0):
        raise MissingSection(f"{path}: {listed} violations listed, the router counted {counted}")
    return max(listed, counted)


def step_times(log_dir):
    # Every step's log ends with its elapsed time as [h:]m:s and its peak memory
    logs = sorted(log_dir.glob("[1-6]_*.log"))
    if not logs:
        raise MissingSection(f"no step logs in {log_dir}")
    steps = []
    for log in logs:
        text = log.read_text(errors="replace")
        times = re.findall(r"Elapsed time: ([0-9:.]+)\[h:\]min:sec", text)
        memory = re.findall(r"Peak memory: (\d+)KB", text)
        if not times:
            raise MissingSection(f"{log}: no elapsed time")
        parts = [float(part) for part in times[-1].split(":")]
        while len(parts) < 3:
            parts.insert(0, 0.0)
        seconds = parts[0] * 3600 + parts[1] * 60 + parts[2]
        steps.append((log.stem, seconds, int(memory[-1]) / 1e6 if memory else 0.0))
    if not steps:
        raise MissingSection(f"no elapsed times in the logs of {log_dir}")
    return steps


def layout_row(work_home, nickname):
    reports = Path(work_home) / "reports" / "asap7" / nickname / "base"
    logs = Path(work_home) / "logs" / "asap7" / nickname / "base"
    summary = read_summary(reports / "6_layout_summary.rpt")
    row = [
        nickname,
        "yes" if summary["routed"] else "no",
        str(count_drc(reports / "5_route_drc.rpt", logs / "5_2_route.json")),
    ]
    row += [f"{summary[f'{c} {k}']:.1f}" for c in CORNERS for k in ("setup", "hold")]
    width, height = summary["die"]
    steps = step_times(logs)
    row += [f"{summary['area']:,.0f}", f"{width:.0f} x {height:.0f}"]
    row += [f"{sum(seconds for _, seconds, _ in steps) / 60:.0f}", f"{max(peak for _, _, peak in steps):.1f}"]
    slacks = [summary[f"{c} {k}"] for c in CORNERS for k in ("setup", "hold")]
    met = summary["routed"] and row[2] == "0" and not any(negative(value) for value in slacks)
    return row + ["yes" if met else "no"]


def list_steps(layouts):
    # Also for a layout that has not reached its final report
    failed = False
    for layout in layouts:
        work_home, _, nickname = layout.rpartition(":")
        logs = Path(work_home) / "logs" / "asap7" / nickname / "base"
        try:
            steps = step_times(logs)
        except MissingSection as error:
            print(f"{nickname}: {error}", file=sys.stderr)
            failed = True
            continue
        print(f"| {nickname} step | time (min) | peak memory (GB) |")
        print("| --- | --- | --- |")
        for step, seconds, peak in steps:
            print(f"| {step} | {seconds / 60:.1f} | {peak:.1f} |")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("layouts", nargs="+", metavar="WORK_HOME:NICKNAME")
    parser.add_argument("--steps", action="store_true", help="list each step's time and peak memory instead")
    args = parser.parse_args()

    if args.steps:
        return list_steps(args.layouts)

    header = ["layout", "routed", "DRC"]
    header += [f"{c} {k} (ps)" for c in CORNERS for k in ("setup", "hold")]
    header += ["cell area (um2)", "die (um)", "runtime (min)", "peak memory (GB)", "met"]
    rows = []
    failed = False
    for layout in args.layouts:
        work_home, _, nickname = layout.rpartition(":")
        try:
            rows.append(layout_row(work_home, nickname))
        except (MissingSection, ValueError) as error:
            print(f"{nickname}: {error}", file=sys.stderr)
            failed = True

    widths = [max(len(row[i]) for row in [header] + rows) for i in range(len(header))]
    for row in [header, ["-" * width for width in widths]] + rows:
        print("| " + " | ".join(cell.ljust(width) for cell, width in zip(row, widths)) + " |")

    # A layout that misses fails the target, after its row has been printed
    for row in rows:
        if row[-1] != "yes":
            print(f"{row[0]}: not met", file=sys.stderr)
            failed = True
    return 1 if failed or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
