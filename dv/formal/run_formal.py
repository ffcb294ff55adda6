#!/usr/bin/env python3
# =============================================================================
# run_formal.py : runs every SymbiYosys proof of dv/formal
# =============================================================================
"""Runs each dv/formal/*.sby and passes only when every task reports PASS.

Each task runs in a session of its own, which its time-out (TIMEOUT seconds)
ends whole, with the solvers that the proof tool started; a task that runs
out of time fails.

Usage: run_formal.py [NAME ...]   (default: every proof; a name is a job's
stem, such as burst_exclusive)"""

import os
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FORMAL = ROOT / "dv" / "formal"
BUILD = ROOT / "build" / "formal"
TIMEOUT = 1800

sys.path.insert(0, str(ROOT / "dv"))
import process_groups  # noqa: E402


def task_names(job):
    tasks, inside = [], False
    for line in job.read_text().splitlines():
        stripped = line.strip()
        if stripped.startswith("["):
            inside = stripped == "[tasks]"
            continue
        if inside and stripped and not stripped.startswith("#"):
            tasks.append(stripped.split()[0].rstrip(":"))
    return tasks


def main():
    process_groups.install()
    jobs = sorted(FORMAL.glob("*.sby"))
    if len(sys.argv) > 1:
        jobs = [job for job in jobs if job.stem in sys.argv[1:]]
    if not jobs:
        print("no proof found")
        return 1
    BUILD.mkdir(parents=True, exist_ok=True)
    sby = os.environ.get("SBY", "sby")
    passed = failed = 0
    runs = []
    for job in jobs:
        tasks = task_names(job)
        runs += [(job, task) for task in tasks] if tasks else [(job, None)]

    def prove(run):
        job, task = run
        name = job.stem if task is None else f"{job.stem}_{task}"
        command = [sby, "-f", "-d", str(BUILD / name), str(job)] + ([task] if task else [])
        try:
            result = process_groups.run(command, TIMEOUT, cwd=FORMAL)
            lines = (result.stdout + result.stderr).splitlines()
            code = result.returncode
        except subprocess.TimeoutExpired as expired:
            lines = (str(expired.stdout or "") + str(expired.stderr or "")).splitlines()
            lines, code = lines + [f"time-out after {TIMEOUT} s"], 1
        return name, code, lines

    workers = min(len(runs), os.cpu_count() or 2)
    with process_groups.Pool(max_workers=workers) as pool:
        results = list(pool.map(prove, runs))
    for name, code, lines in results:
        summary = [line for line in lines if "DONE (" in line or "summary:" in line]
        verdict = "PASS" if code == 0 and any("DONE (PASS" in line for line in lines) else "FAIL"
        if verdict == "PASS":
            passed += 1
        else:
            failed += 1
        print(f"{verdict:5} {name}")
        for line in summary[-4:]:
            print(f"      {line.strip()}")
        if verdict == "FAIL":
            print("      " + "\n      ".join(lines[-12:]))
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
