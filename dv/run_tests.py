#!/usr/bin/env python3
"""Compile every test directory under dv/ once per simulator and run its tests."""

import argparse
import concurrent.futures
import itertools
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PASS_LINE = "TEST PASSED"


class Simulator:
    def __init__(self, name, compile_cmd, run_cmd, error_re):
        self.name = name
        self.compile_cmd = compile_cmd
        self.run_cmd = run_cmd
        self.error_re = re.compile(error_re, re.MULTILINE)


class Test:
    def __init__(self, directory, name, plusargs):
        self.directory = directory
        self.name = name
        self.plusargs = plusargs

    @property
    def key(self):
        return f"{self.directory}:{self.name}"

    @property
    def seed(self):
        for arg in self.plusargs:
            if arg.startswith("+seed="):
                return arg.split("=", 1)[1]
        return "1"


def discover(only, list_names=("tests.list",)):
    """Test directories, each with its tests in file order, list by list."""
    found = {}
    places = sorted({path.parent for name in list_names for path in (ROOT / "dv").rglob(name)})
    for place in places:
        directory = place.relative_to(ROOT).as_posix()
        if only and directory not in only:
            continue
        tests = []
        for name in list_names:
            if not (place / name).exists():
                continue
            for line in (place / name).read_text().splitlines():
                words = line.split("#", 1)[0].split()
                if words:
                    tests.append(Test(directory, words[0], words[1:]))
        if tests:
            found[directory] = tests
    return found


def repeated_names(directories):
    """Keys of tests listed twice, which would share one log and count twice."""
    repeated = []
    for tests in directories.values():
        names = [test.name for test in tests]
        repeated += sorted({test.key for test in tests if names.count(test.name) > 1})
    return repeated


def skipped_simulators(directory):
    """Simulators a directory never builds in, from its skip_simulators file."""
    path = ROOT / directory / "skip_simulators"
    if not path.exists():
        return set()
    return {line.split("#", 1)[0].strip() for line in path.read_text().splitlines()} - {""}


def runs_in(sim_name, test, every_simulator=False):
    """Whether a test runs in a simulator. A directory's ci_simulator.list names
    the one simulator that CI runs a test in ('*' for every test of the
    directory); make regress passes every_simulator and runs them in both."""
    if sim_name in skipped_simulators(test.directory):
        return False
    if every_simulator:
        return True
    chosen = read_known_issues(ROOT / test.directory / "ci_simulator.list")
    return chosen.get(test.name, chosen.get("*", sim_name)) == sim_name


def read_known_issues(path):
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            words = line.split("#", 1)[0].split(None, 1)
            if words:
                known[words[0]] = words[1].strip() if len(words) > 1 else ""
    return known


def expand(template, **fields):
    """Fill a command template; a word that is just a list field becomes its words."""
    words = []
    for word in shlex.split(template):
        value = fields.get(word[1:-1]) if word.startswith("{") and word.endswith("}") else None
        if isinstance(value, list):
            words.extend(value)
        else:
            words.append(word.format(**fields))
    return words


def run_logged(command, log_path, timeout, cwd=ROOT):
    """Run in its own process group; return the exit code (None on a time-out) and
    the CPU seconds of the command and every process it waited for."""
    with open(log_path, "w") as log:
        log.write("# " + shlex.join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)

        # Reaped here rather than by Popen, so that wait4 gives the CPU time
        deadline = time.monotonic() + timeout
        pause = 0.01
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                process.returncode = os.waitstatus_to_exitcode(status)
                cpu = usage.ru_utime + usage.ru_stime
                log.write(f"\n# {cpu:.1f} CPU s\n")
                return process.returncode, cpu
            if time.monotonic() > deadline:
                os.killpg(process.pid, signal.SIGKILL)
                pid, status, usage = os.wait4(process.pid, 0)
                process.returncode = os.waitstatus_to_exitcode(status)
                log.write(f"\n# killed after {timeout} s\n")
                return None, usage.ru_utime + usage.ru_stime
            time.sleep(pause)
            pause = min(0.5, pause * 2)


def compile_directory(sim, directory, build_root, timeout, jobs):
    out = build_root / sim.name / directory
    out.mkdir(parents=True, exist_ok=True)
    command = expand(sim.compile_cmd, files=f"{directory}/files.f", out=out, jobs=jobs)
    start = time.monotonic()
    code, cpu = run_logged(command, out / "compile.log", timeout)
    return code == 0, out, time.monotonic() - start, cpu


