#!/usr/bin/env python3
"""Check the port budgets of the unit layouts over every link of the agent."""

import argparse
import gzip
import os
import re
import subprocess
import sys
import tempfile
from collections import Counter, defaultdict
from dataclasses import dataclass, field
from pathlib import Path

# Tcl stand-ins for the SDC commands. They record the final delays, clocks and
# exceptions of each port bit, and refuse any command they do not know, so
# that a new kind of constraint cannot pass unseen.
SDC_STUBS = r"""
namespace eval ::stub {}
set ::stub::port_bits {}
set ::stub::bus_names {}
set ::stub::clocks {}
set ::stub::exceptions {}
set ::stub::messages {}
set ::stub::sourced {}
set ::stub::reading {}

proc stub::add_port {name direction bits} {
  lappend ::stub::bus_names $name
  set ::stub::bus_bits($name) $bits
  foreach bit $bits {
    lappend ::stub::port_bits $bit
    set ::stub::direction($bit) $direction
  }
}

proc stub::note {text} {
  lappend ::stub::messages [list [lindex $::stub::reading end] $text]
}

rename source sdc_source
proc source {args} {
  set path [file normalize [lindex $args end]]
  lappend ::stub::sourced $path
  lappend ::stub::reading $path
  catch {uplevel 1 [list sdc_source {*}$args]} result options
  set ::stub::reading [lrange $::stub::reading 0 end-1]
  return -options $options $result
}

proc unknown {args} {
  error "no stand-in for the SDC command [lindex $args 0]"
}

# Port patterns
# Brackets are literal bus indices, as in the timing tools, and only * and ?
# are wildcards. A pattern without a bracket matches whole buses.
proc stub::match_ports {pattern regexp nocase} {
  set found {}
  if {$regexp} {
    foreach name $::stub::bus_names {
      if {[regexp {*}[expr {$nocase ? "-nocase" : ""}] "^(?:$pattern)\$" $name]} {
        lappend found {*}$::stub::bus_bits($name)
      }
    }
    return $found
  }
  set literal [string map {\\[ [ \\] ]} $pattern]
  if {[string first * $literal] < 0 && [string first ? $literal] < 0} {
    if {[info exists ::stub::bus_bits($literal)]} {
      return $::stub::bus_bits($literal)
    }
    if {[info exists ::stub::direction($literal)]} {
      return [list $literal]
    }
    return {}
  }
  set glob [string map {\\ \\\\ [ \\[ ] \\]} $literal]
  if {[string first {[} $literal] >= 0} {
    foreach bit $::stub::port_bits {
      if {[string match {*}[expr {$nocase ? "-nocase" : ""}] $glob $bit]} {
        lappend found $bit
      }
    }
  } else {
    foreach name $::stub::bus_names {
      if {[string match {*}[expr {$nocase ? "-nocase" : ""}] $glob $name]} {
        lappend found {*}$::stub::bus_bits($name)
      }
    }
  }
  return $found
}

proc stub::unique {items} {
  set seen [dict create]
  foreach item $items {
    dict set seen $item 1
  }
  return [dict keys $seen]
}

proc get_ports {args} {
  set quiet 0
  set regexp 0
  set nocase 0
  set patterns {}
  foreach arg $args {
    switch -glob -- $arg {
      -quiet { set quiet 1 }
      -regexp { set regexp 1 }
      -nocase { set nocase 1 }
      -* { error "get_ports $arg is not supported" }
      default { lappend patterns {*}$arg }
    }
  }
  set found {}
  foreach pattern $patterns {
    set matched [stub::match_ports $pattern $regexp $nocase]
    if {[llength $matched] == 0 && !$quiet} {
      stub::note "get_ports $pattern matches no port"
    }
    lappend found {*}$matched
  }
  return [stub::unique $found]
}

proc all_inputs {args} {
  set found {}
  foreach bit $::stub::port_bits {
    if {$::stub::direction($bit) ne "output"} {
      lappend found $bit
    }
  }
  if {"-no_clocks" in $args} {
    set found [delete_from_list $found [stub::clock_source_bits]]
  }
  return $found
}

proc all_outputs {args} {
  set found {}
  foreach bit $::stub::port_bits {
    if {$::stub::direction($bit) ne "input"} {
      lappend found $bit
    }
  }
  return $found
}

proc delete_from_list {items removed} {
  set drop [dict create]
  foreach item $removed {
    dict set drop $item 1
  }
  set kept {}
  foreach item $items {
    if {![dict exists $drop $item]} {
      lappend kept $item
    }
  }
  return $kept
}

# Other objects pass through as tagged names
proc get_pins {args} { return [stub::tagged pin $args] }
proc get_nets {args} { return [stub::tagged net $args] }
proc get_cells {args} { return [stub::tagged cell $args] }
proc stub::tagged {kind words} {
  set found {}
  foreach word $words {
    if {![string match -* $word]} {
      foreach item $word {
        lappend found "$kind:$item"
      }
    }
  }
  return $found
}

# Clocks
proc create_clock {args} {
  set name ""
  set period ""
  set sources {}
  for {set index 0} {$index < [llength $args]} {incr index} {
    set arg [lindex $args $index]
    switch -- $arg {
      -name { set name [lindex $args [incr index]] }
      -period { set period [expr {double([lindex $args [incr index]])}] }
      -waveform { incr index }
      -add { }
      default { lappend sources {*}[stub::port_objects $arg] }
    }
  }
  if {$name eq ""} {
    set name [lindex $sources 0]
  }
  if {$name ni $::stub::clocks} {
    lappend ::stub::clocks $name
  }
  set ::stub::clock_period($name) $period
  set ::stub::clock_sources($name) $sources
  set ::stub::clock_uncertainty($name) 0.0
  return "clock:$name"
}

proc stub::clock_source_bits {} {
  set found {}
  foreach name $::stub::clocks {
    lappend found {*}$::stub::clock_sources($name)
  }
  return $found
}

proc get_clocks {args} {
  set quiet [expr {"-quiet" in $args}]
  set found {}
  foreach arg $args {
    if {[string match -* $arg]} {
      continue
    }
    foreach pattern $arg {
      set matched 0
      foreach name $::stub::clocks {
        if {[string match $pattern $name]} {
          lappend found "clock:$name"
          set matched 1
        }
      }
      if {!$matched && !$quiet} {
        stub::note "get_clocks $pattern matches no clock"
      }
    }
  }
  return [stub::unique $found]
}

proc all_clocks {} {
  set found {}
  foreach name $::stub::clocks {
    lappend found "clock:$name"
  }
  return $found
}

proc stub::clock_name {object} {
  return [string map {clock: ""} $object]
}

proc set_clock_uncertainty {args} {
  set setup 1
  set words {}
  for {set index 0} {$index < [llength $args]} {incr index} {
    set arg [lindex $args $index]
    switch -- $arg {
      -setup { }
      -hold { set setup 0 }
      -from - -to - -rise_from - -fall_from - -rise_to - -fall_to {
        error "set_clock_uncertainty between clocks is not supported"
      }
      default { lappend words $arg }
    }
  }
  if {!$setup} {
    return
  }
  set value [expr {double([lindex $words 0])}]
  foreach object [lindex $words 1] {
    set name [stub::clock_name $object]
    if {[info exists ::stub::clock_uncertainty($name)]} {
      set ::stub::clock_uncertainty($name) $value
    }
  }
}

# Objects of a delay or an exception: port bits, or port patterns given as names
proc stub::port_objects {objects} {
  set found {}
  foreach object $objects {
    if {[regexp {^(clock|pin|net|cell):} $object]} {
      continue
    }
    if {[info exists ::stub::direction($object)]} {
      lappend found $object
    } else {
      lappend found {*}[get_ports $object]
    }
  }
  return $found
}

# Port delays
# Without -add_delay a delay replaces every earlier one of its kind and edge
# on the port, as the timing tools do.
proc set_input_delay {args} { stub::port_delay input $args }
proc set_output_delay {args} { stub::port_delay output $args }

proc stub::port_delay {kind arguments} {
  set clock ""
  set clock_fall 0
  set limits {}
  set edges {}
  set add 0
  set words {}
  for {set index 0} {$index < [llength $arguments]} {incr index} {
    set arg [lindex $arguments $index]
    switch -- $arg {
      -clock { set clock [stub::clock_name [lindex $arguments [incr index]]] }
      -clock_fall { set clock_fall 1 }
      -max { lappend limits max }
      -min { lappend limits min }
      -rise { lappend edges rise }
      -fall { lappend edges fall }
      -add_delay { set add 1 }
      default {
        if {[string match -* $arg] && ![string is double -strict $arg]} {
          error "set_${kind}_delay $arg is not supported"
        }
        lappend words $arg
      }
    }
  }
  if {[llength $words] != 2} {
    error "set_${kind}_delay needs a delay and ports"
  }
  if {$limits eq {}} { set limits {max min} }
  if {$edges eq {}} { set edges {rise fall} }
  set value [expr {double([lindex $words 0])}]
  foreach bit [stub::port_objects [lindex $words 1]] {
    foreach limit $limits {
      foreach edge $edges {
        set key [list $bit $kind $limit $edge]
        set entry [list $value $clock $clock_fall]
        if {$add && [info exists ::stub::delay($key)]} {
          lappend ::stub::delay($key) $entry
        } else {
          set ::stub::delay($key) [list $entry]
        }
      }
    }
  }
}

# Timing exceptions. One that is given an empty -from, -to or -through list
# is dropped with a note, because the timing tools drop it too.
proc set_false_path {args} { stub::exception false_path $args }
proc set_multicycle_path {args} { stub::exception multicycle_path $args }
proc set_max_delay {args} { stub::exception max_delay $args }
proc set_min_delay {args} { stub::exception min_delay $args }

proc stub::exception {type arguments} {
  set lists [dict create from {} to {} through {}]
  set given {}
  set setup 1
  set edges 0
  set words {}
  for {set index 0} {$index < [llength $arguments]} {incr index} {
    set arg [lindex $arguments $index]
    switch -regexp -matchvar parts -- $arg {
      {^-(rise_|fall_)?(from|to|through)$} {
        set side [lindex $parts 2]
        if {[lindex $parts 1] ne ""} {
          set edges 1
        }
        set objects [lindex $arguments [incr index]]
        lappend given $side
        foreach object $objects {
          if {[regexp {^(clock|pin|net|cell):} $object]} {
            dict lappend lists $side $object
          } else {
            foreach bit [stub::port_objects $object] {
              dict lappend lists $side "port:$bit"
            }
          }
        }
      }
      {^-hold$} { set setup 0 }
      {^-(setup|start|end|reset_path)$} { }
      {^-comment$} { incr index }
      default {
        if {[string match -* $arg] && ![string is double -strict $arg]} {
          error "$type $arg is not supported"
        }
        lappend words $arg
      }
    }
  }
  foreach side [stub::unique $given] {
    if {[dict get $lists $side] eq {}} {
      stub::note "$type with an empty -$side list is dropped"
      return
    }
  }
  lappend ::stub::exceptions [list $type $setup $edges \
    [dict get $lists from] [dict get $lists to] [dict get $lists through]]
}

# Constraints that move no arrival or required time. Clock latency and units
# are left out on purpose, because they would shift every port budget.
foreach command {
  set_clock_transition set_propagated_clock set_driving_cell set_load set_input_transition
  set_max_transition set_max_fanout set_max_capacitance set_dont_use set_dont_touch
  set_wire_load_model set_operating_conditions current_design group_path set_max_area
} {
  proc $command {args} {}
}

proc stub::report {} {
  foreach name $::stub::clocks {
    puts [list clock $name $::stub::clock_period($name) $::stub::clock_uncertainty($name) $::stub::clock_sources($name)]
  }
  foreach key [array names ::stub::delay] {
    foreach entry $::stub::delay($key) {
      puts [list delay {*}$key {*}$entry]
    }
  }
  foreach item $::stub::exceptions {
    puts [list exception {*}$item]
  }
  foreach item $::stub::messages {
    puts [list message {*}$item]
  }
  foreach path $::stub::sourced {
    puts [list sourced $path]
  }
}
"""


