#!/usr/bin/env python3
# ============================================================================
# check_regs_header.py : C header against register map and package
# ============================================================================
"""Checks sw/mcc_regs.h against doc/regs/mcc_regs.yaml and rtl/mcc_reg_pkg.sv.

Every register's offset and reset, every array's count and stride, and every
field's position, width and reset value must agree in all three files, and no
file may hold a register or field that the others lack. The register map and
field tables of the Interface specification (sections 5.2 and 5.3) must give
the same offsets, resets, positions and field resets, and the ID register must
read the identifier and version that its description states.

Usage: check_regs_header.py [--root DIR]
"""

import argparse
import pathlib
import re
import sys

import yaml

ROOT = pathlib.Path(__file__).resolve().parent.parent
MAP = "doc/regs/mcc_regs.yaml"
HEADER = "sw/mcc_regs.h"
PACKAGE = "rtl/mcc_reg_pkg.sv"
SPEC = "doc/interface.rst"
WIDTH = 32


# ============================================================================
# Readers
# ============================================================================

class Register:
    def __init__(self, name):
        self.name = name
        self.offset = None
        self.reset = None
        self.count = 1
        self.stride = 4
        self.fields = {}   # name -> (lsb, width)

    def field_reset(self, field):
        lsb, size = self.fields[field]
        return (self.reset >> lsb) & ((1 << size) - 1)


def read_map(path):
    spec = yaml.safe_load(path.read_text())
    registers = {}
    field_resets = {}
    for entry in spec["registers"]:
        reg = Register(entry["name"])
        reg.offset = entry["offset"]
        reg.count = entry.get("count", 1)
        reg.stride = entry.get("stride", 4) if reg.count > 1 else 4
        value = 0
        for field in entry.get("fields", []):
            reg.fields[field["name"]] = (field["lsb"], field["width"])
            value |= field.get("reset", 0) << field["lsb"]
            field_resets[(reg.name, field["name"])] = field.get("reset", 0)
        reg.reset = entry.get("reset", value)
        if entry.get("fields") and reg.reset != value:
            print(f"{MAP}: {reg.name} reset {reg.reset:#010x} but its fields give {value:#010x}")
            reg.reset = None
        registers[reg.name] = reg
    return registers, field_resets


def number(text):
    return int(text.rstrip("uU"), 0)


def array_part(name, names, prefix):
    """A _RESET name, or the _COUNT or _STRIDE of an array, is no register."""
    if name.endswith("_RESET"):
        return True
    found = re.fullmatch(r"(\w+)_(COUNT|STRIDE)", name)
    return bool(found) and f"{prefix}{found.group(1)}_STRIDE" in names


def read_header(path):
    """Registers from the C macros, fields from _SHIFT and _MASK pairs."""
    macros = {}
    for match in re.finditer(r"^#define\s+(MCC_\w+)\s+\(?(0x[0-9A-Fa-f]+u?|\d+u?)\)?\s*$",
                             path.read_text(), re.M):
        macros[match.group(1)] = number(match.group(2))
    registers = {}
    for macro, value in macros.items():
        found = re.fullmatch(r"MCC_REG_(\w+)", macro)
        if found and not array_part(found.group(1), macros, "MCC_REG_"):
            registers[found.group(1)] = Register(found.group(1))
            registers[found.group(1)].offset = value
    for name, reg in registers.items():
        reg.reset = macros.pop(f"MCC_REG_{name}_RESET", None)
        reg.count = macros.pop(f"MCC_REG_{name}_COUNT", 1)
        reg.stride = macros.pop(f"MCC_REG_{name}_STRIDE", 4)
        macros.pop(f"MCC_REG_{name}", None)
    # longest register name first, so CHUNK_LAST never takes CHUNK_FIRST's fields
    names = sorted(registers, key=len, reverse=True)
    problems = []
    for macro in sorted(macros):
        found = re.fullmatch(r"MCC_(\w+)_SHIFT", macro)
        if not found:
            continue
        owner = next((n for n in names if found.group(1).startswith(n + "_")), None)
        if owner is None:
            problems.append(f"{HEADER}: {macro} belongs to no register")
            continue
        field = found.group(1)[len(owner) + 1:]
        shift = macros[macro]
        mask = macros.get(f"MCC_{owner}_{field}_MASK")
        if mask is None or mask == 0 or (mask >> shift) & ((mask >> shift) + 1):
            problems.append(f"{HEADER}: {owner}.{field} mask {mask} is not one run from bit {shift}")
            continue
        if mask & ((1 << shift) - 1):
            problems.append(f"{HEADER}: {owner}.{field} mask {mask:#x} starts below bit {shift}")
            continue
        registers[owner].fields[field] = (shift, (mask >> shift).bit_length())
    for macro in macros:
        if re.fullmatch(r"MCC_\w+_MASK", macro) and f"{macro[:-5]}_SHIFT" not in macros:
            problems.append(f"{HEADER}: {macro} has no _SHIFT")
    return registers, problems


