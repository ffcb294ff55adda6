#!/usr/bin/env python3
# =============================================================================
# check_budgets.py : port budgets of the wires between units of mcc_top
# =============================================================================
"""Fail unless the port budgets of syn/constraints.sdc add up on every wire
between two units of mcc_top.

The connections come from the RTL of mcc_top: the port connections of each
unit, traced back through the continuous assignments and combinational blocks
of mcc_top to the unit outputs that drive them. The budgets come from running
the constraint file (and the reset timing script) for each unit in a Tcl
interpreter whose timing commands only record their arguments. For each wire
from a driver's output to a receiver's input:

  output delay max (driver) + input delay max (receiver)
      >= (1 + top allowance) x period
  input delay min (receiver) <= -(output delay min (driver))

A register of mcc_top counts as a driver with the share of the constraint
file's top_register_share, and a unit port wired straight to a port of mcc_top
must have that port's budget. The check also fails when a unit port has no
maximum or minimum delay, when a share entry names no port, and when a text
is not understood."""

import argparse
import re
import sys
import tkinter
from pathlib import Path

TOP = "mcc_top"

KEYWORDS = {
    "logic", "begin", "end", "if", "else", "assign", "always_comb",
    "always_ff", "posedge", "negedge", "or", "and", "not",
}


class ParseError(Exception):
    pass


# -----------------------------------------------------------------------------
# Text helpers
# -----------------------------------------------------------------------------

def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def strip_simulation(text):
    """Drop `ifndef SYNTHESIS blocks (assertions)"""
    return re.sub(r"`ifndef\s+SYNTHESIS\b.*?`endif", " ", text, flags=re.S)


def balanced(text, start, open_ch="(", close_ch=")"):
    """Index just past the bracket that closes the one at text[start]"""
    if text[start] != open_ch:
        raise ParseError(f"expected '{open_ch}' at offset {start}")
    depth = 0
    for index in range(start, len(text)):
        if text[index] == open_ch:
            depth += 1
        elif text[index] == close_ch:
            depth -= 1
            if depth == 0:
                return index + 1
    raise ParseError("unbalanced brackets")


def split_top(text, sep=","):
    """Split at separators outside brackets and braces"""
    parts, depth, current = [], 0, []
    for char in text:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        if char == sep and depth == 0:
            parts.append("".join(current))
            current = []
        else:
            current.append(char)
    parts.append("".join(current))
    return [part.strip() for part in parts]


LITERAL = re.compile(r"\d*'[sS]?[bBhHdDoO][0-9a-fA-FxXzZ_]+|'[01xXzZ]|\b\d+\b")
IDENT = re.compile(r"(?<![.\w$])[A-Za-z_]\w*")


def identifiers(expr):
    """Signal names read by an expression: lower-case names, not fields"""
    expr = LITERAL.sub(" ", expr)
    names = set()
    for name in IDENT.findall(expr):
        if name in KEYWORDS or name[0].isupper():
            continue
        names.add(name)
    return names


def base_name(lvalue):
    match = re.match(r"\s*([A-Za-z_]\w*)", lvalue)
    if not match:
        raise ParseError(f"no signal in '{lvalue.strip()}'")
    return match.group(1)


# -----------------------------------------------------------------------------
# Modules and their ports
# -----------------------------------------------------------------------------

def read_file_list(path):
    files = []
    for line in path.read_text().splitlines():
        line = re.sub(r"//.*|#.*", "", line).strip()
        for word in line.split():
            if word.startswith("+") or word.startswith("-"):
                continue
            # relative to the folder the check runs in, as for the simulator
            files.append(Path(word))
    return files


def module_header(text, name):
    """Port list text of module name"""
    match = re.search(rf"\bmodule\s+{name}\b", text)
    if not match:
        raise ParseError(f"module {name} not found")
    index = match.end()
    rest = text[index:]
    skip = re.match(r"\s*(import\s+[\w:*,\s]+;\s*)*", rest)
    index += skip.end()
    while text[index].isspace():
        index += 1
    if text[index] == "#":
        index += 1
        while text[index].isspace():
            index += 1
        index = balanced(text, index)
        while text[index].isspace():
            index += 1
    end = balanced(text, index)
    return text[index + 1:end - 1], end