# Verilog netlist

TOKEN = re.compile(
    r"\s+|//[^\n]*|/\*.*?\*/|\(\*.*?\*\)"
    r"|\\(\S+)"
    r"|(\d*\s*'\s*[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+)"
    r"|([A-Za-z_][\w$]*)"
    r"|(\d+)"
    r"|(.)",
    re.S,
)
DIRECTIONS = ("input", "output", "inout")


class NetlistError(Exception):
    pass


def tokens(text):
    found = []
    for match in TOKEN.finditer(text):
        escaped, based, name, number, symbol = match.groups()
        if escaped is not None:
            found.append(("name", escaped))
        elif name is not None:
            found.append(("name", name))
        elif based is not None:
            found.append(("constant", re.sub(r"\s", "", based)))
        elif number is not None:
            found.append(("number", number))
        elif symbol is not None:
            found.append(("symbol", symbol))
    return found


def statements(token_list):
    current = []
    for token in token_list:
        if token == ("symbol", ";"):
            if current:
                yield current
            current = []
        else:
            current.append(token)
    if current:
        yield current


def bit_names(name, msb, lsb):
    if msb is None:
        return [name]
    step = -1 if msb >= lsb else 1
    return [f"{name}[{index}]" for index in range(msb, lsb + step, step)]


