#!/usr/bin/env python3
# ============================================================================
# soak_table.py : soak rows on several seeds, one table
# ============================================================================
"""Runs every verif_soak_* row on seeds 1 to 8 and prints a table.

Each seed is one run of the test runner with --only '^verif_soak_' and
--seed N. The folders of each seed's rows are kept in build/soak/seedN, so
the reference model can be run again on their logs. A row that the runner
reports as failed, or as a listed known issue, counts as failed in the table.
The exit status is 1 when any row failed on any seed.

Usage: soak_table.py [--seeds 1-8] [--jobs 2]
"""

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
ROW = re.compile(r"^(PASS|FAIL|KNOWN|TIMEOUT|ERROR)\s+(verif_soak_\w+)\s+([0-9.]+) s\s*(.*)$")


def seed_list(text):
    seeds = []
    for part in text.split(","):
        low, _, high = part.partition("-")
        seeds += list(range(int(low), int(high or low) + 1))
    return seeds


def run_seed(seed, jobs):
    """{row: (verdict, seconds, first failure line)} of one seed."""
    command = [sys.executable, str(ROOT / "dv" / "run_tests.py"), "--only", "^verif_soak_",
               "--seed", str(seed), "--jobs", str(jobs)]
    output = subprocess.run(command, cwd=ROOT, capture_output=True, text=True).stdout
    rows = {}
    for line in output.splitlines():
        match = ROW.match(line.strip())
        if match:
            verdict, name, seconds, _ = match.groups()
            rows[name] = ("pass" if verdict == "PASS" else "fail", float(seconds),
                          first_failure(name))
    keep = ROOT / "build" / "soak" / f"seed{seed}"
    for name in rows:
        source = ROOT / "build" / "tests" / name
        if source.is_dir():
            shutil.rmtree(keep / name, ignore_errors=True)
            shutil.copytree(source, keep / name)
    return rows


def first_failure(name):
    log = ROOT / "build" / "tests" / name / "log.txt"
    if not log.exists():
        return "no log"
    for line in log.read_text(errors="replace").splitlines():
        if line.startswith(("ERROR", "MODEL ERROR", "FATAL")):
            return line[:160]
    return ""


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seeds", default="1-8")
    parser.add_argument("--jobs", type=int, default=2)
    options = parser.parse_args()
    seeds = seed_list(options.seeds)
    table = {}
    for seed in seeds:
        for name, result in run_seed(seed, options.jobs).items():
            table.setdefault(name, {})[seed] = result
            print(f"seed {seed} {name}: {result[0]} {result[1]:.0f} s {result[2]}", flush=True)
    if not table:
        print("no soak row ran")
        return 1
    width = max(len(name) for name in table)
    print()
    print(f"{'Row':<{width}}  " + "  ".join(f"{seed:>4}" for seed in seeds) + "  Passed")
    failed = False
    for name in sorted(table):
        cells = [table[name].get(seed, ("-",))[0] for seed in seeds]
        failed = failed or any(cell != "pass" for cell in cells)
        passed = sum(1 for cell in cells if cell == "pass")
        print(f"{name:<{width}}  " + "  ".join(f"{cell:>4}" for cell in cells)
              + f"  {passed}/{len(seeds)}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
