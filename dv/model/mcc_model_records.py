#!/usr/bin/env python3
# ============================================================================
# mcc_model_records.py : self-test of the model's error log checks
# ============================================================================

import sys
import tempfile
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import mcc_ecc  # noqa: E402
import mcc_line  # noqa: E402
import mcc_model  # noqa: E402

DESC_BASE = 0x01_0000_0000
CHUNK = 0x100_0000
BURST = CHUNK << 3
LINE_DATA = bytes(range(1, 65))


def descriptor():
    """Segment 0 with line 0 raw at granule 0 of chunk CHUNK, tail 8."""
    value = 7
    value |= CHUNK << 352
    value |= 8 << 464
    return value


def hex_line(value):
    return f"{value:0128x}"


def header():
    data = int.from_bytes(LINE_DATA, "little")
    desc = descriptor()
    return [
        "TEST records 128",
        f"CFG 10 64 {DESC_BASE:010x} 0180000000 {CHUNK:07x} {CHUNK + 63:07x}",
        "INIT 20",
        "INITDONE 100",
        "LW 101 004 00000001 0",
        f"DW 120 {(DESC_BASE >> 6):08x} 0 {hex_line(desc)} {mcc_ecc.encode_user(desc):032x}",
        f"DW 150 {BURST:08x} 0 {hex_line(data)} {mcc_ecc.encode_user(data):032x}",
        "FLUSH 155",
        "FLUSHDONE 160",
        "AR 0 200 01 0000000000 0 6 1",
    ]


def run(lines):
    with tempfile.TemporaryDirectory() as folder:
        (Path(folder) / "txn.log").write_text("\n".join(lines) + "\n")
        model = mcc_model.Model(folder)
        model.parse()
        model.replay_device_counts()
        model.find_bad_events()
        model.find_desc_reads()
        model.check_dram_writes()
        model.build_marks()
        model.check_marks_at_flushes()
        model.build_versions()
        model.check_reads()
        model.collect_write_errors()
        model.check_records()
        return model.errors


def corrected_case(record):
    """A read corrected on data device 4 in codeword 2, then the given records."""
    error = 0x21
    flip_data, flip_user = mcc_ecc.symbol_error(0, 0, 2, 4, error)
    syndrome = (error << 8) | mcc_ecc.gf_mul(error, mcc_ecc.locator(4))
    line_hex = LINE_DATA[::-1].hex()
    lines = header() + [
        f"DR 240 {BURST:08x} 0 {hex_line(flip_data)} {flip_user:032x}",
        f"R 0 0 245 0 {line_hex}",
        "LOGDRAIN 400",
    ]
    return lines + [line.format(syndrome=syndrome) for line in record]


def drain_case(drain, pop):
    """A read corrected on device 4 at cycle 240 and its record popped by a drain."""
    error = 0x21
    flip_data, flip_user = mcc_ecc.symbol_error(0, 0, 2, 4, error)
    syndrome = (error << 8) | mcc_ecc.gf_mul(error, mcc_ecc.locator(4))
    return header() + [
        f"DR 240 {BURST:08x} 0 {hex_line(flip_data)} {flip_user:032x}",
        f"R 0 0 245 0 {LINE_DATA[::-1].hex()}",
        f"LOGDRAIN {drain}",
        f"ELOG {pop} 00040001 0000000000 {BURST << 6:010x} {syndrome:08x} 0",
    ]


def dealloc_case(returned):
    """A write of line 0 accepted before a deallocate of segment 0 and completed after it.

    The line then reads as written or zero (Interface 6.3), and a later read
    returns the given bytes.
    """
    written = bytes(range(101, 165))
    returned = written if returned is None else returned
    lines = header()[:-1] + [
        "AW 5 300 05 0000000000 0 6 1",
        f"W 5 0 301 ffffffffffffffff {written[::-1].hex()}",
        "DEALLOCRANGE 340 0 1",
        "DEALLOC 350",
        "B 5 400 0",
        "DEALLOCDONE 420",
        "AR 6 500 06 0000000000 0 6 1",
        f"R 6 0 560 0 {returned[::-1].hex()}",
    ]
    return lines, written


def uncorrectable_case(record):
    """A read whose granule 0 has the same symbol error on devices 1 and 6."""
    flip_data, flip_user = mcc_ecc.symbol_error(0, 0, 0, 1, 0x03)
    flip_data, flip_user = mcc_ecc.symbol_error(flip_data, flip_user, 0, 6, 0x03)
    lines = header() + [
        f"DR 240 {BURST:08x} 0 {hex_line(flip_data)} {flip_user:032x}",
        f"R 0 0 245 2 {'00' * 64}",
        "LOGDRAIN 400",
    ]
    return lines + record


