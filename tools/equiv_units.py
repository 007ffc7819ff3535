#!/usr/bin/env python3
"""Equivalence of a netlist with kept unit modules to its RTL, one unit at a time."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

import netlist_pins

# The routed netlist puts the first connection on the instance line
INSTANCE_RE = re.compile(r"^\s*(\S+)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")


def top_module(netlist, top):
    # The text of the top module, from its header to endmodule
    lines = []
    inside = False
    with open(netlist) as text:
        for line in text:
            if not inside and re.match(rf"^module\s+{re.escape(top)}\s*\(", line):
                inside = True
            if inside:
                lines.append(line)
                if line.startswith("endmodule"):
                    return lines
    sys.exit(f"no module {top} in {netlist}")


def plain_name(name):
    return name.lstrip("\\").replace("/", ".")


def unit_instances(top_lines, modules):
    # Instances of the kept modules in the top: name -> module of the netlist
    found = {}
    for line in top_lines:
        match = INSTANCE_RE.match(line)
        if match and base_module(match.group(1)) in modules:
            found[plain_name(match.group(2))] = match.group(1)
    return found


def base_module(name):
    # tst_ring_stop__cd82e2f3$1 is a variant of tst_ring_stop built with one set of parameters
    return re.sub(r"(__[0-9a-f]{8})?(\$\d+)?$", "", name.lstrip("\\"))


def variant_free(name):
    return re.sub(r"\$\d+$", "", name)


def checker_verdict(log):
    lines = [line for line in log.read_text(errors="replace").splitlines() if "Verdict:" in line]
    return lines[-1].split("Verdict:", 1)[1].strip()[:400] if lines else f"no verdict in {log}"


def run(command, log, cwd=None):
    with open(log, "w") as out:
        return subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, cwd=cwd).returncode


def link_inputs(source, target):
    # The checker refuses symbolic links, so inputs are hard links or copies
    if source.is_dir():
        shutil.copytree(source, target, copy_function=link_or_copy)
    else:
        link_or_copy(source, target)


def link_or_copy(source, target):
    try:
        os.link(source, target)
    except OSError:
        shutil.copy2(source, target)


def write_job(template, part_dir, ref_top, netlist_top, libs, threads, budget, ref_extra=(), netlist_extra=()):
    boxes = ["in/ref.v.boxes"] if (part_dir / "in" / "ref.v.boxes").is_file() else []
    text = Path(template).read_text()
    text = text.replace("@REF_TOP@", ref_top).replace("@NETLIST_TOP@", netlist_top)
    text = text.replace("@LIBS@", ", ".join(f"'{lib}'" for lib in libs))
    text = text.replace("@THREADS@", str(threads)).replace("@BUDGET@", str(budget))
    for design, extra in (("in/ref.v", ref_extra), ("in/netlist.v", netlist_extra)):
        paths = [design, *extra, *boxes]
        listed = f"'{design}'" if len(paths) == 1 else "[" + ", ".join(f"'{path}'" for path in paths) + "]"
        text = text.replace(f"['{design}', 'in/ref.v.boxes']", listed)
    (part_dir / "job.yaml").write_text(text)


def bit_list(pins):
    return ", ".join(f"{pin}[{','.join('-' if bit is None else str(bit) for bit in bits)}]" for pin, bits in pins.items())


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("--files", required=True, type=Path, help="file list of the RTL")
    parser.add_argument("--lib", action="append", default=[], help="Liberty files, cells first")
    parser.add_argument("--stages", type=Path, help="stages of synthesis, as hints")
    parser.add_argument("--job", required=True, type=Path, help="job template")
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--keep", nargs="+", required=True, help="modules kept in synthesis")
    parser.add_argument("--part", action="append", default=[],
                        help="NAME=INSTANCE[:PARAMETER=VALUE,..], one unit instance of the top")
    parser.add_argument("--only", nargs="*", help="parts to run, by name; top is the glue")
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--budget", type=int, default=3600, help="wall seconds for each part")
    args = parser.parse_args()

    files = [line.strip() for line in args.files.read_text().splitlines() if line.strip()]
    netlist = args.netlist.resolve()
    top_lines = top_module(netlist, args.top)
    instances = unit_instances(top_lines, set(args.keep))
    args.out.mkdir(parents=True, exist_ok=True)

    parts = []
    for spec in args.part:
        name, _, rest = spec.partition("=")
        instance, _, parameters = rest.partition(":")
        if instance not in instances:
            sys.exit(f"no kept instance {instance} in the top of {netlist}")
        netlist_module = instances[instance]
        ref_top = base_module(netlist_module)
        options = ["--top", ref_top]
        for parameter in filter(None, parameters.split(",")):
            options += ["-G", parameter]
        parts.append((name, instance, netlist_module, ref_top, options, files))
    named = {name for name, *_ in parts}
    missing = set(instances) - {spec.partition("=")[2].partition(":")[0] for spec in args.part}
    if missing:
        sys.exit(f"kept instances without a part: {' '.join(sorted(missing))}")

    # The glue of the top is checked against the RTL elaborated with the same
    # modules kept, because the units take type parameters, which a black box
    # of the plain RTL cannot pass on
    elaborated = args.out / "elab.sv"
    script = args.out / "elab.tcl"
    script.write_text(
        "".join(f"read_liberty {lib}\n" for lib in args.lib)
        + f"read_rtl -top {args.top} -ignore_assertions {' '.join(files)}\n"
        + f"set_keep_hierarchy -in_place {{{' '.join(args.keep)}}}\n"
        + f"write_elaborated_rtl -keep_hier {elaborated.resolve()}\n")
    if run(["gatesyn", str(script.resolve())], args.out / "elab.log") != 0 or not elaborated.is_file():
        sys.exit(f"elaboration failed, see {args.out / 'elab.log'}")
    boxes = sorted({variant_free(module).lstrip("\\") for module in instances.values()})
    glue = ["--top", args.top] + [word for box in boxes for word in ("--blackbox", box)]
    parts.append(("top", None, args.top, args.top, glue, [str(elaborated.resolve())]))

    # Pins that the netlist leaves unread: outputs of a unit that nothing in the
    # top reads, and inputs that nothing in the unit reads. The layout removes
    # their drivers as dead logic, so the unit's job leaves those outputs out
    # (they read 0 on both sides) and the glue's job those box inputs. Both
    # are sound: the top never sees the one, and the unit's own proof shows
    # that its compared outputs do not depend on the other.
    candidate_modules = netlist_pins.modules(netlist)
    unread_outputs, unread_inputs = netlist_pins.unread_pins(
        candidate_modules, args.top, {plain: module.lstrip("\\") for plain, module in instances.items()},
        plain_name)
    with open(args.out / "unread_pins.txt", "w") as listing:
        for instance in sorted(instances):
            listing.write(f"{instance} outputs unread by the top: {bit_list(unread_outputs.get(instance, {})) or 'none'}\n")
            listing.write(f"{instance} inputs unread by the unit: {bit_list(unread_inputs.get(instance, {})) or 'none'}\n")
    box_inputs = {}
    for instance, module in instances.items():
        box = variant_free(module).lstrip("\\")
        unread = {pin: set(bits) for pin, bits in unread_inputs.get(instance, {}).items()}
        if box in box_inputs:
            # A box that stands for several instances leaves out only what none of them reads
            unread = {pin: bits & box_inputs[box].get(pin, set()) for pin, bits in unread.items()}
        box_inputs[box] = {pin: bits for pin, bits in unread.items() if bits}

    results = []
    for name, instance, netlist_module, ref_top, options, sources in parts:
        if args.only and name not in args.only:
            continue
        part_dir = args.out / name
        shutil.rmtree(part_dir, ignore_errors=True)
        (part_dir / "in").mkdir(parents=True)
        ref = part_dir / "in" / "ref.v"
        command = ["gatesyn", "ref", "--ignore-assertions", "-D", "SYNTHESIS", "--findings",
                   str(part_dir / "ref.findings")] + options
        command += [word for lib in args.lib for word in ("--lib", lib)] + ["-o", str(ref)] + sources
        if run(command, part_dir / "ref.log") != 0:
            results.append((name, netlist_module, "reference failed", 0))
            continue
        ref_top_checked, netlist_top_checked = ref_top, netlist_module.lstrip("\\")
        ref_extra, netlist_extra = (), ()
        if name == "top":
            box_file = part_dir / "in" / "ref.v.boxes"
            box_text = box_file.read_text()
            for box, dropped in box_inputs.items():
                if not dropped:
                    continue
                declaration = re.search(rf"\(\*\s*blackbox\s*\*\)\s*module\s+{re.escape(box)}\s*\(.*?endmodule\n?",
                                        box_text, re.S)
                if not declaration:
                    sys.exit(f"no box {box} in {box_file}")
                ports = netlist_pins.port_ranges(declaration.group(0).split("*)", 1)[1])
                wrapper = netlist_pins.box_wrapper(box, ports, {pin: sorted(bits) for pin, bits in dropped.items()})
                box_text = box_text[:declaration.start()] + wrapper + box_text[declaration.end():]
            box_file.write_text(box_text)
            # The candidate is the top alone, its units boxes of the reference
            text = "".join(top_lines)
            for module in set(instances.values()):
                # A function, because an escaped name such as \tst_ring_stop would be read as a tab
                box = variant_free(module)
                text = re.sub(rf"^(\s*){re.escape(module)}(\s)", lambda match: match.group(1) + box + match.group(2),
                              text, flags=re.MULTILINE)
            (part_dir / "in" / "netlist.v").write_text(text)
        else:
            link_inputs(netlist, part_dir / "in" / "netlist.v")
            dropped = unread_outputs.get(instance, {})
            if dropped:
                ports = netlist_pins.port_ranges(candidate_modules[netlist_module.lstrip("\\")])
                wrapper = f"{ref_top}__seen"
                (part_dir / "in" / "seen_ref.v").write_text(
                    netlist_pins.seen_wrapper(wrapper, ref_top, ports, dropped))
                (part_dir / "in" / "seen_netlist.v").write_text(
                    netlist_pins.seen_wrapper(wrapper, netlist_module.lstrip("\\"), ports, dropped))
                ref_top_checked = netlist_top_checked = wrapper
                ref_extra, netlist_extra = ["in/seen_ref.v"], ["in/seen_netlist.v"]
        if args.stages:
            link_inputs(args.stages.resolve(), part_dir / "in" / "stages")
        write_job(args.job, part_dir, ref_top_checked, netlist_top_checked, args.lib, args.threads, args.budget,
                  ref_extra, netlist_extra)
        start = time.monotonic()
        status = run(["eqcheck", "--config", "job.yaml"], part_dir / "run.log", cwd=part_dir)
        seconds = time.monotonic() - start
        verdict = {0: "equivalent", 1: "not equivalent", 2: "no answer"}.get(status, f"exit {status}")
        results.append((name, netlist_module, verdict, seconds))
        print(f"{name}: {verdict} ({seconds:.0f} s)", flush=True)
        if status != 0:
            print(f"  {checker_verdict(part_dir / 'run.log')}", flush=True)

    lines = ["| part | module | result | wall (s) |", "| ---- | ------ | ------ | -------- |"]
    lines += [f"| {name} | {module} | {verdict} | {seconds:.0f} |" for name, module, verdict, seconds in results]
    (args.out / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    passed = results and all(verdict == "equivalent" for _, _, verdict, _ in results)
    if args.only is None and len(results) != len(named) + 1:
        passed = False
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