def read_package(path):
    params = {}
    for match in re.finditer(r"localparam\s+[^=;]*?\b(\w+)\s*=\s*([^;]+);", path.read_text()):
        text = match.group(2).strip()
        based = re.fullmatch(r"\d*'h([0-9A-Fa-f_]+)", text)
        if based:
            params[match.group(1)] = int(based.group(1).replace("_", ""), 16)
        elif re.fullmatch(r"\d+", text):
            params[match.group(1)] = int(text)
    registers = {}
    for param, value in params.items():
        found = re.fullmatch(r"REG_(\w+)", param)
        if found and not array_part(found.group(1), params, "REG_"):
            reg = Register(found.group(1))
            reg.offset = value
            registers[reg.name] = reg
    for name, reg in registers.items():
        reg.reset = params.get(f"REG_{name}_RESET")
        reg.count = params.get(f"REG_{name}_COUNT", 1)
        reg.stride = params.get(f"REG_{name}_STRIDE", 4)
    names = sorted(registers, key=len, reverse=True)
    problems = []
    for param, value in params.items():
        found = re.fullmatch(r"(\w+)_LSB", param)
        if not found or param.startswith("REG_"):
            continue
        owner = next((n for n in names if found.group(1).startswith(n + "_")), None)
        if owner is None:
            problems.append(f"{PACKAGE}: {param} belongs to no register")
            continue
        field = found.group(1)[len(owner) + 1:]
        size = params.get(f"{owner}_{field}_W")
        if size is None:
            problems.append(f"{PACKAGE}: {owner}.{field} has no width")
            continue
        registers[owner].fields[field] = (value, size)
    return registers, problems


def read_spec(path):
    """Offsets and resets of section 5.2 and fields of section 5.3."""
    text = path.read_text()
    part = text[text.index("5.2 Register map"):text.index("5.4 Interrupts")]
    registers = {}
    fields = {}
    row = re.compile(r"^(0x[0-9A-F]{3})(?:-0x[0-9A-F]{3})?\s+([A-Z0-9_]+)\s+(\w+)\s+(0x[0-9A-F]{8})\s+(.*)$")
    field_row = re.compile(r"^([A-Z0-9_]+)\s+\[(\d+)(?::(\d+))?\]\s+([A-Z0-9_]+)\s+(\w+)\s+(\d+)\s+")
    for line in part.splitlines():
        found = row.match(line)
        if found:
            reg = Register(found.group(2))
            reg.offset = int(found.group(1), 16)
            reg.reset = int(found.group(4), 16)
            reg.description = found.group(5)
            registers[reg.name] = reg
            continue
        found = field_row.match(line)
        if found:
            high = int(found.group(2))
            low = int(found.group(3)) if found.group(3) is not None else high
            fields[(found.group(1), found.group(4))] = (low, high - low + 1, int(found.group(6)))
    return registers, fields


# ============================================================================
# Checks
# ============================================================================

def hexed(value):
    return f"{value:#x}" if isinstance(value, int) else str(value)


def compare(label, reference, other, problems):
    for name in sorted(set(reference) | set(other)):
        if name not in other:
            problems.append(f"{label}: register {name} missing")
            continue
        if name not in reference:
            problems.append(f"{label}: register {name} not in the map")
            continue
        want, have = reference[name], other[name]
        for item in ("offset", "reset", "count", "stride"):
            if getattr(want, item) != getattr(have, item):
                problems.append(f"{label}: {name} {item} {hexed(getattr(have, item))} against "
                                f"{hexed(getattr(want, item))}")
        for field in sorted(set(want.fields) | set(have.fields)):
            if field not in have.fields:
                problems.append(f"{label}: field {name}.{field} missing")
            elif field not in want.fields:
                problems.append(f"{label}: field {name}.{field} not in the map")
            elif want.fields[field] != have.fields[field]:
                problems.append(f"{label}: {name}.{field} at (lsb, width) {have.fields[field]} "
                                f"against {want.fields[field]}")
            elif want.reset is not None and have.reset is not None \
                    and want.field_reset(field) != have.field_reset(field):
                problems.append(f"{label}: {name}.{field} reset {have.field_reset(field)} "
                                f"against {want.field_reset(field)}")
        for lsb, size in have.fields.values():
            if lsb + size > WIDTH:
                problems.append(f"{label}: a field of {name} passes bit {WIDTH - 1}")
    return len(reference)


