#!/usr/bin/env python3
# =============================================================================
# check_reports.py : sign-off checks on the layout flow's reports
# =============================================================================
"""Fail unless every net is routed, the router left no DRC violation, and
setup and hold slack are non-negative at every corner. Also prints the clock
insertion delay at the register clock pins per corner."""

import argparse
import re
import sys
from pathlib import Path

CORNER_LINE = re.compile(
    r"^corner (\S+) setup_slack (\S+) hold_slack (\S+)$")
COUNT_LINE = re.compile(r"^(signal_nets|unrouted_nets) (\d+)$")
UNROUTED_LINE = re.compile(r"^unrouted_net \S+$")
VIOLATION_LINE = re.compile(r"^\s*violation type\s*:", re.IGNORECASE)
DRC_DETAIL_LINE = re.compile(
    r"^\s*(srcs|bbox|layer|comment|type)\s*[:=]|^\s*$", re.IGNORECASE)


def read_signoff(path, corners, failures):
    slacks = {}
    counts = {}
    if not path.is_file():
        failures.append(f"{path.name} missing")
        return slacks, counts
    for number, line in enumerate(path.read_text().splitlines(), 1):
        corner = CORNER_LINE.match(line)
        count = COUNT_LINE.match(line)
        if corner:
            try:
                slacks[corner.group(1)] = (float(corner.group(2)),
                                           float(corner.group(3)))
            except ValueError:
                failures.append(f"{path.name}:{number}: slack not a number")
        elif count:
            counts[count.group(1)] = int(count.group(2))
        elif not UNROUTED_LINE.match(line):
            failures.append(f"{path.name}:{number}: unparsed line: {line}")
    for corner in corners:
        if corner not in slacks:
            failures.append(f"{path.name}: no slack for corner {corner}")
    for key in ("signal_nets", "unrouted_nets"):
        if key not in counts:
            failures.append(f"{path.name}: no {key} line")
    return slacks, counts


def count_drc(path, failures):
    if not path.is_file():
        failures.append(f"{path.name} missing")
        return None
    violations = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if VIOLATION_LINE.match(line):
            violations += 1
        elif not DRC_DETAIL_LINE.match(line):
            failures.append(f"{path.name}:{number}: unparsed line: {line}")
            break
    return violations


LATENCY_LINE = re.compile(r"^\s*(\S+)\s+(\S+)\s+latency$")


def read_latency(path, failures):
    """Earliest and latest rising-edge arrival at the register clock pins"""
    if not path.is_file():
        failures.append(f"{path.name} missing")
        return None
    rising = False
    for line in path.read_text().splitlines():
        if line.strip() == "rise -> rise":
            rising = True
        match = LATENCY_LINE.match(line)
        if rising and match:
            try:
                return float(match.group(1)), float(match.group(2))
            except ValueError:
                break
    failures.append(f"{path.name}: no rising-edge latency line")
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reports", required=True, type=Path)
    parser.add_argument("--corners", nargs="+", required=True)
    args = parser.parse_args()

    failures = []
    slacks, counts = read_signoff(args.reports / "6_signoff.rpt",
                                  args.corners, failures)
    violations = count_drc(args.reports / "5_route_drc.rpt", failures)
    latencies = {corner: read_latency(
        args.reports / f"6_clock_latency_{corner}.rpt", failures)
        for corner in args.corners}

    # Results
    for corner in args.corners:
        if corner in slacks:
            setup, hold = slacks[corner]
            print(f"corner {corner:<3} setup slack {setup:10.3f} ps"
                  f"   hold slack {hold:10.3f} ps")
            if latencies.get(corner):
                early, late = latencies[corner]
                print(f"clock insertion {corner:<3} {early:8.1f} to "
                      f"{late:8.1f} ps")
            if setup < 0:
                failures.append(f"setup slack {setup} at corner {corner}")
            if hold < 0:
                failures.append(f"hold slack {hold} at corner {corner}")
    if "signal_nets" in counts and "unrouted_nets" in counts:
        print(f"signal nets {counts['signal_nets']}, "
              f"unrouted {counts['unrouted_nets']}")
        if counts["signal_nets"] == 0:
            failures.append("no signal nets in the design")
        if counts["unrouted_nets"] != 0:
            failures.append(f"{counts['unrouted_nets']} nets not routed")
    if violations is not None:
        print(f"router DRC violations {violations}")
        if violations != 0:
            failures.append(f"{violations} router DRC violations")

    for failure in failures:
        print(f"FAIL: {failure}")
    print("PASS" if not failures else "FAIL")
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