def module_ports(text, name):
    """Ordered {port: direction} of an ANSI port list"""
    header, _ = module_header(text, name)
    ports = {}
    direction = None
    for item in split_top(header):
        if not item:
            continue
        match = re.match(r"(input|output|inout)\b(.*)$", item, flags=re.S)
        if match:
            direction = match.group(1)
            item = match.group(2)
        if direction is None:
            raise ParseError(f"{name}: port without direction: {item}")
        item = re.sub(r"(\s*\[[^\]]*\])+\s*$", "", item.strip())
        names = re.findall(r"[A-Za-z_]\w*$", item)
        if not names:
            raise ParseError(f"{name}: port not understood: {item}")
        ports[names[0]] = direction
    return ports


# -----------------------------------------------------------------------------
# mcc_top
# -----------------------------------------------------------------------------

class Top:
    def __init__(self, text, unit_modules):
        self.text = strip_simulation(strip_comments(text))
        self.ports = module_ports(self.text, TOP)
        _, body_start = module_header(self.text, TOP)
        body_end = self.text.rindex("endmodule")
        self.body = self.text[body_start:body_end]
        self.instances = []   # (instance, module, {port: expression})
        self.comb = {}        # signal: set of signals read
        self.registers = set()
        self.parse(unit_modules)

    def parse(self, unit_modules):
        body = self.body
        leftover = []
        index = 0
        pattern = re.compile(
            r"\b(?P<inst_mod>" + "|".join(sorted(unit_modules)) + r")\b"
            r"|\bassign\b|\balways_comb\b|\balways_ff\b")
        while True:
            match = pattern.search(body, index)
            if not match:
                leftover.append(body[index:])
                break
            leftover.append(body[index:match.start()])
            word = match.group(0)
            if match.group("inst_mod"):
                index = self.parse_instance(body, match)
            elif word == "assign":
                end = body.index(";", match.end())
                self.add_comb(body[match.end():end])
                index = end + 1
            else:
                index = self.parse_always(body, match.end(), word)
        self.check_leftover("".join(leftover))

    def parse_instance(self, body, match):
        module = match.group("inst_mod")
        index = match.end()
        while body[index].isspace():
            index += 1
        if body[index] == "#":
            index += 1
            while body[index].isspace():
                index += 1
            index = balanced(body, index)
        name = re.match(r"\s*([A-Za-z_]\w*)\s*", body[index:])
        if not name:
            raise ParseError(f"instance of {module} without a name")
        index += name.end()
        end = balanced(body, index)
        if not re.match(r"\s*;", body[end:]):
            raise ParseError(f"{name.group(1)}: no ';' after the connections")
        connections = {}
        for item in split_top(body[index + 1:end - 1]):
            conn = re.fullmatch(r"\.(\w+)\s*\((.*)\)", item, flags=re.S)
            if not conn:
                raise ParseError(f"{name.group(1)}: connection not by name: {item}")
            connections[conn.group(1)] = conn.group(2).strip()
        self.instances.append((name.group(1), module, connections))
        return body.index(";", end) + 1

    def add_comb(self, statement):
        parts = statement.split("=", 1)
        if len(parts) != 2 or parts[0].rstrip().endswith(("<", ">", "!")):
            raise ParseError(f"assignment not understood: {statement.strip()}")
        self.comb.setdefault(base_name(parts[0]), set()).update(identifiers(parts[1]))

    def parse_always(self, body, index, word):
        if word == "always_ff":
            event = re.match(r"\s*@", body[index:])
            if not event:
                raise ParseError("always_ff without an event")
            index = balanced(body, index + event.end())
        block = re.match(r"\s*begin\b", body[index:])
        if not block:
            raise ParseError(f"{word} without begin")
        start = index + block.end()
        depth, position = 1, start
        for token in re.finditer(r"\b(begin|end)\b", body[start:]):
            depth += 1 if token.group(1) == "begin" else -1
            if depth == 0:
                position = start + token.start()
                break
        else:
            raise ParseError(f"{word} block without end")
        content = body[start:position]
        for statement in content.split(";"):
            statement = re.sub(r"\b(begin|end|else)\b", " ", statement)
            statement = re.sub(r"\bif\s*\(", "(", statement).strip()
            if not statement:
                continue
            # a condition in front of an assignment: (!i_rst_n) x <= y
            if statement.startswith("("):
                statement = statement[balanced(statement, 0):].strip()
            if word == "always_ff":
                parts = statement.split("<=", 1)
                if len(parts) != 2:
                    raise ParseError(f"register assignment not understood: {statement}")
                self.registers.add(base_name(parts[0]))
            else:
                self.add_comb(statement)
        return position + len("end")

    @staticmethod
    def check_leftover(text):
        """Everything else must be a declaration or a generate frame"""
        for statement in text.split(";"):
            statement = re.sub(r"\b(begin\s*:\s*\w+|begin|end|else)\b", " ", statement)
            statement = re.sub(r"\bif\s*\([A-Z_0-9]+\)", " ", statement).strip()
            if not statement:
                continue
            if re.fullmatch(r"localparam\s+(int|bit)\s+[A-Z_0-9]+\s*=\s*[^;]+", statement, re.S):
                continue
            if re.fullmatch(r"(logic|[a-z]\w*_t)\b[^=;]*", statement, re.S):
                continue
            raise ParseError(f"mcc_top: statement not understood: {statement[:80]}")

    def declared(self):
        names = set(self.ports)
        for statement in self.body.split(";"):
            statement = re.sub(r"\b(begin\s*:\s*\w+|end|else)\b", " ", statement).strip()
            match = re.fullmatch(r"(logic|[a-z]\w*_t)\b[^=;]*?([A-Za-z_]\w*)\s*", statement, re.S)
            if match:
                names.add(match.group(2))
        return names


