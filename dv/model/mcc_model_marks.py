#!/usr/bin/env python3
# ============================================================================
# mcc_model_marks.py : self-test of the model's mark and placement checks
# ============================================================================

import sys
import tempfile
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import mcc_ecc  # noqa: E402
import mcc_line  # noqa: E402
import mcc_model  # noqa: E402
from mcc_model_records import BURST, CHUNK, DESC_BASE, hex_line, run  # noqa: E402

# Segment 0, burst 0 of its chunk: M (code 2, granules 0 and 1), N (code 3,
# 2 to 4), L (code 2, 5 and 6) and K (code 1, 7)
LINES = {
    "M": [0x1000 + index for index in range(8)],
    "N": [0x2000 + 200 * index for index in range(8)],
    "L": [0x3000 - index for index in range(8)],
    "K": [0x4444] * 8,
}
PLACES = {"M": (0, 0, 2), "N": (1, 2, 3), "L": (2, 5, 2), "K": (3, 7, 1)}
N_GRANULES = 0b0001_1100


def line_bytes(words):
    return b"".join(word.to_bytes(8, "little") for word in words)


def burst_value(lines):
    burst = bytes(64)
    for name, (_, granule, code) in PLACES.items():
        found, packed = mcc_line.encode_line(line_bytes(lines[name]))
        assert found == code, (name, found)
        burst = mcc_line.place(burst, granule, packed)
    return int.from_bytes(burst, "little")


def descriptor(poison=0):
    value = CHUNK << 352
    for index, granule, code in PLACES.values():
        value |= code << (3 * index)
        value |= granule << (96 + 8 * index)
    value |= 8 << 464
    value |= poison << 473
    return value


def dram_write(cycle, burst, value, poison_mask=0):
    return f"DW {cycle} {burst:08x} 0 {hex_line(value)} {mcc_ecc.encode_user(value, poison_mask):032x}"


def host_write(number, cycle, done, index, words, strobe=(1 << 64) - 1, resp=0):
    data = int.from_bytes(line_bytes(words), "little")
    return [f"AW {number} {cycle} {number:02x} {index << 6:010x} 0 6 1",
            f"W {number} 0 {cycle + 1} {strobe:016x} {hex_line(data)}",
            f"B {number} {done} {resp}"]


def host_read(number, cycle, index, resp, words=None, dram_read=True):
    data = int.from_bytes(line_bytes(words), "little") if words else 0
    lines = [f"AR {number} {cycle} {number:02x} {index << 6:010x} 0 6 1"]
    if dram_read:
        lines.append(f"DR {cycle + 40} {BURST:08x} 0 {hex_line(0)} {0:032x}")
    lines.append(f"R {number} 0 {cycle + 45} {resp} {hex_line(data)}")
    return lines


def case(read_n=2, read_m=0, partial_n=2, stored_mark=1, n_after=0, ctrl=1, full_n=None):
    """A write of K whose group writes N poisoned, then reads, a write and a flush of N.

    With RECOMP_EN in ctrl and a RECOMP_THRESHOLD of 0 a recompaction may run
    between the flushes, so the mark is decided by the flush after it. A
    full_n of "after" or "before" gives a full write of N whose AW follows or
    precedes that of the partial write while both are open, after a flush
    that stores the mark. Writes of one line are carried out in AW order
    (Interface 3.3).
    """
    desc_base = DESC_BASE >> 6
    before = burst_value(LINES)
    lines = [
        "TEST marks 128",
        f"CFG 10 64 {DESC_BASE:010x} 0180000000 {CHUNK:07x} {CHUNK + 63:07x}",
        "INIT 20",
        "INITDONE 100",
        f"LW 101 004 {ctrl:08x} 0",
    ]
    if ctrl != 1:
        lines.append("LW 101 03c 00000000 0")
    for number, name in enumerate(PLACES):
        lines += host_write(10 + number, 102 + number, 140, PLACES[name][0], LINES[name])
    lines += [
        dram_write(120, desc_base, descriptor()),
        dram_write(150, BURST, before),
        "FLUSH 155",
        "FLUSHDONE 160",
    ]
    lines += host_write(0, 200, 300, 3, LINES["K"])
    lines.append(dram_write(290, BURST, before, N_GRANULES))
    lines += host_read(1, 400, 1, read_n, None, dram_read=False)
    lines += host_read(2, 410, 0, read_m, LINES["M"] if read_m == 0 else None)
    if full_n:
        # a flush stores the mark, so it is known before the partial write
        lines += ["FLUSH 450",
                  dram_write(460, desc_base, descriptor(1 << 1)),
                  "FLUSHDONE 470"]
    lines += host_write(3, 500, 520, 1, LINES["N"], strobe=0xFF, resp=partial_n)
    if full_n:
        lines += host_write(6, 505 if full_n == "after" else 495, 515, 1,
                            [word + 1 for word in LINES["N"]])
        lines.append(dram_write(512, BURST, burst_value(
            dict(LINES, N=[word + 1 for word in LINES["N"]]))))
    lines += ["FLUSH 580",
              dram_write(590, desc_base, descriptor(stored_mark << 1)),
              "FLUSHDONE 600"]
    healed = [word + 1 for word in LINES["N"]]
    lines += host_write(4, 700, 800, 1, healed)
    lines += host_read(5, 900, 1, n_after, healed if n_after == 0 else None)
    return lines