def split_bit(bit):
    match = re.fullmatch(r"(.*)\[(\d+)\]", bit)
    return (match.group(1), int(match.group(2))) if match else (bit, None)


class Reader:
    """One statement's tokens, read from the front."""

    def __init__(self, token_list):
        self.tokens = token_list
        self.position = 0

    def peek(self, offset=0):
        index = self.position + offset
        return self.tokens[index] if index < len(self.tokens) else (None, None)

    def take(self, text=None):
        token = self.peek()
        if token[0] is None or (text is not None and token[1] != text):
            raise NetlistError(f"expected {text or 'more'} near {' '.join(t for _, t in self.tokens[:12])}")
        self.position += 1
        return token

    def at(self, text):
        return self.peek()[1] == text and self.peek()[0] == "symbol"

    def done(self):
        return self.position >= len(self.tokens)

    def range(self):
        if not self.at("["):
            return None, None
        self.take("[")
        msb = int(self.take()[1])
        self.take(":")
        lsb = int(self.take()[1])
        self.take("]")
        return msb, lsb


def declaration(reader):
    # Names and bits of one input, output, inout or wire statement
    kind = reader.take()[1]
    while reader.peek()[1] in ("wire", "reg", "signed", "logic"):
        reader.take()
    msb, lsb = reader.range()
    declared = []
    while not reader.done():
        name = reader.take()[1]
        declared.append((name, bit_names(name, msb, lsb)))
        if reader.at("="):
            raise NetlistError(f"declaration with an assignment ({name}) is not supported")
        if reader.at(","):
            reader.take(",")
    return kind, declared


def constant_width(text):
    width = text.split("'")[0]
    return int(width) if width else 32


def expression(reader, nets):
    # Bits msb first; a constant bit is None
    if reader.at("{"):
        reader.take("{")
        if reader.peek()[0] == "number" and reader.peek(1) == ("symbol", "{"):
            count = int(reader.take()[1])
            inner = expression(reader, nets)
            reader.take("}")
            return inner * count
        bits = expression(reader, nets)
        while reader.at(","):
            reader.take(",")
            bits += expression(reader, nets)
        reader.take("}")
        return bits
    kind, text = reader.take()
    if kind == "constant":
        return [None] * constant_width(text)
    if kind == "number":
        return [None] * 32
    if kind != "name":
        raise NetlistError(f"unexpected '{text}' in a connection")
    if reader.at("["):
        reader.take("[")
        high = int(reader.take()[1])
        if reader.at(":"):
            reader.take(":")
            low = int(reader.take()[1])
            reader.take("]")
            return bit_names(text, high, low)
        reader.take("]")
        return [f"{text}[{high}]"]
    return list(nets.get(text, [text]))


@dataclass
class Instance:
    cell: str
    name: str
    pins: dict