def failure_case(order):
    """Three reads corrected on device 4 with CORR_LIMIT 2, then the records.

    Each read has its own error value, so its CORRECTED record has its own
    syndrome, and the second read takes the device to the limit.
    """
    line_hex = LINE_DATA[::-1].hex()
    lines = header() + [f"LW 230 {mcc_model.REG_CORR_LIMIT:03x} 00000002 0"]
    syndromes = []
    for index, error in enumerate((0x21, 0x22, 0x23)):
        flip_data, flip_user = mcc_ecc.symbol_error(0, 0, 2, 4, error)
        syndromes.append((error << 8) | mcc_ecc.gf_mul(error, mcc_ecc.locator(4)))
        lines.append(f"DR {240 + index} {BURST:08x} 0 {hex_line(flip_data)} {flip_user:032x}")
    lines += [f"R 0 0 245 0 {line_hex}", "LOGDRAIN 400"]
    dram = BURST << 6
    records = {name: (kind, syndromes[index]) for name, kind, index in
               (("X", "00040001", 1), ("W", "00040001", 0), ("Y", "00040001", 2),
                ("F", "00040009", 1))}
    for number, name in enumerate(order):
        kind, syndrome = records[name]
        lines.append(f"ELOG {401 + number} {kind} 0000000000 {dram:010x} {syndrome:08x} 0")
    return lines


def scrub_bad_case(marked, record):
    """A scrub read finds the descriptor of segment 0 uncorrectable, then line 0 reads SLVERR.

    The scrub read leaves the cached entry as it was (Interface 6.5), so the
    model cannot tell a bad entry from a good one: the read's record is
    BAD_DESC, or the line's own record as a good entry gives it. With marked,
    the burst writer has written line 0 poisoned before the read, so a good
    entry answers SLVERR without a DRAM access and logs POISON_READ with DRAM
    zero (Interface 4.8 and 5.5). Otherwise a good entry answers OKAY.
    """
    data = int.from_bytes(LINE_DATA, "little")
    flip_data, flip_user = mcc_ecc.symbol_error(0, 0, 0, 1, 0x03)
    flip_data, flip_user = mcc_ecc.symbol_error(flip_data, flip_user, 0, 6, 0x03)
    lines = header()[:-1] + [
        "LW 162 004 00000011 0",
        f"DR 170 {(DESC_BASE >> 6):08x} 0 {hex_line(flip_data)} {flip_user:032x}",
    ]
    if marked:
        lines.append(f"DW 180 {BURST:08x} 0 {hex_line(data)} "
                     f"{mcc_ecc.encode_user(data, poison_mask=0xFF):032x}")
    return lines + [
        "AR 0 200 01 0000000000 0 6 1",
        f"R 0 0 245 2 {'00' * 64}",
        "LOGDRAIN 400",
        f"ELOG 401 00000002 0000000000 {DESC_BASE:010x} 0000003f 0",
    ] + record


# Error of device 8 that a hole also reads as device 7's on a poisoned codeword
TWIN_ERROR = mcc_ecc.gf_div(mcc_ecc.POISON_P, mcc_ecc.locator(8) ^ mcc_ecc.locator(7))

# Line 0 of code 2 at granules 6 and 7, so granules 0 to 5 are holes
HOLE_LINE = b"".join((0x1000 + index).to_bytes(8, "little") for index in range(8))
HOLE_GRANULE = 6


