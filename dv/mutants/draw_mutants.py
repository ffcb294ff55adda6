#!/usr/bin/env python3
# ============================================================================
# draw_mutants.py : draws one-line RTL faults for mutation testing
# ============================================================================
"""Draws mutants on lines of the units' RTL and writes the mutant table.

The lines are drawn once, with a fixed seed, half of them in control logic.
Each line gets the first operator of a seeded shuffle of the fixed list that
applies to it.  Later draws only add rows (--add keeps the existing table).

Usage: draw_mutants.py [--count 30] [--seed 1] [--out dv/mutants/mutants.tsv] [--add]
"""

import argparse
import random
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent

# Packages, RAM models and the top level's wiring hold no unit logic
SKIP = re.compile(r"mcc_(pkg|reg_pkg|gf_pkg|ram_1rw|ram_1r1w|top)\.sv$")

# Test expected to catch a fault in each unit's files
UNIT_TESTS = [
    ("host_port", "verif_bursts"),
    ("regfile", "verif_bringup_init"),
    ("tracker_pool", "verif_ordering"),
    ("hazard", "verif_ordering"),
    ("desc_cache", "verif_random"),
    ("dc_", "verif_random"),
    ("desc_prefetch", "verif_perf_streams"),
    ("compressor", "verif_bringup_encodings"),
    ("decompressor", "verif_bringup_encodings"),
    ("burst_writer", "verif_bringup_partial"),
    ("bw_", "verif_bringup_partial"),
    ("chipkill", "verif_fault_single"),
    ("ck_", "verif_fault_single"),
    ("space_mgr", "verif_review_stack_empty"),
    ("sm_", "verif_review_stack_empty"),
    ("addr_map", "verif_random"),
    ("rowhammer", "verif_corner_rh_writeback"),
    ("rh_", "verif_corner_rh_writeback"),
    ("mem_arbiter", "verif_backpressure"),
    ("ma_", "verif_backpressure"),
    ("scrubber", "verif_review_desc_scrub"),
    ("fifo", "verif_backpressure"),
]

OPERATORS = ["invert_condition", "swap_and_or", "off_by_one", "eq_to_ne", "drop_term", "stuck"]

CONTROL = re.compile(r"\b(if|case|unique|priority)\b|(valid|ready|state|busy|grant|_req\b|"
                     r"_ack\b|count|full|empty|pend|hold|lock|park|wait)", re.IGNORECASE)


def test_for(path):
    name = path.name
    for key, test in UNIT_TESTS:
        if key in name:
            return test
    return "verif_random"


def code_lines(path):
    """Lines that carry logic: outside comments, declarations and assertions."""
    lines = path.read_text().splitlines()
    keep = []
    in_block_comment = False
    in_checks = False
    for number, text in enumerate(lines, 1):
        stripped = text.strip()
        if in_block_comment:
            if "*/" in stripped:
                in_block_comment = False
            continue
        if stripped.startswith("/*"):
            in_block_comment = "*/" not in stripped
            continue
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_checks = True
        if in_checks:
            if stripped.startswith("`endif"):
                in_checks = False
            continue
        if not stripped or stripped.startswith("//") or stripped.startswith("`"):
            continue
        code = stripped.split("//")[0].strip()
        if re.match(r"(input|output|inout|logic|wire|reg|localparam|parameter|typedef|import|"
                    r"module|endmodule|function|endfunction|task|endtask|begin|end|else$|"
                    r"endcase|default:\s*;|genvar|assert|assume|cover|\)|\(|;)", code):
            continue
        if not re.search(r"(<=|=|\?|==|!=|&&|\|\||<|>|\bif\b)", code):
            continue
        keep.append((number, text))
    return keep