@dataclass
class Module:
    name: str
    ports: dict = field(default_factory=dict)
    nets: dict = field(default_factory=dict)
    assigns: list = field(default_factory=list)
    instances: list = field(default_factory=list)

    def port_bits(self):
        return [(bit, direction) for direction, bits in self.ports.values() for bit in bits]


def read_netlist(path, top):
    """The top module in full and the ports of every other module."""
    modules = {}
    top_lines = []
    current = None
    pending = []
    opener = gzip.open if str(path).endswith(".gz") else open
    with opener(path, "rt") as text:
        for line in text:
            header = "module" in line and re.match(r"\s*module\s+(?:\\(\S+)|([A-Za-z_][\w$]*))", line)
            if header:
                current = header.group(1) or header.group(2)
                modules[current] = Module(current)
                pending = []
            if current is None:
                continue
            if current == top:
                top_lines.append(line)
            elif pending or (line.lstrip().startswith(DIRECTIONS) and re.match(r"\s*(input|output|inout)\b", line)):
                pending.append(line)
                if ";" in line:
                    kind, declared = declaration(Reader(tokens("".join(pending).split(";")[0])))
                    for name, bits in declared:
                        modules[current].ports[name] = (kind, bits)
                    pending = []
            if "endmodule" in line and re.match(r"\s*endmodule\b", line):
                current = None
    if top not in modules:
        raise NetlistError(f"no module {top} in {path}")
    parse_body(modules[top], "".join(top_lines))
    return modules


def parse_body(module, text):
    body = list(statements(tokens(text)))
    header = Reader(body[0])
    header.take("module")
    header.take()
    rest = body[1:]

    # Declarations first, so that a bare name expands to all its bits
    for statement in rest:
        first = statement[0][1]
        if first in DIRECTIONS or first == "wire":
            kind, declared = declaration(Reader(statement))
            for name, bits in declared:
                if kind in DIRECTIONS:
                    module.ports[name] = (kind, bits)
                module.nets[name] = bits

    for statement in rest:
        first = statement[0][1]
        if first in DIRECTIONS or first in ("wire", "endmodule"):
            continue
        reader = Reader(statement)
        if first == "assign":
            reader.take()
            while not reader.done():
                left = expression(reader, module.nets)
                reader.take("=")
                right = expression(reader, module.nets)
                if len(left) != len(right):
                    raise NetlistError(f"assign of {len(right)} bits to {len(left)} in {module.name}")
                module.assigns += list(zip(left, right))
                if reader.at(","):
                    reader.take(",")
            continue
        cell = reader.take()[1]
        if reader.at("#"):
            raise NetlistError(f"parameters on instance of {cell} are not supported")
        name = reader.take()[1]
        reader.take("(")
        pins = {}
        while not reader.at(")"):
            if not reader.at("."):
                raise NetlistError(f"instance {name} connects by position, which is not supported")
            reader.take(".")
            pin = reader.take()[1]
            reader.take("(")
            pins[pin] = [] if reader.at(")") else expression(reader, module.nets)
            reader.take(")")
            if reader.at(","):
                reader.take(",")
        reader.take(")")
        module.instances.append(Instance(cell, name, pins))


# Liberty cells of the top's glue

@dataclass
class Cell:
    inputs: list
    outputs: list
    sequential: bool


BRACE = re.compile(r"[{}]")


def group_end(text, start):
    # Index just past the brace that closes the group opened at or after start
    depth = 0
    for match in BRACE.finditer(text, start):
        depth += 1 if match.group() == "{" else -1
        if depth == 0:
            return match.end()
    raise NetlistError("unbalanced braces in a Liberty group")


def read_liberty(paths, wanted):
    cells = {}
    for path in paths:
        opener = gzip.open if str(path).endswith(".gz") else open
        with opener(path, "rt") as handle:
            text = handle.read()
        for match in re.finditer(r"\bcell\s*\(\s*\"?([\w$]+)\"?\s*\)\s*\{", text):
            name = match.group(1)
            if name not in wanted or name in cells:
                continue
            body = text[match.start():group_end(text, match.start())]
            inputs, outputs = [], []
            for pin in re.finditer(r"\bpin\s*\(\s*\"?([\w$]+)\"?\s*\)\s*\{", body):
                pin_body = body[pin.start():group_end(body, pin.start())]
                direction = re.search(r"\bdirection\s*:\s*\"?(\w+)", pin_body)
                if direction and direction.group(1) == "input":
                    inputs.append(pin.group(1))
                elif direction and direction.group(1) in ("output", "inout"):
                    outputs.append(pin.group(1))
            sequential = re.search(r"\b(ff|latch|ff_bank|latch_bank|statetable)\s*\(", body) is not None
            cells[name] = Cell(inputs, outputs, sequential)
    return cells


# Connectivity of the top

@dataclass(frozen=True)
class End:
    kind: str    # unit, agent, flop or constant
    owner: str   # layout, or instance of a glue flop
    bit: str

    def text(self):
        if self.kind == "agent":
            return f"agent {self.bit}"
        if self.kind == "constant":
            return "constant"
        return f"{self.owner}.{self.bit}"


class Nets:
    """Top-level net bits joined by assigns, as sets."""

    def __init__(self):
        self.parent = {}

    def find(self, bit):
        self.parent.setdefault(bit, bit)
        root = bit
        while self.parent[root] != root:
            root = self.parent[root]
        while self.parent[bit] != root:
            self.parent[bit], bit = root, self.parent[bit]
        return root

    def join(self, first, second):
        self.parent[self.find(first)] = self.find(second)


