#!/usr/bin/env python3
"""Apply each mutant of dv/mutants/mutants.tsv to a copy of the tree and run its test."""

import argparse
import concurrent.futures
import os
import shutil
import sys
import time
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.list"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.list"
MAX_WAIVERS = 2
COPIED = ["rtl", "dv"]


def read_rows(table):
    lines = table.read_text().splitlines() if table.exists() else []
    if not lines:
        return []
    columns = lines[0].split("\t")
    return [dict(zip(columns, line.split("\t"))) for line in lines[1:] if line.strip()]


def read_waivers(path=WAIVERS):
    waivers = {}
    if path.exists():
        for line in path.read_text().splitlines():
            words = line.split("#", 1)[0].split(None, 1)
            if words:
                waivers[words[0]] = words[1] if len(words) > 1 else ""
    return waivers


# A listed known issue fails on the unchanged RTL, so it can neither hold a
# unit's mutants back nor kill a mutant
KNOWN = run_tests.read_known_issues(ROOT / "dv" / "known_issues.list")


def passing_units(rows, results_path, sim_name):
    """Units all of whose mutant test directories passed every test in the last run."""
    results = {}
    if results_path.exists():
        for line in results_path.read_text().splitlines():
            sim, key, status = line.split("\t")[:3]
            if sim == sim_name and key not in KNOWN:
                results[key] = status == "pass"
    units = set()
    for unit in {row["unit"] for row in rows}:
        directories = {row["test"].split(":")[0] for row in rows if row["unit"] == unit}
        verdicts = [ok for key, ok in results.items() if key.split(":")[0] in directories]
        if verdicts and all(verdicts):
            units.add(unit)
        else:
            print(f"{unit}: its tests did not all pass, its mutants wait")
    return units


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    for name in COPIED:
        shutil.copytree(ROOT / name, destination / name)


def find_tests(tree, key):
    """The tests a row names: one test, or every test of the directory for name '*'."""
    directory, name = key.split(":")
    tests_list = tree / directory / "tests.list"
    tests = []
    if tests_list.exists():
        for line in tests_list.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if words and name in ("*", words[0]) and f"{directory}:{words[0]}" not in KNOWN:
                tests.append(run_tests.Test(directory, words[0], words[1:]))
    return tests


def build_and_run(sim, tree, key, jobs, compile_timeout, timeout):
    """Return (status, seconds); status is pass, fail, timeout, build-error or no-test.

    With several tests the run stops at the first one that does not pass, and
    the seconds are the sum of the runs."""
    tests = find_tests(tree, key)
    if not tests:
        return "no-test", 0.0
    out = tree / "obj"
    out.mkdir(parents=True, exist_ok=True)
    command = run_tests.expand(sim.compile_cmd, files=f"{tests[0].directory}/files.f", out=out,
                               jobs=jobs)
    code, _ = run_tests.run_logged(command, out / "compile.log", compile_timeout, cwd=tree)
    if code != 0:
        return "build-error", 0.0
    total = 0.0
    for test in tests:
        command = run_tests.expand(sim.run_cmd, files=f"{test.directory}/files.f", out=out,
                                   seed=test.seed, plusargs=test.plusargs)
        log_path = out / f"{test.name}.log"
        start = time.monotonic()
        code, _ = run_tests.run_logged(command, log_path, timeout, cwd=tree)
        total += time.monotonic() - start
        if code is None:
            return "timeout", total
        passed, _ = run_tests.judge(code, log_path.read_text(errors="replace"), sim)
        if not passed:
            (out / "killed_by.txt").write_text(f"{test.directory}:{test.name}\n")
            return "fail", total
    return "pass", total


def mutate(tree, row):
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if not 0 < number <= len(lines) or lines[number - 1].strip() != row["old"]:
        return False
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run_mutant(sim, row, jobs, compile_timeout, timeout):
    tree = ROOT / "build" / "mutants" / row["id"]
    copy_tree(tree)
    if not mutate(tree, row):
        return "line-gone"
    status, _ = build_and_run(sim, tree, row["test"], jobs, compile_timeout, timeout)
    return {"pass": "survived", "fail": "killed"}.get(status, status)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("--sim", nargs=4, required=True,
                        metavar=("NAME", "COMPILE", "RUN", "ERROR_RE"))
    parser.add_argument("--units", nargs="+", help="units to run (default: all in the table)")
    parser.add_argument("--passing", help="results of the last test run: only units whose "
                                          "tests all passed there")
    parser.add_argument("--ids", nargs="+", help="only these mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--compile-timeout", type=int, default=1200)
    parser.add_argument("--timeout", type=int, default=600, help="seconds for a baseline run")
    args = parser.parse_args()

    sim = run_tests.Simulator(*args.sim)
    rows = read_rows(Path(args.table))
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units]
    if args.passing:
        units = passing_units(rows, Path(args.passing), sim.name)
        rows = [row for row in rows if row["unit"] in units]
    checks = ROOT / "build" / "checks"
    checks.mkdir(parents=True, exist_ok=True)
    if not rows:
        print("no mutants to run")
        (checks / "mutants.txt").write_text("")
        return 0

    # Every test must pass on the unchanged tree first; the run time sets the limit
    tests = sorted({row["test"] for row in rows})
    jobs = max(1, args.jobs // min(args.jobs, len(rows)))
    baseline = {}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = {}
        for index, key in enumerate(tests):
            tree = ROOT / "build" / "mutants" / f"baseline_{index}"
            copy_tree(tree)
            futures[pool.submit(build_and_run, sim, tree, key, jobs, args.compile_timeout,
                                args.timeout)] = key
        for future in concurrent.futures.as_completed(futures):
            baseline[futures[future]] = future.result()
    for key, (status, seconds) in sorted(baseline.items()):
        print(f"baseline {key}: {status} ({seconds:.1f} s)")

    results = {}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = {}
        for row in rows:
            status, seconds = baseline[row["test"]]
            if status != "pass":
                results[row["id"]] = "no-baseline"
                continue
            limit = max(120, 20 * seconds)
            futures[pool.submit(run_mutant, sim, row, jobs, args.compile_timeout, limit)] = row
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            results[row["id"]] = future.result()
            print(f"{row['id']} {row['unit']} {row['kind']} {row['operator']}: "
                  f"{results[row['id']]}", flush=True)

    waivers = read_waivers()
    equivalent = read_waivers(EQUIVALENT)
    failed = 0
    lines = []
    check_lines = []
    for row in rows:
        status = results[row["id"]]
        ok = status == "killed" or (status == "survived" and
                                    (row["id"] in waivers or row["id"] in equivalent))
        failed += not ok
        killer = ROOT / "build" / "mutants" / row["id"] / "obj" / "killed_by.txt"
        caught_by = killer.read_text().strip() if status == "killed" and killer.exists() else "-"
        lines.append(f"{row['id']}\t{status}\t{row['unit']}\t{caught_by}\n")
        check_lines.append(f"mutant:{row['id']} {'pass' if ok else 'fail'}\n")
    if len(waivers) > MAX_WAIVERS:
        print(f"{len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
        check_lines.append("mutant:waivers fail\n")
        failed += 1
    (ROOT / "build" / "mutants" / "results.tsv").write_text("".join(lines))
    (checks / "mutants.txt").write_text("".join(check_lines))

    counts = {}
    for status in results.values():
        counts[status] = counts.get(status, 0) + 1
    print(", ".join(f"{count} {status}" for status, count in sorted(counts.items())))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
