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

Each Verilator model is built once, before the rows that use it start. A
top-level model compiles with half of the job slots as threads and holds a
quarter of them, while the other slots run the unit models and the rows that
need no model. Rows start longest first, by the times in dv/row_times.txt,
which --record-times rewrites.

A job starts only when a job slot is free and the machine's available memory,
less the growth still to come of the jobs already running and a reserve,
holds the job's measured need (MEMORY_NEED). The second top-level build
starts once the first has reached its C++ compile, and the two never compile
their test-body file at the same time (dv/vlt_build.mk). The runner prints
the peak of memory in use on the machine at its end.

Each job runs in a session of its own (dv/process_groups.py). A time-out
(--timeout for a row, BUILD_TIMEOUT for a model build) kills every process of
the job, also those that left its process group or lost their parent, and the
row fails as a time-out. What a job leaves running after its end is killed,
and so is every job still running when the runner ends, by an exception or
by SIGINT, SIGTERM or SIGHUP. --self-test checks this on a command whose
grandchildren hold its output and sleep, and runs no row.
"""

import argparse
import concurrent.futures
import hashlib
import os
import re
import shlex
import signal
import subprocess
import sys
import time
from pathlib import Path

import process_groups
from process_groups import ProcessTable

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "tests"
TIMES = ROOT / "dv" / "row_times.txt"
PEAKS = ROOT / "dv" / "row_memory.txt"
LEVELS = ROOT / "dv" / "vlt_build.mk"
PASS_MARK = "TEST PASSED"
FAIL_MARK = "TEST FAILED"
TOP_BENCH = "tb_top"

BUILD_TIMEOUT = 3000
BUILD_THREADS = os.cpu_count() or 2

# Memory needs
# Peak resident GB of one job of each kind, the sum over its process tree,
# measured one step at a time on a shared machine (Test Plan, section 8.2),
# so upper bounds, rounded up:
#   verilation of a top-level model        1.72 (MCC_OPTIONS=0), 1.75 (full)
#   C++ compile of MCC_OPTIONS=0, -j 4     6.5 while four groups and the test
#                                          body compile together
#   its test-body compile (102 MB, -O0)    9.19, under 3.4 for its first half,
#                                          with every test file compiled in
#   whole MCC_OPTIONS=0 build, core tests  7.6 (31 MB test body, -O0, 221 s)
#   largest other group of that compile    3.0
#   top-level simulator row                1.72 (one process), 2.04 seen in others
#   top-level Verilator row                0.08
#   model rows, unit simulator rows        0.78 at most
#   chipkill_vectors                       6.44 (eight worker processes)
#   make lint, beside the runner           2.83
#   make formal, at the runner's tail      0.42
#   a mutant with its clean run            1.54
MEMORY_NEED = {
    "top build": 9.5,
    "top build before its test body": 6.5,
    "unit build": 1.0,
    "top vlt": 0.5,
    "unit vlt": 0.5,
    "top sim": 2.2,
    "unit sim": 0.5,
    "py": 1.0,
}

# Rows whose need is far from their class's: chipkill_vectors runs one
# worker process for each core
MEMORY_NEED_ROW = {
    "chipkill_vectors": 6.5,
}

# A job whose peak is recorded in dv/row_memory.txt needs that peak with this
# margin, and at least the floor
MEMORY_MARGIN = 1.25
MEMORY_FLOOR = 0.25

# Kept free for the kernel, the page cache and the goals that make runs beside
# the runner (lint, elab, formal)
MEMORY_RESERVE = 4.0

# Seconds between checks of the memory while a job waits for room
MEMORY_POLL = 1.0

# The top-level models compile their test-body files one after the other
# (dv/vlt_build.mk) unless the machine holds two whole top-level builds, two
# top-level rows and the reserve
TEST_BODY_LOCK = ROOT / "build" / "vlt" / "test_body.lock"
SERIAL_TEST_BODIES = True

# Start order of rows with no recorded time, in seconds
GUESS_SECONDS = {("vlt", True): 300, ("sim", True): 60, ("vlt", False): 20,
                 ("sim", False): 20, ("py", False): 60}


# =============================================================================
# Suites
# =============================================================================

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


def load_times():
    times = {}
    if TIMES.exists():
        for line in TIMES.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, _, seconds = line.partition("\t")
                times[name.strip()] = float(seconds)
    return times


def save_times(times):
    lines = ["# Generated by dv/run_tests.py --record-times; do not edit",
             "# Seconds each row ran when it last ran, used to start the longest rows first"]
    lines += [f"{name}\t{times[name]:.0f}" for name in sorted(times)]
    TIMES.write_text("\n".join(lines) + "\n")


def load_peaks():
    peaks = {}
    if PEAKS.exists():
        for line in PEAKS.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, _, gigabytes = line.partition("\t")
                peaks[name.strip()] = float(gigabytes)
    return peaks


def save_peaks(peaks):
    lines = ["# Generated by dv/run_tests.py --record-times; do not edit",
             "# Peak resident GB of each row's and model build's process tree when it last ran,",
             "# sampled each second, used as its memory need with a margin"]
    lines += [f"{name}\t{peaks[name]:.2f}" for name in sorted(peaks)]
    PEAKS.write_text("\n".join(lines) + "\n")


# =============================================================================
# Commands
# =============================================================================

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


def top_level(args):
    parts = runner_words(args, 0)[0]
    return any(word == "--top" and following == TOP_BENCH
               for word, following in zip(parts, parts[1:]))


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

    # Every model takes its compile levels from dv/vlt_build.mk, which compiles
    # a test body of a unit testbench (up to 46 MB) at -O0 too: at the default
    # level the compile of the descriptor cache's one took 26 minutes, the
    # longest step of the whole test run. Top-level models compile on threads.
    threads = BUILD_THREADS if top_level(args) else 1

    # Tests that differ only in plusargs share one model build. The key holds
    # the compile levels, because make does not remake an object for them.
    recipe = verilator + options + extra + [LEVELS.read_text()]
    key = hashlib.sha1(" ".join(recipe).encode()).hexdigest()[:12]
    objdir = ROOT / "build" / "vlt" / key
    # Verilation and the C++ compile run one after the other, as --binary
    # would run them, but as two commands, so that Verilator's own process
    # (1.7 GB for a top-level model) has ended before the compile starts
    verilate = (
        verilator
        + ["--main", "--exe", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
           "-j", str(threads), "-O1", "--x-assign", "unique",
           "--x-initial", "unique", "--Mdir", str(objdir), "-o", "sim"]
        + extra
        + options
    )
    top = next(following for word, following in zip(options, options[1:]) if word == "--top")
    compile_ = ["make", "-C", str(objdir), "-f", f"V{top}.mk", "-j", str(threads)]
    compile_ += ["-f", str(LEVELS)]
    if top_level(args) and SERIAL_TEST_BODIES:
        compile_ += [f"TEST_BODY_LOCK={TEST_BODY_LOCK}"]
    build = (verilate, compile_)
    run = [str(objdir / "sim"), f"+verilator+seed+{seed}",
           "+verilator+rand+reset+2",
           f"+verilator+coverage+file+{workdir / 'coverage.dat'}"] + plusargs
    return ("build", key, build, run)


# =============================================================================
# Memory
# =============================================================================

KB_PER_GB = 1024 * 1024

# Process id of each running job, by the job's token
PIDS = {}


def memory_info():
    """Total and available memory of the machine in GB."""
    fields = {}
    with open("/proc/meminfo") as info:
        for line in info:
            name, _, value = line.partition(":")
            fields[name] = int(value.split()[0]) / KB_PER_GB
    return fields["MemTotal"], fields["MemAvailable"]


def run_process(command, token, timeout, env=None):
    """Run a command as subprocess.run does, with its pid kept for the memory
    checks. The command runs in a session of its own, and a time-out ends
    all of it (dv/process_groups.py)."""
    def started(pid):
        PIDS[token] = pid
    try:
        return process_groups.run(command, timeout, cwd=ROOT, env=env, started=started)
    finally:
        PIDS.pop(token, None)


# =============================================================================
# Model builds and rows
# =============================================================================

def build_model(key, build, timeout, token=None):
    (ROOT / "build" / "vlt" / key).mkdir(parents=True, exist_ok=True)
    start = time.time()
    try:
        result = (0, "")
        for command in build:
            left = max(1, timeout - (time.time() - start))
            built = run_process(command, token, left)
            result = (built.returncode, result[1] + built.stdout + built.stderr)
            if built.returncode != 0:
                break
    except subprocess.TimeoutExpired as expired:
        result = (1, str(expired.stdout or "") + str(expired.stderr or "")
                  + f"\nmodel build time-out after {timeout} s\n")
    return result, time.time() - start


def run_one(test, seed, timeout, built=None, token=None):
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
            run = command[3]
            returncode, built_output = built
            output += built_output
            if returncode != 0:
                status = "build error"
            else:
                done = run_process(run, token, timeout, env)
                output += done.stdout + done.stderr
                code = done.returncode
        else:
            done = run_process(command, token, timeout, env)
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


def model_key(test, seed):
    name, kind, args, _ = test
    command = command_for(kind, args, seed, BUILD / name)
    return command[1] if isinstance(command, tuple) else None


def build_label(build):
    """Top module and macros of a model build, for the runner's output."""
    label = []
    verilate = build[0]
    for word, following in zip(verilate, verilate[1:] + [""]):
        if word == "--top":
            label.append(following)
        elif word.startswith(("-D", "-G")):
            label.append(word)
    return " ".join(label)


