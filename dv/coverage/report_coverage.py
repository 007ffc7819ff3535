#!/usr/bin/env python3
"""Merge the Verilator coverage of every test and report it per unit."""

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

CODE_TYPES = ("line", "branch")

# Units come from the path, so a new file or unit directory is counted without
# a change here. These parts of rtl/ count in the total only.
SHARED_PARTS = ("top", "lib", "pkg")
UNIT_OF_FILE = {"rtl/top/tst_l2c_regs.sv": "regs"}


def unit_of(path):
    if path in UNIT_OF_FILE:
        return UNIT_OF_FILE[path]
    part = path.split("/")[1]
    return None if part in SHARED_PARTS else part


class Failure(Exception):
    pass


# Test data

def source_files(files_f, seen=None):
    """Every file a file list names, through -f and +incdir+."""
    seen = set() if seen is None else seen
    found = []
    for line in (ROOT / files_f).read_text().splitlines():
        words = line.split("//", 1)[0].split()
        for index, word in enumerate(words):
            if word == "-f" and index + 1 < len(words) and words[index + 1] not in seen:
                seen.add(words[index + 1])
                found += source_files(words[index + 1], seen)
            elif word.startswith("+incdir+"):
                found += [path for path in (ROOT / word[8:]).iterdir() if path.is_file()]
            elif not word.startswith(("-", "+")) and (index == 0 or words[index - 1] != "-f"):
                found.append(ROOT / word)
    return found


def stale_directories(directories, build_root):
    """Directories whose build or runs are missing or older than their sources."""
    stale = []
    for directory, tests in directories.items():
        out = build_root / "verilator" / directory
        binary = out / "obj" / "Vtb"
        if not binary.exists():
            stale.append(directory)
            continue
        built = binary.stat().st_mtime
        sources = source_files(f"{directory}/files.f") + [ROOT / directory / "tests.list"]
        newer = [path for path in sources if path.exists() and path.stat().st_mtime > built]
        unrun = [test for test in tests if not (out / f"{test.name}.log").exists()]
        if newer or unrun:
            stale.append(directory)
    return stale


def verilator_directories(only):
    """The tests that make test runs in Verilator, by directory."""
    found = {}
    for directory, tests in run_tests.discover(only, ["tests.list"]).items():
        chosen = [test for test in tests if run_tests.runs_in("verilator", test)]
        if chosen:
            found[directory] = chosen
    return found


# Coverage data

def parse_data(path):
    """Points of a SystemC::Coverage-3 file as (fields, count)."""
    lines = path.read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise Failure(f"{path}: not a coverage file")
    points = []
    for number, line in enumerate(lines[1:], 2):
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise Failure(f"{path}:{number}: cannot parse {line[:80]!r}")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            name, _, value = item.partition("\x02")
            fields[name] = value
        if "t" not in fields:
            raise Failure(f"{path}:{number}: point without a type")
        points.append((fields, int(match.group(2))))
    return points


def verilator_summary(text):
    """Covered and total points per type from verilator_coverage's summary."""
    summary = {}
    for kind in CODE_TYPES + ("covergroup",):
        match = re.search(rf"^\s*{kind}\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)", text, re.MULTILINE)
        if match:
            summary[kind] = (int(match.group(1)), int(match.group(2)))
        elif kind != "covergroup":
            raise Failure(f"verilator_coverage printed no {kind} summary")

    # The covergroup line is left out when the data holds no covergroup
    summary.setdefault("covergroup", (0, 0))
    return summary


# Exclusions

class Exclusion:
    def __init__(self, number, kind, words, reason):
        self.number = number
        self.kind = kind
        self.words = words
        self.reason = reason
        self.used = 0


def read_exclusions(path):
    exclusions = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        kind = words[0]
        needed = {"block": 3, "line": 2, "cover": 1}.get(kind)
        if needed is None:
            raise Failure(f"{path}:{number}: unknown kind {kind!r}")
        if len(words) < needed + 2:
            raise Failure(f"{path}:{number}: an exclusion needs its reason")
        if kind != "cover":
            for pattern in words[2:needed + 1]:
                try:
                    re.compile(pattern)
                except re.error as error:
                    raise Failure(f"{path}:{number}: {error}")
        exclusions.append(Exclusion(number, kind, words[1:needed + 1],
                                    " ".join(words[needed + 1:])))
    return exclusions