def hole_case(faults, resp, record, reads=1, limit=None):
    """Line 0 behind six holes, hole codeword 0 stored poisoned, read with faults.

    faults lists (codeword, device, error) symbol errors, or (None, device,
    pattern) for a whole-device pattern. The record lines may use {syndrome},
    the syndromes of the lowest codeword with errors, {live}, those of the
    lowest live codeword with errors, and {checked}, those of the lowest
    codeword with errors that is not a hole left out of the check: the
    LOG_SYNDROME due by Interface 4.9. The burst is read reads times with the
    same faults, after a write of CORR_LIMIT when limit is given.
    """
    code, packed = mcc_line.encode_line(HOLE_LINE)
    assert code == 2
    burst = int.from_bytes(mcc_line.place(bytes(64), HOLE_GRANULE, packed), "little")
    user = mcc_ecc.encode_user(burst, poison_mask=1)
    desc = (code | CHUNK << 352 | HOLE_GRANULE << 96 | 8 << 464)
    read_data, read_user = burst, user
    for codeword, device, error in faults:
        if codeword is None:
            read_data, read_user = mcc_ecc.apply_device_error(read_data, read_user, device, error)
        else:
            read_data, read_user = mcc_ecc.symbol_error(read_data, read_user, codeword, device,
                                                        error)
    syndromes = [mcc_ecc.syndromes(mcc_ecc.codeword_symbols(read_data, read_user, codeword))
                 for codeword in range(8)]
    erring = [codeword for codeword, pair in enumerate(syndromes)
              if pair[0] or pair[1] not in (0, mcc_ecc.POISON_P)]
    live = [codeword for codeword in erring if codeword >= HOLE_GRANULE]
    left = mcc_ecc.left_out_holes(read_data, read_user, 0, (1 << HOLE_GRANULE) - 1)
    checked = [codeword for codeword in erring if not (left >> codeword) & 1]
    due = syndromes[erring[0]]
    kept = syndromes[checked[0]] if checked else (0, 0)
    seen = syndromes[live[0]] if live else (0, 0)
    returned = HOLE_LINE if resp == 0 else bytes(64)
    lines = [
        "TEST records 128",
        f"CFG 10 64 {DESC_BASE:010x} 0180000000 {CHUNK:07x} {CHUNK + 63:07x}",
        "INIT 20",
        "INITDONE 100",
        "LW 101 004 00000001 0",
        f"DW 120 {(DESC_BASE >> 6):08x} 0 {hex_line(desc)} {mcc_ecc.encode_user(desc):032x}",
        f"DW 150 {BURST:08x} 0 {hex_line(burst)} {user:032x}",
        "FLUSH 155",
        "FLUSHDONE 160",
        "AR 0 200 01 0000000000 0 6 1",
    ]
    if limit is not None:
        lines.append(f"LW 230 {mcc_model.REG_CORR_LIMIT:03x} {limit:08x} 0")
    lines += [f"DR {240 + index} {BURST:08x} 0 {hex_line(read_data ^ burst)} "
              f"{read_user ^ user:032x}" for index in range(reads)]
    lines += [
        f"R 0 0 245 {resp} {hex_line(int.from_bytes(returned, 'little'))}",
        "LOGDRAIN 400",
    ]
    values = {"syndrome": due[0] << 8 | due[1], "live": seen[0] << 8 | seen[1],
              "checked": kept[0] << 8 | kept[1]}
    return lines + [line.format(**values) for line in record]


def stale_faults(device, pattern):
    """A whole-device fault and symbol errors that leave hole codewords 0 and 1
    consistent with no device, so that both are stale holes."""
    code, packed = mcc_line.encode_line(HOLE_LINE)
    burst = int.from_bytes(mcc_line.place(bytes(64), HOLE_GRANULE, packed), "little")
    data, user = mcc_ecc.apply_device_error(burst, mcc_ecc.encode_user(burst, poison_mask=1),
                                            device, pattern)
    faults = [(None, device, pattern)]
    for codeword in (0, 1):
        for first, second in ((a, b) for a in range(1, 256) for b in range(1, 256)):
            trial = mcc_ecc.symbol_error(data, user, codeword, 0, first)
            trial = mcc_ecc.symbol_error(*trial, codeword, 1, second)
            if not mcc_ecc.consistent_devices(mcc_ecc.codeword_symbols(*trial, codeword), True):
                data, user = trial
                faults += [(codeword, 0, first), (codeword, 1, second)]
                break
    return faults


def turned_faults(device):
    """Symbol errors that leave hole codeword 1 consistent with no device, then
    a whole-device fault whose error in codeword 1 makes that hole consistent
    with another device than the fault's."""
    code, packed = mcc_line.encode_line(HOLE_LINE)
    burst = int.from_bytes(mcc_line.place(bytes(64), HOLE_GRANULE, packed), "little")
    user = mcc_ecc.encode_user(burst, poison_mask=1)
    for first, second in ((a, b) for a in range(1, 256) for b in range(1, 256)):
        trial = mcc_ecc.symbol_error(burst, user, 1, 0, first)
        trial = mcc_ecc.symbol_error(*trial, 1, 1, second)
        if mcc_ecc.consistent_devices(mcc_ecc.codeword_symbols(*trial, 1), True):
            continue
        for error in range(1, 256):
            fits = mcc_ecc.consistent_devices(
                mcc_ecc.codeword_symbols(*mcc_ecc.symbol_error(*trial, 1, device, error), 1),
                True)
            if fits and device not in fits:
                pattern = 0x1234_5678_9ABC_0001 | (error & 0xF) << 8 | (error >> 4) << 12
                return [(1, 0, first), (1, 1, second), (None, device, pattern)]
    raise AssertionError("no stale hole that a fault turns")


