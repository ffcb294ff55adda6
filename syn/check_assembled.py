#!/usr/bin/env python3
# =============================================================================
# check_assembled.py : checks on the timing of the routed units together
# =============================================================================
"""Fail unless the report of assembled_timing.tcl exists for every corner,
names every unit, has wires on every net with loads that reaches a unit, each
whole, and gives non-negative setup and hold slack; a line that it cannot
read fails too."""

import argparse
import math
import sys
from pathlib import Path


# A slack past a microsecond is the timer's mark of no path timed
NO_PATH = 1e6


def number(text):
    try:
        value = float(text)
    except ValueError:
        return None
    return value if math.isfinite(value) and abs(value) < NO_PATH else None


def read_report(path, corner, units, failures):
    """Setup and hold slack of one corner's report, or None"""
    if not path.is_file():
        failures.append(f"{path.name} missing")
        return None
    slacks = None
    seen_units = set()
    parasitics = None
    for count, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        where = f"{path.name}:{count}"
        if (len(words) == 6 and words[0] == "unit" and words[2] == "tree"
                and words[4] == "clock_latency"
                and None not in (number(words[3]), number(words[5]))):
            seen_units.add(words[1])
        elif len(words) == 3 and words[0] == "unit" and words[2] == "no_clock":
            seen_units.add(words[1])
        elif (len(words) == 9 and words[0] == "parasitics"
              and words[1:8:2] == ["unannotated_drivers", "without_loads",
                                   "of_top_nets", "partial_drivers"]
              and all(word.isdigit() for word in words[2:9:2])):
            parasitics = [int(word) for word in words[2:9:2]]
        elif (len(words) == 6 and words[0] == "corner" and words[1] == corner
              and words[2] == "setup_slack" and words[4] == "hold_slack"
              and None not in (number(words[3]), number(words[5]))):
            if slacks is not None:
                failures.append(f"{where}: second line for corner {corner}")
            slacks = (number(words[3]), number(words[5]))
        else:
            failures.append(f"{where}: unparsed line: {line}")
    for unit in sorted(set(units) - seen_units):
        failures.append(f"{path.name}: no line for unit {unit}")
    for unit in sorted(seen_units - set(units)):
        failures.append(f"{path.name}: unit {unit} was not asked for")
    if parasitics is None:
        failures.append(f"{path.name}: no parasitics line")
    else:
        unannotated, without_loads, of_top_nets, partial = parasitics
        # Only outputs that drive nothing and the nets of mcc_top that
        # reach no unit have no wires; a net that is wired in part lost a
        # unit's side or the top's
        if unannotated != without_loads + of_top_nets:
            failures.append(f"{path.name}: "
                            f"{unannotated - without_loads - of_top_nets} "
                            "drivers of nets with loads have no wires")
        if partial != 0:
            failures.append(f"{path.name}: {partial} drivers with loads "
                            "that their wires do not reach")
    if slacks is None:
        failures.append(f"{path.name}: no slack line for corner {corner}")
    return slacks


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reports", required=True, type=Path)
    parser.add_argument("--corners", nargs="+", required=True)
    parser.add_argument("--units", nargs="+", required=True)
    args = parser.parse_args()

    failures = []
    for corner in args.corners:
        slacks = read_report(args.reports / f"assembled_{corner}.rpt",
                             corner, args.units, failures)
        if slacks is None:
            continue
        setup, hold = slacks
        print(f"assembled {corner:<3} setup slack {setup:10.3f} ps"
              f"   hold slack {hold:10.3f} ps")
        if setup < 0:
            failures.append(f"setup slack {setup} at corner {corner}")
        if hold < 0:
            failures.append(f"hold slack {hold} at corner {corner}")

    for failure in failures:
        print(f"FAIL: {failure}")
    print("PASS" if not failures else "FAIL")
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