# =============================================================================
# Self-test of the time-outs
# =============================================================================

# The command of the self-test: it starts two processes that hold its output
# pipes and sleep, one in its group and one in a group of its own whose
# parent ends at once, so that only the command's session still names it.
# Each writes its process id into the folder given, which every process of
# the command has on its command line. The command then sleeps (sleep) or
# passes at once (pass).
HOLD_SCRIPT = """
import os, sys, time
folder, ending = sys.argv[1], sys.argv[2]
def hold(name, own_group):
    if own_group:
        os.setpgid(0, 0)
    with open(os.path.join(folder, name), "w") as mark:
        mark.write(str(os.getpid()))
    time.sleep(600)
    os._exit(0)
if os.fork() == 0:
    hold("grandchild", False)
if os.fork() == 0:
    if os.fork() == 0:
        hold("orphan", True)
    os._exit(0)
with open(os.path.join(folder, "leader"), "w") as mark:
    mark.write(str(os.getpid()))
for _ in range(100):
    if all(os.path.exists(os.path.join(folder, name)) for name in ("grandchild", "orphan")):
        break
    time.sleep(0.1)
print("command started", flush=True)
if ending == "sleep":
    time.sleep(600)
print("TEST PASSED")
"""

# A runner of one job, ended by a signal in the self-test
NESTED_RUNNER = """
import sys
sys.path.insert(0, sys.argv[1])
import process_groups, run_tests
process_groups.install()
with process_groups.Pool(max_workers=2) as pool:
    pool.submit(run_tests.run_process, sys.argv[2:], "nested", 600).result()
"""