def mutate(text, operator, rng):
    """Return the mutated line, or None when the operator does not apply."""
    code, sep, comment = text.partition("//")
    if operator == "invert_condition":
        match = re.search(r"\bif\s*\((.*)\)", code)
        if match:
            return code[:match.start(1)] + "!(" + match.group(1) + ")" + code[match.end(1):] + sep + comment
        match = re.search(r"=\s*([^;?]+)\?", code)
        if match and "<=" not in match.group(1):
            return code[:match.start(1)] + "!(" + match.group(1).strip() + ") " + code[match.end(1):] + sep + comment
        return None
    if operator == "swap_and_or":
        if "&&" in code:
            return code.replace("&&", "||", 1) + sep + comment
        if "||" in code:
            return code.replace("||", "&&", 1) + sep + comment
        return None
    if operator == "off_by_one":
        match = re.search(r"(\d+)'d(\d+)", code)
        if match:
            value = int(match.group(2))
            new = value + 1 if value == 0 or rng.random() < 0.5 else value - 1
            return code[:match.start()] + f"{match.group(1)}'d{new}" + code[match.end():] + sep + comment
        for old, new in ((" < ", " <= "), (" > ", " >= "), (" <= ", " < "), (" >= ", " > ")):
            if old in code and "<=" not in code.split(old)[0][-2:]:
                if old == " <= " and re.match(r"\s*\w[\w\[\]\.:]*\s*<=", code):
                    continue
                return code.replace(old, new, 1) + sep + comment
        match = re.search(r"(?<![\w'])(\d+)(?![\w'])", code)
        if match:
            return code[:match.start()] + str(int(match.group(1)) + 1) + code[match.end():] + sep + comment
        return None
    if operator == "eq_to_ne":
        if "==" in code:
            return code.replace("==", "!=", 1) + sep + comment
        if "!=" in code:
            return code.replace("!=", "==", 1) + sep + comment
        return None
    if operator == "drop_term":
        match = re.search(r"\s*(&&|\|\|)\s*", code)
        if match:
            # the dropped term runs to the next && or || at its own depth
            depth = 0
            end = match.end()
            while end < len(code):
                char = code[end]
                if char in "([{":
                    depth += 1
                elif char in ")]}":
                    if depth == 0:
                        break
                    depth -= 1
                elif depth == 0 and (code.startswith("&&", end) or code.startswith("||", end)
                                     or char in ";?"):
                    break
                end += 1
            term = code[match.end():end].strip()
            if term:
                tail = code[end:]
                return code[:match.start()] + (" " if tail[:1] not in ")];" else "") + tail.lstrip() + sep + comment
        match = re.search(r"\s*([|&^+])\s*([\w\.]+)(?=\s*;)", code)
        if match and code[:match.start()].count("[") == code[:match.start()].count("]"):
            return code[:match.start()] + code[match.end():] + sep + comment
        return None
    if operator == "stuck":
        match = re.match(r"(\s*(assign\s+)?[\w\.\[\]:]+\s*(<=|=)\s*)([^;]+);", code)
        if match and match.group(4).strip() not in ("1'b0", "1'b1", "'0", "'1"):
            value = "'0" if rng.random() < 0.5 else "'1"
            return match.group(1) + value + ";" + code[match.end():] + sep + comment
        return None
    raise ValueError(operator)


def draw(count, seed, existing):
    rng = random.Random(seed)
    files = sorted(path for path in (ROOT / "rtl").glob("*.sv") if not SKIP.search(path.name))
    if not files:
        sys.exit("no unit RTL files in rtl/")
    control, datapath = [], []
    for path in files:
        for number, text in code_lines(path):
            (control if CONTROL.search(text) else datapath).append((path, number, text))
    taken = {(row[1], int(row[2])) for row in existing}
    # the shuffles are seeded once, like shuf --random-source, so a redraw gives the same lines
    rng.shuffle(control)
    rng.shuffle(datapath)
    rows = []
    for pool, share in ((control, count // 2), (datapath, count - count // 2)):
        picked = 0
        for path, number, text in pool:
            if picked == share:
                break
            relative = str(path.relative_to(ROOT))
            if (relative, number) in taken:
                continue
            operators = OPERATORS[:]
            rng.shuffle(operators)
            for operator in operators:
                new = mutate(text, operator, rng)
                if new is not None and new.strip() != text.strip():
                    rows.append((relative, number, text.strip(), new.strip(), operator,
                                 test_for(path)))
                    taken.add((relative, number))
                    picked += 1
                    break
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=str(ROOT / "dv" / "mutants" / "mutants.tsv"))
    parser.add_argument("--add", action="store_true", help="keep the table and add rows")
    options = parser.parse_args()

    out = Path(options.out)
    existing = []
    if out.exists():
        if not options.add:
            sys.exit(f"{out} exists; rows only leave it by hand, use --add to draw more")
        existing = [line.split("\t") for line in out.read_text().splitlines()
                    if line and not line.startswith("#")]
    rows = draw(options.count, options.seed + len(existing), existing)
    first = 1 + max((int(row[0][1:]) for row in existing), default=0)
    with out.open("a") as table:
        if not existing:
            table.write("# Mutants drawn by draw_mutants.py: id, file, line, old text, new text, "
                        "operator, catching test\n")
        for index, (path, number, old, new, operator, test) in enumerate(rows, first):
            table.write(f"m{index:02d}\t{path}\t{number}\t{old}\t{new}\t{operator}\t{test}\n")
    print(f"{len(rows)} mutants written to {out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