def scrub_case(scrub, descriptor_read, record):
    """Line 0 zeroed and flushed, so that its burst holds no live line, then a
    read of the burst with a whole-device fault of device 4.

    With SCRUB_EN set and a read of the descriptor before the zero write, the
    read may be a scrub read that takes its live lines from that descriptor
    (Interface 6.5): granules 0 to 7 live, corrected on device 4 with a
    CORRECTED record. Otherwise every granule is a hole, and errors in holes
    alone owe no record (Interface 4.9).
    """
    data = int.from_bytes(LINE_DATA, "little")
    zeroed = descriptor() & ~7
    flip_data, flip_user = mcc_ecc.apply_device_error(0, 0, 4, 0x1234_5678_9ABC_DEF1)
    syndrome = mcc_ecc.record_syndromes(data ^ flip_data, mcc_ecc.encode_user(data) ^ flip_user)
    lines = header()[:-1] + [f"LW 165 {mcc_model.REG_CTRL:03x} {0x11 if scrub else 0x01:08x} 0"]
    if descriptor_read:
        lines.append(f"DR 180 {(DESC_BASE >> 6):08x} 0 {hex_line(0)} {0:032x}")
    lines += [
        "AW 5 200 05 0000000000 0 6 1",
        f"W 5 0 201 ffffffffffffffff {'00' * 64}",
        "B 5 230 0",
        "FLUSH 240",
        f"DW 250 {(DESC_BASE >> 6):08x} 0 {hex_line(zeroed)} {mcc_ecc.encode_user(zeroed):032x}",
        "FLUSHDONE 260",
        f"DR 300 {BURST:08x} 0 {hex_line(flip_data)} {flip_user:032x}",
        "LOGDRAIN 400",
    ]
    if record:
        lines.append(f"ELOG 401 00040001 0000000000 {BURST << 6:010x} {syndrome:08x} 0")
    return lines


