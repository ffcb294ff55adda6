#!/usr/bin/env python3
# ============================================================================
# run_mutants.py : applies each mutant to a copy of rtl/ and runs its test
# ============================================================================
"""Runs the mutant table against copies of the RTL.

A mutant is killed when its test fails to pass.  A build error is no kill, and
a mutant whose line has changed is reported so that its row can leave the
table.  The simulator command comes from SIM_RUN, as for the test runner.

Usage: run_mutants.py [--only ID_REGEX] [--jobs N] [--timeout S]
"""

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
BUILD = ROOT / "build" / "mutants"
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
TB_LIST = "dv/tb/tb.f"
STARTED = re.compile(r"^test \S+, \d+ trackers")


def load_table():
    rows = []
    for number, line in enumerate(TABLE.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 7:
            sys.exit(f"mutants.tsv:{number}: expected seven tab-separated fields")
        rows.append(fields)
    return rows


def test_arguments(name):
    for suite in sorted((ROOT / "dv" / "suites").glob("*.tsv")):
        for line in suite.read_text().splitlines():
            fields = line.split("\t")
            if len(fields) == 3 and fields[0] == name and fields[1] == "sim":
                return fields[2]
    return None


def prepare(mutant_id, path, number, old, new):
    """Copy rtl/ and the testbench list, apply the mutant. Returns the list or an error."""
    work = BUILD / mutant_id
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    target = work / path
    lines = target.read_text().splitlines(keepends=True)
    if number > len(lines) or lines[number - 1].strip() != old:
        return None, "line gone"
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + new + "\n"
    target.write_text("".join(lines))

    # file lists name paths from the repository root; point rtl/ at the copy
    for listing in (work / "rtl").glob("*.f"):
        text = listing.read_text()
        listing.write_text(re.sub(r"(?m)^(\s*)rtl/", rf"\g<1>{work.relative_to(ROOT)}/rtl/", text))
    tb_list = work / "tb.f"
    text = (ROOT / TB_LIST).read_text()
    tb_list.write_text(text.replace("rtl/mcc_rtl.f", f"{work.relative_to(ROOT)}/rtl/mcc_rtl.f"))
    return tb_list, None


def run_one(row, seed, timeout):
    mutant_id, path, number, old, new, _, test = row
    arguments = test_arguments(test)
    if arguments is None:
        return mutant_id, "no test", f"test {test} is not registered"
    tb_list, problem = prepare(mutant_id, path, int(number), old, new)
    if problem:
        return mutant_id, problem, ""
    simulator = shlex.split(os.environ.get("SIM_RUN", ""))
    if not simulator:
        sys.exit("SIM_RUN is not set; run through make")
    arguments = arguments.replace(f"-f {TB_LIST}", f"-f {tb_list.relative_to(ROOT)}")
    arguments = re.sub(r"\+outdir=\S+", f"+outdir={(BUILD / mutant_id / 'run').relative_to(ROOT)}",
                       arguments)
    command = simulator + shlex.split(arguments) + ["--seed", str(seed)]
    try:
        done = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return mutant_id, "killed", "time-out"
    output = done.stdout + done.stderr
    (BUILD / mutant_id / "log.txt").write_text(output)
    lines = output.splitlines()
    if not any(STARTED.match(line) for line in lines):
        return mutant_id, "build error", lines[-1] if lines else ""
    passed = done.returncode == 0 and any(line.strip().endswith("TEST PASSED") for line in lines) \
        and not any("TEST FAILED" in line for line in lines)
    return mutant_id, "survived" if passed else "killed", ""


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--only", default=None)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--seed", type=int, default=1)
    options = parser.parse_args()

    if not TABLE.exists():
        print("no mutant table")
        return 1
    rows = load_table()
    if options.only:
        rows = [row for row in rows if re.search(options.only, row[0])]
    if not rows:
        print("no mutant selected")
        return 1
    BUILD.mkdir(parents=True, exist_ok=True)
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = [pool.submit(run_one, row, options.seed, options.timeout) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            mutant_id, status, detail = future.result()
            results[mutant_id] = status
            print(f"{mutant_id:5} {status:12} {detail}")
            sys.stdout.flush()
    killed = sum(1 for status in results.values() if status == "killed")
    survived = sum(1 for status in results.values() if status == "survived")
    other = len(results) - killed - survived
    print(f"{killed} killed, {survived} survived, {other} not run (build error, line gone or no test)")
    return 0 if survived == 0 and other == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