def judge(code, log_text, sim):
    if code is None:
        return False, "time-out"
    if code != 0:
        return False, f"exit {code}"
    match = sim.error_re.search(log_text)
    if match:
        return False, match.group(0).strip()[:100]
    if PASS_LINE not in (line.strip() for line in log_text.splitlines()):
        return False, f"no {PASS_LINE} line"
    return True, ""


def coverage_file(out, test_name):
    """Where a run that counts coverage writes its data ({coverage} in a run command)."""
    return out / "coverage" / f"{test_name}.dat"


def run_test(sim, test, out, timeout):
    log_path = out / f"{test.name}.log"
    coverage = coverage_file(out, test.name)
    coverage.parent.mkdir(parents=True, exist_ok=True)
    coverage.unlink(missing_ok=True)
    command = expand(sim.run_cmd, files=f"{test.directory}/files.f", out=out, seed=test.seed,
                     plusargs=test.plusargs, test=test.name, coverage=coverage)
    start = time.monotonic()
    code, cpu = run_logged(command, log_path, timeout)
    passed, reason = judge(code, log_path.read_text(errors="replace"), sim)
    return passed, reason, time.monotonic() - start, cpu


def summarize(results, known, extra):
    """Print the closing lines and return the number of failures."""
    passed = failed = 0
    known_failing = []
    known_passing = []
    for name, status in extra:
        print(f"{'PASS' if status == 'pass' else 'FAIL'}  check {name}")
        passed += status == "pass"
        failed += status != "pass"
    for sim, key, ok in results:
        if key in known:
            (known_passing if ok else known_failing).append(f"{sim} {key}")
        elif ok:
            passed += 1
        else:
            failed += 1
    for entry in known_passing:
        print(f"known issue now passes, update dv/known_issues.list: {entry}")
    print(f"known issues: {len(known_failing)} still failing, {len(known_passing)} passing")
    print(f"{passed} passed, {failed} failed")
    return failed


def read_results(path):
    results = []
    for line in path.read_text().splitlines():
        sim, key, status = line.split("\t")[:3]
        results.append((sim, key, status == "pass"))
    return results


