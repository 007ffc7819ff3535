"""Pins of kept modules that a structural netlist leaves without a reader."""

import re

STATEMENT_HEAD = re.compile(r"^\s*(input|output|inout|wire|reg|module|endmodule)\b")
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s*(?:#\s*\(.*?\)\s*)?(\\\S+|[A-Za-z_][\w$]*)\s*\((.*)\)\s*$", re.S)
CONNECTION = re.compile(r"\.(\\\S+|[A-Za-z_][\w$]*)\s*\(")
DECLARATION = re.compile(r"^\s*(input|output|inout|wire)\s*(?:\[\s*(\d+)\s*:\s*(\d+)\s*\])?\s*(.*)$", re.S)
REFERENCE = re.compile(r"(\\\S+|[A-Za-z_][\w$]*)(?:\s*\[\s*(\d+)\s*(?::\s*(\d+)\s*)?\])?|(\d*'[bBhHdDoO][0-9a-fA-FxXzZ_]+)")


def modules(path):
    # Module name (escape dropped) -> its text from the header to endmodule
    found = {}
    name = None
    lines = []
    with open(path) as text:
        for line in text:
            if name is None:
                match = re.match(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)", line)
                if match:
                    name = match.group(1).lstrip("\\")
                    lines = [line]
                continue
            lines.append(line)
            if re.match(r"^\s*endmodule\b", line):
                found[name] = "".join(lines)
                name = None
    return found


def statements(module_text):
    body = module_text.split(";", 1)[1] if ";" in module_text else ""
    for statement in body.split(";"):
        statement = re.sub(r"//[^\n]*", "", statement).strip()
        if statement and not statement.startswith("endmodule"):
            yield statement.replace("endmodule", "").strip()


def declarations(module_text):
    # name -> (direction or wire, list of bit names, msb first)
    found = {}
    for statement in statements(module_text):
        match = DECLARATION.match(statement)
        if not match:
            continue
        kind, msb, lsb, names = match.groups()
        for name in filter(None, (part.strip() for part in names.split(","))):
            if msb is None:
                found[name] = (kind, [name])
            else:
                step = -1 if int(msb) >= int(lsb) else 1
                found[name] = (kind, [f"{name}[{index}]" for index in range(int(msb), int(lsb) + step, step)])
    return found


def expression_bits(expression, declared):
    # Bit names of one connection, msb first; None stands for a constant bit
    bits = []
    for match in REFERENCE.finditer(expression):
        name, high, low, constant = match.groups()
        if constant:
            width = re.match(r"(\d*)'", constant).group(1)
            bits += [None] * (int(width) if width else 1)
        elif high is not None and low is not None:
            step = -1 if int(high) >= int(low) else 1
            bits += [f"{name}[{index}]" for index in range(int(high), int(low) + step, step)]
        elif high is not None:
            bits.append(f"{name}[{high}]")
        elif name in declared:
            bits += declared[name][1]
        else:
            bits.append(name)
    return bits


def instances(module_text, declared):
    # (cell or module, instance, {pin: bits msb first}) for each instance
    for statement in statements(module_text):
        if STATEMENT_HEAD.match(statement) or statement.startswith("assign"):
            continue
        match = INSTANCE.match(statement)
        if not match:
            continue
        cell, name, inside = match.groups()
        pins = {}
        starts = [(found.group(1), found.end()) for found in CONNECTION.finditer(inside)]
        for index, (pin, start) in enumerate(starts):
            end = starts[index + 1][1] if index + 1 < len(starts) else len(inside) + 1
            text = inside[start:end]
            text = text[:text.rfind(")")] if ")" in text else text
            pins[pin] = expression_bits(text, declared)
        yield cell.lstrip("\\"), name.lstrip("\\"), pins


def reference_counts(module_text, declared):
    # How often each bit is named by an instance pin or an assign
    counts = {}
    for statement in statements(module_text):
        if STATEMENT_HEAD.match(statement):
            continue
        if statement.startswith("assign"):
            named = expression_bits(statement[len("assign"):].replace("=", ","), declared)
        else:
            match = INSTANCE.match(statement)
            if not match:
                continue
            inside = CONNECTION.sub("(", match.group(3))
            named = expression_bits(inside, declared)
        for bit in filter(None, named):
            counts[bit] = counts.get(bit, 0) + 1
    return counts


def bit_index(bit):
    # None for a one-bit port
    match = re.search(r"\[(\d+)\]$", bit)
    return int(match.group(1)) if match else None


def unread_pins(texts, top, unit_instances, instance_key):
    """For the kept instances of the top (instance_key of a name -> its module,
    without escapes, in texts from modules()): the output bits of each instance
    that nothing in the top reads, and the input bits of each module that
    nothing in the module reads, as pin -> bit indices."""
    top_declared = declarations(texts[top])
    top_counts = reference_counts(texts[top], top_declared)
    top_ports = {bit for kind, bits in top_declared.values() if kind in ("input", "output", "inout") for bit in bits}

    unread_outputs = {}
    unread_inputs = {}
    for cell, name, pins in instances(texts[top], top_declared):
        name = instance_key(name)
        if name not in unit_instances:
            continue
        module = unit_instances[name]
        declared = declarations(texts[module])
        counts = reference_counts(texts[module], declared)
        outputs = {}
        inputs = {}
        for pin, (kind, bits) in declared.items():
            if kind == "output" and pin in pins and len(pins[pin]) == len(bits):
                unread = [bit for bit, net in zip(bits, pins[pin])
                          if net is not None and top_counts.get(net, 0) == 1 and net not in top_ports]
                if unread:
                    outputs[pin] = [bit_index(bit) for bit in unread]
            elif kind == "input":
                unread = [bit for bit in bits if counts.get(bit, 0) == 0]
                if unread:
                    inputs[pin] = [bit_index(bit) for bit in unread]
        unread_outputs[name] = outputs
        unread_inputs[name] = inputs
    return unread_outputs, unread_inputs


def port_ranges(module_text):
    # Ports in declaration order: (name, direction, msb, lsb), msb None for one bit
    ports = []
    for name, (kind, bits) in declarations(module_text).items():
        if kind in ("input", "output", "inout"):
            first, last = bit_index(bits[0]), bit_index(bits[-1])
            ports.append((name, kind, first, last))
    return ports


def range_text(msb, lsb):
    return "" if msb is None else f" [{msb}:{lsb}]"


def mask_text(msb, lsb, dropped):
    # A constant with a 0 at each dropped bit, for a bus msb:lsb
    low = min(msb, lsb)
    width = abs(msb - lsb) + 1
    mask = (1 << width) - 1
    for index in dropped:
        mask &= ~(1 << (index - low))
    return f"{width}'h{mask:x}"


def escaped(name):
    return name if re.fullmatch(r"[A-Za-z_][\w$]*", name) else f"\\{name} "


def seen_wrapper(wrapper, inner, ports, dropped_outputs):
    """A module that passes every pin of inner through, except that the output
    bits of dropped_outputs (pin -> bit indices, None for a one-bit pin) read 0."""
    lines = [f"module {wrapper}({', '.join(name for name, *_ in ports)});"]
    for name, kind, msb, lsb in ports:
        lines.append(f"  {kind}{range_text(msb, lsb)} {name};")
    connections = []
    for name, kind, msb, lsb in ports:
        if kind == "output" and name in dropped_outputs:
            lines.append(f"  wire{range_text(msb, lsb)} {name}__inner;")
            connections.append(f".{name}({name}__inner)")
        else:
            connections.append(f".{name}({name})")
    lines.append(f"  {escaped(inner)} inner ({', '.join(connections)});")
    for name, kind, msb, lsb in ports:
        if kind == "output" and name in dropped_outputs:
            value = "1'b0" if msb is None else f"{name}__inner & {mask_text(msb, lsb, dropped_outputs[name])}"
            lines.append(f"  assign {name} = {value};")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def box_wrapper(box, ports, dropped_inputs):
    """The box as a module around a box of its own pins, whose input bits of
    dropped_inputs read 0, so that a check does not compare them."""
    lines = [f"module {box}({', '.join(name for name, *_ in ports)});"]
    for name, kind, msb, lsb in ports:
        lines.append(f"  {kind}{range_text(msb, lsb)} {name};")
    connections = []
    for name, kind, msb, lsb in ports:
        if kind == "input" and name in dropped_inputs:
            # The checker reads no expression on a pin, so the mask goes through a wire
            value = "1'b0" if msb is None else f"{name} & {mask_text(msb, lsb, dropped_inputs[name])}"
            lines.append(f"  wire{range_text(msb, lsb)} {name}__kept;")
            lines.append(f"  assign {name}__kept = {value};")
            connections.append(f".{name}({name}__kept)")
        else:
            connections.append(f".{name}({name})")
    lines.append(f"  {box}__pins pins ({', '.join(connections)});")
    lines.append("endmodule")
    lines.append("(* blackbox *)")
    lines.append(f"module {box}__pins({', '.join(name for name, *_ in ports)});")
    for name, kind, msb, lsb in ports:
        lines.append(f"  {kind}{range_text(msb, lsb)} {name};")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"
