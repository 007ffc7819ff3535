#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants/mutants.tsv."""

import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]
UNITS = {
    "ring": "tst_ring_stop",
    "snoop": "tst_snoop_engine",
    "mshr": "tst_mshr_file",
    "core": "tst_core_port",
    "evict": "tst_evict",
    "tag": "tst_tag_array",
    "data": "tst_data_array",
}
RANDOM_SOURCE_SEED = b"thisted-l2c mutants"

# Lines that hold no logic to mutate
SKIP_LINE = re.compile(
    r"^\s*(//|/\*|\*|`|end\b(?!\s+else\s+if)|begin\b|else\s*(begin)?\s*$|endcase|endmodule|endfunction|"
    r"endgenerate|module\b|import\b|package\b|endpackage|parameter\b|localparam\b|typedef\b|"
    r"input\b|output\b|inout\b|logic\b|wire\b|reg\b|bit\b|int\b|integer\b|genvar\b|"
    r"function\b|task\b|return\b|default\s*:\s*;|\)\s*;|\);|\(|\)\s*\(|#\(|always_ff\b|"
    r"always_comb\b|always_latch\b|always\b|initial\b|final\b|case\b|unique\b|priority\b|"
    r"\w+_[te]\s+\w+\s*[;,=\[])")
DECLARATION = re.compile(r"^\s*[\w:]+(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*(,\s*\w+\s*)*;\s*$")
GENERATE = re.compile(r"begin\s*:\s*\w+\s*$|\bgenvar\b")
RESET_BRANCH = re.compile(r"\bif\s*\(\s*!\s*rst_n\w*\s*\)")
CONTROL_NAME = re.compile(
    r"(valid|ready|enable|_en\b|en_|we\b|state|busy|full|empty|grant|pending|stall|hit|"
    r"sel|last|done|take|claim|release|replay|hold|outstanding|active|start|stop)", re.I)

# Operators: name, pattern, replacement; each applies to the first match on a line
OPERATORS = [
    ("eq_to_ne", re.compile(r"(?<![=!<>])==(?!=)"), "!="),
    ("ne_to_eq", re.compile(r"!=(?!=)"), "=="),
    ("and_to_or", re.compile(r"&&"), "||"),
    ("or_to_and", re.compile(r"\|\|"), "&&"),
    ("invert_condition", re.compile(r"\b(if\s*)\((.*)\)(\s*begin)?\s*$"), r"\1(!(\2))\3"),
    ("drop_term", re.compile(r"\s*(&&|\|\|)\s*!?[\w.]+(\[[^\]]*\])*(?=\s*[);])"), ""),
    ("drop_negation", re.compile(r"!(?=[\w(])"), ""),
    ("bit_flip", re.compile(r"1'b([01])"), None),
    ("fill_flip", re.compile(r"'([01])(?![\w'])"), None),
    ("plus_to_minus", re.compile(r"(?<=\w)\s\+\s(?=\w)"), " - "),
    ("minus_to_plus", re.compile(r"(?<=\w)\s-\s(?=\w)"), " + "),
    ("const_plus_one", re.compile(r"(?<![\w'\[])(\d+)'d(\d+)\b"), None),
    ("const_minus_one", re.compile(r"(?<![\w'\[])(\d+)'d([1-9]\d*)\b"), None),
    ("index_flip", re.compile(r"(?<=\w)\[(\d+)\]"), None),
]


def replacement(name, match):
    if name == "bit_flip":
        return f"1'b{1 - int(match.group(1))}"
    if name == "fill_flip":
        return f"'{1 - int(match.group(1))}"
    if name == "const_plus_one":
        return f"{match.group(1)}'d{int(match.group(2)) + 1}"
    if name == "const_minus_one":
        return f"{match.group(1)}'d{int(match.group(2)) - 1}"
    if name == "index_flip":
        return f"[{int(match.group(1)) ^ 1}]"
    return None


def apply_operator(text, name, pattern, repl):
    """The line with its code (not its trailing comment) mutated, or None."""
    code, mark, comment = text.partition("//")
    match = pattern.search(code.rstrip())
    if not match:
        return None
    new_part = replacement(name, match) if repl is None else match.expand(repl)
    new = code[:match.start()] + new_part + code[match.end():] + mark + comment
    return new if new != text else None


def candidate_lines(path):
    """(line number, text) of the lines that hold logic, outside assertions."""
    lines = path.read_text().splitlines()
    found = []
    in_checks = 0
    in_comment = False
    in_reset = False
    for number, text in enumerate(lines, 1):
        stripped = text.strip()
        # Reset values are left alone: reset tests cover them
        if in_reset:
            in_reset = not stripped.startswith("end")
            if in_reset:
                continue
        if in_comment:
            in_comment = "*/" not in stripped
            continue
        if stripped.startswith("/*"):
            in_comment = "*/" not in stripped
            continue
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_checks += 1
        elif in_checks and stripped.startswith(("`endif", "`else")):
            in_checks -= 1
            continue
        if in_checks or not stripped:
            continue
        code = stripped.split("//")[0].rstrip()
        if RESET_BRANCH.search(code):
            in_reset = True
            continue
        if (SKIP_LINE.match(code) or DECLARATION.match(code) or GENERATE.search(code)
                or re.search(r"\b(assert|assume|cover|property|\$error|\$fatal|\$display)\b", code)):
            continue
        found.append((number, text))
    return found