def read_checks(paths):
    checks = []
    for path in paths:
        for line in Path(path).read_text().splitlines():
            words = line.split()
            if len(words) >= 2:
                checks.append((words[0], words[1]))
    return checks


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", nargs=4, action="append", default=[],
                        metavar=("NAME", "COMPILE", "RUN", "ERROR_RE"),
                        help="a simulator: name, compile and run command templates, "
                             "and a regular expression for its error lines")
    parser.add_argument("--only", action="append", help="a test directory to run")
    parser.add_argument("--lists", nargs="+", default=["tests.list"],
                        help="names of the test list files to read in each directory")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=600, help="seconds per test")
    parser.add_argument("--compile-timeout", type=int, default=1200)
    parser.add_argument("--build", default=str(ROOT / "build" / "test"))
    parser.add_argument("--every-simulator", action="store_true",
                        help="run every test in every simulator, ignoring ci_simulator.list")
    parser.add_argument("--known", default=str(ROOT / "dv" / "known_issues.list"))
    parser.add_argument("--checks", action="append", default=[],
                        help="file of named check results (name pass|fail) to count too")
    parser.add_argument("--merge-results", action="store_true",
                        help="keep the results of tests not run this time in results.tsv")
    parser.add_argument("--summary-only", action="store_true",
                        help="count the results of the last run and the checks, run nothing")
    args = parser.parse_args()

    build_root = Path(args.build)
    results_path = build_root / "results.tsv"
    known = read_known_issues(Path(args.known))
    extra = read_checks(args.checks)
    if args.summary_only:
        results = read_results(results_path) if results_path.exists() else []
        if not results:
            print("no test results found")
            extra.append(("tests", "fail"))
        sys.exit(1 if summarize(results, known, extra) else 0)

    sims = [Simulator(*spec) for spec in args.sim]
    directories = discover(args.only, args.lists)
    if not sims or not directories:
        print("no simulator or no test directory")
        print("0 passed, 1 failed")
        sys.exit(1)

    # Each directory is built in the simulators that run at least one of its tests
    plan = {}
    for sim in sims:
        for directory, tests in directories.items():
            chosen = [test for test in tests if runs_in(sim.name, test, args.every_simulator)]
            if sim.name in skipped_simulators(directory):
                print(f"SKIP  {sim.name} {directory}: listed in {directory}/skip_simulators", flush=True)
            elif len(chosen) < len(tests):
                print(f"SKIP  {sim.name} {directory}: {len(tests) - len(chosen)} of {len(tests)} tests "
                      f"run in one simulator in CI ({directory}/ci_simulator.list)", flush=True)
            if chosen:
                plan[sim.name, directory] = chosen
    compiles = [(sim, d) for sim in sims for d in directories if (sim.name, d) in plan]

    # Builds share the cores. A top-level ring takes far longer to build than a
    # unit bench, so it gets half the cores and starts first, and a unit bench
    # keeps at least two jobs so that it does not build on one core.
    def compile_jobs(directory):
        if directory.startswith("dv/top/"):
            return max(2, args.jobs // 2)
        return max(2, args.jobs // len(directories))

    compiles.sort(key=lambda item: not item[1].startswith("dv/top/"))

    # A directory's tests start as soon as it is built, in the order they were
    # queued. While builds run, the tests take only the cores that the builds
    # leave free (a build counts its jobs), so that they fill the gaps without
    # slowing the longest build.
    cores = threading.Condition()
    busy = {"build": 0, "test": 0, "turn": 0}
    queued = itertools.count()

    # A build starts only while the builds already running leave it its jobs,
    # because a ring's C++ compilers take close to a gigabyte each and more
    # than one build per core runs the machine out of memory
    def build(sim, directory):
        jobs = compile_jobs(directory)
        with cores:
            cores.wait_for(lambda: busy["build"] == 0 or busy["build"] + jobs <= args.jobs)
            busy["build"] += jobs
        try:
            return compile_directory(sim, directory, build_root, args.compile_timeout, jobs)
        finally:
            with cores:
                busy["build"] -= jobs
                cores.notify_all()

    def test_when_free(place, sim, test, out):
        with cores:
            cores.wait_for(lambda: busy["turn"] == place
                           and busy["test"] < args.jobs - busy["build"])
            busy["turn"] += 1
            busy["test"] += 1
            cores.notify_all()
        try:
            return run_test(sim, test, out, args.timeout)
        finally:
            with cores:
                busy["test"] -= 1
                cores.notify_all()

    results = []
    for key in repeated_names(directories):
        results.append(("tests.list", key, False))
        print(f"FAIL  {key}: listed twice", flush=True)

    # A misspelt simulator in ci_simulator.list would leave a test unrun. The
    # coverage target's reruns name Verilator alone and are not checked.
    for tests in directories.values() if len(sims) > 1 else []:
        for test in tests:
            if not any(test in plan.get((sim.name, test.directory), []) for sim in sims):
                results.append(("tests.list", test.key, False))
                print(f"FAIL  {test.key}: runs in no simulator", flush=True)
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as build_pool, \
            concurrent.futures.ThreadPoolExecutor(args.jobs) as test_pool:
        pending = {build_pool.submit(build, sim, d): ("build", sim, d) for sim, d in compiles}
        while pending:
            done, _ = concurrent.futures.wait(pending,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, sim, item = pending.pop(future)
                if kind == "build":
                    ok, out, seconds, cpu = future.result()
                    status = "built" if ok else "BUILD FAILED"
                    where = "" if ok else f", see {out / 'compile.log'}"
                    print(f"{status}  {sim.name} {item} ({seconds:.0f} s, {cpu:.0f} CPU s){where}",
                          flush=True)
                    for test in plan[sim.name, item]:
                        if ok:
                            waiting = test_pool.submit(test_when_free, next(queued), sim, test, out)
                            pending[waiting] = ("test", sim, test)
                        else:
                            results.append((sim.name, test.key, False))
                            print(f"FAIL  {sim.name} {test.key}: not built", flush=True)
                else:
                    passed, reason, seconds, cpu = future.result()
                    results.append((sim.name, item.key, passed))
                    tag = "PASS" if passed else ("KNOWN" if item.key in known else "FAIL")
                    detail = "" if passed else f": {reason}"
                    print(f"{tag}  {sim.name} {item.key} ({seconds:.1f} s, {cpu:.1f} CPU s){detail}",
                          flush=True)

    results.sort()
    build_root.mkdir(parents=True, exist_ok=True)
    rows = [(sim, key, "pass" if ok else "fail") for sim, key, ok in results]

    # A partial rerun (the coverage target's) keeps the rows of every other
    # directory and simulator from the last full run
    if args.merge_results and results_path.exists():
        rerun = {(sim, key) for sim, key, _ in rows}
        for line in results_path.read_text().splitlines():
            sim, key, status = line.split("\t")[:3]
            if (sim, key) not in rerun:
                rows.append((sim, key, status))
        rows.sort()
    results_path.write_text("".join(f"{sim}\t{key}\t{status}\n" for sim, key, status in rows))
    sys.exit(1 if summarize(results, known, extra) else 0)


if __name__ == "__main__":
    main()