# -----------------------------------------------------------------------------
# Budgets from the constraint file
# -----------------------------------------------------------------------------

STUBS = r"""
proc current_design {args} { return $::stub_unit }
proc get_name {object} { return $object }
proc get_full_name {object} { return $object }
proc get_pins {args} { return [lindex $args end] }
proc get_cells {args} { return stub_flop }
proc get_property {object property} {
  if {$property eq "ref_name"} { return DFFHQNx1_ASAP7_75t_R }
  if {$property eq "period"} { return $::stub_period }
  error "get_property $property"
}
proc get_clocks {args} { return [lindex $args end] }
proc get_ports {args} {
  set found {}
  foreach port [concat $::stub_inputs $::stub_outputs] {
    if {[string match [lindex $args end] $port]} { lappend found $port }
  }
  return $found
}
proc all_registers {args} { return stub_flop/CLK }
proc all_inputs {args} {
  if {"-no_clocks" in $args} {
    return [lmap port $::stub_inputs {expr {$port in $::stub_clock_ports ? [continue] : $port}}]
  }
  return $::stub_inputs
}
proc all_outputs {args} { return $::stub_outputs }
proc create_clock {args} {
  set ::stub_period [lindex $args [expr {[lsearch $args -period] + 1}]]
  # options come in pairs, so an odd count ends in the clock's ports
  if {[llength $args] % 2 == 1} {
    lappend ::stub_clock_ports {*}[lindex $args end]
  }
}
proc stub_delay {kind args} {
  set max 1
  set min 1
  set value {}
  set ports {}
  for {set i 0} {$i < [llength $args]} {incr i} {
    set word [lindex $args $i]
    switch -- $word {
      -max { set min 0 }
      -min { set max 0 }
      -clock - -reference_pin { incr i }
      -add_delay {}
      default {
        if {$value eq ""} { set value $word } else { lappend ports {*}$word }
      }
    }
  }
  foreach port $ports {
    if {$max} { dict set ::stub_delays $port $kind max $value }
    if {$min} { dict set ::stub_delays $port $kind min $value }
  }
}
proc set_input_delay {args} { stub_delay input {*}$args }
proc set_output_delay {args} { stub_delay output {*}$args }
proc set_driving_cell {args} {}
proc set_load {args} {}
"""


