#!/usr/bin/env python3
"""Split every link between two units of the agent into the sender's and the
receiver's budget, from the times that tools/port_budgets.tcl took on the whole
agent, and write one SDC file of port delays for each unit layout."""

import argparse
import collections
import math
import pathlib
import sys


def read_table(path):
    with open(path) as handle:
        header = handle.readline().rstrip("\n").split("\t")
        return [dict(zip(header, line.rstrip("\n").split("\t"))) for line in handle]


def time_of(text):
    return None if text == "none" else float(text)


class Groups:
    """Top-level nets joined through the top's inverters and buffers"""

    def __init__(self):
        self.parent = {}

    def find(self, net):
        self.parent.setdefault(net, net)
        while self.parent[net] != net:
            self.parent[net] = self.parent[self.parent[net]]
            net = self.parent[net]
        return net

    def join(self, first, second):
        self.parent[self.find(first)] = self.find(second)


def split_bus(name):
    """("name", "[3]") for a bit of a bus, ("name", "") for a single port"""
    if name.endswith("]") and "[" in name:
        base = name[: name.rindex("[")]
        return base, name[len(base):]
    return name, ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--timing", required=True, help="folder of ports.tsv, top_cells.tsv and top_ports.tsv")
    parser.add_argument("--unit", action="append", required=True, metavar="LAYOUT=INSTANCE")
    parser.add_argument("--out", required=True, help="folder for LAYOUT.sdc and links.tsv")
    parser.add_argument("--period", type=float, default=3000)
    parser.add_argument("--uncertainty", type=float, default=60)
    parser.add_argument("--wire", type=int, default=100, help="wire share of a link between units (ps)")
    parser.add_argument("--port", type=int, default=50,
                        help="allowance of each side of a link for the buffer and wire at its pin (ps)")
    parser.add_argument("--step", type=int, default=10, help="budgets are rounded down to this step (ps)")
    parser.add_argument("--detail", help="a file for one line per link and bit")
    parser.add_argument("--origin", default="", help="what the netlist was built from")
    args = parser.parse_args()

    usable = args.period - args.uncertainty
    layouts = {}
    for item in args.unit:
        layout, instance = item.split("=", 1)
        layouts[instance] = layout

    timing = pathlib.Path(args.timing)
    pins = read_table(timing / "ports.tsv")
    cells = read_table(timing / "top_cells.tsv")
    ports = read_table(timing / "top_ports.tsv")

    # Nets through the top's inverters and buffers form one link
    groups = Groups()
    drivers_at_top = {}
    for cell in cells:
        inputs = [net for net in cell["inputs"].split(",") if net]
        outputs = [net for net in cell["outputs"].split(",") if net]
        if cell["ref"].startswith(("INV", "BUF")) and len(inputs) == 1 and len(outputs) == 1:
            groups.join(inputs[0], outputs[0])
        else:
            for net in outputs:
                drivers_at_top[net] = cell["ref"]

    members = collections.defaultdict(lambda: {"senders": [], "receivers": [], "inputs": [], "outputs": [],
                                               "top": []})
    for port in ports:
        if port["net"] == "none" or port["port"] == "clk_i":
            continue
        kind = "inputs" if port["direction"] == "input" else "outputs"
        members[groups.find(port["net"])][kind].append(port)
    for net, ref in drivers_at_top.items():
        members[groups.find(net)]["top"].append(ref)

    unknown = set()
    for pin in pins:
        instance, port = pin["pin"].rsplit("/", 1)
        if instance not in layouts:
            unknown.add(instance)
            continue
        if port == "clk_i":
            continue
        pin["layout"] = layouts[instance]
        pin["port"] = port
        if pin["net"] == "none":
            members[("open", pin["pin"])]["senders" if pin["direction"] == "output" else "receivers"].append(pin)
            continue
        kind = "senders" if pin["direction"] == "output" else "receivers"
        members[groups.find(pin["net"])][kind].append(pin)
    if unknown:
        sys.exit(f"instances with no layout: {', '.join(sorted(unknown))}")

    def floor_step(value):
        return int(math.floor(value / args.step) * args.step)

    # Budgets: input and output max delay of each unit port bit
    delays = collections.defaultdict(dict)
    links = []
    problems = []
    for key, group in members.items():
        senders, receivers = group["senders"], group["receivers"]
        if len(senders) + len(group["inputs"]) + len(group["top"]) > 1:
            problems.append(f"{key}: more than one driver")
            continue

        if senders:
            sender = senders[0]
            arrival = time_of(sender["arrival"])
            required = time_of(sender["required"])
            logic_arrival = time_of(sender["logic_arrival"])
            logic_required = time_of(sender["logic_required"])
            if not receivers:
                # Read by the agent's own ports alone, or by nothing: a port of
                # the agent keeps its own budget, and an output that nothing
                # reads gets the whole cycle but the wire
                for port in group["outputs"]:
                    if port["port"] != sender["port"]:
                        required_port = time_of(port["required"])
                        delays[sender["layout"]][sender["port"]] = ("output", math.ceil(usable - required_port))
                if not group["outputs"]:
                    delays[sender["layout"]][sender["port"]] = ("output", args.wire)
                continue

            # An output that no register or input of its unit reaches is
            # constant, and an input that no register or output reads is
            # unused
            if arrival is None:
                arrival = logic_arrival = 0.0
            if required is None:
                required = logic_required = usable

            # The sender keeps its arrival and the receivers their required
            # time, each side also keeps the port allowance for the buffer
            # and the wire inside the unit at its pin, and what is left over
            # once the wire between the units is paid is shared in proportion
            # to the logic on either side
            logic_arrival = arrival if logic_arrival is None else logic_arrival
            logic_required = required if logic_required is None else logic_required
            before = max(logic_arrival, 0.0)
            after = max(usable - logic_required, 0.0)
            share = before / (before + after) if before + after > 0 else 0.5
            left = required - arrival - args.wire - 2 * args.port
            split = arrival + args.port + left * share
            for port in group["outputs"]:
                split = min(split, time_of(port["required"]))
            split = min(max(floor_step(split), 0), int(usable) - args.wire)
            delays[sender["layout"]][sender["port"]] = ("output", int(usable) - split)
            for receiver in receivers:
                delays[receiver["layout"]][receiver["port"]] = ("input", split + args.wire)
                links.append((sender, receiver, split, arrival, required))
        elif group["inputs"]:
            # Straight from a port of the agent, which keeps its own budget
            port = group["inputs"][0]
            for receiver in receivers:
                if receiver["port"] != port["port"]:
                    delays[receiver["layout"]][receiver["port"]] = ("input", math.ceil(time_of(receiver["arrival"])))
        elif group["top"]:
            # The reset synchronizer has its own line in the SDC, and a tie
            # arrives with the wire
            if any(ref.startswith("TIE") for ref in group["top"]):
                for receiver in receivers:
                    delays[receiver["layout"]][receiver["port"]] = ("input", args.wire)
            elif not all(receiver["port"] == "rst_ni" for receiver in receivers):
                problems.append(f"{key}: driven by {group['top']} at the top")
        elif receivers:
            problems.append(f"{key}: no driver for {receivers[0]['pin']}")

    if problems:
        sys.exit("\n".join(problems[:20]))

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    origin = f", {args.origin}" if args.origin else ""
    for layout in sorted(set(layouts.values())):
        lines = collections.defaultdict(list)
        for port, (direction, value) in delays[layout].items():
            lines[(direction, split_bus(port)[0], value)].append(port)
        with open(out / f"{layout}.sdc", "w") as handle:
            handle.write(f"# Port budgets of layout {layout}, generated by make budgets (syn/port_budgets.py)\n")
            handle.write(f"# from the agent assembled from its units{origin}\n")
            for (direction, base, value), names in sorted(lines.items()):
                names.sort(key=lambda name: (len(name), name))
                command = "set_input_delay" if direction == "input" else "set_output_delay"
                handle.write(f"{command} -clock clk_ports -max {value} [get_ports {{{' '.join(names)}}}]\n")

    # One line for each pair of units: the spread of the split over their bits
    pairs = collections.defaultdict(list)
    for sender, receiver, split, arrival, required in links:
        pairs[(sender["layout"], receiver["layout"])].append(split)
    with open(out / "links.tsv", "w") as handle:
        handle.write("# Links between units, generated by make budgets (syn/port_budgets.py): the sender's share,\n")
        handle.write("# the wire and the receiver's share of 2,940 ps, least and most over the bits of each pair (ps)\n")
        handle.write("sender\treceiver\tbits\tsender_share\twire\treceiver_share\n")
        for (sender, receiver), splits in sorted(pairs.items()):
            least, most = min(splits), max(splits)
            receiver_least = int(usable) - most - args.wire
            receiver_most = int(usable) - least - args.wire
            handle.write(f"{sender}\t{receiver}\t{len(splits)}\t{least}-{most}\t{args.wire}\t"
                         f"{receiver_least}-{receiver_most}\n")

    if args.detail:
        with open(args.detail, "w") as handle:
            handle.write("sender\treceiver\tsender_share\tsynthesis_arrival\tsynthesis_required\n")
            for sender, receiver, split, arrival, required in sorted(links, key=lambda link: link[1]["pin"]):
                handle.write(f"{sender['layout']}/{sender['port']}\t{receiver['layout']}/{receiver['port']}\t{split}\t"
                             f"{'none' if arrival is None else arrival}\t{'none' if required is None else required}\n")

    print(f"{len(links)} links between units, {sum(len(value) for value in delays.values())} port budgets "
          f"in {len(delays)} layouts")


if __name__ == "__main__":
    main()
