#!/usr/bin/env python3
# =============================================================================
# coverage.py : line, branch and cover-point figures of the Verilator runs
# =============================================================================
"""Merges the coverage of every Verilator test of dv/suites and checks it.

The RTL's lines and branches must reach the goal, and every bin of the
testbench covergroups must be hit, after the exclusions of
dv/coverage_exclusions.txt. Every module file of the RTL list and every cover
point of the testbench must appear in the data, and every exclusion must name
a point that exists. Without --report the Verilator tests are run first; with
--report the data left by an earlier run (make test) is used, and a test
without data fails the check. The coverage tool has TOOL_TIMEOUT seconds for
each call, and a call that does not end by then fails the check.
"""

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "tests"
MERGED = ROOT / "build" / "coverage"
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
RTL_LIST = ROOT / "rtl" / "mcc_rtl.f"
COVER_SOURCE = ROOT / "dv" / "tb" / "mcc_tb_cover.svh"
GOAL = 90.0
TOOL_TIMEOUT = 600

sys.path.insert(0, str(ROOT / "dv"))
import process_groups  # noqa: E402
import run_tests  # noqa: E402


# =============================================================================
# Exclusions
# =============================================================================

def load_exclusions():
    """RTL points as FILE or FILE:LINE, cover bins by their dotted name."""
    files, lines, bins = {}, {}, {}
    problems = []
    if not EXCLUSIONS.exists():
        return files, lines, bins, problems
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        what, _, reason = text.partition("\t")
        what, reason = what.strip(), reason.strip()
        if not reason:
            problems.append(f"exclusion without a reason, line {number}: {what}")
            continue
        found = re.fullmatch(r"([\w.]+\.sv)(?::(\d+))?", what)
        if found and found.group(2):
            lines[(found.group(1), int(found.group(2)))] = reason
        elif found:
            files[found.group(1)] = reason
        else:
            bins[what] = reason
    return files, lines, bins, problems


# =============================================================================
# Merge and count
# =============================================================================

def coverage_tool(arguments):
    """Runs the coverage tool; None when it succeeds, else the problem."""
    command = ["verilator_coverage"] + arguments
    try:
        done = process_groups.run(command, TOOL_TIMEOUT, cwd=ROOT)
    except subprocess.TimeoutExpired:
        return f"{command[0]} {arguments[0]} had no end after {TOOL_TIMEOUT} s"
    if done.returncode != 0:
        print(done.stdout + done.stderr, end="")
        return f"{command[0]} {arguments[0]} ended with exit {done.returncode}"
    return None


def merge(names):
    """(merged data, rows without data, problem of the merge)."""
    data = [BUILD / name / "coverage.dat" for name in names]
    missing = [path.parent.name for path in data if not path.exists()]
    if missing:
        return None, missing, None
    MERGED.mkdir(parents=True, exist_ok=True)
    merged = MERGED / "merged.dat"
    problem = coverage_tool(["--write", str(merged)] + [str(path) for path in data])
    return (None if problem else merged), [], problem


def design_files():
    """Files of the RTL list that hold a module, so that they have points."""
    names = []
    for text in RTL_LIST.read_text().splitlines():
        path = ROOT / text.strip()
        if text.strip().endswith(".sv") and re.search(r"(?m)^\s*module\s", path.read_text()):
            names.append(path.name)
    return names


def cover_points():
    """Coverpoints and crosses of the testbench, as covergroup.point."""
    points, group = [], None
    for text in COVER_SOURCE.read_text().splitlines():
        found = re.match(r"\s*covergroup\s+(\w+)", text)
        if found:
            group = found.group(1)
        found = re.match(r"\s*(\w+)\s*:\s*(coverpoint|cross)\b", text)
        if found and group:
            points.append(f"{group}.{found.group(1)}")
    return points


def line_figures(merged, files, lines):
    """(hit and missed lines by file, lines counted), or None with the problem."""
    annotate = MERGED / "annotated"
    if annotate.exists():
        shutil.rmtree(annotate)
    problem = coverage_tool(["--annotate", str(annotate), "--annotate-all",
                             "--annotate-min", "1", str(merged)])
    if problem:
        return None, problem
    point = re.compile(r"^([%~ ])(\d+)\s")
    design = {path.name for path in (ROOT / "rtl").glob("*.sv")}
    totals, counted = {}, set()
    for path in sorted(annotate.glob("*.sv")):
        if path.name not in design or path.name in files:
            continue
        hit = miss = 0
        for number, text in enumerate(path.read_text().splitlines(), 1):
            found = point.match(text)
            if not found:
                continue
            # A line with any point missed (a branch not taken) counts as missed
            if found.group(1) in "%~" and (path.name, number) not in lines:
                miss += 1
            else:
                hit += 1
            counted.add((path.name, number))
        totals[path.name] = (hit, miss)
    return (totals, counted), None


