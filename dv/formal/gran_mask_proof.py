#!/usr/bin/env python3
# =============================================================================
# gran_mask_proof.py : proves mutant m49's granule mask function unchanged
# =============================================================================
"""Proves the granule mask function of a mutant row equal to the original.

The function that holds the row's old text is cut from the file that the row
of dv/mutants/mutants.tsv names, once as it stands (gold) and once with the
row's new text (gate), and both go into fv_gran_mask.sv.  SymbiYosys then
proves the two results equal on every input.  The function has no state, so
the proof covers every value of the granule and the size.  A planted control,
a select moved down by one bit, must fail the same proof, so a job that
cannot fail is reported as a failure.  Each proof runs in a session of its
own, which its time-out (TIMEOUT seconds) ends whole; a proof without an
answer by then is a failure.

Usage: gran_mask_proof.py [--mutant m49] [--root DIR]   (root: folder whose
rtl/ holds the original source, the repository by default)"""

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
import process_groups  # noqa: E402

TIMEOUT = 600
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WRAPPER = ROOT / "dv" / "formal" / "fv_gran_mask.sv"
BUILD = ROOT / "build" / "formal"
FUNCTION = "gran_mask"
PACKAGES = ("rtl/mcc_pkg.sv", "rtl/mcc_tp_pkg.sv")
CONTROL_OLD = "wide[GRANULES-1:0]"
CONTROL_NEW = "wide[GRANULES:1]"


def mutant_row(name):
    for line in TABLE.read_text().splitlines():
        fields = line.split("\t")
        if fields and fields[0] == name and len(fields) >= 5:
            return {"file": fields[1], "old": fields[3], "new": fields[4]}
    sys.exit(f"no row {name} in the mutant table")


def cut_function(text, old):
    """The function text around the line old, renamed later by the caller."""
    pattern = re.compile(r"(?ms)^\s*function\b.*?^\s*endfunction\b[^\n]*\n")
    for match in pattern.finditer(text):
        body = match.group(0)
        if re.search(r"\b" + FUNCTION + r"\s*\(", body) and any(
                line.strip() == old for line in body.splitlines()):
            return body
    sys.exit(f"no function {FUNCTION} holding the line '{old}'")


def rename(body, suffix):
    return re.sub(r"\b" + FUNCTION + r"\b", FUNCTION + suffix, body)


def mutate(body, old, new):
    lines = body.splitlines(keepends=True)
    places = [index for index, line in enumerate(lines) if line.strip() == old]
    if len(places) != 1:
        sys.exit(f"the line '{old}' is not found once in {FUNCTION}")
    index = places[0]
    indent = re.match(r"\s*", lines[index]).group(0)
    lines[index] = indent + new + "\n"
    return "".join(lines)


def prove(work, root, gold, gate):
    """True when sby proves the assertion, False when it finds a difference."""
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    (work / "gran_mask_gold.svh").write_text(rename(gold, "_gold"))
    (work / "gran_mask_gate.svh").write_text(rename(gate, "_gate"))
    sources = [root / package for package in PACKAGES] + [WRAPPER]
    names = " ".join(source.name for source in sources)
    files = "\n".join(str(source) for source in sources)
    job = work / "gran_mask.sby"
    job.write_text(
        "[options]\nmode prove\ndepth 1\n\n[engines]\nsmtbmc yices\n\n[script]\n"
        f"read_slang -DSYNTHESIS {names} --top fv_gran_mask\n"
        "prep -top fv_gran_mask\n\n"
        f"[files]\n{files}\n{work / 'gran_mask_gold.svh'}\n{work / 'gran_mask_gate.svh'}\n")
    try:
        done = process_groups.run(["sby", "-f", "-d", str(work / "sby"), str(job)], TIMEOUT,
                                  cwd=work)
    except subprocess.TimeoutExpired as expired:
        (work / "log.txt").write_text(str(expired.stdout or "") + str(expired.stderr or ""))
        sys.exit(f"no answer from the proof in {work.name} after {TIMEOUT} s")
    output = done.stdout + done.stderr
    (work / "log.txt").write_text(output)
    if done.returncode == 0 and "DONE (PASS" in output:
        return True
    if "DONE (FAIL" in output:
        return False
    sys.exit(f"no answer from the proof in {work.name}: "
             + (output.strip().splitlines() or ["empty output"])[-1])


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--mutant", default="m49")
    parser.add_argument("--root", default=str(ROOT))
    options = parser.parse_args()
    process_groups.install()
    root = Path(options.root).resolve()
    row = mutant_row(options.mutant)
    gold = cut_function((root / row["file"]).read_text(), row["old"])
    gate = mutate(gold, row["old"], row["new"])
    control = gold.replace(CONTROL_OLD, CONTROL_NEW)
    if control == gold:
        sys.exit(f"the control's select {CONTROL_OLD} is not in {FUNCTION}")

    work = BUILD / f"{options.mutant}_{FUNCTION}"
    equal = prove(work / "mutant", root, gold, gate)
    caught = not prove(work / "control", root, gold, control)
    print(f"{'PASS' if equal else 'FAIL'}  {options.mutant}: {FUNCTION} of {row['file']} "
          f"{'equal to' if equal else 'differs from'} the original on all inputs")
    print(f"{'PASS' if caught else 'FAIL'}  control: {CONTROL_NEW} "
          f"{'found different' if caught else 'not found different'}")
    return 0 if equal and caught else 1


if __name__ == "__main__":
    sys.exit(main())