def excluded_lines(path, text, exclusions):
    """Line numbers of one source file taken out, with the exclusion of each."""
    lines = text.splitlines()
    taken = {}
    for exclusion in exclusions:
        if exclusion.kind == "cover" or not fnmatch.fnmatch(path, exclusion.words[0]):
            continue
        if exclusion.kind == "line":
            pattern = re.compile(exclusion.words[1])
            for number, line in enumerate(lines, 1):
                if pattern.search(line):
                    taken.setdefault(number, exclusion)
            continue

        # A block runs from its start line to the end line at the same depth of
        # `ifdef nesting, so an `ifndef SYNTHESIS region closes at its own `endif
        start, end = re.compile(exclusion.words[1]), re.compile(exclusion.words[2])
        inside = False
        depth = 0
        for number, line in enumerate(lines, 1):
            if not inside:
                if start.search(line):
                    inside, depth = True, 0
                    taken.setdefault(number, exclusion)
                continue
            taken.setdefault(number, exclusion)
            if re.match(r"\s*`if(n)?def\b", line):
                depth += 1
            elif re.match(r"\s*`endif\b", line) and depth:
                depth -= 1
            elif depth == 0 and end.search(line):
                inside = False
    return taken


# Report

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", nargs=4, required=True,
                        metavar=("NAME", "COMPILE", "RUN", "ERROR_RE"),
                        help="the Verilator simulator as make test gives it")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--only", action="append",
                        help="a test directory to count; with any, the report is partial and fails")
    parser.add_argument("--build", default=str(ROOT / "build" / "test"))
    parser.add_argument("--out", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--exclusions", default=str(ROOT / "dv" / "coverage" / "exclusions.txt"))
    parser.add_argument("--checks", default=str(ROOT / "build" / "checks" / "coverage.txt"))
    parser.add_argument("--target", type=float, default=90.0, help="percent of lines and branches")
    args = parser.parse_args()

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    checks = Path(args.checks)
    checks.parent.mkdir(parents=True, exist_ok=True)

    # A crash must leave a failed check behind, not the last run's results
    checks.write_text("coverage:data fail\n")
    try:
        verdicts = report(args, out)
    except Failure as error:
        print(f"coverage: {error}")
        checks.write_text("coverage:data fail\n")
        sys.exit(1)
    checks.write_text("".join(f"coverage:{name} {'pass' if ok else 'fail'}\n"
                              for name, ok in verdicts))
    sys.exit(0 if all(ok for _, ok in verdicts) else 1)


def report(args, out):
    build_root = Path(args.build)
    directories = verilator_directories(args.only)
    if not directories:
        raise Failure("no test directory builds in Verilator")
    every = verilator_directories(None)

    # Rerun what make test has not run, or ran on older sources
    stale = stale_directories(directories, build_root)
    if stale:
        print("coverage: running make test's Verilator side for " + " ".join(stale), flush=True)
        command = [sys.executable, str(ROOT / "dv" / "run_tests.py"), "--jobs", str(args.jobs),
                   "--build", str(build_root), "--merge-results", "--sim", *args.sim]
        for directory in stale:
            command += ["--only", directory]
        subprocess.run(command, cwd=ROOT)

    # Per-test data, listed from tests.list so that old files of removed tests
    # are left out
    data_files = []
    without_data = []
    for directory, tests in directories.items():
        folder = build_root / "verilator" / directory
        found = [run_tests.coverage_file(folder, test.name) for test in tests]
        present = [path for path in found if path.exists()]
        if not present:
            raise Failure(f"no coverage data from {directory}")
        data_files += present
        without_data += [test.key for test, path in zip(tests, found) if not path.exists()]

    merged = out / "merged.dat"
    run = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(path) for path in data_files],
                         capture_output=True, text=True, cwd=ROOT)
    if run.returncode != 0 or not merged.exists():
        raise Failure("verilator_coverage could not merge the data: " + run.stderr.strip()[-300:])
    run = subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"),
                          "--annotate-points", str(merged)],
                         capture_output=True, text=True, cwd=ROOT)
    if run.returncode != 0:
        raise Failure("verilator_coverage could not annotate: " + run.stderr.strip()[-300:])
    expected = verilator_summary(run.stdout)

    points = parse_data(merged)
    counted = {kind: [0, 0] for kind in expected}
    for fields, count in points:
        if fields["t"] in counted:
            counted[fields["t"]][0] += count > 0
            counted[fields["t"]][1] += 1
    for kind, figures in expected.items():
        if tuple(counted[kind]) != figures:
            raise Failure(f"{kind} points read {counted[kind]}, verilator_coverage counts {figures}")

    # Code points of the RTL, merged over parameter sets and instances
    exclusions = read_exclusions(Path(args.exclusions))
    code = defaultdict(int)
    for fields, count in points:
        if fields["t"] not in CODE_TYPES:
            continue
        path = Path(fields["f"])
        path = path.resolve().relative_to(ROOT).as_posix() if path.is_absolute() else path.as_posix()
        if not path.startswith("rtl/") or path.count("/") != 2:
            continue
        key = (path, int(fields["l"]), int(fields.get("n", 0)), fields["t"], fields.get("o", ""))
        code[key] += count

    sources = {}
    taken = {}
    for path in sorted({key[0] for key in code}):
        if not (ROOT / path).exists():
            raise Failure(f"coverage data names {path}, which is not in the tree")
        sources[path] = (ROOT / path).read_text().splitlines()
        taken[path] = excluded_lines(path, "\n".join(sources[path]), exclusions)

    figures = defaultdict(lambda: {kind: [0, 0] for kind in CODE_TYPES})
    holes = defaultdict(list)
    excluded = defaultdict(list)
    for key, count in sorted(code.items()):
        path, line, _, kind, comment = key
        if line in taken[path]:
            taken[path][line].used += 1
            excluded[path].append((key, count, taken[path][line]))
            continue
        unit = unit_of(path)
        for name in ([unit] if unit else []) + ["total"]:
            figures[name][kind][1] += 1
            figures[name][kind][0] += count > 0
        if not count:
            holes[path].append(key)

    # Cover points of the testbench, by covergroup, coverpoint and bin
    bins = defaultdict(int)
    for fields, count in points:
        if fields["t"] == "covergroup":
            bins[fields.get("h", "")] += count
    waived = {exclusion.words[0]: exclusion for exclusion in exclusions if exclusion.kind == "cover"}

    # Results
    verdicts = []
    text = ["Line and branch coverage of the RTL, merged over "
            f"{len(data_files)} Verilator runs in {len(directories)} directories", ""]
    text.append(f"{'unit':<10} {'lines':>18} {'branches':>18}  result")
    units = sorted(name for name in figures if name != "total") + ["total"]
    for name in units:
        row = [f"{name:<10}"]
        ok = True
        for kind in CODE_TYPES:
            hit, total = figures[name][kind]
            value = percent(hit, total)
            ok &= value >= args.target
            row.append(f"{value:6.1f}% {hit:>5}/{total:<5}")
        text.append(" ".join(row) + ("  pass" if ok else "  FAIL"))
        verdicts.append((name, ok))
    shared = sorted({key[0] for key in code if unit_of(key[0]) is None})
    text += ["", "In the total only: " + ", ".join(shared), ""]

    unhit = [name for name, count in sorted(bins.items()) if not count]
    unlisted = [name for name in unhit if name not in waived]
    text.append(f"Cover points: {len(bins) - len(unhit)} of {len(bins)} bins hit")
    for name in unhit:
        reason = waived[name].reason if name in waived else "NOT LISTED in the exclusions"
        text.append(f"  unhit {name}: {reason}")
    for name in sorted(set(waived) - set(bins)):
        text.append(f"  listed but not in the data: {name}")
    for name in sorted(set(waived) & set(bins) - set(unhit)):
        text.append(f"  listed but hit, the entry can go: {name}")
    verdicts.append(("cover_points", not unlisted and bool(bins)))
    if len(directories) < len(every):
        left = sorted(set(every) - set(directories))
        text += ["", f"Partial: {len(left)} directories left out, so the target fails: " + " ".join(left)]
        verdicts.append(("directories", False))
    if without_data:
        text += ["", "Runs that wrote no coverage data (failed before the end):"]
        text += [f"  {key}" for key in without_data]

    text += ["", "Unused exclusions:"]
    text += [f"  line {exclusion.number}: {exclusion.kind} {' '.join(exclusion.words)}"
             for exclusion in exclusions if exclusion.kind != "cover" and not exclusion.used]
    (out / "report.txt").write_text("\n".join(text) + "\n")
    print("\n".join(text))

    # Holes and exclusions in full, with the source line of each point
    detail = []
    for title, table in (("Points never hit", holes), ("Points excluded", excluded)):
        detail += [title, ""]
        for path in sorted(table):
            for entry in table[path]:
                key = entry if title == "Points never hit" else entry[0]
                _, line, column, kind, comment = key
                source = sources[path][line - 1].strip() if line <= len(sources[path]) else ""
                note = "" if title == "Points never hit" else f"  [exclusion line {entry[2].number}]"
                detail.append(f"{path}:{line}:{column} {kind} {comment}: {source}{note}")
        detail.append("")
    (out / "holes.txt").write_text("\n".join(detail))
    print(f"Points never hit and points excluded are listed in {out / 'holes.txt'}, "
          f"annotated sources are in {out / 'annotated'}")
    return verdicts


if __name__ == "__main__":
    main()