def unit_budgets(sdc_files, unit, ports):
    """{port: {'input'|'output': {'max': v, 'min': v}}} and SDC variables"""
    tcl = tkinter.Tcl()
    tcl.eval(STUBS)
    tcl.setvar("stub_unit", unit)
    tcl.setvar("stub_period", "0")
    tcl.eval("set stub_clock_ports {}; set stub_delays [dict create]")
    inputs = [port for port, direction in ports.items() if direction == "input"]
    outputs = [port for port, direction in ports.items() if direction == "output"]
    tcl.eval("set stub_inputs {%s}; set stub_outputs {%s}" % (" ".join(inputs), " ".join(outputs)))
    for sdc in sdc_files:
        try:
            tcl.eval("source {%s}" % sdc)
        except tkinter.TclError as error:
            raise ParseError(f"{sdc.name} for {unit}: {error}") from error
    budgets = {}
    for port in tcl.eval("dict keys $stub_delays").split():
        budgets[port] = {}
        for kind in tcl.eval(f"dict keys [dict get $stub_delays {port}]").split():
            values = {}
            for bound in ("max", "min"):
                if tcl.eval(f"dict exists $stub_delays {port} {kind} {bound}") == "1":
                    values[bound] = float(tcl.eval(f"dict get $stub_delays {port} {kind} {bound}"))
            budgets[port][kind] = values
    settings = {}
    for name in ("clock_period", "top_allowance", "top_register_share", "port_shares",
                 "min_change"):
        try:
            settings[name] = tcl.eval(f"set {name}")
        except tkinter.TclError as error:
            raise ParseError(f"{sdc_files[0].name}: no variable {name}") from error
    return budgets, settings


# -----------------------------------------------------------------------------
# Check
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--files", type=Path, default=Path("rtl/mcc_rtl.f"),
                        help="file list of the RTL")
    parser.add_argument("--sdc", type=Path, default=Path("syn/constraints.sdc"))
    parser.add_argument("--reset-tcl", type=Path, default=Path("syn/reset_timing.tcl"))
    parser.add_argument("--verbose", action="store_true", help="print every wire")
    args = parser.parse_args()

    failures = []
    try:
        result = check(args, failures)
    except (ParseError, OSError, ValueError) as error:
        failures.append(f"cannot check: {error}")
        result = None
    if result:
        for line in result:
            print(line)
    for failure in failures:
        print(f"FAIL: {failure}")
    print("PASS" if not failures else "FAIL")
    return 0 if not failures else 1