def check_spec(reference, field_resets, spec_regs, spec_fields, problems):
    for name, reg in reference.items():
        if name not in spec_regs:
            problems.append(f"{SPEC}: register {name} not in section 5.2")
            continue
        if spec_regs[name].offset != reg.offset or spec_regs[name].reset != reg.reset:
            problems.append(f"{SPEC}: {name} at {spec_regs[name].offset:#05x} reset "
                            f"{spec_regs[name].reset:#010x}, the map gives {reg.offset:#05x} "
                            f"and {reg.reset:#010x}")
    for name in spec_regs:
        if name not in reference:
            problems.append(f"{SPEC}: register {name} of section 5.2 is not in the map")
    for (name, field), (lsb, size, reset) in spec_fields.items():
        reg = reference.get(name)
        if reg is None or field not in reg.fields:
            problems.append(f"{SPEC}: field {name}.{field} of section 5.3 is not in the map")
            continue
        if reg.fields[field] != (lsb, size):
            problems.append(f"{SPEC}: {name}.{field} at (lsb, width) {(lsb, size)}, the map "
                            f"gives {reg.fields[field]}")
        if field_resets[(name, field)] != reset or reg.field_reset(field) != reset:
            problems.append(f"{SPEC}: {name}.{field} reset {reset}, the map gives "
                            f"{field_resets[(name, field)]}")
    for name, reg in reference.items():
        for field in reg.fields:
            if (name, field) not in spec_fields:
                problems.append(f"{SPEC}: field {name}.{field} missing from section 5.3")


def check_id(spec_regs, header, package, problems):
    """ID reads identifier << 16 | major << 8 | minor, as its description states."""
    reg = spec_regs.get("ID")
    if reg is None:
        problems.append(f"{SPEC}: no ID register in section 5.2")
        return None
    found = re.search(r"identifier (0x[0-9A-F]{4}) and version (\d+)\.(\d+)", reg.description)
    if not found:
        problems.append(f"{SPEC}: ID description '{reg.description}' gives no identifier and version")
        return None
    ident, major, minor = int(found.group(1), 16), int(found.group(2)), int(found.group(3))
    want = (ident << 16) | (major << 8) | minor
    stated = re.search(r"Reads (0x[0-9A-F]{8})", reg.description)
    if stated is None or int(stated.group(1), 16) != want:
        problems.append(f"{SPEC}: ID reads {stated and stated.group(1)} but its identifier and "
                        f"version make {want:#010x}")
    for label, regs in (("section 5.2", spec_regs), (HEADER, header), (PACKAGE, package)):
        have = regs.get("ID")
        if have is None or have.reset != want:
            problems.append(f"{label}: ID reset {hexed(have and have.reset)} against {want:#010x}")
            continue
        if (have.reset >> 8) & 0xFF != major or have.reset & 0xFF != minor:
            problems.append(f"{label}: ID version {(have.reset >> 8) & 0xFF}.{have.reset & 0xFF} "
                            f"against {major}.{minor}")
    return f"{major}.{minor}"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--root", type=pathlib.Path, default=ROOT)
    options = parser.parse_args()
    root = options.root

    reference, field_resets = read_map(root / MAP)
    header, problems = read_header(root / HEADER)
    package, package_problems = read_package(root / PACKAGE)
    problems += package_problems
    spec_regs, spec_fields = read_spec(root / SPEC)

    if len(reference) < 40 or len(header) < 40 or len(package) < 40 or len(spec_regs) < 40:
        problems.append(f"too few registers read: map {len(reference)}, header {len(header)}, "
                        f"package {len(package)}, section 5.2 {len(spec_regs)}")
    compare(HEADER, reference, header, problems)
    compare(PACKAGE, reference, package, problems)
    check_spec(reference, field_resets, spec_regs, spec_fields, problems)
    version = check_id(spec_regs, header, package, problems)

    fields = sum(len(reg.fields) for reg in reference.values())
    print(f"{len(reference)} registers and {fields} fields compared in the map, the header, "
          f"the package and the Interface tables; ID version {version}")
    for problem in problems:
        print(problem)
    if problems:
        print(f"TEST FAILED ({len(problems)} mismatches)")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