def main():
    dram = BURST << 6
    uncorr = 0x3F
    cases = [
        ("corrected record as specified", corrected_case(
            [f"ELOG 401 00040001 0000000000 {dram:010x} {{syndrome:08x}} 0"]), 0),
        ("corrected record with another DRAM address", corrected_case(
            [f"ELOG 401 00040001 0000000000 {dram + 64:010x} {{syndrome:08x}} 0"]), 2),
        ("corrected record naming another device", corrected_case(
            [f"ELOG 401 00050001 0000000000 {dram:010x} {{syndrome:08x}} 0"]), 2),
        ("corrected record missing", corrected_case(
            ["ELOG 401 00000308 0000000000 0000000000 00000000 0"]), 1),
        ("drain that pops no record", corrected_case([]), 1),
        ("uncorrectable read with both records", uncorrectable_case(
            [f"ELOG 401 00000002 0000000000 {dram:010x} {uncorr:08x} 0",
             f"ELOG 402 00000102 0000000000 {dram:010x} 00000000 0"]), 0),
        ("tracker record without its DRAM burst", uncorrectable_case(
            [f"ELOG 401 00000002 0000000000 {dram:010x} {uncorr:08x} 0",
             "ELOG 402 00000102 0000000000 0000000000 00000000 0"]), 2),
        ("tracker record of the wrong kind", uncorrectable_case(
            [f"ELOG 401 00000002 0000000000 {dram:010x} {uncorr:08x} 0",
             f"ELOG 402 00000105 0000000000 {dram:010x} 00000000 0"]), 2),
        ("device failure right after the record that reached the limit",
         failure_case("WXFY"), 0),
        ("device failure behind a later corrected record", failure_case("WXYF"), 1),
        ("codec record with a wrong syndrome", uncorrectable_case(
            [f"ELOG 401 00000002 0000000000 {dram:010x} 00000011 0",
             f"ELOG 402 00000102 0000000000 {dram:010x} 00000000 0"]), 2),
        # the record names the lowest codeword with errors, a poisoned hole
        # corrected on device j included (Interface 4.9)
        ("corrected record naming a poisoned hole", hole_case(
            [(None, 4, 0x1234_5678_9ABC_DEF1)], 0,
            [f"ELOG 401 00040001 0000000000 {dram:010x} {{syndrome:08x}} 0"]), 0),
        ("corrected record naming the lowest live codeword", hole_case(
            [(None, 4, 0x1234_5678_9ABC_DEF1)], 0,
            [f"ELOG 401 00040001 0000000000 {dram:010x} {{live:08x}} 0"]), 2),
        # errors in holes alone are left out of the check: nothing is
        # corrected, counted or logged, here a poisoned hole that fits
        # device 0 as j
        ("no record for a poisoned hole with an error alone", hole_case(
            [(0, 0, 0x5A)], 0, []), 0),
        ("corrected record of a poisoned hole with an error alone", hole_case(
            [(0, 0, 0x5A)], 0,
            [f"ELOG 401 00000001 0000000000 {dram:010x} {{syndrome:08x}} 0"]), 1),
        ("uncorrectable record of a poisoned hole with an error alone", hole_case(
            [(0, 0, 0x5A)], 0,
            [f"ELOG 401 00000002 0000000000 {dram:010x} {{syndrome:08x}} 0"]), 1),
        # a hole that fits devices 7 and 8, the error of device 8 in clean
        # hole 1: no record, and reads of it up to CORR_LIMIT fail no device
        ("no record for a hole that fits two devices", hole_case(
            [(1, 8, TWIN_ERROR)], 0, []), 0),
        ("corrected record on the lower device for a hole that fits two devices", hole_case(
            [(1, 8, TWIN_ERROR)], 0,
            [f"ELOG 401 00070001 0000000000 {dram:010x} {{syndrome:08x}} 0"]), 1),
        ("no device failed for reads of a hole that fits two devices", hole_case(
            [(1, 8, TWIN_ERROR)], 0, [], reads=3, limit=2), 0),
        ("the lower device failed for reads of a hole that fits two devices", hole_case(
            [(1, 8, TWIN_ERROR)], 0,
            [f"ELOG 401 00070001 0000000000 {dram:010x} {{syndrome:08x}} 0",
             f"ELOG 402 00070001 0000000000 {dram:010x} {{syndrome:08x}} 0",
             f"ELOG 403 00070009 0000000000 {dram:010x} {{syndrome:08x}} 0"],
            reads=3, limit=2), 3),
        # device 8 then fails whole: the live codewords name it
        ("corrected record on device 8 beside a hole that fits two devices", hole_case(
            [(None, 8, 0x1234_5678_9ABC_00F1 | (TWIN_ERROR & 0xF) << 8
              | (TWIN_ERROR >> 4) << 12)], 0,
            [f"ELOG 401 00080001 0000000000 {dram:010x} {{syndrome:08x}} 0"]), 0),
        # two devices in the live line fail the check and every codeword that
        # is not poisoned reads uncorrectable, the clean holes included
        ("uncorrectable record naming the lowest codeword with errors", hole_case(
            [(6, 1, 0x33), (7, 2, 0x44)], 2,
            [f"ELOG 401 00000002 0000000000 {dram:010x} {{syndrome:08x}} 0",
             f"ELOG 402 00000102 0000000000 {dram:010x} 00000000 0"]), 0),
        ("uncorrectable record naming a clean hole", hole_case(
            [(6, 1, 0x33), (7, 2, 0x44)], 2,
            [f"ELOG 401 00000002 0000000000 {dram:010x} 00000000 0",
             f"ELOG 402 00000102 0000000000 {dram:010x} 00000000 0"]), 2),
        # holes consistent with no device are left out of the check: the
        # burst is corrected and its record names the lowest codeword with
        # errors that is not left out
        ("corrected record beside stale holes", hole_case(
            stale_faults(4, 0x1234_5678_9ABC_DEF1), 0,
            [f"ELOG 401 00040001 0000000000 {dram:010x} {{checked:08x}} 0"]), 0),
        ("corrected record naming a stale hole", hole_case(
            stale_faults(4, 0x1234_5678_9ABC_DEF1), 0,
            [f"ELOG 401 00040001 0000000000 {dram:010x} {{syndrome:08x}} 0"]), 2),
        ("uncorrectable record for stale holes", hole_case(
            stale_faults(4, 0x1234_5678_9ABC_DEF1), 0,
            [f"ELOG 401 00000002 0000000000 {dram:010x} {{syndrome:08x}} 0"]), 2),
        ("no record for stale holes alone", hole_case(
            stale_faults(4, 0)[1:], 0, []), 0),
        ("uncorrectable record for stale holes alone", hole_case(
            stale_faults(4, 0)[1:], 0,
            [f"ELOG 401 00000002 0000000000 {dram:010x} {{syndrome:08x}} 0"]), 1),
        # the fault's error makes a stale hole consistent with another device:
        # the live codewords decide, so the hole is left out all the same
        ("corrected record beside a stale hole that fits another device", hole_case(
            turned_faults(4), 0,
            [f"ELOG 401 00040001 0000000000 {dram:010x} {{checked:08x}} 0"]), 0),
        ("uncorrectable record beside a stale hole that fits another device", hole_case(
            turned_faults(4), 0,
            [f"ELOG 401 00000002 0000000000 {dram:010x} {{syndrome:08x}} 0"]), 2),
        # a scrub read takes the live lines of the descriptor it read, which
        # may hold a line that has left the burst since
        ("corrected record of a scrub read with the layout it read", scrub_case(
            True, True, True), 0),
        ("no record of a read whose granules are all holes", scrub_case(True, True, False), 0),
        ("corrected record of a burst of holes with scrub off", scrub_case(
            False, True, True), 1),
        ("corrected record of a burst of holes with no descriptor read", scrub_case(
            True, False, True), 1),
        # a scrub read that finds the descriptor uncorrectable leaves the
        # cached entry unknown, so a marked line's SLVERR logs POISON_READ
        # without DRAM or BAD_DESC, and an unmarked line's BAD_DESC alone
        ("marked line read after a bad scrub read of its descriptor", scrub_bad_case(
            True, ["ELOG 402 00000103 0000000000 0000000000 00000000 0"]), 0),
        ("bad descriptor record of a marked line after a bad scrub read", scrub_bad_case(
            True, ["ELOG 402 00000104 0000000000 0000000000 00000000 0"]), 0),
        ("marked line's record with a DRAM burst after a bad scrub read", scrub_bad_case(
            True, [f"ELOG 402 00000103 0000000000 {dram:010x} 00000000 0"]), 2),
        ("marked line's uncorrectable record after a bad scrub read", scrub_bad_case(
            True, ["ELOG 402 00000102 0000000000 0000000000 00000000 0"]), 2),
        ("marked line's record missing after a bad scrub read", scrub_bad_case(True, []), 1),
        ("unmarked line read SLVERR after a bad scrub read", scrub_bad_case(
            False, ["ELOG 402 00000104 0000000000 0000000000 00000000 0"]), 0),
        ("unmarked line's poison record after a bad scrub read", scrub_bad_case(
            False, ["ELOG 402 00000103 0000000000 0000000000 00000000 0"]), 2),
        # the log takes records while a drain pops them
        ("record of a read that came while its drain ran", drain_case(230, 260), 0),
        ("record popped before its read", drain_case(200, 235), 1),
        # a write that meets a deallocate of its line leaves it written or zero
        ("line written before a deallocate reads as written", dealloc_case(None)[0], 0),
        ("line written before a deallocate reads as zero", dealloc_case(bytes(64))[0], 0),
        ("line written before a deallocate reads as neither", dealloc_case(LINE_DATA)[0], 1),
        ("record dropped with the LOG_OVERFLOW interrupt read", corrected_case(
            [f"LR 390 {mcc_model.REG_IRQ_STATUS:03x} {mcc_model.IRQ_LOG_OVERFLOW:08x} 0"]), 0),
        ("one done interrupt per command", corrected_case(
            [f"ELOG 401 00040001 0000000000 {dram:010x} {{syndrome:08x}} 0",
             "DEALLOCRANGE 500 1 1", "DEALLOC 500", "FLUSH 500", "FLUSHDONE 520",
             "DEALLOCDONE 530"]), 0),
        ("a second FLUSH_DONE for one flush", corrected_case(
            [f"ELOG 401 00040001 0000000000 {dram:010x} {{syndrome:08x}} 0",
             "FLUSH 500", "FLUSHDONE 520", "FLUSHDONE 540"]), 1),
        ("a DEALLOC_DONE with no deallocate", corrected_case(
            [f"ELOG 401 00040001 0000000000 {dram:010x} {{syndrome:08x}} 0",
             "DEALLOCRANGE 500 1 1", "DEALLOCDONE 520"]), 1),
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
