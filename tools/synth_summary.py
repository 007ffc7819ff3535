#!/usr/bin/env python3
"""Summary of a gatesyn run of tools/synth.tcl, from the folder that it wrote"""

import argparse
import pathlib
import re
import sys

ESTIMATE_NOTE = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
    r"the clock of ([\d.]+) ps is (?:met with ([\d.]+) ps to spare|missed by ([\d.]+) ps), "
    r"by an estimate of the layout")
OUT_OF_REACH_NOTE = re.compile(r"\[FLOW-042\]")
PATH_HEADER = re.compile(
    r"^Path from (\S+) to (\S+): starts at ([-\d.]+), arrives at ([-\d.]+), "
    r"is needed at ([-\d.]+), slack ([-\d.]+)$")
PATH_ROW = re.compile(r"^\s+[-\d.]+\s+[-\d.]+\s+[-\d.]+\s+\d+\s+\S+")


class SummaryError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise SummaryError(f"missing {path}")
    return path.read_text()


def estimate_note(log):
    notes = ESTIMATE_NOTE.findall(log)
    if len(notes) != 1:
        raise SummaryError(f"expected one estimate note (FLOW-040) in the log, found {len(notes)}")
    cells, registers, area, period, spare, missed = notes[0]
    slack = float(spare) if spare else -float(missed)
    if OUT_OF_REACH_NOTE.search(log):
        raise SummaryError(f"the clock of {period} ps is out of reach (FLOW-042), so the netlist "
                           f"was built for a slower one; estimate slack {slack:g} ps")
    return {"cells": int(cells), "registers": int(registers), "area": float(area),
            "period": float(period), "slack": slack}


def unit(point):
    """The instance of the top that a path point lies in, or the port"""
    name = point.split("/")[0]
    if "." not in name:
        return "port" if "$" not in name else "top"
    parts = name.split(".")
    for index, part in enumerate(parts[:-1]):
        if part.startswith("u_"):
            return ".".join(parts[:index + 1])
    return "top"


def estimate_paths(report):
    """Every path of the report, with its depth in cells after the start"""
    paths = []
    in_path = False
    for line in report.splitlines():
        header = PATH_HEADER.match(line)
        if header:
            start, end, _, _, _, slack = header.groups()
            paths.append({"start": start, "end": end, "slack": float(slack), "rows": 0})
            in_path = True
        elif not line.strip():
            in_path = False
        elif in_path and PATH_ROW.match(line):
            paths[-1]["rows"] += 1
    if not paths:
        raise SummaryError("no path in the estimate report")
    if any(path["rows"] < 2 for path in paths):
        raise SummaryError("a path of the estimate report has no cells")
    for path in paths:
        path["depth"] = path.pop("rows") - 1
    return sorted(paths, key=lambda path: path["slack"])


def ideal_figures(results):
    figures = {}
    for line in results.splitlines():
        match = re.match(r"^(worst slack|total negative slack) ([-\d.]+)$", line)
        if match:
            figures[match.group(1)] = float(match.group(2))
    if len(figures) != 2:
        raise SummaryError("worst or total negative slack missing from the results")
    return figures


def path_table(paths):
    header = ["start unit", "end unit", "slack (ps)", "depth (cells)", "from", "to"]
    rows = [[unit(path["start"]), unit(path["end"]), f"{path['slack']:.1f}", str(path["depth"]),
             path["start"], path["end"]] for path in paths]
    widths = [max(len(row[column]) for row in [header] + rows) for column in range(len(header))]
    lines = [" | ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip()
             for row in [header] + rows]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", type=pathlib.Path)
    folder = parser.parse_args().folder
    try:
        note = estimate_note(read(folder / "synth.log"))
        paths = estimate_paths(read(folder / "estimate.txt"))
        ideal = ideal_figures(read(folder / "results.txt"))
    except SummaryError as error:
        print(f"synthesis summary: {error}", file=sys.stderr)
        return 1

    (folder / "estimate_paths.txt").write_text(path_table(paths))
    latest = paths[0]
    met = "met" if note["slack"] >= 0 else "missed"
    print(f"estimate slack {note['slack']:g} ps at {note['period']:g} ps, {met} "
          "(the layout estimate, the synthesis figure)")
    print(f"estimate latest path {latest['start']} to {latest['end']}, depth {latest['depth']} cells, "
          f"slack {latest['slack']:.1f} ps, paths in {folder / 'estimate.txt'}")
    print(f"ideal-clock slack {ideal['worst slack']:.1f} ps, total {ideal['total negative slack'] / 1000:.0f} ns, "
          "timed before repair")
    print(f"cells {note['cells']}, registers {note['registers']}, area {note['area']:.1f} um2")
    return 0


if __name__ == "__main__":
    sys.exit(main())
