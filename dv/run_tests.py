#!/usr/bin/env python3
# =============================================================================
# run_tests.py : runs the registered test suites
# =============================================================================
"""Runs every test of dv/suites/*.tsv and prints one closing count line.

The simulator command comes from the environment (SIM_RUN, SIM_RANDOM_START,
VERILATOR), which the Makefile sets from the tool include. Two words in a row's
arguments belong to the runner: seed=N runs the row on its own seed, and
start=random starts the design from a random two-state value in the simulator.
Verilator rows always start from random register values and write line,
branch and covergroup coverage into their test folder.
"""

import argparse
import concurrent.futures
import hashlib
import os
import re
import shlex
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "tests"
PASS_MARK = "TEST PASSED"
FAIL_MARK = "TEST FAILED"


def load_suites(kinds):
    tests = []
    for suite in sorted((ROOT / "dv" / "suites").glob("*.tsv")):
        for number, line in enumerate(suite.read_text().splitlines(), 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != 3:
                sys.exit(f"{suite.name}:{number}: expected three tab-separated fields")
            name, kind, args = (field.strip() for field in fields)
            if kind not in ("sim", "vlt", "py"):
                sys.exit(f"{suite.name}:{number}: unknown kind {kind}")
            if kind in kinds:
                tests.append((name, kind, args, suite.stem))
    return tests


def load_known():
    known = {}
    path = ROOT / "dv" / "known_issues.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.partition("\t")
                known[name.strip()] = reason.strip()
    return known


def runner_words(args, seed):
    """Take the runner's own words out of a row's arguments."""
    parts, random_start = [], False
    for part in shlex.split(args):
        if part.startswith("seed="):
            seed = int(part.split("=", 1)[1])
        elif part == "start=random":
            random_start = True
        else:
            parts.append(part)
    return parts, seed, random_start


def command_for(kind, args, seed, workdir):
    parts, seed, random_start = runner_words(args, seed)
    if kind == "py":
        return [sys.executable] + parts
    if kind == "sim":
        sim = shlex.split(os.environ.get("SIM_RUN", ""))
        if not sim:
            sys.exit("SIM_RUN is not set; run through make")
        start = []
        if random_start:
            template = os.environ.get("SIM_RANDOM_START", "")
            if not template:
                sys.exit("SIM_RANDOM_START is not set; run through make")
            start = shlex.split(template.replace("{seed}", str(seed)))
        return sim + start + parts + ["--seed", str(seed)]
    if random_start:
        sys.exit("start=random is a simulator row; Verilator rows always start random")
    verilator = shlex.split(os.environ.get("VERILATOR", "verilator"))
    plusargs = [part for part in parts if part.startswith("+")]
    options = [part for part in parts if not part.startswith("+")]
    extra = ["--coverage-line", "--coverage-user"] + os.environ.get("VLT_EXTRA", "").split()

    # Tests that differ only in plusargs share one model build
    key = hashlib.sha1(" ".join(verilator + options + extra).encode()).hexdigest()[:12]
    objdir = ROOT / "build" / "vlt" / key
    build = (
        verilator
        + ["--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
           "-j", str(BUILD_THREADS), "-O1", "--x-assign", "unique",
           "--x-initial", "unique", "--Mdir", str(objdir), "-o", "sim"]
        + extra
        + options
    )
    run = [str(objdir / "sim"), f"+verilator+seed+{seed}",
           "+verilator+rand+reset+2",
           f"+verilator+coverage+file+{workdir / 'coverage.dat'}"] + plusargs
    return ("build", key, build, run)


BUILD_TIMEOUT = 3000
BUILD_THREADS = os.cpu_count() or 2
BUILD_LOCKS = {}
BUILD_DONE = {}
LOCKS_GUARD = threading.Lock()


def shared_build(key, build, env, timeout):
    with LOCKS_GUARD:
        lock = BUILD_LOCKS.setdefault(key, threading.Lock())
    with lock:
        if key not in BUILD_DONE:
            (ROOT / "build" / "vlt" / key).mkdir(parents=True, exist_ok=True)
            built = subprocess.run(build, cwd=ROOT, env=env, capture_output=True,
                                   text=True, timeout=timeout)
            BUILD_DONE[key] = (built.returncode, built.stdout + built.stderr)
        return BUILD_DONE[key]


def run_one(test, seed, timeout):
    name, kind, args, suite = test
    workdir = BUILD / name
    workdir.mkdir(parents=True, exist_ok=True)
    log = workdir / "log.txt"
    (workdir / "coverage.dat").unlink(missing_ok=True)
    start = time.time()
    env = dict(os.environ, MCC_TEST_DIR=str(workdir))
    command = command_for(kind, args, seed, workdir)
    output = ""
    status = None
    try:
        if isinstance(command, tuple):
            _, key, build, run = command
            returncode, built_output = shared_build(key, build, env, BUILD_TIMEOUT)
            output += built_output
            if returncode != 0:
                status = "build error"
            else:
                done = subprocess.run(run, cwd=ROOT, env=env, capture_output=True,
                                      text=True, timeout=timeout)
                output += done.stdout + done.stderr
                code = done.returncode
        else:
            done = subprocess.run(command, cwd=ROOT, env=env, capture_output=True,
                                  text=True, timeout=timeout)
            output += done.stdout + done.stderr
            code = done.returncode
    except subprocess.TimeoutExpired as expired:
        output += str(expired.stdout or "") + str(expired.stderr or "")
        status = f"time-out after {timeout} s"
    if status is None:
        lines = output.splitlines()
        if code != 0:
            status = f"exit {code}"
        elif any(FAIL_MARK in line for line in lines):
            status = "failure reported"
        elif not any(line.strip() == PASS_MARK or line.strip().endswith(PASS_MARK)
                     for line in lines):
            status = "no pass line"
        else:
            status = "pass"
    log.write_text(output)
    return name, status, time.time() - start, output


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--only", default=None, help="regular expression on test names")
    parser.add_argument("--kinds", default="sim,py", help="kinds to run (sim, vlt, py)")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    options = parser.parse_args()
    # Model builds share the cores with the other rows of the run
    global BUILD_THREADS
    BUILD_THREADS = max(1, (os.cpu_count() or 2) // options.jobs)

    tests = load_suites(options.kinds.split(","))
    if options.only:
        tests = [test for test in tests if re.search(options.only, test[0])]
    # The first row of every Verilator model goes first, top-level models ahead,
    # because the model builds are the longest steps and the other rows wait on them
    builds = set()
    def order(test):
        name, kind, args, _ = test
        if kind != "vlt":
            return 2
        key = " ".join(option for option in runner_words(args, 0)[0] if not option.startswith("+"))
        if key in builds:
            return 1
        builds.add(key)
        return 0 if "tb_top" in key else 0.5
    tests = sorted(tests, key=order)
    if not tests:
        print("no test selected")
        return 1
    known = load_known()
    BUILD.mkdir(parents=True, exist_ok=True)
    (BUILD / "summary.txt").unlink(missing_ok=True)

    passed = failed = expected = 0
    unexpected_pass = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = [pool.submit(run_one, test, options.seed, options.timeout) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            name, status, seconds, output = future.result()
            figures = [line.strip() for line in output.splitlines() if line.startswith("FIGURE")]
            if status == "pass":
                passed += 1
                verdict = "PASS"
                if name in known:
                    unexpected_pass.append(name)
            elif name in known:
                expected += 1
                verdict = "KNOWN"
            else:
                failed += 1
                verdict = "FAIL"
            print(f"{verdict:5} {name:40} {seconds:7.1f} s  {status if status != 'pass' else ''}")
            for figure in figures:
                print(f"      {figure}")
            if verdict == "FAIL":
                tail = "\n".join(output.splitlines()[-15:])
                print("      " + tail.replace("\n", "\n      "))
            sys.stdout.flush()

    for name in unexpected_pass:
        print(f"note: {name} passes but is listed as a known issue")
    if expected:
        print(f"{expected} known issues failed as listed")
    closing = f"{passed} passed, {failed} failed"
    print(closing)
    (BUILD / "summary.txt").write_text(closing + "\n")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