def classify(text):
    code = text.split("//")[0]
    if re.search(r"\bif\s*\(|\?|==|!=|&&|\|\||\bcase\b", code):
        return "control"
    target = code.split("=")[0]
    return "control" if CONTROL_NAME.search(target) else "datapath"


def unit_test(unit):
    """Every test of the unit's own test directory; the run names the one that kills."""
    module = UNITS[unit]
    for directory in [f"dv/unit/{unit}", f"dv/unit/{module[len('tst_'):]}"]:
        if (ROOT / directory / "tests.list").exists():
            return f"{directory}:*"
    return "none"


def read_table(table):
    if not table.exists():
        return []
    rows = []
    for line in table.read_text().splitlines()[1:]:
        if line.strip():
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def write_table(table, rows):
    text = "\t".join(COLUMNS) + "\n"
    text += "".join("\t".join(str(row[c]) for c in COLUMNS) + "\n" for row in rows)
    table.write_text(text)


def random_source(path):
    """A fixed byte stream for shuf, so every draw orders the lines the same way."""
    blocks = [hashlib.sha256(RANDOM_SOURCE_SEED + n.to_bytes(4, "big")).digest()
              for n in range(4096)]
    path.write_bytes(b"".join(blocks))


def shuffled(keys, source):
    if not keys:
        return []
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(keys) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def prune(rows, results_path):
    """Drop rows that did not build, and follow or drop rows whose line moved or went."""
    unbuildable = set()
    if results_path.exists():
        for line in results_path.read_text().splitlines():
            words = line.split("\t")
            if len(words) >= 2 and words[1] == "build-error":
                unbuildable.add(words[0])
    kept = []
    for row in rows:
        path = ROOT / row["file"]
        lines = path.read_text().splitlines() if path.exists() else []
        number = int(row["line"])
        if row["id"] in unbuildable:
            print(f"drop {row['id']}: does not build")
            continue
        if not (0 < number <= len(lines) and lines[number - 1].strip() == row["old"]):
            matches = [n for n, text in enumerate(lines, 1) if text.strip() == row["old"]]
            if len(matches) != 1:
                print(f"drop {row['id']}: line gone from {row['file']}")
                continue
            row["line"] = str(matches[0])
        kept.append(row)
    return kept


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("--total", type=int, default=30, help="mutants across all units")
    parser.add_argument("--units", nargs="+", default=list(UNITS), choices=list(UNITS))
    parser.add_argument("--prune", action="store_true",
                        help="drop rows that did not build in the last run or whose line is gone")
    parser.add_argument("--results", default=str(ROOT / "build" / "mutants" / "results.tsv"))
    args = parser.parse_args()

    table = Path(args.table)
    rows = read_table(table)
    if args.prune:
        rows = prune(rows, Path(args.results))

    build = ROOT / "build" / "mutants"
    build.mkdir(parents=True, exist_ok=True)
    source = build / "random_source.bin"
    random_source(source)

    # Shares of the total per unit, and of each share in control logic, so that
    # half of all mutants are control faults
    share = {unit: args.total // len(UNITS) for unit in UNITS}
    for unit in list(UNITS)[:args.total % len(UNITS)]:
        share[unit] += 1
    control = {unit: share[unit] // 2 for unit in UNITS}
    spare = args.total // 2 - sum(control.values())
    for unit in [u for u in UNITS if share[u] % 2][:spare]:
        control[unit] += 1

    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    for unit in args.units:
        files = sorted((ROOT / "rtl" / unit).glob("*.sv"))
        if not files:
            print(f"{unit}: no RTL, nothing drawn")
            continue
        taken = {(row["file"], row["old"]) for row in rows}
        pools = {"control": [], "datapath": []}
        lines_by_key = {}
        for path in files:
            relative = path.relative_to(ROOT).as_posix()
            for number, text in candidate_lines(path):
                key = f"{relative}:{number}"
                lines_by_key[key] = (relative, number, text)
                pools[classify(text)].append(key)
        have = [row for row in rows if row["unit"] == unit]
        for kind in ("control", "datapath"):
            want = control[unit] if kind == "control" else share[unit] - control[unit]
            need = want - sum(row["kind"] == kind for row in have)
            for key in shuffled(pools[kind], source):
                if need <= 0:
                    break
                relative, number, text = lines_by_key[key]
                if (relative, text.strip()) in taken:
                    continue
                start = number % len(OPERATORS)
                for name, pattern, repl in OPERATORS[start:] + OPERATORS[:start]:
                    new = apply_operator(text, name, pattern, repl)
                    if new is not None:
                        row = {"id": f"m{next_id:03d}", "unit": unit, "file": relative,
                               "line": str(number), "kind": kind, "operator": name,
                               "old": text.strip(), "new": new.strip(), "test": unit_test(unit)}
                        rows.append(row)
                        taken.add((relative, text.strip()))
                        next_id += 1
                        need -= 1
                        print(f"{row['id']} {unit} {kind} {name}: {relative}:{number}")
                        break
            if need > 0:
                print(f"{unit}: {need} {kind} line(s) short of its share")

    write_table(table, rows)
    print(f"{len(rows)} mutants in {table}")


if __name__ == "__main__":
    sys.exit(main())