def moved_case(stored_mark=0, read_n=0, ctrl=1):
    """N is written raw and moves to burst 1 before the group of K writes its old granules poisoned."""
    desc_base = DESC_BASE >> 6
    before = burst_value(LINES)
    raw = [0x0123_4567_89AB_CDEF * (index + 3) & (1 << 64) - 1 for index in range(8)]
    raw_value = int.from_bytes(line_bytes(raw), "little")
    moved = descriptor() & ~((7 << 3) | (0xFF << 104) | (0x1FF << 464))
    moved |= (7 << 3) | (8 << 104) | (16 << 464) | (stored_mark << 474)
    lines = [
        "TEST marks 128",
        f"CFG 10 64 {DESC_BASE:010x} 0180000000 {CHUNK:07x} {CHUNK + 63:07x}",
        "INIT 20",
        "INITDONE 100",
        f"LW 101 004 {ctrl:08x} 0",
    ]
    for number, name in enumerate(PLACES):
        lines += host_write(10 + number, 102 + number, 140, PLACES[name][0], LINES[name])
    lines += [
        dram_write(120, desc_base, descriptor()),
        dram_write(150, BURST, before),
        "FLUSH 155",
        "FLUSHDONE 160",
    ]
    lines += host_write(0, 200, 300, 3, LINES["K"])
    lines += host_write(1, 220, 250, 1, raw)
    lines.append(dram_write(240, BURST + 1, raw_value))
    lines.append(dram_write(290, BURST, before, N_GRANULES))
    lines += [f"AR 2 400 02 {1 << 6:010x} 0 6 1"]
    if read_n == 0:
        lines.append(f"DR 440 {BURST + 1:08x} 0 {hex_line(0)} {0:032x}")
    lines.append(f"R 2 0 445 {read_n} {hex_line(raw_value if read_n == 0 else 0)}")
    lines += ["FLUSH 580",
              dram_write(590, desc_base, moved),
              "FLUSHDONE 600"]
    return lines


def group_case(rewrite_l=True, kind=1):
    """A write group's read of the burst with a device fault and L uncorrectable.

    Device 4 errs in every codeword and granule 5 (line L) also has a second
    device's error. The group writes L again, so its read leaves L out of the
    device check and is corrected on device 4 (Interface 4.9), where a line
    read of the burst is uncorrectable. The next write of the burst shows
    which lines the group wrote. The record logged is CORRECTED (kind 1) or
    UNCORRECTABLE (kind 2).
    """
    desc_base = DESC_BASE >> 6
    before = burst_value(LINES)
    after = burst_value(dict(LINES, L=[0x3100 - index for index in range(8)])) \
        if rewrite_l else before
    flip_data, flip_user = 0, 0
    for codeword in range(8):
        flip_data, flip_user = mcc_ecc.symbol_error(flip_data, flip_user, codeword, 4, 0x11)
    flip_data, flip_user = mcc_ecc.symbol_error(flip_data, flip_user, 5, 7, 0x35)
    data, user = before ^ flip_data, mcc_ecc.encode_user(before) ^ flip_user
    # codeword 0 is the first corrected and the first whose own decode fails the check
    s0, s1 = mcc_ecc.syndromes(mcc_ecc.codeword_symbols(data, user, 0))
    word = "00040001" if kind == 1 else "00000002"
    lines = [
        "TEST marks 128",
        f"CFG 10 64 {DESC_BASE:010x} 0180000000 {CHUNK:07x} {CHUNK + 63:07x}",
        "INIT 20",
        "INITDONE 100",
        "LW 101 004 00000001 0",
    ]
    for number, name in enumerate(PLACES):
        lines += host_write(10 + number, 102 + number, 140, PLACES[name][0], LINES[name])
    lines += [
        dram_write(120, desc_base, descriptor()),
        dram_write(150, BURST, before),
        "FLUSH 155",
        "FLUSHDONE 160",
        f"DR 240 {BURST:08x} 0 {hex_line(flip_data)} {flip_user:032x}",
        dram_write(260, BURST, after),
        "LOGDRAIN 400",
        f"ELOG 401 {word} 0000000000 {BURST << 6:010x} {(s0 << 8) | s1:08x} 0",
    ]
    return lines