@dataclass
class Connectivity:
    pairs: list                 # (net, sender End, receiver End)
    unit_ports: dict            # layout -> [(bit, direction)]
    modules: dict               # layout -> module name
    problems: list              # text
    unconnected_inputs: list    # End


def connectivity(top, modules, layouts, liberty_paths):
    problems = []
    by_instance = {instance: layout for layout, instance in layouts.items()}
    nets = Nets()
    constant_nets = set()
    for left, right in top.assigns:
        if right is None:
            constant_nets.add(left)
        else:
            nets.join(left, right)

    glue_cells = {i.cell for i in top.instances if i.name not in by_instance and i.cell not in modules}
    library = read_liberty(liberty_paths, glue_cells) if glue_cells else {}

    drivers = defaultdict(list)
    receivers = defaultdict(list)
    through = defaultdict(set)
    unit_ports = {}
    unit_modules = {}
    unconnected = []

    # Agent ports
    for name, (direction, bits) in top.ports.items():
        for bit in bits:
            end = End("agent", "", bit)
            if direction in ("input", "inout"):
                drivers[nets.find(bit)].append(end)
            if direction in ("output", "inout"):
                receivers[nets.find(bit)].append(end)
    for bit in constant_nets:
        drivers[nets.find(bit)].append(End("constant", "", bit))

    found_layouts = set()
    for instance in top.instances:
        if instance.name in by_instance:
            layout = by_instance[instance.name]
            found_layouts.add(layout)
            module = modules.get(instance.cell)
            if module is None:
                problems.append(f"{layout}: module {instance.cell} of {instance.name} is not in the netlist")
                continue
            unit_modules[layout] = instance.cell
            unit_ports[layout] = module.port_bits()
            for pin, (direction, bits) in module.ports.items():
                connected = instance.pins.get(pin, [])
                if connected and len(connected) != len(bits):
                    problems.append(f"{layout}: {pin} has {len(bits)} bits and {len(connected)} connected")
                    continue
                for position, bit in enumerate(bits):
                    end = End("unit", layout, bit)
                    net = connected[position] if connected else None
                    if net is None:
                        if direction == "input" and not connected:
                            unconnected.append(end)
                        elif direction == "input":
                            drivers[f"constant {layout}.{bit}"].append(End("constant", "", bit))
                            receivers[f"constant {layout}.{bit}"].append(end)
                        continue
                    if direction in ("input", "inout"):
                        receivers[nets.find(net)].append(end)
                    if direction in ("output", "inout"):
                        drivers[nets.find(net)].append(end)
            continue

        if instance.cell in modules:
            problems.append(f"instance {instance.name} of module {instance.cell} has no layout")
            continue
        cell = library.get(instance.cell)
        if cell is None:
            problems.append(f"cell {instance.cell} of {instance.name} is in no Liberty file given")
            continue
        inputs = [nets.find(b) for pin in cell.inputs for b in instance.pins.get(pin, []) if b is not None]
        outputs = [nets.find(b) for pin in cell.outputs for b in instance.pins.get(pin, []) if b is not None]
        if cell.sequential:
            for pin in cell.inputs:
                for bit in instance.pins.get(pin, []):
                    if bit is not None:
                        receivers[nets.find(bit)].append(End("flop", instance.name, pin))
            for pin in cell.outputs:
                for bit in instance.pins.get(pin, []):
                    if bit is not None:
                        drivers[nets.find(bit)].append(End("flop", instance.name, pin))
        elif not cell.inputs:
            for net in outputs:
                drivers[net].append(End("constant", instance.name, ""))
        else:
            # Buffers and gates of the top pass a path on from every input
            for source in inputs:
                through[source].update(outputs)

    for layout in layouts:
        if layout not in found_layouts:
            problems.append(f"{layout}: no instance {layouts[layout]} in the top")

    pairs = []
    for net, sources in drivers.items():
        if len(sources) > 1:
            problems.append(f"net {net} has {len(sources)} drivers: {', '.join(s.text() for s in sources)}")
        reached = {net}
        waiting = [net]
        while waiting:
            for following in through.get(waiting.pop(), ()):
                if following not in reached:
                    reached.add(following)
                    waiting.append(following)
        for source in sources:
            for reached_net in reached:
                for receiver in receivers.get(reached_net, ()):
                    pairs.append((net, source, receiver))

    driven = set()
    for net, source, receiver in pairs:
        driven.add(receiver)
    unconnected += [end for ends in receivers.values() for end in ends if end.kind == "unit" and end not in driven]
    return Connectivity(pairs, unit_ports, unit_modules, problems, unconnected)


# SDC as the timing tools read it

