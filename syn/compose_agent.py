#!/usr/bin/env python3
"""Build the agent from its units as they are laid out: the top's wiring from
a synthesis that kept the units exactly as written, and for every unit
instance the netlist of that unit synthesized alone, under a module name of
its own."""

import argparse
import re
import sys


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--wiring", required=True, help="netlist of the top with its units kept")
    parser.add_argument("--top", default="tst_l2c")
    parser.add_argument("--unit", action="append", required=True, metavar="LAYOUT=INSTANCE=NETLIST=MODULE")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    text = open(args.wiring).read()
    start = re.search(rf"^module {re.escape(args.top)}\(", text, re.M)
    if not start:
        sys.exit(f"no module {args.top} in {args.wiring}")
    end = text.index("\nendmodule", start.start())
    top = text[start.start():end] + "\nendmodule\n"

    with open(args.out, "w") as out:
        for item in args.unit:
            layout, instance, netlist, module = item.split("=")
            written = instance if instance.isidentifier() else "\\" + instance + " "
            lines = top.split("\n")
            found = [index for index, line in enumerate(lines)
                     if len(line.split()) >= 2 and line.split()[1] == written.strip()]
            if len(found) != 1:
                sys.exit(f"instance {instance} found {len(found)} times in the top")
            words = lines[found[0]].split(None, 1)
            lines[found[0]] = f"  unit_{layout} {words[1]}"
            top = "\n".join(lines)
            body = open(netlist).read()
            body, count = re.subn(rf"^module {re.escape(module)}\(", f"module unit_{layout}(", body, flags=re.M)
            if count != 1:
                sys.exit(f"module {module} found {count} times in {netlist}")
            out.write(body)
        out.write(top)


if __name__ == "__main__":
    main()
