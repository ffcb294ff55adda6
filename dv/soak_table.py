#!/usr/bin/env python3
# ============================================================================
# soak_table.py : soak rows on several seeds, one table
# ============================================================================
"""Runs every verif_soak_* row on seeds 1 to 8 and prints a table.

Each seed is one run of the test runner with --only '^verif_soak_' and
--seed N. The folders of each seed's rows are kept in build/soak/seedN, so
the reference model can be run again on their logs. A row that the runner
reports as failed, or as a listed known issue, counts as failed in the table.
A second table gives, per row, the simulated cycles, the read lines checked
against the test's shadow and the poisoned lines read, over the seeds kept.
The exit status is 1 when any row failed on any seed. Each run of the test
runner, which bounds each of its rows, runs in a session of its own that
ends with this script.

Usage: soak_table.py [--seeds 1-8] [--jobs 2] [--report]
  --report  prints the second table from the kept folders without running
"""

import argparse
import re
import shutil
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import process_groups  # noqa: E402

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
    output = process_groups.run(command, None, cwd=ROOT).stdout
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


SUMMARY = re.compile(r"(\d+) read lines and (\d+) writes checked.* (\d+) read SLVERR")


def figures(seeds):
    """Row -> (cycles low, cycles high, lines checked, poisoned reads) over kept folders."""
    rows = {}
    for seed in seeds:
        folder = ROOT / "build" / "soak" / f"seed{seed}"
        for log in sorted(folder.glob("verif_soak_*/txn.log")):
            name = log.parent.name
            end = None
            for line in log.read_text(errors="replace").splitlines():
                if line.startswith("END "):
                    end = int(line.split()[1])
            text = (log.parent / "log.txt").read_text(errors="replace") \
                if (log.parent / "log.txt").exists() else ""
            found = SUMMARY.search(text)
            low, high, lines, poisoned = rows.get(name, (None, None, 0, 0))
            if end is not None:
                low = end if low is None else min(low, end)
                high = end if high is None else max(high, end)
            if found:
                lines += int(found.group(1))
                poisoned += int(found.group(3))
            rows[name] = (low, high, lines, poisoned)
    return rows


def print_figures(seeds):
    rows = figures(seeds)
    if not rows:
        return
    width = max(len(name) for name in rows)
    print()
    print(f"{'Row':<{width}}  {'Cycles':>17}  {'Lines':>7}  {'Poisoned reads':>14}")
    for name in sorted(rows):
        low, high, lines, poisoned = rows[name]
        cycles = "-" if low is None else f"{low} to {high}" if low != high else str(low)
        print(f"{name:<{width}}  {cycles:>17}  {lines:>7}  {poisoned:>14}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seeds", default="1-8")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--report", action="store_true")
    options = parser.parse_args()
    process_groups.install()
    seeds = seed_list(options.seeds)
    if options.report:
        print_figures(seeds)
        return 0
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
    print_figures(seeds)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