@dataclass
class Constraints:
    clocks: dict = field(default_factory=dict)       # name -> (period, setup uncertainty, source bits)
    delays: dict = field(default_factory=lambda: defaultdict(list))
    exceptions: list = field(default_factory=list)
    messages: list = field(default_factory=list)     # (file, text)
    sourced: list = field(default_factory=list)
    error: str = ""

    def clock_bits(self):
        return {bit for _, _, bits in self.clocks.values() for bit in bits}

    def entries(self, bit, kind, limit):
        return {edge: self.delays.get((bit, kind, limit, edge), []) for edge in ("rise", "fall")}

    def max_delay(self, bit, kind):
        # The tighter edge of the largest delays, or None where an edge has none
        per_edge = self.entries(bit, kind, "max")
        if not per_edge["rise"] or not per_edge["fall"]:
            return None
        return min(max(value for value, _, _ in entries) for entries in per_edge.values())

    def false_path_bits(self):
        # Port bits from which, or to which, no path is timed at all
        found = set()
        for kind, setup, edges, sources, targets, passes in self.exceptions:
            if kind != "false_path" or not setup or edges or passes:
                continue
            if sources and not targets:
                found.update(item[5:] for item in sources if item.startswith("port:"))
            if targets and not sources:
                found.update(item[5:] for item in targets if item.startswith("port:"))
        return found

    def other_exceptions(self):
        # Port bits named by any other exception, and exceptions on no port,
        # which can reach the ports through a clock
        whole = self.false_path_bits()
        bits = set()
        portless = []
        for kind, setup, edges, sources, targets, passes in self.exceptions:
            items = list(sources) + list(targets) + list(passes)
            ports = [item[5:] for item in items if item.startswith("port:")]
            if not ports:
                portless.append(f"{kind} {' '.join(items)}")
            bits.update((bit, kind) for bit in ports if bit not in whole)
        return bits, portless


def tcl_word(text):
    if re.search(r"[{}\\\s]", text):
        raise NetlistError(f"port name {text!r} cannot be passed to Tcl")
    return "{" + text + "}"


def evaluate_sdc(sdc, ports, budget=None):
    """ports: [(bit, direction)] in order. budget: the file named by UNIT_BUDGETS."""
    buses = {}
    for bit, direction in ports:
        bus, _ = split_bit(bit)
        buses.setdefault(bus, (direction, []))[1].append(bit)
    lines = [SDC_STUBS]
    for bus, (direction, bits) in buses.items():
        lines.append(f"stub::add_port {tcl_word(bus)} {direction} {{{' '.join(tcl_word(b) for b in bits)}}}")
    lines.append(f"if {{[catch {{source {tcl_word(str(Path(sdc).resolve()))}}} message]}} {{")
    lines.append("  puts [list error $message]")
    lines.append("}")
    lines.append("stub::report")

    environment = dict(os.environ)
    environment.pop("UNIT_BUDGETS", None)
    if budget is not None:
        environment["UNIT_BUDGETS"] = str(Path(budget).resolve())
    with tempfile.NamedTemporaryFile("w", suffix=".tcl", delete=False) as script:
        script.write("\n".join(lines) + "\n")
    try:
        result = subprocess.run(["tclsh", script.name], capture_output=True, text=True, env=environment)
    finally:
        os.unlink(script.name)
    if result.returncode != 0:
        return Constraints(error=(result.stderr or result.stdout).strip().splitlines()[-1])

    constraints = Constraints()
    parse = _tcl_list_parser()
    for line in result.stdout.splitlines():
        words = parse(line)
        if not words:
            continue
        if words[0] == "clock":
            _, name, period, uncertainty, sources = words
            constraints.clocks[name] = (float(period or 0), float(uncertainty), parse(sources))
        elif words[0] == "delay":
            _, bit, kind, limit, edge, value, clock, clock_fall = words
            constraints.delays[(bit, kind, limit, edge)].append((float(value), clock, clock_fall == "1"))
        elif words[0] == "exception":
            _, kind, setup, edges, sources, targets, passes = words
            constraints.exceptions.append(
                (kind, setup == "1", edges == "1", parse(sources), parse(targets), parse(passes)))
        elif words[0] == "message":
            constraints.messages.append((words[1], words[2]))
        elif words[0] == "sourced":
            constraints.sourced.append(words[1])
        elif words[0] == "error":
            constraints.error = words[1]
        else:
            constraints.error = f"unexpected line from the SDC run: {line}"
    return constraints


def _tcl_list_parser():
    # Tcl's own list syntax, which the report writes with [list ...]
    word = re.compile(r'\s*(?:\{((?:[^{}]|\{(?:[^{}]|\{[^{}]*\})*\})*)\}|"((?:[^"\\]|\\.)*)"|(\S+))')

    def parse(text):
        words = []
        position = 0
        text = text.strip()
        while position < len(text):
            match = word.match(text, position)
            if not match:
                break
            braced, quoted, bare = match.groups()
            if braced is not None:
                words.append(braced)
            elif quoted is not None:
                words.append(re.sub(r"\\(.)", r"\1", quoted))
            else:
                words.append(re.sub(r"\\(.)", r"\1", bare))
            position = match.end()
        return words

    return parse


# Checks

@dataclass
class Finding:
    kind: str
    margin: float
    text: str
    group: tuple = ()
    bit: str = ""


def number(value):
    return f"{value:.0f}" if abs(value - round(value)) < 1e-6 else f"{value:g}"


