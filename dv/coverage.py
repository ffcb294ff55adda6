#!/usr/bin/env python3
# =============================================================================
# coverage.py : line and branch coverage of the RTL from the Verilator tests
# =============================================================================
"""Builds the Verilator tests with coverage, merges the results and checks the
line and branch figures of rtl/ against the 90% goal, after the waivers of
dv/coverage_waivers.txt (file, line, reason)."""

import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "tests"
GOAL = 90.0


def waivers():
    waived = {}
    path = ROOT / "dv" / "coverage_waivers.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, number, reason = line.split("\t", 2)
                if not reason.strip():
                    sys.exit(f"waiver without a reason: {line}")
                waived[(name.strip(), int(number))] = reason.strip()
    return waived


def main():
    env = dict(os.environ, VLT_EXTRA="--coverage-line --coverage-user")
    run = subprocess.run([sys.executable, "dv/run_tests.py", "--kinds", "vlt"] + sys.argv[1:],
                         cwd=ROOT, env=env)
    data = sorted(BUILD.glob("*/coverage.dat"))
    if not data:
        print("no coverage data written")
        return 1
    merged = ROOT / "build" / "coverage"
    merged.mkdir(parents=True, exist_ok=True)
    subprocess.run(["verilator_coverage", "--write", str(merged / "merged.dat")]
                   + [str(path) for path in data], check=True)
    annotate = merged / "annotated"
    subprocess.run(["verilator_coverage", "--annotate", str(annotate), "--annotate-all", "--annotate-min", "1",
                    str(merged / "merged.dat")], check=True, capture_output=True)

    waived = waivers()
    point = re.compile(r"^([%~ ])(\d+)\s")
    totals = {}
    design = {path.name for path in (ROOT / "rtl").glob("*.sv")}
    for path in sorted(annotate.glob("*.sv")):
        if path.name not in design:
            continue
        hit = miss = 0
        for number, line in enumerate(path.read_text().splitlines(), 1):
            found = point.match(line)
            if not found:
                continue
            # A partly covered line (some of its points missed) counts as missed
            if found.group(1) in "%~" and (path.name, number) not in waived:
                miss += 1
            else:
                hit += 1
        totals[path.name] = (hit, miss)
    hit = sum(value[0] for value in totals.values())
    miss = sum(value[1] for value in totals.values())
    if hit + miss == 0:
        print("no coverage points found")
        return 1
    for name, (file_hit, file_miss) in sorted(totals.items()):
        share = 100.0 * file_hit / max(1, file_hit + file_miss)
        print(f"{name:32} {share:6.1f} %  ({file_hit}/{file_hit + file_miss})")
    share = 100.0 * hit / (hit + miss)
    print(f"FIGURE line and branch coverage {share:.1f} % (goal {GOAL} %)")
    if run.returncode != 0:
        print("some coverage tests failed")
        return 1
    return 0 if share >= GOAL else 1


if __name__ == "__main__":
    sys.exit(main())