def burst_write_case(landed_first=True, stored_mark=1):
    """A write burst of N and L whose group of L writes N poisoned before the B.

    N and L keep their places. N's group writes its new data at 240, and L's
    group then finds N uncorrectable and writes it poisoned at 290, before the
    burst's B at 320: N was complete once its data was in DRAM (Interface
    3.2), so the mark that L's group set stays (Interface 8, a write beside
    an uncorrectable neighbour). Without landed_first N's new data reaches
    DRAM only after the poisoned write, so the write clears the mark.
    """
    desc_base = DESC_BASE >> 6
    new_n = [word + 1 for word in LINES["N"]]
    new_l = [word + 1 for word in LINES["L"]]
    data = {name: int.from_bytes(line_bytes(words), "little")
            for name, words in (("N", new_n), ("L", new_l))}
    lines = [
        "TEST marks 128",
        f"CFG 10 64 {DESC_BASE:010x} 0180000000 {CHUNK:07x} {CHUNK + 63:07x}",
        "INIT 20",
        "INITDONE 100",
        "LW 101 004 00000001 0",
    ]
    for number, name in enumerate(PLACES):
        lines += host_write(10 + number, 102 + number, 140, PLACES[name][0], LINES[name])
    lines += [
        dram_write(120, desc_base, descriptor()),
        dram_write(150, BURST, burst_value(LINES)),
        "FLUSH 155",
        "FLUSHDONE 160",
        f"AW 0 200 00 {PLACES['N'][0] << 6:010x} 1 6 1",
        f"W 0 0 201 {(1 << 64) - 1:016x} {hex_line(data['N'])}",
        f"W 0 1 202 {(1 << 64) - 1:016x} {hex_line(data['L'])}",
    ]
    if landed_first:
        lines += [dram_write(240, BURST, burst_value(dict(LINES, N=new_n))),
                  dram_write(290, BURST, burst_value(dict(LINES, N=new_n, L=new_l)),
                             N_GRANULES)]
    else:
        lines += [dram_write(240, BURST, burst_value(dict(LINES, L=new_l)), N_GRANULES),
                  dram_write(290, BURST, burst_value(dict(LINES, N=new_n, L=new_l)))]
    lines += [
        "B 0 320 0",
        "FLUSH 580",
        dram_write(590, desc_base, descriptor(stored_mark << 1)),
        "FLUSHDONE 600",
    ]
    return lines


def layout_descriptor(places, tail):
    """Descriptor of segment 0 in one chunk from {index: (granule, code)}."""
    value = CHUNK << 352 | tail << 464
    for index, (granule, code) in places.items():
        value |= code << (3 * index) | granule << (96 + 8 * index)
    return value


def late_recompaction_case(gap_flush=False):
    """M is zeroed, and a recompaction of the segment lands after the next flush.

    A write accepted while the candidate queue is full starts a recompaction
    whatever RECOMP_EN says (Interface 4.4), and it may run after the flush
    that follows the write. The flush after it stores N, L and K moved down.
    With gap_flush another flush comes between, so no write of the segment
    lies in the interval before the one with the recompaction.
    """
    desc_base = DESC_BASE >> 6
    zeroed = {index: (granule, code) for name, (index, granule, code) in PLACES.items()
              if name != "M"}
    lines = [
        "TEST marks 128",
        f"CFG 10 64 {DESC_BASE:010x} 0180000000 {CHUNK:07x} {CHUNK + 63:07x}",
        "INIT 20",
        "INITDONE 100",
        "LW 101 004 00000001 0",
    ]
    for number, name in enumerate(PLACES):
        lines += host_write(10 + number, 102 + number, 140, PLACES[name][0], LINES[name])
    lines += [
        dram_write(120, desc_base, descriptor()),
        dram_write(150, BURST, burst_value(LINES)),
        "FLUSH 155",
        "FLUSHDONE 160",
    ]
    lines += host_write(0, 200, 250, 0, [0] * 8)
    lines += ["FLUSH 300",
              dram_write(380, desc_base, layout_descriptor(zeroed, 8)),
              "FLUSHDONE 400"]
    if gap_flush:
        lines += ["FLUSH 420", "FLUSHDONE 450"]
    lines += ["FLUSH 500",
              dram_write(590, desc_base, layout_descriptor({1: (0, 3), 2: (3, 2), 3: (5, 1)}, 6)),
              "FLUSHDONE 600"]
    return lines


