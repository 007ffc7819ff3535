#!/usr/bin/env python3
"""Prove the mutants of equivalent.list equal to the unchanged RTL with Yosys' equivalence checks."""

import csv
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_mutants  # noqa: E402

ROOT = run_mutants.ROOT
LIST = ROOT / "dv" / "mutants" / "equivalent.list"

# Gold and gate are the one module the mutant changes, read with the same
# package, wrappers and macro stubs; equiv_induct proves the pair for all states
SCRIPT = """read_slang {common} {gold} --top {top}
rename {top} gold
proc; opt_clean
design -stash gold_design
read_slang {common} {gate} --top {top}
rename {top} gate
proc; opt_clean
design -copy-from gold_design -as gold gold
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
"""


def main():
    rows = {row["id"]: row for row in csv.DictReader(open(run_mutants.TABLE), delimiter="\t",
                                                     quoting=csv.QUOTE_NONE)}
    failed = 0
    for line in LIST.read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        row = rows[words[0]]
        tree = ROOT / "build" / "mutants" / f"equiv_{row['id']}"
        run_mutants.copy_tree(tree)
        if not run_mutants.mutate(tree, row):
            print(f"{row['id']}: line gone")
            failed += 1
            continue
        common = " ".join(str(ROOT / name) for name in
                          ["rtl/pkg/tst_pkg.sv", "syn/asap7_macros.sv", "rtl/lib/tst_ram_1p.sv"])
        script = tree / "equiv.ys"
        script.write_text(SCRIPT.format(common=common, gold=ROOT / row["file"],
                                        gate=tree / row["file"], top=Path(row["file"]).stem))
        log = tree / "equiv.log"
        with open(log, "w") as out:
            code = subprocess.run(["yosys", "-q", str(script)], stdout=out, stderr=subprocess.STDOUT,
                                  timeout=600).returncode
        print(f"{row['id']}: {'equivalent' if code == 0 else 'not proved, see ' + str(log)}")
        failed += code != 0
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