def cover_bins(merged):
    """Hit count of every covergroup bin, by covergroup.coverpoint.bin."""
    bins = {}
    entry = re.compile(r"^C '(.*)' (\d+)$")
    for text in merged.read_text(errors="replace").splitlines():
        found = entry.match(text)
        if not found:
            continue
        keys = {}
        for field in found.group(1).split("\x01"):
            if "\x02" in field:
                key, value = field.split("\x02", 1)
                keys[key] = value
        if keys.get("t") != "covergroup" or "h" not in keys:
            continue
        bins[keys["h"]] = bins.get(keys["h"], 0) + int(found.group(2))
    return bins


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--report", action="store_true",
                        help="use the data of the last Verilator run instead of running the tests")
    parser.add_argument("--jobs", type=int, default=None)
    options = parser.parse_args()
    process_groups.install()

    names = [test[0] for test in run_tests.load_suites(["vlt"])]
    run_failed = False
    if not options.report:
        command = [sys.executable, "dv/run_tests.py", "--kinds", "vlt"]
        if options.jobs:
            command += ["--jobs", str(options.jobs)]
        # The test runner bounds each of its jobs, so its own run has no
        # bound here; it runs in a session of its own, ended with this script
        run_failed = process_groups.run(command, None, cwd=ROOT, capture=False).returncode != 0

    files, lines, excluded_bins, problems = load_exclusions()
    merged, missing, tool_problem = merge(names)
    for name in missing:
        problems.append(f"no coverage data from {name}")
    figures = None
    if merged is not None:
        figures, tool_problem = line_figures(merged, files, lines)
    if figures is None:
        for problem in problems + ([tool_problem] if tool_problem else []):
            print(problem)
        print("coverage: FAIL")
        return 1

    # Lines and branches
    totals, counted = figures
    hit = sum(value[0] for value in totals.values())
    miss = sum(value[1] for value in totals.values())
    if hit + miss == 0:
        problems.append("no line or branch point of rtl/ found")
    for name in design_files():
        if name not in totals and name not in files:
            problems.append(f"{name} has no line or branch point in the coverage data")
    for name in sorted(set(files) - set(design_files())):
        problems.append(f"excluded file {name} is not a module file of the RTL list")
    for name, number in sorted(set(lines) - counted):
        problems.append(f"excluded line {name}:{number} holds no coverage point")
    for name, (file_hit, file_miss) in sorted(totals.items()):
        share = 100.0 * file_hit / max(1, file_hit + file_miss)
        print(f"{name:32} {share:6.1f} %  ({file_hit}/{file_hit + file_miss})")
    for name, reason in sorted(files.items()):
        print(f"{name:32} excluded: {reason}")
    share = 100.0 * hit / max(1, hit + miss)
    print(f"FIGURE line and branch coverage = {share:.1f} % (target >= {GOAL} %) "
          f"{'met' if share >= GOAL else 'MISSED'}")
    if share < GOAL:
        problems.append(f"line and branch coverage {share:.1f} % is below {GOAL} %")

    # Cover points
    bins = cover_bins(merged)
    if not bins:
        problems.append("no covergroup bin found in the coverage data")
    missed = 0
    for name in sorted(bins):
        if bins[name]:
            print(f"cover  hit       {name} ({bins[name]})")
        elif name in excluded_bins:
            print(f"cover  excluded  {name}: {excluded_bins[name]}")
        else:
            print(f"cover  MISSED    {name}")
            missed += 1
    for name in sorted(set(excluded_bins) - set(bins)):
        problems.append(f"excluded bin {name} is not a bin of the testbench")
    points = cover_points()
    if not points:
        problems.append(f"no cover point found in {COVER_SOURCE.relative_to(ROOT)}")
    for point in points:
        if not any(name.startswith(point + ".") for name in bins):
            print(f"cover  MISSED    {point} (no bin in the data)")
            problems.append(f"cover point {point} has no bin in the coverage data")
    print(f"FIGURE cover bins hit = {sum(1 for count in bins.values() if count)} of {len(bins)}, "
          f"{len([name for name in bins if not bins[name] and name in excluded_bins])} excluded, "
          f"{missed} missed")
    if missed:
        problems.append(f"{missed} cover bins missed")

    if run_failed:
        problems.append("some coverage tests failed")
    for problem in problems:
        print(problem)
    print(f"coverage: {'FAIL' if problems else 'PASS'}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