def run_placed(lines):
    """The self-test run with the placement check, which decides marks from placements."""
    with tempfile.TemporaryDirectory() as folder:
        (Path(folder) / "txn.log").write_text("\n".join(lines) + "\n")
        model = mcc_model.Model(folder)
        model.parse()
        model.replay_device_counts()
        model.find_bad_events()
        model.find_desc_reads()
        model.check_dram_writes()
        model.check_placements()
        model.build_marks()
        model.check_marks_at_flushes()
        model.build_versions()
        model.check_reads()
        return model.errors


def main():
    placed = [
        ("line moved before the mark", moved_case(), 0),
        # the stored mark also disagrees with the clean codewords of the moved line
        ("line moved before the mark stored marked", moved_case(stored_mark=1), 2),
        ("line moved before the mark read SLVERR", moved_case(read_n=2), 1),
        # RECOMP_EN set, but the writes leave 10 holes against the threshold of 16
        ("moved line stored marked, recompaction enabled", moved_case(stored_mark=1, ctrl=0x21),
         2),
        ("recompaction after the flush behind the write", late_recompaction_case(), 0),
        ("recompaction with no write in the interval before", late_recompaction_case(True), 1),
    ]
    cases = [
        ("marks as specified", case(), 0),
        ("marked line read OKAY", case(read_n=0), 1),
        ("neighbour of a marked line read SLVERR", case(read_m=2), 1),
        # the OKAY answer also clears the mark that the flush then stores
        ("partial write of a marked line answered OKAY", case(partial_n=0), 2),
        # the lost mark also disagrees with the poisoned codewords of the line
        ("flush that loses a mark", case(stored_mark=0), 2),
        ("line read SLVERR after a full write healed it", case(n_after=2), 1),
        # with a recompaction possible the flush after the mark decides it
        ("marks decided at the next flush", case(ctrl=0x21), 0),
        ("marked line read OKAY, mark decided at the next flush", case(read_n=0, ctrl=0x21), 1),
        ("partial write of a marked line answered OKAY, decided at the next flush",
         case(partial_n=0, ctrl=0x21), 1),
        # the place of N is not known with a recompaction possible, so the
        # mark alone decides; the full write with the later AW comes second
        ("partial write of a marked line before a full write, answered SLVERR",
         case(stored_mark=0, full_n="after", ctrl=0x21), 0),
        ("partial write of a marked line before a full write, answered OKAY",
         case(partial_n=0, stored_mark=0, full_n="after", ctrl=0x21), 1),
        ("partial write of a marked line after a full write, answered OKAY",
         case(partial_n=0, stored_mark=0, full_n="before", ctrl=0x21), 0),
    ]
    cases += [
        ("write group's read corrected beside the line it rewrites", group_case(), 0),
        # the read also owes its UNCORRECTABLE record
        ("write group's read corrected beside a line it keeps", group_case(rewrite_l=False), 2),
        ("line read uncorrectable beside the uncorrectable line", group_case(kind=2), 0),
        ("line of a write burst marked by the next group before the B", burst_write_case(), 0),
        ("line of a write burst marked by the next group, mark lost",
         burst_write_case(stored_mark=0), 1),
        # the stored mark also disagrees with the clean codewords of the line
        ("line of a write burst written after the poisoned write, stored marked",
         burst_write_case(landed_first=False), 2),
        ("line of a write burst written after the poisoned write",
         burst_write_case(landed_first=False, stored_mark=0), 0),
    ]
    failures = 0
    for name, lines, expected in cases:
        errors = run(lines)
        if len(errors) != expected:
            failures += 1
            print(f"{name}: {len(errors)} mismatches, expected {expected}")
            for text in errors:
                print(f"  {text}")
    for name, lines, expected in placed:
        errors = run_placed(lines)
        if len(errors) != expected:
            failures += 1
            print(f"{name}: {len(errors)} mismatches, expected {expected}")
            for text in errors:
                print(f"  {text}")
    print("TEST PASSED" if failures == 0 else f"TEST FAILED ({failures} cases)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