def check(args, failures):
    files = read_file_list(args.files)
    texts = {}
    for source in files:
        text = strip_comments(source.read_text())
        for name in re.findall(r"^\s*module\s+(\w+)", text, flags=re.M):
            texts[name] = text
    if TOP not in texts:
        raise ParseError(f"{TOP} not in the file list")

    # Units: modules instantiated in mcc_top
    candidates = [name for name in texts if name != TOP and name.startswith("mcc_")]
    top = Top(texts[TOP], candidates)
    if not top.instances:
        raise ParseError("no units found in mcc_top")
    unit_ports = {module: module_ports(texts[module], module)
                  for _, module, _ in top.instances}

    # Budgets of each unit
    sdc_files = [args.sdc, args.reset_tcl]
    budgets, settings = {}, None
    for module, ports in unit_ports.items():
        budgets[module], settings = unit_budgets(sdc_files, module, ports)
    period = float(settings["clock_period"])
    allowance = float(settings["top_allowance"])
    register_share = float(settings["top_register_share"])
    if period <= 0:
        raise ParseError(f"clock period {period}")
    if allowance <= 0:
        failures.append(f"top allowance {allowance} leaves nothing for the top's wires")

    # Share entries must name real ports
    entries = str(settings["port_shares"]).split()
    if len(entries) % 3:
        raise ParseError("port_shares is not a list of unit, port and share")
    for position in range(0, len(entries), 3):
        module, port, share = entries[position:position + 3]
        float(share)
        if module not in unit_ports:
            failures.append(f"share entry {module} {port}: no such unit")
        elif port not in unit_ports[module]:
            failures.append(f"share entry {module} {port}: no such port")

    # Every data port of every unit has both delays
    for module, ports in unit_ports.items():
        for port, direction in ports.items():
            if port == "i_clk":
                continue
            delays = budgets[module].get(port, {}).get(direction, {})
            for bound in ("max", "min"):
                if bound not in delays:
                    failures.append(f"{module}.{port}: no {direction} delay {bound}")

    # Drivers of every signal of mcc_top
    declared = top.declared()
    drivers = {}
    for instance, module, connections in top.instances:
        for port, expr in connections.items():
            if port not in unit_ports[module]:
                raise ParseError(f"{instance}: {module} has no port {port}")
            for name in identifiers(expr):
                if name not in declared:
                    raise ParseError(f"{instance}.{port}: unknown signal {name}")
            if unit_ports[module][port] == "output" and expr:
                drivers.setdefault(base_name(expr), set()).add((instance, module, port))
    for signal, reads in top.comb.items():
        for name in reads | {signal}:
            if name not in declared:
                raise ParseError(f"unknown signal {name} in the logic of mcc_top")

    def sources(signal, seen):
        if signal in seen:
            return set()
        seen = seen | {signal}
        found = set()
        for driver in drivers.get(signal, ()):
            found.add(("unit",) + driver)
        if signal in top.registers:
            found.add(("register", signal))
        for name in top.comb.get(signal, ()):
            found |= sources(name, seen)
        return found

    lines = []
    wires = 0
    for instance, module, connections in top.instances:
        for port, expr in connections.items():
            if unit_ports[module][port] != "input" or port == "i_clk":
                continue
            receiver = budgets[module].get(port, {}).get("input", {})
            found = set()
            for name in identifiers(expr):
                found |= sources(name, set())
            for source in sorted(found):
                if source[0] == "register":
                    what = f"{TOP}.{source[1]} (register)"
                    out_max = (1.0 - register_share) * period
                    # a flip-flop holds its output past min_change
                    driver = {"max": out_max, "min": -float(settings["min_change"])}
                else:
                    _, d_inst, d_module, d_port = source
                    what = f"{d_inst}.{d_port}"
                    driver = budgets[d_module].get(d_port, {}).get("output", {})
                wires += 1
                if "max" not in driver or "max" not in receiver:
                    failures.append(f"{what} -> {instance}.{port}: a side has no budget")
                    continue
                total = driver["max"] + receiver["max"]
                need = (1.0 + allowance) * period
                text = (f"{what} -> {instance}.{port}: output max {driver['max']:.1f} "
                        f"+ input max {receiver['max']:.1f} = {total:.1f} ps")
                if total + 1e-6 < need:
                    failures.append(f"{text}, under {need:.1f}")
                if driver["min"] is not None:
                    if "min" not in receiver or receiver["min"] > -driver["min"] + 1e-6:
                        failures.append(f"{what} -> {instance}.{port}: input min "
                                        f"{receiver.get('min')} after the driver's hold "
                                        f"of {-driver['min']:.1f} ps")
                if args.verbose:
                    lines.append(text)
    if wires == 0:
        raise ParseError("no wires between units found")

    # A unit port wired straight to a port of mcc_top has the top port's budget
    top_budgets, _ = unit_budgets(sdc_files, TOP, top.ports)
    block = 0
    for instance, module, connections in top.instances:
        for port, expr in connections.items():
            if expr not in top.ports or port == "i_clk":
                continue
            direction = unit_ports[module][port]
            if top.ports[expr] != direction:
                raise ParseError(f"{instance}.{port}: {direction} wired to {expr}")
            block += 1
            mine = budgets[module].get(port, {}).get(direction, {})
            theirs = top_budgets.get(expr, {}).get(direction, {})
            if expr == "i_rst_n":
                continue
            if not theirs or mine != theirs:
                failures.append(f"{instance}.{port}: budget {mine} differs from "
                                f"{TOP}.{expr} {theirs or 'with none'}")
    lines.append(f"{block} unit ports wired to ports of {TOP} checked")
    lines.append(f"{wires} wires between units of {TOP} checked, "
                 f"{len(unit_ports)} units, period {period:g} ps, "
                 f"top allowance {allowance * period:.1f} ps")
    return lines


if __name__ == "__main__":
    sys.exit(main())
