#!/usr/bin/env python3
# ============================================================================
# mcc_model_dealloc.py : self-test of writes that meet a deallocate
# ============================================================================
"""Self-test of the model's rule for host writes that meet a deallocate.

A write accepted before the deallocate leaves its line written or zero, and a
partial one leaves it zero or holds its strobed bytes merged into the earlier
data or into zero (Interface specification, section 6.3). The DEALLOC record
is noted before the CTRL write is issued, so an AW in that cycle or before the
CTRL write's response still comes before the deallocate (section 3.3).
"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from mcc_model_records import LINE_DATA, header, run  # noqa: E402

WRITTEN = bytes(range(101, 165))
# strobes of bytes 0 to 7 and 32 to 35
STROBE = 0x0000000F000000FF


def merged(base):
    data = bytearray(base)
    for index in range(64):
        if (STROBE >> index) & 1:
            data[index] = WRITTEN[index]
    return bytes(data)


def case(aw, done, returned, strobe=STROBE):
    """A write of line 0 accepted at cycle aw around a deallocate of segment 0.

    Line 0 holds LINE_DATA from an earlier full write. The DEALLOC record is
    at 350 and the CTRL write's response at 354. A later read of line 0
    returns the given bytes.
    """
    records = [
        "AW 3 200 03 0000000000 0 6 1",
        f"W 3 0 201 {(1 << 64) - 1:016x} {LINE_DATA[::-1].hex()}",
        "B 3 210 0",
        "DEALLOCRANGE 340 0 1",
        "DEALLOC 350",
        "LW 354 004 00000009 0",
        "DEALLOCDONE 420",
        f"AW 5 {aw} 05 0000000000 0 6 1",
        f"W 5 0 {aw + 1} {strobe:016x} {WRITTEN[::-1].hex()}",
        f"B 5 {done} 0",
        "AR 6 500 06 0000000000 0 6 1",
        f"R 6 0 560 0 {returned[::-1].hex()}",
    ]
    # records in cycle order, the testbench's order within a cycle kept
    return header()[:-1] + sorted(records, key=cycle_of)


def cycle_of(text):
    fields = text.split()
    if fields[0] in ("AW", "AR", "B"):
        return int(fields[2])
    if fields[0] in ("W", "R"):
        return int(fields[3])
    return int(fields[1])


def main():
    full = (1 << 64) - 1
    cases = [
        # partial write accepted in the cycle of the DEALLOC record
        ("partial write in the command's cycle, merged into zero",
         case(350, 400, merged(bytes(64))), 0),
        ("partial write in the command's cycle, merged into the earlier data",
         case(350, 400, merged(LINE_DATA)), 0),
        ("partial write in the command's cycle, zero", case(350, 400, bytes(64)), 0),
        ("partial write in the command's cycle, earlier data",
         case(350, 400, LINE_DATA), 1),
        ("partial write in the command's cycle, zero merged outside its strobes",
         case(350, 400, merged(bytes(range(1, 65))[::-1])), 1),
        ("partial write in the command's cycle, whole beat",
         case(350, 400, WRITTEN), 1),
        # partial write accepted before the command and done after it
        ("partial write before the command, merged into zero",
         case(300, 400, merged(bytes(64))), 0),
        ("partial write before the command, whole beat", case(300, 400, WRITTEN), 1),
        # full write accepted before the CTRL write's response
        ("full write before the CTRL response, zero", case(352, 400, bytes(64), full), 0),
        ("full write before the CTRL response, written", case(352, 400, WRITTEN, full), 0),
        ("full write before the CTRL response, earlier data",
         case(352, 400, LINE_DATA, full), 1),
        # a write that completed before the command was issued is cleared
        ("write done before the command, zero", case(300, 320, bytes(64), full), 0),
        ("write done before the command, earlier data", case(300, 320, LINE_DATA, full), 1),
        ("write done before the command, written", case(300, 320, WRITTEN, full), 1),
        # a write accepted after the deallocate ended is seen
        ("write after the deallocate, written", case(430, 440, WRITTEN, full), 0),
        ("write after the deallocate, zero", case(430, 440, bytes(64), full), 1),
    ]
    failures = 0
    for name, lines, expected in cases:
        errors = run(lines)
        if len(errors) != expected:
            failures += 1
            print(f"{name}: {len(errors)} mismatches, expected {expected}")
            for text in errors:
                print(f"  {text}")
    print("TEST PASSED" if failures == 0 else f"TEST FAILED ({failures} cases)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
