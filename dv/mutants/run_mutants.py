#!/usr/bin/env python3
# ============================================================================
# run_mutants.py : runs each mutant of the table against its test
# ============================================================================
"""Applies each mutant of dv/mutants/mutants.tsv to a copy of rtl/ and runs its test.

rtl/ is copied once into build/mutants/base at the start, so that every run
sees the same source.  A test is any simulator row of dv/suites, unit or top
level, and runs with that row's arguments.  Each test first runs on the copy
without a fault and must pass there.  A mutant is killed when its test
reports a failure: a check, the testbench's watchdog, an assertion or an
error report.  A mutant that does not elaborate, a wall-clock time-out and a
run without a verdict are no kill.  Every elaboration, run and proof runs in
a session of its own, which its time-out (--timeout) ends whole.  A row that
does not elaborate or whose line is gone is reported, and is then taken out
of the table by hand, leaving a comment line with its id and the reason.  A
row whose test is "eqy" is instead proved equivalent to the original module,
and a row whose test names a script dv/formal/NAME.py is proved by that
script, which takes the row's id and the original copy of rtl/.  A survivor
counts as waived only with a note "waived: REASON", and at most two rows may
carry one.

The results of a full run go to dv/mutants/results.txt, those of a run with
--only to build/mutants/results.txt.  The exit status is zero only when every
mutant is killed, proved equivalent or waived.

Usage: run_mutants.py [--only ID_REGEX] [--jobs 8] [--timeout 300] [--seed 1]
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
sys.path.insert(0, str(ROOT / "dv"))
import process_groups  # noqa: E402
from run_tests import command_for  # noqa: E402
BUILD = ROOT / "build" / "mutants"
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
RESULTS = ROOT / "dv" / "mutants" / "results.txt"
RTL_LIST = "rtl/mcc_rtl.f"
TOP = "mcc_top"
FIELDS = ("id", "file", "line", "old", "new", "class", "operator", "test", "note")
MAX_WAIVED = 2
PASS_MARK = "TEST PASSED"
FAIL_MARK = "TEST FAILED"

# Outcomes that count as done
GOOD = ("killed", "equivalent", "waived")


# ============================================================================
# Table and suites
# ============================================================================

def load_table():
    rows = []
    for number, line in enumerate(TABLE.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != len(FIELDS):
            sys.exit(f"mutants.tsv:{number}: expected {len(FIELDS)} tab-separated fields")
        row = dict(zip(FIELDS, fields))
        row["line"] = int(row["line"])
        rows.append(row)
    return rows


def sim_arguments(name):
    for suite in sorted((ROOT / "dv" / "suites").glob("*.tsv")):
        for line in suite.read_text().splitlines():
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            fields = [field.strip() for field in line.split("\t")]
            if len(fields) == 3 and fields[0] == name and fields[1] == "sim":
                return fields[2]
    return None


# ============================================================================
# Copies of the RTL and the file lists
# ============================================================================

def relative(path):
    return str(path.relative_to(ROOT))


def rewrite_list(source, work, done):
    """Copy of the file list source with rtl/ pointed at work/rtl; returns its path."""
    target = work / "lists" / source
    if source in done:
        return target
    done.add(source)
    lines = []
    for line in (ROOT / source).read_text().splitlines():
        words = line.split()
        if len(words) == 2 and words[0] in ("-f", "-F"):
            line = f"{words[0]} {relative(rewrite_list(words[1], work, done))}"
        else:
            line = re.sub(r"(^|\s|\+incdir\+)rtl/", lambda m: m.group(1) + relative(work) + "/rtl/",
                          line)
        lines.append(line)
    target.parent.mkdir(parents=True, exist_ok=True)
    target.write_text("\n".join(lines) + "\n")
    return target


def test_command(arguments, work, seed):
    # the suite runner's own reading of the row, so seed=N and start=random hold here too
    words = command_for("sim", arguments, seed, work)
    done = set()
    for index, word in enumerate(words):
        if index and words[index - 1] in ("-f", "-F"):
            words[index] = relative(rewrite_list(word, work, done))
        elif word.startswith("+outdir="):
            words[index] = f"+outdir={relative(work / 'run')}"
    return words


def elaborates(work, timeout):
    """(outcome, detail): ("", "") when the copy in work/rtl elaborates, else
    a build error with the first error, or a time-out."""
    listing = rewrite_list(RTL_LIST, work, set())
    try:
        done = process_groups.run(["slang", "-q", "--top", TOP, "-f", relative(listing)],
                                  timeout, cwd=ROOT)
    except subprocess.TimeoutExpired:
        return "time-out", f"slang had no answer after {timeout} s"
    if done.returncode == 0:
        return "", ""
    errors = [line for line in (done.stdout + done.stderr).splitlines() if "error" in line]
    return "build error", (errors or ["slang exit " + str(done.returncode)])[0].strip()


def apply(row, base, work):
    """Copy base/rtl to work/rtl with the mutant applied. Returns (line used, problem)."""
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(base / "rtl", work / "rtl")
    target = work / row["file"]
    if not target.exists():
        return None, "line gone: file missing"
    lines = target.read_text().splitlines(keepends=True)
    number = row["line"]
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # the designers' edits may have moved the line; a unique copy of it still counts
        places = [index for index, text in enumerate(lines, 1) if text.strip() == row["old"]]
        if len(places) != 1:
            return None, "line gone" if not places else f"line gone: {len(places)} copies"
        number = places[0]
    indent = re.match(r"\s*", lines[number - 1]).group(0)
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return number, ""


# ============================================================================
# Runs
# ============================================================================

def first_report(lines, work):
    """Where the first failure was reported, with the testbench's own words.

    Only the location of a report from the design is kept, so that the
    results hold no text of the simulator.  The top-level testbench and the
    reference model are quoted from their own error lines.
    """
    copy = relative(work) + "/"
    for line in lines:
        if FAIL_MARK in line or not re.search(r"error|fail", line, re.IGNORECASE):
            continue
        match = re.search(r"([\w./-]+\.sv):(\d+):\s*(.*)", line)
        if not match:
            continue
        path, number, text = match.groups()
        path = path.replace(copy, "")
        if path.startswith("dv/"):
            return f"; first report at {path}:{number}: {text.strip()[:120]}"
        return f"; first report by the design at {path}:{number}"

    # top-level testbench and reference model print their errors without a location
    for line in lines:
        match = re.match(r"(ERROR\s+\[\d+\]|MODEL ERROR)\s*(.*)", line.strip())
        if match:
            return f"; first report: {match.group(2)[:120]}"
    return ""


# Lines kept of a run's output at its start and at its end: a mutant can make
# a test print an error every cycle (over 500 MB for one run)
LOG_HEAD = 5000
LOG_TAIL = 500


def write_log(path, command, output):
    lines = output.splitlines()
    if len(lines) > LOG_HEAD + LOG_TAIL:
        lines = (lines[:LOG_HEAD]
                 + [f"[{len(lines) - LOG_HEAD - LOG_TAIL} lines left out of this log]"]
                 + lines[-LOG_TAIL:])
    path.write_text(" ".join(shlex.quote(word) for word in command) + "\n"
                    + "\n".join(lines) + "\n")


def run_test(arguments, work, seed, timeout):
    """(verdict, detail) of one simulation of the test on work/rtl."""
    command = test_command(arguments, work, seed)
    env = dict(os.environ, MCC_TEST_DIR=str(work / "run"))
    (work / "run").mkdir(parents=True, exist_ok=True)
    try:
        done = process_groups.run(command, timeout, cwd=ROOT, env=env)
    except subprocess.TimeoutExpired as expired:
        output = str(expired.stdout or "") + str(expired.stderr or "")
        write_log(work / "log.txt", command, output)
        return "time-out", f"no end after {timeout} s"
    output = done.stdout + done.stderr
    write_log(work / "log.txt", command, output)
    lines = output.splitlines()
    failed = [line.strip() for line in lines if FAIL_MARK in line]
    passed = any(line.strip().endswith(PASS_MARK) for line in lines)
    first = first_report(lines, work)
    if failed:
        return "fail", failed[0] + first
    if passed and done.returncode != 0:
        return "fail", f"exit {done.returncode} after the pass line{first}"
    if passed:
        return "pass", ""
    return "no verdict", f"exit {done.returncode} without a pass or fail line"


def run_baseline(test, seed, timeout):
    arguments = sim_arguments(test)
    if arguments is None:
        return test, "no test", f"{test} is not a simulation test of dv/suites"
    work = BUILD / "base" / "tests" / test
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    (work / "rtl").symlink_to(BUILD / "base" / "rtl", target_is_directory=True)
    verdict, detail = run_test(arguments, work, seed, timeout)
    return test, verdict, detail


def module_files(base, module):
    """Sources that module needs, in the order of the RTL list: packages and its sub-modules."""
    sources = [line.strip() for line in (ROOT / RTL_LIST).read_text().splitlines()
               if line.strip().endswith(".sv")]
    defined = {}
    for source in sources:
        for name in re.findall(r"(?m)^\s*module\s+(\w+)", (base / source).read_text()):
            defined[name] = source
    needed = set()
    todo = [module]
    while todo:
        name = todo.pop()
        source = defined.get(name)
        if source is None or source in needed:
            continue
        needed.add(source)
        text = (base / source).read_text()
        todo += [child for child in re.findall(r"(?m)^\s*(\w+)\s*(?:#\s*\(|\w+\s*\()", text)
                 if child in defined]
    return [source for source in sources if source in needed or source.endswith("_pkg.sv")]


def eqy_proof(row, base, work, timeout):
    """Proves the mutated module equal to the original one with eqy."""
    text = (work / row["file"]).read_text()
    offset = sum(len(line) + 1 for line in text.splitlines()[:row["used_line"] - 1])
    names = [match.group(1) for match in re.finditer(r"(?m)^\s*module\s+(\w+)", text)
             if match.start() <= offset]
    if not names:
        return "no verdict", "no module around the line"
    module = names[-1]
    sources = module_files(base, module)
    config = work / "proof.eqy"
    sections = []
    for side, folder in (("gold", base), ("gate", work)):
        files = " ".join(str(folder / source) for source in sources)
        sections.append(f"[{side}]\nread_slang -D SYNTHESIS --top {module} {files}\n"
                        f"prep -top {module}\n")
    config.write_text("\n".join(sections) + "\n[strategy sat]\nuse sat\ndepth 10\n")
    try:
        done = process_groups.run(["eqy", "-f", "-j", "8", "-d", str(work / "eqy"), str(config)],
                                  timeout, cwd=work)
    except subprocess.TimeoutExpired as expired:
        (work / "log.txt").write_text(str(expired.stdout or "") + str(expired.stderr or ""))
        return "time-out", f"eqy had no answer after {timeout} s"
    output = done.stdout + done.stderr
    (work / "log.txt").write_text(output)
    if done.returncode == 0 and "DONE (PASS" in output:
        return "equivalent", f"eqy proves {module} unchanged"
    last = [line for line in output.splitlines() if line.strip()]
    return "not proved", (last[-1].strip() if last else f"eqy exit {done.returncode}")


def script_proof(row, base, work, timeout):
    """Proves the row with its own script of dv/formal, which exits 0 when proved."""
    script = ROOT / "dv" / "formal" / f"{row['test']}.py"
    try:
        done = process_groups.run([sys.executable, str(script), "--mutant", row["id"],
                                   "--root", str(base)], timeout, cwd=ROOT)
    except subprocess.TimeoutExpired as expired:
        (work / "log.txt").write_text(str(expired.stdout or "") + str(expired.stderr or ""))
        return "time-out", f"{script.name} had no answer after {timeout} s"
    output = done.stdout + done.stderr
    (work / "log.txt").write_text(output)
    if done.returncode == 0:
        return "equivalent", f"{script.name} proves it unchanged"
    last = [line for line in output.splitlines() if line.strip()]
    return "not proved", (last[-1].strip() if last else f"{script.name} exit {done.returncode}")


def is_script_proof(row):
    return (ROOT / "dv" / "formal" / f"{row['test']}.py").is_file()


def run_mutant(row, baseline, seed, timeout):
    work = BUILD / row["id"]
    used, problem = apply(row, BUILD / "base", work)
    if problem:
        return row, problem, ""
    row["used_line"] = used
    moved = f"found at line {used}; " if used != row["line"] else ""
    outcome, detail = elaborates(work, timeout)
    if outcome:
        return row, outcome, moved + detail
    if row["test"] == "eqy":
        verdict, detail = eqy_proof(row, BUILD / "base", work, timeout)
        return row, verdict, moved + detail
    if is_script_proof(row):
        verdict, detail = script_proof(row, BUILD / "base", work, timeout)
        return row, verdict, moved + detail
    base_verdict, base_detail = baseline.get(row["test"], ("no test", ""))
    if base_verdict != "pass":
        return row, "not run", moved + f"{row['test']} fails without the fault: {base_detail}"
    verdict, detail = run_test(sim_arguments(row["test"]), work, seed, timeout)
    if verdict == "fail":
        return row, "killed", moved + detail
    if verdict == "pass":
        if row["note"].startswith("waived:"):
            return row, "waived", moved + row["note"]
        return row, "survived", moved + f"{row['test']} passes"
    return row, verdict, moved + detail


# ============================================================================
# Report
# ============================================================================

def write_results(path, rows, outcomes, baseline, seed):
    lines = [
        "# Generated by dv/mutants/run_mutants.py from dv/mutants/mutants.tsv; do not edit",
        f"# Tests run with seed {seed} on one copy of rtl/ taken at the start of the run",
        "",
        "Tests without a fault",
        "",
    ]
    for test in sorted(baseline):
        verdict, detail = baseline[test]
        lines.append(f"  {test:28} {verdict:10} {detail}")
    lines += ["", "Mutants", ""]
    for row in rows:
        if row["id"] not in outcomes:
            continue
        outcome, detail = outcomes[row["id"]]
        lines.append(f"  {row['id']:5} {row['file'] + ':' + str(row['line']):32} {row['class']:8} "
                     f"{row['test']:16} {outcome:11} {detail}")
    counts = {}
    for outcome, _ in outcomes.values():
        counts[outcome] = counts.get(outcome, 0) + 1
    lines += ["", "Totals", ""]
    for outcome in sorted(counts):
        lines.append(f"  {outcome:12} {counts[outcome]}")
    path.write_text("\n".join(lines) + "\n")
    return counts


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--only", default=None, help="regular expression on mutant ids")
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--timeout", type=int, default=300, help="wall-clock seconds per run")
    parser.add_argument("--seed", type=int, default=1)
    options = parser.parse_args()
    # every run compiles a design of its own, so the simulator's cache would
    # only fill the disk
    if os.environ.get("SIM_RUN_ONCE"):
        os.environ["SIM_RUN"] = os.environ["SIM_RUN_ONCE"]
    process_groups.install()

    if not TABLE.exists():
        print("no mutant table")
        return 1
    rows = load_table()
    waived = [row["id"] for row in rows if row["note"].startswith("waived:")]
    if len(waived) > MAX_WAIVED:
        print(f"{len(waived)} waivers ({', '.join(waived)}); at most {MAX_WAIVED} are allowed")
        return 1
    if options.only:
        rows = [row for row in rows if re.search(options.only, row["id"])]
    if not rows:
        print("no mutant selected")
        return 1
    for tool in ("slang", "eqy"):
        if not shutil.which(tool):
            print(f"{tool} is missing, so the mutants cannot be run")
            return 1

    # one copy of the source for every run
    base = BUILD / "base"
    if base.exists():
        shutil.rmtree(base)
    base.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", base / "rtl")

    tests = sorted({row["test"] for row in rows
                    if row["test"] != "eqy" and not is_script_proof(row)})
    baseline = {}
    with process_groups.Pool(max_workers=options.jobs) as pool:
        for test, verdict, detail in pool.map(
                lambda name: run_baseline(name, options.seed, options.timeout), tests):
            baseline[test] = (verdict, detail)
            print(f"base  {test:28} {verdict:10} {detail}")
            sys.stdout.flush()

    outcomes = {}
    with process_groups.Pool(max_workers=options.jobs) as pool:
        futures = [pool.submit(run_mutant, row, baseline, options.seed, options.timeout)
                   for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, outcome, detail = future.result()
            outcomes[row["id"]] = (outcome, detail)
            print(f"{row['id']:5} {outcome:11} {detail}")
            sys.stdout.flush()

    # a partial run leaves the committed results alone
    path = BUILD / "results.txt" if options.only else RESULTS
    counts = write_results(path, rows, outcomes, baseline, options.seed)
    summary = ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items()))
    print(f"{summary}; results in {relative(path)}")
    return 0 if all(outcome in GOOD for outcome, _ in outcomes.values()) else 1


if __name__ == "__main__":
    sys.exit(main())