def check(args):
    layouts = dict(pair.split("=", 1) for pair in args.layouts)
    modules = read_netlist(args.netlist, args.top)
    top = modules[args.top]
    wiring = connectivity(top, modules, layouts, args.liberty)
    findings = [Finding("netlist", float("-inf"), text) for text in wiring.problems]

    agent = evaluate_sdc(args.sdc, top.port_bits())
    if agent.error:
        findings.append(Finding("sdc", float("-inf"), f"agent: {agent.error}"))
    periods = [period for period, _, _ in agent.clocks.values() if period]
    if not periods:
        findings.append(Finding("sdc", float("-inf"), "agent: the SDC creates no clock with a period"))
        return report(findings, defaultdict(int), 0, None, None, args.show)
    uncertainty = max(value for _, value, _ in agent.clocks.values())
    required = min(periods) - uncertainty + args.wire

    units = {}
    for layout in layouts:
        if layout not in wiring.unit_ports:
            continue
        budget = Path(args.budgets) / f"{layout}.sdc"
        present = budget.is_file()
        constraints = evaluate_sdc(args.sdc, wiring.unit_ports[layout], budget if present else None)
        units[layout] = constraints
        if constraints.error:
            findings.append(Finding("sdc", float("-inf"), f"{layout}: {constraints.error}"))
        if not present:
            findings.append(Finding("sdc", float("-inf"), f"{layout}: no budget file {budget}"))
        elif os.path.realpath(budget) not in map(os.path.realpath, constraints.sourced):
            findings.append(Finding("sdc", float("-inf"), f"{layout}: the SDC never reads {budget}"))
        for source, text in constraints.messages:
            if source and os.path.realpath(source) == os.path.realpath(budget):
                findings.append(Finding("sdc", float("-inf"), f"{layout}: {budget.name}: {text}"))

    # Every port bit of every unit
    exempt = {}
    for layout, constraints in units.items():
        clocks = constraints.clock_bits()
        false_bits = constraints.false_path_bits()
        exempt[layout] = false_bits
        partial, portless = constraints.other_exceptions()
        for bit, kind in sorted(partial):
            findings.append(Finding("exception", float("-inf"), f"{layout}.{bit}: {kind} on the port",
                                    ("exception", layout, split_bit(bit)[0], kind), bit))
        for text in portless:
            findings.append(Finding("exception", float("-inf"), f"{layout}: {text} names no port"))
        for bit, direction in wiring.unit_ports[layout]:
            if bit in clocks:
                continue
            kind = "input" if direction == "input" else "output"
            expected_min = args.input_min if kind == "input" else args.output_min
            references = {(clock or "no clock") + (" falling" if clock_fall else "")
                          for limit in ("max", "min")
                          for entries in constraints.entries(bit, kind, limit).values()
                          for _, clock, clock_fall in entries} - {args.port_clock}
            if references:
                seen = ", ".join(sorted(references))
                findings.append(Finding("clock", float("-inf"),
                                        f"{layout}.{bit}: {kind} delay on {seen}, expected {args.port_clock}",
                                        ("clock", layout, split_bit(bit)[0], seen), bit))
            if bit not in false_bits and constraints.max_delay(bit, kind) is None:
                findings.append(Finding("max", float("-inf"), f"{layout}.{bit}: no max {kind} delay",
                                        ("max", layout, split_bit(bit)[0]), bit))
            values = [value for entries in constraints.entries(bit, kind, "min").values() for value, _, _ in entries]
            missing = any(not entries for entries in constraints.entries(bit, kind, "min").values())
            if (missing and bit not in false_bits) or any(abs(v - expected_min) > 1e-6 for v in values):
                seen = "none" if not values else "/".join(number(v) for v in sorted(set(values)))
                findings.append(Finding("min", float("-inf"),
                                        f"{layout}.{bit}: min {kind} delay {seen}, expected {number(expected_min)}",
                                        ("min", layout, split_bit(bit)[0], seen), bit))

    # Every link
    agent_false = agent.false_path_bits()
    clock_ends = {End("agent", "", bit) for bit in agent.clock_bits()}
    clock_ends.update(End("unit", layout, bit) for layout, constraints in units.items()
                      for bit in constraints.clock_bits())
    counts = defaultdict(int)
    least = None
    least_agent = None
    for net, sender, receiver in wiring.pairs:
        if sender in clock_ends or receiver in clock_ends:
            counts["clock"] += 1
        elif sender.kind == "unit" and receiver.kind == "unit":
            counts["unit"] += 1
            if sender.owner not in units or receiver.owner not in units:
                continue
            out = units[sender.owner].max_delay(sender.bit, "output")
            into = units[receiver.owner].max_delay(receiver.bit, "input")
            sender_false = sender.bit in exempt[sender.owner]
            receiver_false = receiver.bit in exempt[receiver.owner]
            if sender_false and receiver_false:
                counts["false"] += 1
                continue
            if sender_false != receiver_false:
                findings.append(Finding("exception", float("-inf"),
                                        f"{net}: {sender.text()} to {receiver.text()} is a false path on one side only",
                                        ("one-sided", sender.owner, receiver.owner, net), receiver.bit))
                continue
            if out is None or into is None:
                continue
            margin = out + into - required
            case = (margin, net, sender, out, receiver, into)
            if least is None or margin < least[0]:
                least = case
            if margin < 0:
                findings.append(link_finding("link", case, required, out + into))
        elif sender.kind == "agent" and receiver.kind == "unit" or sender.kind == "unit" and receiver.kind == "agent":
            counts["agent"] += 1
            unit_end = receiver if receiver.kind == "unit" else sender
            agent_end = sender if sender.kind == "agent" else receiver
            if unit_end.owner not in units:
                continue
            kind = "input" if receiver.kind == "unit" else "output"
            unit_false = unit_end.bit in exempt[unit_end.owner]
            agent_is_false = agent_end.bit in agent_false
            if unit_false and agent_is_false:
                counts["false"] += 1
                continue
            if unit_false != agent_is_false:
                findings.append(Finding("exception", float("-inf"),
                                        f"{net}: {sender.text()} to {receiver.text()} is a false path on one side only",
                                        ("one-sided", sender.text(), receiver.text(), net), unit_end.bit))
                continue
            unit_value = units[unit_end.owner].max_delay(unit_end.bit, kind)
            agent_value = agent.max_delay(agent_end.bit, kind)
            if unit_value is None:
                continue
            if agent_value is None:
                findings.append(Finding("max", float("-inf"), f"agent {agent_end.bit}: no max {kind} delay",
                                        ("agent max", split_bit(agent_end.bit)[0]), agent_end.bit))
                continue
            margin = unit_value - agent_value
            if receiver.kind == "unit":
                case = (margin, net, sender, agent_value, receiver, unit_value)
            else:
                case = (margin, net, sender, unit_value, receiver, agent_value)
            if least_agent is None or margin < least_agent[0]:
                least_agent = case
            if margin < 0:
                findings.append(link_finding("agent", case, agent_value, unit_value, kind))
        else:
            counts["other"] += 1

    if not counts["unit"]:
        findings.append(Finding("netlist", float("-inf"), "no link between units was found"))
    return report(findings, counts, required, least, least_agent, args.show, len(wiring.unconnected_inputs))