SELF_TEST_TIMEOUT = 3
SELF_TEST_BOUND = 20


def command_processes(folder):
    """Live processes whose command line holds folder."""
    found = []
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as stat:
                state = stat.read().rsplit(")", 1)[1].split()[0]
            with open(f"/proc/{entry}/cmdline", "rb") as cmdline:
                words = cmdline.read().decode(errors="replace").split("\0")
        except OSError:
            continue
        if state not in ("Z", "X") and str(folder) in words:
            found.append(int(entry))
    return found


def wait_for_marks(folder, names, bound):
    end = time.monotonic() + bound
    while time.monotonic() < end:
        if all((folder / name).exists() for name in names):
            return True
        time.sleep(0.1)
    return False


def self_test():
    """Checks that the runner ends every process of a job at its time-out and
    at its own end, with a command whose grandchildren hold its output pipes
    and sleep for 600 s. Returns the exit status."""
    work = BUILD / "self_test"
    work.mkdir(parents=True, exist_ok=True)
    script = work / "hold.py"
    script.write_text(HOLD_SCRIPT)
    nested = work / "nested_runner.py"
    nested.write_text(NESTED_RUNNER)
    results = []

    def sweep(folder, problems):
        """Kills what is left of the case's command, as a failure."""
        left = command_processes(folder)
        if left:
            problems.append(f"processes left running: {' '.join(map(str, left))}")
            for pid in left:
                try:
                    os.kill(pid, 9)
                except OSError:
                    pass

    def check(name, problems, folder):
        sweep(folder, problems)
        results.append((name, problems))
        print(f"{'PASS' if not problems else 'FAIL':5} {name}")
        for problem in problems:
            print(f"      {problem}")
        sys.stdout.flush()

    def case_folder(name):
        folder = work / name
        if folder.exists():
            for mark in folder.iterdir():
                mark.unlink()
        folder.mkdir(exist_ok=True)
        return folder

    # A row that runs past its time-out, run as the runner runs its rows
    folder = case_folder("timeout")
    row = ("self_test_timeout", "py", f"{script} {folder} sleep", "self-test")
    problems = []
    seen = set()
    with process_groups.Pool(max_workers=1) as pool:
        start = time.monotonic()
        future = pool.submit(run_one, row, 1, SELF_TEST_TIMEOUT, None, "self-test")
        # the memory checks must see both holders in the job's tree
        if wait_for_marks(folder, ("grandchild", "orphan"), SELF_TEST_BOUND):
            holders = {int((folder / name).read_text()) for name in ("grandchild", "orphan")}
            if "self-test" in PIDS:
                seen = holders & set(ProcessTable().tree(PIDS["self-test"]))
            if seen != holders:
                problems.append(f"the job's tree for the memory checks holds {sorted(seen)} "
                                f"of the holders {sorted(holders)}")
        else:
            problems.append("the holders did not start")
        try:
            _, status, _, output = future.result(timeout=SELF_TEST_BOUND)
            seconds = time.monotonic() - start
            if not status.startswith("time-out"):
                problems.append(f"status '{status}', expected a time-out")
            if "command started" not in output:
                problems.append("the output read before the time-out is missing")
            if seconds > SELF_TEST_BOUND:
                problems.append(f"returned after {seconds:.1f} s")
        except concurrent.futures.TimeoutError:
            problems.append(f"no return {SELF_TEST_BOUND} s after the start")
            # frees the job's thread, so that the pool can end
            sweep(folder, problems)
    if "self-test" in PIDS:
        problems.append("the job's pid is still kept for the memory checks")
    check(f"time-out of {SELF_TEST_TIMEOUT} s with the pipes held", problems, folder)

    # A row that passes and leaves its holders behind
    folder = case_folder("leftover")
    row = ("self_test_leftover", "py", f"{script} {folder} pass", "self-test")
    problems = []
    with process_groups.Pool(max_workers=1) as pool:
        start = time.monotonic()
        future = pool.submit(run_one, row, 1, SELF_TEST_BOUND * 10, None, "self-test")
        try:
            _, status, _, output = future.result(timeout=SELF_TEST_BOUND)
            if status != "pass":
                problems.append(f"status '{status}', expected a pass")
            if "processes of the command were still running" not in output:
                problems.append("no note of the processes killed after the command's end")
        except concurrent.futures.TimeoutError:
            problems.append(f"no return {SELF_TEST_BOUND} s after the start")
            # frees the job's thread, so that the pool can end
            sweep(folder, problems)
    check("end of the command with the pipes held", problems, folder)

    # The runner itself ended by a signal while its job runs
    for signum in (signal.SIGTERM, signal.SIGINT):
        name = signal.Signals(signum).name
        folder = case_folder(name.lower())
        problems = []
        runner = subprocess.Popen([sys.executable, str(nested), str(ROOT / "dv"), sys.executable,
                                   str(script), str(folder), "sleep"],
                                  stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
        if not wait_for_marks(folder, ("leader", "grandchild", "orphan"), SELF_TEST_BOUND):
            problems.append("the holders did not start")
        runner.send_signal(signum)
        try:
            code = runner.wait(timeout=SELF_TEST_BOUND)
            if code == 0:
                problems.append("the runner ended with status 0")
        except subprocess.TimeoutExpired:
            problems.append(f"the runner still ran {SELF_TEST_BOUND} s after {name}")
            runner.kill()
            runner.wait()
        check(f"runner ended by {name}", problems, folder)

    failed = sum(1 for _, problems in results if problems)
    print(f"{len(results) - failed} passed, {failed} failed")
    print(FAIL_MARK if failed else PASS_MARK)
    return 0 if failed == 0 else 1


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--only", default=None, help="regular expression on test names")
    parser.add_argument("--kinds", default="sim,py", help="kinds to run (sim, vlt, py)")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--record-times", action="store_true",
                        help="write the time of every row run to dv/row_times.txt")
    parser.add_argument("--tail-mark", default=None,
                        help="file written once every row has started and half of the slots are free")
    parser.add_argument("--self-test", action="store_true",
                        help="check the time-outs and the end of the runner's jobs, and run no row")
    options = parser.parse_args()
    process_groups.install()
    if options.self_test:
        return self_test()
    global BUILD_THREADS, SERIAL_TEST_BODIES
    BUILD_THREADS = max(1, options.jobs // 2)
    SERIAL_TEST_BODIES = (2 * MEMORY_NEED["top build"] + 2 * MEMORY_NEED["top vlt"]
                          + MEMORY_RESERVE > memory_info()[0])

    tests = load_suites(options.kinds.split(","))
    if options.only:
        tests = [test for test in tests if re.search(options.only, test[0])]
    if not tests:
        print("no test selected")
        return 1
    known = load_known()
    times = load_times()
    peaks = load_peaks()
    BUILD.mkdir(parents=True, exist_ok=True)
    (BUILD / "summary.txt").unlink(missing_ok=True)

    # Model builds and the rows waiting on each
    def estimate(test):
        name, kind, args, _ = test
        return times.get(name, GUESS_SECONDS.get((kind, top_level(args)), 20))

    builds, waiting, ready = {}, {}, []
    for test in tests:
        name, kind, args, _ = test
        command = command_for(kind, args, options.seed, BUILD / name)
        if isinstance(command, tuple):
            _, key, build, _ = command
            builds.setdefault(key, build)
            waiting.setdefault(key, []).append(test)
        else:
            ready.append(test)

    # Top-level models first, then rows longest first. A top-level build holds
    # half as many slots as it has threads, because most of its time goes to
    # Verilator's own serial steps and to the compile of one large file.
    pending_builds = sorted(builds, key=lambda key: (not top_level(shlex.join(builds[key][0])),
                                                     -len(waiting[key])))
    top_weight = max(1, BUILD_THREADS // 2)
    built = {}
    passed = failed = expected = 0
    unexpected_pass = []
    slots = max(1, options.jobs)
    tail_marked = False

    def report(name, status, seconds, output):
        nonlocal passed, failed, expected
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

    def is_top_build(key):
        return top_level(shlex.join(builds[key][0]))

    def peak_name(kind, item):
        return f"build {build_label(builds[item])}" if kind == "build" else item[0]

    def need_of(kind, item):
        # The peak of the job's last run, with a margin, where one is recorded
        recorded = peaks.get(peak_name(kind, item))
        if recorded is not None:
            return max(MEMORY_FLOOR, recorded * MEMORY_MARGIN)
        if kind == "build":
            return MEMORY_NEED["top build" if is_top_build(item) else "unit build"]
        name, row_kind, args, _ = item
        if name in MEMORY_NEED_ROW:
            return MEMORY_NEED_ROW[name]
        if row_kind == "py":
            return MEMORY_NEED["py"]
        return MEMORY_NEED[f"{'top' if top_level(args) else 'unit'} {row_kind}"]

    # running: future -> (kind, item); each running job's slots, memory need
    # and token
    running, weights, needs, tokens = {}, {}, {}, {}
    # resident GB of each running job now, and its peak so far
    resident, job_peaks = {}, {}
    memory_total, least_available = memory_info()
    peak_in_use = memory_total - least_available
    waited_for_memory = set()

    def next_job(table):
        """The job to start next, or None while every pending one is held."""
        # A second top-level build waits until every running one has reached
        # its C++ compile, so that the two verilations do not overlap and the
        # two test-body compiles start apart
        verilating = any(kind == "build" and is_top_build(item)
                         and "make" not in table.tree_names(PIDS.get(tokens[future], -1))
                         for future, (kind, item) in running.items())
        for key in pending_builds:
            if not (is_top_build(key) and verilating):
                return "build", key
        if ready:
            ready.sort(key=estimate, reverse=True)
            return "row", ready[0]
        return None

    def room(table, available):
        """Memory left for a new job: what is available, less the growth still
        to come of the running jobs and the reserve. With the test bodies one
        after the other, only the oldest top-level build counts its test
        body, and the others their compile before it."""
        growth, first_top = 0.0, True
        for future, (kind, item) in sorted(running.items(), key=lambda entry: tokens[entry[0]]):
            need = needs[future]
            if kind == "build" and is_top_build(item):
                if SERIAL_TEST_BODIES and not first_top:
                    need = MEMORY_NEED["top build before its test body"]
                first_top = False
            growth += max(0.0, need - resident.get(future, 0.0))
        return available - growth - MEMORY_RESERVE

    # Left by an exception, the pool kills the commands of the running jobs
    with process_groups.Pool(max_workers=slots + len(builds)) as pool:
        while pending_builds or ready or running:
            _, available = memory_info()
            least_available = min(least_available, available)
            peak_in_use = max(peak_in_use, memory_total - available)
            table = ProcessTable()
            for future in running:
                pid = PIDS.get(tokens[future])
                resident[future] = table.tree_resident(pid) if pid else 0.0
                job_peaks[future] = max(job_peaks.get(future, 0.0), resident[future])
            while pending_builds or ready:
                job = next_job(table)
                if job is None:
                    break
                kind, item = job
                weight = top_weight if kind == "build" and is_top_build(item) else 1
                # A top-level build behind another needs at first only its
                # compile before its test body (room() counts it so)
                full_need = need = need_of(kind, item)
                if kind == "build" and is_top_build(item) and SERIAL_TEST_BODIES and any(
                        running_kind == "build" and is_top_build(running_item)
                        for running_kind, running_item in running.values()):
                    need = min(need, MEMORY_NEED["top build before its test body"])
                if running and sum(weights.values()) + weight > slots:
                    break
                if running and room(table, available) < need:
                    label = build_label(builds[item]) if kind == "build" else item[0]
                    if label not in waited_for_memory:
                        waited_for_memory.add(label)
                        print(f"{'WAIT':5} {label:40} needs {need:.1f} GB, "
                              f"{room(table, available):.1f} GB free for it")
                        sys.stdout.flush()
                    break
                token = len(tokens)
                if kind == "build":
                    pending_builds.remove(item)
                    future = pool.submit(build_model, item, builds[item], BUILD_TIMEOUT, token)
                else:
                    ready.remove(item)
                    future = pool.submit(run_one, item, options.seed, options.timeout,
                                         built.get(model_key(item, options.seed)), token)
                running[future] = (kind, item)
                # room() counts a job's whole need until its process shows
                weights[future], needs[future], tokens[future] = weight, full_need, token
            # Other steps may start once half of the slots have nothing left to take
            if options.tail_mark and not tail_marked and not pending_builds and not ready \
                    and not waiting and sum(weights.values()) <= slots // 2:
                Path(options.tail_mark).parent.mkdir(parents=True, exist_ok=True)
                Path(options.tail_mark).touch()
                tail_marked = True
            done, _ = concurrent.futures.wait(running, timeout=MEMORY_POLL,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, item = running.pop(future)
                weights.pop(future)
                needs.pop(future)
                resident.pop(future, None)
                job_peak = job_peaks.pop(future, 0.0)
                if kind == "build":
                    result, seconds = future.result()
                    built[item] = result
                    # A killed job's peak falls short of its need
                    if result[0] == 0 and job_peak > 0.0:
                        peaks[peak_name(kind, item)] = job_peak
                    print(f"{'BUILD':5} {build_label(builds[item]):40} {seconds:7.1f} s  "
                          f"{job_peak:5.1f} GB  {'' if result[0] == 0 else 'build error'}")
                    if result[0] != 0:
                        # A failed or killed compile is a failure of every row
                        # of the model; it is never retried
                        if "Killed signal" in result[1]:
                            print("      the C++ compiler was killed, most likely for lack of memory")
                        tail = "\n".join(result[1].splitlines()[-15:])
                        print("      " + tail.replace("\n", "\n      "))
                    sys.stdout.flush()
                    ready += waiting.pop(item)
                else:
                    name, status, seconds, output = future.result()
                    report(name, status, seconds, output)
                    if status != "build error":
                        times[name] = seconds
                    if status == "pass" and job_peak > 0.0:
                        peaks[name] = job_peak

    print(f"memory: peak in use on the machine {peak_in_use:.1f} GB of {memory_total:.1f} GB, "
          f"least available {least_available:.1f} GB")
    if options.record_times:
        save_times(times)
        save_peaks(peaks)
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