def link_finding(kind, case, expected, seen, direction=None):
    margin, net, sender, sender_value, receiver, receiver_value = case
    if kind == "link":
        text = (f"{net}: {sender.text()} o {number(sender_value)} -> {receiver.text()} i {number(receiver_value)}, "
                f"expected o+i >= {number(expected)}, seen {number(seen)}")
    else:
        text = (f"{net}: {sender.text()} {number(sender_value)} -> {receiver.text()} {number(receiver_value)}, "
                f"expected the unit's {direction} delay >= {number(expected)}, seen {number(seen)}")
    unit_end = receiver if receiver.kind == "unit" else sender
    group = (kind, sender.owner, split_bit(sender.bit)[0], sender_value,
             receiver.owner, split_bit(receiver.bit)[0], receiver_value)
    return Finding(kind, margin, text, group, unit_end.bit)


# Listing order: what voids the whole check, then the links, worst first
RANK = {kind: rank for rank, kind in enumerate(("netlist", "sdc", "link", "agent", "exception", "clock", "max", "min"))}


def bit_ranges(bits):
    # ring_data_o[0] ring_data_o[1] ring_data_o[2] -> [0:2]
    indices = sorted(index for _, index in map(split_bit, bits) if index is not None)
    if not indices:
        return ""
    runs = []
    start = previous = indices[0]
    for index in indices[1:] + [None]:
        if index is not None and index == previous + 1:
            previous = index
            continue
        runs.append(str(start) if start == previous else f"{previous}:{start}")
        if index is not None:
            start = previous = index
    return "[" + ",".join(reversed(runs)) + "]"


def report(findings, counts, required, least, least_agent, show, unconnected=0):
    # Group bits of one bus and one case into one line
    groups = {}
    for finding in findings:
        key = finding.group or (finding.kind, finding.text)
        if key in groups:
            groups[key][1].append(finding.bit)
        else:
            groups[key] = (finding, [finding.bit] if finding.bit else [])
    ordered = sorted(groups.values(), key=lambda item: (RANK[item[0].kind], item[0].margin, item[0].text))
    if ordered:
        tally = ", ".join(f"{kind} {count}" for kind, count in
                          sorted(Counter(f.kind for f in findings).items(), key=lambda item: RANK[item[0]]))
        print(f"{len(findings)} failures ({tally}) in {len(ordered)} groups, worst first:")
    for finding, bits in ordered[:show]:
        extra = f" ({len(bits)} bits {bit_ranges(bits)})" if len(bits) > 1 else ""
        print(f"  {finding.kind:9} {finding.text}{extra}")
    if len(ordered) > show:
        print(f"  ... and {len(ordered) - show} more groups")

    links = counts["unit"] + counts["agent"]
    margin = "none" if least is None else f"{number(least[0])} ps ({least[2].text()} -> {least[4].text()})"
    agent_margin = "none" if least_agent is None else f"{number(least_agent[0])} ps"
    print(f"links {links} ({counts['unit']} between units, {counts['agent']} to agent ports, "
          f"{counts['false']} of them false paths), o+i >= {number(required)}, least margin {margin}, "
          f"at agent ports {agent_margin}; not checked: {counts['clock']} clock ends, {counts['other']} ends at "
          f"the top's flops and ties, {unconnected} unit inputs undriven; {len(findings)} failures")
    print("FAIL" if findings else "PASS")
    return 1 if findings else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, help="the agent's netlist with the units kept as modules")
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--budgets", required=True, help="folder of the <layout>.sdc budget files")
    parser.add_argument("--liberty", action="append", default=[], help="Liberty file of the top's glue cells")
    parser.add_argument("--top", default="tst_l2c")
    parser.add_argument("--port-clock", default="clk_ports")
    parser.add_argument("--wire", type=float, default=100.0, help="wire share of a link in ps")
    parser.add_argument("--input-min", type=float, default=30.0)
    parser.add_argument("--output-min", type=float, default=-20.0)
    parser.add_argument("--show", type=int, default=20, help="failure groups to list")
    parser.add_argument("layouts", nargs="+", metavar="LAYOUT=INSTANCE")
    args = parser.parse_args()
    if not all(re.fullmatch(r"[\w]+=\S+", pair) for pair in args.layouts):
        parser.error("layouts are given as LAYOUT=INSTANCE, such as ring0=g_ring[0].g_present.u_ring_stop")
    try:
        return check(args)
    except NetlistError as error:
        print(f"netlist: {error}")
        print("FAIL")
        return 1


if __name__ == "__main__":
    sys.exit(main())
