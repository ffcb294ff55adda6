#!/usr/bin/env python3
# ============================================================================
# mcc_ecc.py : reference RS(10,8) chipkill code of a 64-byte burst
# ============================================================================

import collections
import functools
import sys

import numpy as np

FIELD_POLY = 0x11D
POISON_E = 0x5A
CODEWORDS = 8
DEVICES = 10

CLEAN = "clean"
CORRECTED = "corrected"
UNCORRECTABLE = "uncorrectable"
POISONED = "poisoned"

# ============================================================================
# Field tables
# ============================================================================

EXP = np.zeros(512, dtype=np.int64)
LOG = np.zeros(256, dtype=np.int64)
_value = 1
for _power in range(255):
    EXP[_power] = _value
    LOG[_value] = _power
    _value <<= 1
    if _value & 0x100:
        _value ^= FIELD_POLY
EXP[255:510] = EXP[0:255]
EXP = [int(value) for value in EXP]
LOG = [int(value) for value in LOG]


def gf_mul(a, b):
    if a == 0 or b == 0:
        return 0
    return EXP[LOG[a] + LOG[b]]


def gf_div(a, b):
    if b == 0:
        raise ZeroDivisionError("division by zero in GF(256)")
    if a == 0:
        return 0
    return EXP[(LOG[a] - LOG[b]) % 255]


ALPHA = 2
POISON_P = gf_mul(POISON_E, ALPHA ^ 1)


def locator(position):
    return EXP[9 - position]


# Products with each position's locator, for the syndrome sums
LOCATOR_PRODUCT = [[gf_mul(symbol, EXP[9 - position]) for symbol in range(256)]
                   for position in range(10)]


# ============================================================================
# Symbols of a burst
# ============================================================================

def data_symbol(data, codeword, device):
    low = (data >> (64 * codeword + 4 * device)) & 0xF
    high = (data >> (64 * codeword + 32 + 4 * device)) & 0xF
    return low | (high << 4)


def user_symbol(user, codeword, ecc_device):
    low = (user >> (16 * codeword + 4 * ecc_device)) & 0xF
    high = (user >> (16 * codeword + 8 + 4 * ecc_device)) & 0xF
    return low | (high << 4)


def codeword_symbols(data, user, codeword):
    symbols = [data_symbol(data, codeword, device) for device in range(8)]
    symbols += [user_symbol(user, codeword, 0), user_symbol(user, codeword, 1)]
    return symbols


def check_symbols(message):
    """Remainder of m(x) x^2 by (x - 1)(x - alpha), highest power first."""
    remainder = [0, 0]
    generator = [1, ALPHA ^ 1, ALPHA]  # x^2 + (1 + a) x + a
    for symbol in message:
        factor = symbol ^ remainder[0]
        remainder = [remainder[1] ^ gf_mul(factor, generator[1]), gf_mul(factor, generator[2])]
    return remainder


def encode_user(data, poison_mask=0):
    """128 check bits of a burst; codewords in poison_mask get POISON_E in both checks."""
    user = 0
    for codeword in range(CODEWORDS):
        message = [data_symbol(data, codeword, device) for device in range(8)]
        checks = check_symbols(message)
        if (poison_mask >> codeword) & 1:
            checks = [checks[0] ^ POISON_E, checks[1] ^ POISON_E]
        for ecc_device, symbol in enumerate(checks):
            user |= (symbol & 0xF) << (16 * codeword + 4 * ecc_device)
            user |= (symbol >> 4) << (16 * codeword + 8 + 4 * ecc_device)
    return user


def syndromes(symbols):
    s0 = 0
    s1 = 0
    for position, symbol in enumerate(symbols):
        s0 ^= symbol
        s1 ^= LOCATOR_PRODUCT[position][symbol]
    return s0, s1


def decode_codeword(symbols, failed_device=None):
    """Return (status, device, corrected symbols) for one codeword."""
    s0, s1 = syndromes(symbols)
    fixed = list(symbols)
    if failed_device is not None:
        residue = s1 ^ gf_mul(s0, locator(failed_device))
        if residue == 0:
            if s0 == 0:
                return CLEAN, None, fixed
            fixed[failed_device] ^= s0
            return CORRECTED, failed_device, fixed
        if residue == POISON_P:
            return POISONED, None, fixed
        return UNCORRECTABLE, None, fixed
    if s0 == 0 and s1 == 0:
        return CLEAN, None, fixed
    if s0 == 0:
        return (POISONED if s1 == POISON_P else UNCORRECTABLE), None, fixed
    # S1 = 0 with S0 != 0 gives a ratio of zero, which is no locator
    if s1 == 0:
        return UNCORRECTABLE, None, fixed
    power = LOG[gf_div(s1, s0)] % 255
    position = 9 - power
    if not 0 <= position <= 9:
        return UNCORRECTABLE, None, fixed
    fixed[position] ^= s0
    return CORRECTED, position, fixed


def decode_burst(data, user, failed_device=None, ignore_mask=0, hole_mask=0):
    corrected, statuses, _ = decode_burst_device(data, user, failed_device, ignore_mask,
                                                 hole_mask)
    return corrected, list(statuses)


def decode_burst_device(data, user, failed_device=None, ignore_mask=0, hole_mask=0):
    """Corrected data, per-codeword status and the device corrected, or None.

    The device is that of a corrected burst, which in normal mode is always
    the device that a live codeword's single-symbol error names; a hole
    corrected on that device as j reads poisoned. A burst whose only errors
    lie in holes corrects nothing. Holes that the check leaves out are
    returned uncorrectable like ignored codewords; checked_ignore gives the
    mask of codewords that then owe no record and no count.
    """
    if hole_mask & ~ignore_mask & 0xFF and failed_device is None:
        return decode_burst_holes(data, user, ignore_mask, hole_mask)
    return decode_burst_plain(data, user, failed_device, ignore_mask)


def decode_burst_plain(data, user, failed_device, ignore_mask):
    """decode_burst_device of a read whose hole mask has no effect."""
    corrected, statuses = decode_burst_cached(data, user, failed_device, ignore_mask)
    devices = set()
    for codeword, status in enumerate(statuses):
        if (ignore_mask >> codeword) & 1 or status != CORRECTED:
            continue
        if failed_device is not None:
            devices.add(failed_device)
        else:
            devices.add(decode_codeword(codeword_symbols(data, user, codeword))[1])
    return corrected, statuses, (min(devices) if devices else None)


def record_syndromes(data, user, ignore_mask=0, hole_mask=0, failed_device=None):
    """LOG_SYNDROME of a CORRECTED or UNCORRECTABLE record of a burst, or None.

    S0 and S1 of the lowest codeword outside the ignore mask whose syndromes
    are neither those of a clean codeword nor those of a poisoned one
    (Interface specification, section 4.9), whatever that codeword's status.
    A hole corrected on device j is therefore named although it reads
    poisoned, and a clean codeword that a failed check reports uncorrectable
    is not. Holes that the check leaves out are never named.
    """
    ignore_mask = checked_ignore(data, user, failed_device, ignore_mask, hole_mask)
    for codeword in range(CODEWORDS):
        if (ignore_mask >> codeword) & 1:
            continue
        if has_errors(codeword_symbols(data, user, codeword)):
            s0, s1 = syndromes(codeword_symbols(data, user, codeword))
            return (s0 << 8) | s1
    return None


def has_errors(symbols):
    """Syndromes neither clean (S0 = S1 = 0) nor poisoned (S0 = 0, S1 = P)."""
    s0, s1 = syndromes(symbols)
    return not (s0 == 0 and s1 in (0, POISON_P))


def consistent_devices(symbols, hole):
    """Devices that can explain the errors of one codeword in normal mode.

    A clean or poisoned codeword fits every device. A live codeword with
    errors fits only the device that a single-symbol error names. A hole
    codeword also fits the device j for which (S1 + P) / S0 is the locator of
    j, a poisoned codeword with one device's error (Interface specification,
    section 4.9).
    """
    s0, s1 = syndromes(symbols)
    if s0 == 0 and s1 in (0, POISON_P):
        return frozenset(range(DEVICES))
    devices = set()
    if s0 != 0:
        for syndrome in ((s1,) + ((s1 ^ POISON_P,) if hole else ())):
            if syndrome == 0:
                continue
            position = 9 - LOG[gf_div(syndrome, s0)] % 255
            if 0 <= position <= 9:
                devices.add(position)
    return frozenset(devices)


def live_intersection(data, user, ignore_mask, hole_mask):
    """The live codewords outside the ignore mask: the intersection of their
    consistent sets (every device when none has errors), their count and
    whether any of them has errors."""
    common = frozenset(range(DEVICES))
    live = 0
    erring = False
    for codeword in range(CODEWORDS):
        if ((ignore_mask | hole_mask) >> codeword) & 1:
            continue
        symbols = codeword_symbols(data, user, codeword)
        live += 1
        erring = erring or has_errors(symbols)
        common &= consistent_devices(symbols, False)
    return common, live, erring


def left_out_holes(data, user, ignore_mask, hole_mask, failed_device=None):
    """Holes that the device check of a read leaves out, as a mask.

    In normal mode a hole with errors outside the ignore mask is treated as
    an ignored codeword when any one of four rules holds (Interface
    specification, section 4.9):

    1. no live codeword outside the ignore mask has errors (every one is
       clean or poisoned, or there is none): every hole with errors;
    2. the hole is consistent with no device;
    3. at least two live codewords lie outside the ignore mask and the hole's
       set has no device in common with the intersection of their sets;
    4. exactly one live codeword lies outside the ignore mask, the hole's set
       has no device in common with that codeword's set, and another hole
       with errors has a set that holds a device of it.

    A burst whose only errors lie in holes therefore corrects nothing. The
    hole mask has no effect in erasure mode.
    """
    if failed_device is not None:
        return 0
    common, live, erring = live_intersection(data, user, ignore_mask, hole_mask)
    holes = {}
    for codeword in range(CODEWORDS):
        if (ignore_mask >> codeword) & 1 or not (hole_mask >> codeword) & 1:
            continue
        symbols = codeword_symbols(data, user, codeword)
        if has_errors(symbols):
            holes[codeword] = consistent_devices(symbols, True)
    out = 0
    for codeword, fits in holes.items():
        if not erring or not fits:
            out |= 1 << codeword
        elif not fits & common:
            if live >= 2:
                out |= 1 << codeword
            elif any(other != codeword and holes[other] & common for other in holes):
                out |= 1 << codeword
    return out


def checked_ignore(data, user, failed_device, ignore_mask, hole_mask):
    """Codewords a read leaves out of its device check, records and counts:
    its ignore mask and the holes that are treated as ignored."""
    return ignore_mask | left_out_holes(data, user, ignore_mask, hole_mask, failed_device)


@functools.lru_cache(maxsize=1 << 16)
def decode_burst_holes(data, user, ignore_mask, hole_mask):
    """Normal-mode decode of a burst with its hole mask.

    Holes that the rules of left_out_holes leave out are returned as ignored
    codewords with errors: uncorrectable, with their data as read. The check
    then runs on the other codewords as for an ignore mask that holds them.
    A correction always names the device of a live codeword's error.
    """
    left = left_out_holes(data, user, ignore_mask, hole_mask)
    wider = ignore_mask | left
    if hole_mask & ~wider & 0xFF:
        corrected, statuses, device = device_set_check(data, user, wider, hole_mask)
    else:
        corrected, statuses, device = decode_burst_plain(data, user, None, wider)
    if device is not None:
        named = {decode_codeword(codeword_symbols(data, user, codeword))[1]
                 for codeword in range(CODEWORDS)
                 if not ((wider | hole_mask) >> codeword) & 1}
        if device not in named:
            raise AssertionError(f"burst corrected on device {device}, which no live "
                                 f"codeword names (ignore {ignore_mask:02x}, hole "
                                 f"{hole_mask:02x})")
    statuses = list(statuses)
    for codeword in range(CODEWORDS):
        if (left >> codeword) & 1:
            statuses[codeword] = UNCORRECTABLE
            bits = ((1 << 64) - 1) << (64 * codeword)
            corrected = (corrected & ~bits) | (data & bits)
    return corrected, tuple(statuses), device


@functools.lru_cache(maxsize=1 << 16)
def device_set_check(data, user, ignore_mask, hole_mask):
    """The device-set check of normal mode over every codeword outside the
    ignore mask, every hole included.

    Every codeword outside the ignore mask gives the set of devices that can
    explain its errors, and the check intersects those sets. An empty
    intersection fails the check as in decode_burst_cached, unless no codeword
    has any device at all, when the codewords with errors are uncorrectable
    and the clean ones stay clean. Otherwise the burst is corrected on the
    device that the live codewords name. A hole codeword explained as a
    poisoned one with that device's error reads poisoned. Holes return no data
    to any requester. The third item is the device corrected, or None.

    Without the rules of left_out_holes a burst whose only errors lie in
    holes is corrected on the lowest device of the intersection, which
    decode_burst_holes never asks of it.
    """
    statuses = []
    devices = frozenset(range(DEVICES))
    live_devices = set()
    erring = False
    any_device = False
    words = [codeword_symbols(data, user, codeword) for codeword in range(CODEWORDS)]
    for codeword in range(CODEWORDS):
        status, named, _ = decode_codeword(words[codeword])
        statuses.append(status)
        if (ignore_mask >> codeword) & 1 or status in (CLEAN, POISONED):
            continue
        hole = bool((hole_mask >> codeword) & 1)
        fits = consistent_devices(words[codeword], hole)
        erring = True
        any_device = any_device or bool(fits)
        devices &= fits
        if not hole and status == CORRECTED:
            live_devices.add(named)
    if not erring:
        return data, tuple(statuses), None
    if not devices:
        if not any_device:
            return data, tuple(statuses), None
        failed = tuple(status if (ignore_mask >> cw) & 1 or status == POISONED
                       else UNCORRECTABLE for cw, status in enumerate(statuses))
        return data, failed, None
    device = min(live_devices) if live_devices else min(devices)
    corrected = data
    for codeword in range(CODEWORDS):
        if (ignore_mask >> codeword) & 1 or statuses[codeword] in (CLEAN, POISONED):
            continue
        s0, _ = syndromes(words[codeword])
        fixed = list(words[codeword])
        fixed[device] ^= s0
        rest = syndromes(fixed)
        statuses[codeword] = CORRECTED if rest == (0, 0) else POISONED
        if device < 8:
            for beat, shift in ((2 * codeword, 0), (2 * codeword + 1, 4)):
                bit = 32 * beat + 4 * device
                corrected &= ~(0xF << bit)
                corrected |= ((fixed[device] >> shift) & 0xF) << bit
    return corrected, tuple(statuses), device


# The model decodes the same stored bursts many times over
@functools.lru_cache(maxsize=1 << 16)
def decode_burst_cached(data, user, failed_device, ignore_mask):
    """Decode a burst: corrected data and per-codeword status.

    The device check fails when the corrections name more than one device or,
    in normal mode, when a correction meets an uncorrectable codeword. Then
    nothing is corrected and every codeword that is not poisoned reads
    uncorrectable. Codewords in ignore_mask keep their own result and take no
    part in the check.
    """
    statuses = []
    devices = set()
    corrected = data
    for codeword in range(CODEWORDS):
        status, device, fixed = decode_codeword(codeword_symbols(data, user, codeword),
                                                failed_device)
        statuses.append(status)
        if status == CORRECTED:
            if not (ignore_mask >> codeword) & 1 and failed_device is None:
                devices.add(device)
            if device < 8:
                for beat, shift in ((2 * codeword, 0), (2 * codeword + 1, 4)):
                    bit = 32 * beat + 4 * device
                    corrected &= ~(0xF << bit)
                    corrected |= ((fixed[device] >> shift) & 0xF) << bit
    stray = any(status == UNCORRECTABLE and not (ignore_mask >> cw) & 1
                for cw, status in enumerate(statuses))
    if len(devices) > 1 or (failed_device is None and stray and devices):
        statuses = [status if (ignore_mask >> cw) & 1 or status == POISONED
                    else UNCORRECTABLE for cw, status in enumerate(statuses)]
        corrected = data
    return corrected, tuple(statuses)


def apply_device_error(data, user, device, pattern):
    """XOR a 16-beat nibble pattern onto one device of a burst."""
    for beat in range(16):
        nibble = (pattern >> (4 * beat)) & 0xF
        if device < 8:
            data ^= nibble << (32 * beat + 4 * device)
        else:
            user ^= nibble << (8 * beat + 4 * (device - 8))
    return data, user


def symbol_error(data, user, codeword, device, error):
    """XOR an 8-bit error onto one symbol of one codeword."""
    pattern = (error & 0xF) << (8 * codeword) | (error >> 4) << (8 * codeword + 4)
    return apply_device_error(data, user, device, pattern)


# ============================================================================
# Self-test against galois, reedsolo and an exhaustive search
# ============================================================================

def single_fix(symbols, table={}):
    """Positions at which one symbol change gives a codeword, by search.

    The checks are linear in the message, so the search compares the check
    residue with the checks of every one-symbol message.
    """
    if not table:
        for position in range(8):
            for error in range(1, 256):
                message = [0] * 8
                message[position] = error
                table.setdefault(tuple(check_symbols(message)), []).append(position)
        for error in range(1, 256):
            table.setdefault((error, 0), []).append(8)
            table.setdefault((0, error), []).append(9)
    expected = check_symbols(symbols[:8])
    residue = (symbols[8] ^ expected[0], symbols[9] ^ expected[1])
    return list(table.get(residue, []))


def uncorrectable_pair(rng, data, user, codeword):
    """Two symbol errors in one codeword that the decoder cannot correct."""
    while True:
        first, second = (int(v) for v in rng.choice(DEVICES, 2, replace=False))
        trial = symbol_error(data, user, codeword, first, int(rng.integers(1, 256)))
        trial = symbol_error(*trial, codeword, second, int(rng.integers(1, 256)))
        if decode_codeword(codeword_symbols(*trial, codeword))[0] == UNCORRECTABLE:
            return trial


def device_check_test(rng):
    failures = 0

    def expect(name, got, statuses, corrected):
        nonlocal failures
        if got != (corrected, statuses):
            print(f"device check, {name}: got {got[1]}, expected {statuses}")
            failures += 1

    for _ in range(50):
        data = int.from_bytes(rng.bytes(64), "little")
        user = encode_user(data, poison_mask=1 << 6)
        device = int(rng.integers(0, DEVICES))
        pattern = 0
        for codeword in range(4):
            pattern |= int(rng.integers(1, 256)) << (8 * codeword)
        faulty = apply_device_error(data, user, device, pattern)
        broken = uncorrectable_pair(rng, *faulty, 5)
        poisoned_only = [CLEAN] * 6 + [POISONED, CLEAN]

        # a correction beside an uncorrectable codeword fails the check
        expect("correction and uncorrectable", decode_burst(*broken),
               [UNCORRECTABLE] * 6 + [POISONED, UNCORRECTABLE], broken[0])

        # the same codeword in the ignore mask leaves the correction alone
        statuses = [CORRECTED] * 4 + [CLEAN, UNCORRECTABLE, POISONED, CLEAN]
        expect("uncorrectable codeword ignored", decode_burst(*broken, ignore_mask=1 << 5),
               statuses, data ^ (broken[0] ^ faulty[0]) if device < 8 else broken[0])

        # an uncorrectable codeword alone leaves the clean ones clean
        alone = uncorrectable_pair(rng, data, user, 5)
        statuses = list(poisoned_only)
        statuses[5] = UNCORRECTABLE
        expect("uncorrectable alone", decode_burst(*alone), statuses, alone[0])

        # corrections on two devices fail the check
        other = (device + 1 + int(rng.integers(0, DEVICES - 1))) % DEVICES
        two = symbol_error(*faulty, 7, other, int(rng.integers(1, 256)))
        expect("two devices", decode_burst(*two),
               [UNCORRECTABLE] * 6 + [POISONED, UNCORRECTABLE], two[0])

        # erasure mode corrects the failed device beside an uncorrectable codeword
        erased = apply_device_error(data, user, device, pattern | 0xA5 << 40)
        erased = symbol_error(*erased, 5, (device + 1) % DEVICES, int(rng.integers(1, 256)))
        statuses = [CORRECTED] * 4 + [CLEAN, UNCORRECTABLE, POISONED, CLEAN]
        corrected, got = decode_burst(*erased, failed_device=device)
        if got != statuses:
            print(f"device check, erasure mode: got {got}, expected {statuses}")
            failures += 1
        elif any((corrected ^ data) >> (64 * codeword) & ((1 << 64) - 1)
                 for codeword in (0, 1, 2, 3, 4, 7)):
            print("device check, erasure mode: data of the corrected codewords is wrong")
            failures += 1
    return failures


def hole_check_test(rng):
    """Cases of the device-set check with a hole mask (Interface 4.9)."""
    failures = 0

    def expect(name, got, statuses, corrected):
        nonlocal failures
        if list(got[1]) != statuses or got[0] != corrected:
            print(f"hole check, {name}: got {got[1]}, expected {statuses}")
            failures += 1

    for _ in range(50):
        data = int.from_bytes(rng.bytes(64), "little")
        user = encode_user(data, poison_mask=1 << 6)
        device = int(rng.integers(0, DEVICES))
        pattern = 0
        for codeword in range(CODEWORDS):
            pattern |= int(rng.integers(1, 256)) << (8 * codeword)
        faulty = apply_device_error(data, user, device, pattern)
        fixed = data if device < 8 else faulty[0]

        # a poisoned hole with the device's error is consistent with that device
        expect("poisoned hole", decode_burst(*faulty, hole_mask=1 << 6),
               [CORRECTED] * 6 + [POISONED, CORRECTED], fixed)
        # the same codeword in a live line fails the check, as without holes
        plain = decode_burst(*faulty)
        if consistent_devices(codeword_symbols(*faulty, 6), False) != {device} \
                and plain[1] != [UNCORRECTABLE] * 8:
            print(f"hole check, poisoned live codeword: got {plain[1]}")
            failures += 1
        # erasure mode does not look at the hole mask
        expect("erasure mode", decode_burst(*faulty, failed_device=device, hole_mask=1 << 6),
               list(decode_burst(*faulty, failed_device=device)[1]),
               decode_burst(*faulty, failed_device=device)[0])

        # a second device in a live codeword empties the intersection
        other = (device + 1 + int(rng.integers(0, DEVICES - 1))) % DEVICES
        two = symbol_error(*faulty, 2, other, int(rng.integers(1, 256)))
        got = decode_burst(*two, hole_mask=1 << 6)
        if consistent_devices(codeword_symbols(*two, 2), False) != {device} \
                and (got[1] != [UNCORRECTABLE] * 8 or got[0] != two[0]):
            print(f"hole check, two devices: got {got[1]}")
            failures += 1

        # errors in holes alone: no live codeword has errors, so every hole
        # with errors is left out (rule 1). Nothing is corrected, no device
        # is named, no record is due and the hole reads uncorrectable with
        # its data as read, whatever devices it fits.
        clean_user = encode_user(data)
        error = int(rng.integers(1, 256))
        alone = symbol_error(data, clean_user, 3, device, error)
        expect("hole alone", decode_burst(*alone, hole_mask=0x0F),
               [CLEAN] * 3 + [UNCORRECTABLE] + [CLEAN] * 4, alone[0])
        if decode_burst_device(*alone, hole_mask=0x0F)[2] is not None \
                or record_syndromes(*alone, 0, 0x0F) is not None \
                or checked_ignore(*alone, None, 0, 0x0F) != 0x08:
            print("hole check, hole alone: a device, a record or a hole kept")
            failures += 1
        # the same codeword live is corrected on the device and named
        pair = syndromes(codeword_symbols(*alone, 3))
        if decode_burst_device(*alone)[2] != device or record_syndromes(*alone) \
                != pair[0] << 8 | pair[1]:
            print("hole check, the hole's codeword live: not corrected on its device")
            failures += 1
        # a poisoned hole with the device's error alone, beside clean live
        # codewords, and a hole with an error beside a poisoned live codeword
        single = apply_device_error(data, user, device, int(rng.integers(1, 256)) << 48)
        expect("poisoned hole alone", decode_burst(*single, hole_mask=1 << 6),
               [CLEAN] * 6 + [UNCORRECTABLE, CLEAN], single[0])
        beside = symbol_error(data, user, 3, device, error)
        expect("hole beside a poisoned live codeword", decode_burst(*beside, hole_mask=0x0F),
               [CLEAN] * 3 + [UNCORRECTABLE, CLEAN, CLEAN, POISONED, CLEAN], beside[0])
        if decode_burst_device(*beside, None, 0, 0x0F)[2] is not None \
                or record_syndromes(*beside, 0, 0x0F) is not None:
            print("hole check, hole beside a poisoned live codeword: corrected or named")
            failures += 1
        # no live codeword outside the ignore mask: holes with errors left out
        low = (1 << 256) - 1
        own = decode_burst(*faulty, ignore_mask=0xF0)
        expect("holes beside ignored codewords alone",
               decode_burst(*faulty, ignore_mask=0xF0, hole_mask=0x0F),
               [UNCORRECTABLE] * 4 + own[1][4:], (own[0] & ~low) | (faulty[0] & low))
        if decode_burst_device(*faulty, None, 0xF0, 0x0F)[2] is not None \
                or record_syndromes(*faulty, 0xF0, 0x0F) is not None:
            print("hole check, holes beside ignored codewords alone: corrected or named")
            failures += 1
        # a clean codeword that a failed check reports uncorrectable is not named
        failed = symbol_error(*symbol_error(*alone, 5, device, 1), 6,
                              (device + 1) % DEVICES, 1)
        first = next(codeword for codeword in range(CODEWORDS)
                     if syndromes(codeword_symbols(*failed, codeword)) != (0, 0))
        pair = syndromes(codeword_symbols(*failed, first))
        if record_syndromes(*failed) != pair[0] << 8 | pair[1]:
            print("hole check, failed check: record names another codeword")
            failures += 1
        # an uncorrectable live codeword alone leaves the clean ones clean
        broken = uncorrectable_pair(rng, data, clean_user, 5)
        expect("uncorrectable alone", decode_burst(*broken, hole_mask=0x0F),
               [CLEAN] * 5 + [UNCORRECTABLE, CLEAN, CLEAN], broken[0])
    return failures


def stale_pair(rng, data, user, codeword):
    """Two symbol errors in one codeword that leave it consistent with no
    device, also as a hole: a stale hole."""
    while True:
        first, second = (int(v) for v in rng.choice(DEVICES, 2, replace=False))
        trial = symbol_error(data, user, codeword, first, int(rng.integers(1, 256)))
        trial = symbol_error(*trial, codeword, second, int(rng.integers(1, 256)))
        if not consistent_devices(codeword_symbols(*trial, codeword), True):
            return trial


def device_pattern(rng, codewords=range(CODEWORDS)):
    """Nibble pattern of one device with a non-zero symbol in each codeword given."""
    pattern = 0
    for codeword in codewords:
        pattern |= int(rng.integers(1, 256)) << (8 * codeword)
    return pattern


def codeword_bits(data, codeword):
    """The 64 data bits of one codeword (beats 2j and 2j+1)."""
    return (data >> (64 * codeword)) & ((1 << 64) - 1)


def turned(burst, codeword, device):
    """True when a hole codeword is consistent with a device other than the
    fault's device (a stale hole that the fault's error made fit one)."""
    fits = consistent_devices(codeword_symbols(*burst, codeword), True)
    return bool(fits) and device not in fits


def uncorrectable_record(burst, ignore, hole):
    """An UNCORRECTABLE record is due: an uncorrectable codeword outside the
    ignore mask and the holes left out."""
    statuses = decode_burst_device(*burst, None, ignore, hole)[1]
    left_out = checked_ignore(*burst, None, ignore, hole)
    return any(status == UNCORRECTABLE for cw, status in enumerate(statuses)
               if not (left_out >> cw) & 1)


def lowest_pair(burst, codewords):
    """S0 and S1 of the first codeword given that has errors, or None."""
    for codeword in codewords:
        pair = syndromes(codeword_symbols(*burst, codeword))
        if pair[0] or pair[1] not in (0, POISON_P):
            return pair[0] << 8 | pair[1]
    return None


def live_rule_test(rng):
    """Cases of the live-codeword rule of normal mode (Interface 4.9)."""
    failures = 0

    def check(name, condition, detail=""):
        nonlocal failures
        if not condition:
            print(f"live rule, {name}{': ' if detail else ''}{detail}")
            failures += 1

    def check_one_live(name, burst, data, device, ignore, hole):
        """One live codeword outside the ignore mask and the fault of device
        in every codeword: corrected on the device, every hole with errors
        that misses it left out (rule 2 or rule 4), and the CORRECTED record
        names the lowest codeword with errors that is not left out."""
        corrected, statuses, named = decode_burst_device(*burst, None, ignore, hole)
        word = next(cw for cw in range(CODEWORDS) if not ((ignore | hole) >> cw) & 1)
        erring = [cw for cw in range(CODEWORDS) if (hole & ~ignore) >> cw & 1
                  and has_errors(codeword_symbols(*burst, cw))]
        misses = sum(1 << cw for cw in erring
                     if device not in consistent_devices(codeword_symbols(*burst, cw), True))
        kept = [cw for cw in range(CODEWORDS) if not ((ignore | misses) >> cw) & 1]
        check(name, named == device and statuses[word] == CORRECTED
              and codeword_bits(corrected, word) == codeword_bits(data, word)
              and all(statuses[cw] == (UNCORRECTABLE if (misses >> cw) & 1
                                       else CORRECTED) or (statuses[cw] == POISONED
                                                           and not (misses >> cw) & 1)
                      for cw in erring)
              and checked_ignore(*burst, None, ignore, hole) == ignore | misses
              and not uncorrectable_record(burst, ignore, hole)
              and record_syndromes(*burst, ignore, hole) == lowest_pair(burst, kept),
              f"{statuses}, device {named}, holes that miss it {misses:02x}")

    def stale_burst(data, user, codewords):
        """The burst with stale holes drawn on the stored codewords, before
        any fault."""
        burst = (data, user)
        for codeword in codewords:
            burst = stale_pair(rng, *burst, codeword)
        return burst

    # The filed case: live codewords 0, 1, 2, 5 and 6, stale holes 3 and 4
    # made before the fault, hole 7, and a fault of one device in every
    # codeword on each device. Draws go on until each device has had faults
    # whose error makes a stale hole consistent with another device.
    live = (0, 1, 2, 5, 6)
    hole = 0x98
    total_turned = 0
    for device in range(DEVICES):
        draws = 0
        turned_here = 0
        while draws < 400 and (draws < 10 or turned_here < 3):
            draws += 1
            data = int.from_bytes(rng.bytes(64), "little")
            stored = stale_burst(data, encode_user(data), (3, 4))
            burst = apply_device_error(*stored, device, device_pattern(rng))
            any_turned = turned(burst, 3, device) or turned(burst, 4, device)
            turned_here += any_turned
            name = f"filed case, device {device}{', stale hole fits another' if any_turned else ''}"
            corrected, statuses, named = decode_burst_device(*burst, None, 0, hole)
            expected = [CORRECTED] * 3 + [UNCORRECTABLE] * 2 + [CORRECTED] * 3
            check(name, list(statuses) == expected and named == device,
                  f"{statuses}, device {named}")
            check(f"{name}, live data",
                  all(codeword_bits(corrected, cw) == codeword_bits(data, cw) for cw in live))
            check(f"{name}, holes 3 and 4 left out, no UNCORRECTABLE record",
                  checked_ignore(*burst, None, 0, hole) == 0x18
                  and not uncorrectable_record(burst, 0, hole))
            check(f"{name}, CORRECTED record",
                  record_syndromes(*burst, 0, hole) == lowest_pair(burst, range(CODEWORDS)))
            # the check that keeps every hole fails the whole burst
            check(f"{name}, old rule",
                  device_set_check(*burst, 0, hole)[1] == (UNCORRECTABLE,) * CODEWORDS)
            # erasure mode does not look at the hole mask
            check(f"{name}, erasure mode",
                  decode_burst(*burst, failed_device=device, hole_mask=hole)
                  == decode_burst(*burst, failed_device=device)
                  and left_out_holes(*burst, 0, hole, device) == 0)
        check(f"filed case, device {device}: no fault makes a stale hole fit another device",
              turned_here >= 3, f"{turned_here} in {draws} draws")
        total_turned += turned_here

        # an error in one live codeword only; the stale holes keep no device
        for codeword in live:
            data = int.from_bytes(rng.bytes(64), "little")
            stored = stale_burst(data, encode_user(data), (3, 4))
            burst = symbol_error(*stored, codeword, device, int(rng.integers(1, 256)))
            corrected, statuses, named = decode_burst_device(*burst, None, 0, hole)
            expected = [CLEAN] * 3 + [UNCORRECTABLE] * 2 + [CLEAN] * 3
            expected[codeword] = CORRECTED
            check(f"one live codeword {codeword}, device {device}",
                  list(statuses) == expected and named == device
                  and all(codeword_bits(corrected, cw) == codeword_bits(data, cw) for cw in live)
                  and not uncorrectable_record(burst, 0, hole), f"{statuses}, device {named}")
            pair = syndromes(codeword_symbols(*burst, codeword))
            check(f"one live codeword {codeword}, device {device}, record",
                  record_syndromes(*burst, 0, hole) == pair[0] << 8 | pair[1])

        # an error in one stale hole only: the live codewords are clean, so
        # every hole with errors is left out (rule 1), also when the error
        # makes the hole fit a device; errors are drawn until one does
        for codeword in (3, 4):
            data = int.from_bytes(rng.bytes(64), "little")
            stored = stale_burst(data, encode_user(data), (3, 4))
            for error in rng.permutation(np.arange(1, 256)):
                burst = symbol_error(*stored, codeword, device, int(error))
                if consistent_devices(codeword_symbols(*burst, codeword), True):
                    break
            fits = consistent_devices(codeword_symbols(*burst, codeword), True)
            corrected, statuses, named = decode_burst_device(*burst, None, 0, hole)
            check(f"error in stale hole {codeword} that fits devices {sorted(fits)}, "
                  f"device {device}",
                  bool(fits) and named is None and corrected == burst[0]
                  and list(statuses) == [CLEAN] * 3 + [UNCORRECTABLE] * 2 + [CLEAN] * 3
                  and checked_ignore(*burst, None, 0, hole) == 0x18
                  and record_syndromes(*burst, 0, hole) is None
                  and not uncorrectable_record(burst, 0, hole), f"{statuses}, device {named}")
    check("filed case: faults that make a stale hole fit another device",
          total_turned >= 3 * DEVICES, f"{total_turned}")

    for _ in range(20):
        data = int.from_bytes(rng.bytes(64), "little")
        user = encode_user(data)
        device = int(rng.integers(0, DEVICES))

        # stale holes and no other error: clean, no record
        burst = stale_burst(data, user, (3, 4))
        corrected, statuses, named = decode_burst_device(*burst, None, 0, hole)
        check("stale holes alone",
              list(statuses) == [CLEAN] * 3 + [UNCORRECTABLE] * 2 + [CLEAN] * 3
              and named is None and corrected == burst[0]
              and not uncorrectable_record(burst, 0, hole)
              and record_syndromes(*burst, 0, hole) is None, f"{statuses}")
        # without the hole mask the same codewords are live and uncorrectable
        check("stale codewords as live ones",
              record_syndromes(*burst) is not None and uncorrectable_record(burst, 0, 0))

        # stale holes beside a marked line in the ignore mask, two live
        # codewords or more left
        marked_user = encode_user(data, poison_mask=1 << 5)
        stored = stale_burst(data, marked_user, (3, 4))
        burst = apply_device_error(*stored, device, device_pattern(rng))
        corrected, statuses, named = decode_burst_device(*burst, None, 1 << 5, hole)
        check("stale holes and an ignore mask",
              [statuses[cw] for cw in (0, 1, 2, 3, 4, 6, 7)]
              == [CORRECTED] * 3 + [UNCORRECTABLE] * 2 + [CORRECTED] * 2
              and named == device
              and checked_ignore(*burst, None, 1 << 5, hole) == 0x38
              and not uncorrectable_record(burst, 1 << 5, hole), f"{statuses}, device {named}")
        check("stale holes and an ignore mask, record",
              record_syndromes(*burst, 1 << 5, hole) == lowest_pair(burst, range(CODEWORDS)))
        # holes in the ignore mask are ignored codewords, not left out
        ignored = decode_burst_device(*burst, None, 0x38, hole)
        check("stale holes in the ignore mask",
              ignored[2] == named and ignored[0] & ~(((1 << 192) - 1) << 192) == corrected
              & ~(((1 << 192) - 1) << 192)
              and all(ignored[1][cw] == statuses[cw] for cw in (0, 1, 2, 6, 7))
              and left_out_holes(*burst, 0x38, hole) == 0)

        # One live codeword (0) outside the ignore mask beside stale hole 3
        # and clean holes. The clean holes carry the fault's error and fit its
        # device, so the stale hole is left out by rule 2 or rule 4 unless it
        # fits the device too, and the burst is corrected on the device.
        stored = stale_burst(data, user, (3,))
        burst = apply_device_error(*stored, device, device_pattern(rng))
        check_one_live(f"one live codeword beside a stale hole, device {device}",
                       burst, data, device, 0, 0xFE)
        # an ignore mask that leaves one live codeword: live codewords 0 and
        # 5, 5 marked, stale holes 3 and 4 and clean holes 1, 2, 6 and 7
        stored = stale_burst(data, marked_user, (3, 4))
        burst = apply_device_error(*stored, device, device_pattern(rng))
        check_one_live(f"an ignore mask that leaves one live codeword, device {device}",
                       burst, data, device, 1 << 5, 0xDE)
        # the same layout with codeword 5 live and unmarked: corrected
        stored = stale_burst(data, user, (3, 4))
        burst = apply_device_error(*stored, device, device_pattern(rng))
        corrected, statuses, named = decode_burst_device(*burst, None, 0, 0xDE)
        check("the same burst with two live codewords",
              named == device and statuses[0] == CORRECTED
              and codeword_bits(corrected, 0) == codeword_bits(data, 0)
              and checked_ignore(*burst, None, 0, 0xDE) & 0x18 == 0x18, f"{statuses}")

        # the live codewords disagree: every hole with errors is left out,
        # also one that fits a live codeword's device, and the live codewords
        # alone fail the check
        other = (device + 1 + int(rng.integers(0, DEVICES - 1))) % DEVICES
        stored = stale_burst(data, user, (3, 4))
        burst = apply_device_error(*stored, device, device_pattern(rng, (0, 7)))
        burst = symbol_error(*burst, 1, other, int(rng.integers(1, 256)))
        corrected, statuses, named = decode_burst_device(*burst, None, 0, hole)
        check("live codewords that disagree",
              list(statuses) == [UNCORRECTABLE] * CODEWORDS and named is None
              and checked_ignore(*burst, None, 0, hole) == 0x98
              and uncorrectable_record(burst, 0, hole)
              and record_syndromes(*burst, 0, hole) == lowest_pair(burst, (0, 1, 2, 5, 6)),
              f"{statuses}, left out {checked_ignore(*burst, None, 0, hole):02x}")
        # a live codeword with errors that fit no device also empties the
        # live intersection; a hole that fits the other live codeword's
        # device is left out and not named
        broken = uncorrectable_pair(rng, data, user, 2)
        burst = apply_device_error(*broken, device, device_pattern(rng, (3, 5)))
        corrected, statuses, named = decode_burst_device(*burst, None, 0, 0x18)
        check("an uncorrectable live codeword",
              [statuses[cw] for cw in (0, 1, 2, 5, 6, 7)] == [UNCORRECTABLE] * 6
              and named is None and checked_ignore(*burst, None, 0, 0x18) == 0x08
              and record_syndromes(*burst, 0, 0x18) == lowest_pair(burst, (2,)),
              f"{statuses}")

        # A fault that leaves every live codeword clean, in clean hole 7 and
        # stale hole 3: every hole with errors is left out (rule 1), whatever
        # devices the holes fit. The live codewords read clean, nothing is
        # corrected and no record is due.
        stored = stale_burst(data, user, (3, 4))
        burst = apply_device_error(*stored, device, device_pattern(rng, (3, 7)))
        corrected, statuses, named = decode_burst_device(*burst, None, 0, hole)
        check("fault in the holes alone",
              [statuses[cw] for cw in live] == [CLEAN] * 5 and named is None
              and [statuses[cw] for cw in (3, 4, 7)] == [UNCORRECTABLE] * 3
              and corrected == burst[0]
              and checked_ignore(*burst, None, 0, hole) == 0x98
              and record_syndromes(*burst, 0, hole) is None
              and not uncorrectable_record(burst, 0, hole), f"{statuses}, {named}")

    # Random layouts: a fault of one device in every codeword, after stale
    # holes. With at least two live codewords outside the ignore mask it is
    # corrected on its device. With one it is corrected, unless a hole fits
    # another device and no hole with errors fits the fault's device; the
    # check then fails, the limit of one live codeword. With none, nothing
    # is corrected and every hole with errors is left out.
    counts = collections.Counter()
    for _ in range(1000):
        data = int.from_bytes(rng.bytes(64), "little")
        hole = int(rng.integers(1, 255))
        ignore = (0xFF ^ hole) & int(rng.integers(0, 256)) if rng.integers(0, 3) == 0 else 0
        stale = [cw for cw in range(CODEWORDS) if (hole >> cw) & 1 and rng.integers(0, 2)]
        stored = stale_burst(data, encode_user(data, poison_mask=ignore), stale)
        device = int(rng.integers(0, DEVICES))
        burst = apply_device_error(*stored, device, device_pattern(rng))
        live_words = [cw for cw in range(CODEWORDS) if not ((hole | ignore) >> cw) & 1]
        erring = {cw: consistent_devices(codeword_symbols(*burst, cw), True)
                  for cw in range(CODEWORDS)
                  if (hole & ~ignore) >> cw & 1 and has_errors(codeword_symbols(*burst, cw))}
        corrected, statuses, named = decode_burst_device(*burst, None, ignore, hole)
        name = f"random layout {hole:02x}/{ignore:02x}, device {device}"
        if len(live_words) >= 2:
            counts["two"] += 1
            check(name, named == device
                  and all(statuses[cw] == CORRECTED
                          and codeword_bits(corrected, cw) == codeword_bits(data, cw)
                          for cw in live_words)
                  and not uncorrectable_record(burst, ignore, hole), f"{statuses}, {named}")
        elif len(live_words) == 1:
            if any(fits and device not in fits for fits in erring.values()) \
                    and not any(device in fits for fits in erring.values()):
                counts["one, check fails"] += 1
                kept = [cw for cw in range(CODEWORDS)
                        if not (ignore >> cw) & 1 and erring.get(cw, True)]
                check(f"{name}, one live codeword, a hole fits another device alone",
                      named is None and corrected == burst[0]
                      and all(statuses[cw] == UNCORRECTABLE for cw in range(CODEWORDS)
                              if not (ignore >> cw) & 1)
                      and uncorrectable_record(burst, ignore, hole)
                      and record_syndromes(*burst, ignore, hole) == lowest_pair(burst, kept),
                      f"{statuses}, {named}")
            else:
                counts["one, corrected"] += 1
                check_one_live(f"{name}, one live codeword", burst, data, device, ignore, hole)
        else:
            counts["none"] += 1
            left = sum(1 << cw for cw in erring)
            check(f"{name}, no live codeword",
                  named is None and all(statuses[cw] == UNCORRECTABLE for cw in erring)
                  and checked_ignore(*burst, None, ignore, hole) == ignore | left
                  and record_syndromes(*burst, ignore, hole) is None
                  and not uncorrectable_record(burst, ignore, hole), f"{statuses}, {named}")
    check("random layouts of each kind", counts["two"] >= 500 and counts["one, corrected"] >= 40
          and counts["none"] >= 10, f"{dict(counts)}")
    return failures


def hole_rules_test(rng):
    """Cases of the rules that leave a hole out of the check (Interface 4.9):
    one live codeword beside stale holes, every live codeword clean beside a
    stale hole that a fault makes fit another device, a hole that fits two
    devices, and the other holes that rule 4 looks at."""
    failures = 0

    def check(name, condition, detail=""):
        nonlocal failures
        if not condition:
            print(f"hole rules, {name}{': ' if detail else ''}{detail}")
            failures += 1

    def stale(data, user, codewords):
        burst = (data, user)
        for codeword in codewords:
            burst = stale_pair(rng, *burst, codeword)
        return burst

    def fits(burst, codeword):
        return consistent_devices(codeword_symbols(*burst, codeword), True)

    def pair_of(burst, codeword):
        s0, s1 = syndromes(codeword_symbols(*burst, codeword))
        return s0 << 8 | s1

    # Live granule 0, stale holes 1 and 2 made before the fault, clean holes
    # 3 to 7, and a fault of one device in every codeword. The clean holes
    # then fit the device, a stale hole that fits no device goes by rule 2
    # and one that fits another device by rule 4: corrected on the device
    # with a CORRECTED record. Draws go on until each device has had faults
    # that make a stale hole fit another device.
    for device in range(DEVICES):
        draws = turned_here = 0
        while draws < 400 and (draws < 10 or turned_here < 2):
            draws += 1
            data = int.from_bytes(rng.bytes(64), "little")
            stored = stale(data, encode_user(data), (1, 2))
            burst = apply_device_error(*stored, device, device_pattern(rng))
            misses = sum(1 << cw for cw in (1, 2) if device not in fits(burst, cw))
            turned_here += any(fits(burst, cw) and device not in fits(burst, cw)
                               for cw in (1, 2))
            corrected, statuses, named = decode_burst_device(*burst, None, 0, 0xFE)
            name = f"one live codeword beside stale holes, device {device}"
            check(name, named == device and statuses[0] == CORRECTED
                  and codeword_bits(corrected, 0) == codeword_bits(data, 0)
                  and all(statuses[cw] == CORRECTED for cw in range(3, CODEWORDS))
                  and all(statuses[cw] == UNCORRECTABLE if (misses >> cw) & 1
                          else statuses[cw] in (CORRECTED, POISONED) for cw in (1, 2)),
                  f"{statuses}, device {named}")
            check(f"{name}, records", checked_ignore(*burst, None, 0, 0xFE) == misses
                  and record_syndromes(*burst, 0, 0xFE) == pair_of(burst, 0)
                  and not uncorrectable_record(burst, 0, 0xFE))
            # the check that keeps every hole fails the burst
            check(f"{name}, every hole kept",
                  (device_set_check(*burst, 0, 0xFE)[1] == (UNCORRECTABLE,) * CODEWORDS)
                  == bool(misses))
        check(f"one live codeword beside stale holes, device {device}: no fault makes a "
              "stale hole fit another device", turned_here >= 2, f"{turned_here} in {draws}")

    # Live codewords 0, 1, 2, 5 and 6, stale holes 3 and 4, clean hole 7,
    # and a fault of one device in codewords 3 and 7 alone whose error makes
    # hole 3 fit another device. Every hole with errors is left out (rule
    # 1): the live codewords read clean, with no record and no count.
    disjoint = 0
    for device in range(DEVICES):
        for _ in range(10):
            data = int.from_bytes(rng.bytes(64), "little")
            stored = stale(data, encode_user(data), (3, 4))
            for error in rng.permutation(np.arange(1, 256)):
                burst = symbol_error(*stored, 3, device, int(error))
                if fits(burst, 3) and device not in fits(burst, 3):
                    break
            burst = symbol_error(*burst, 7, device, int(rng.integers(1, 256)))
            corrected, statuses, named = decode_burst_device(*burst, None, 0, 0x98)
            name = f"live codewords clean, hole 3 fits {sorted(fits(burst, 3))}, device {device}"
            check(name, bool(fits(burst, 3)) and device not in fits(burst, 3)
                  and named is None and corrected == burst[0]
                  and [statuses[cw] for cw in (0, 1, 2, 5, 6)] == [CLEAN] * 5
                  and [statuses[cw] for cw in (3, 4, 7)] == [UNCORRECTABLE] * 3
                  and all(codeword_bits(corrected, cw) == codeword_bits(data, cw)
                          for cw in (0, 1, 2, 5, 6)), f"{statuses}, device {named}")
            check(f"{name}, records", checked_ignore(*burst, None, 0, 0x98) == 0x98
                  and record_syndromes(*burst, 0, 0x98) is None
                  and not uncorrectable_record(burst, 0, 0x98))
            # holes 3 and 7 kept, as the rule of the live intersection alone
            # kept them, fail the check when they share no device
            if not fits(burst, 3) & fits(burst, 7):
                disjoint += 1
                check(f"{name}, holes 3 and 7 kept",
                      device_set_check(*burst, 0x10, 0x98)[1][0] == UNCORRECTABLE)
    check("live codewords clean: holes 3 and 7 that share no device", disjoint >= 50,
          f"{disjoint}")

    # A hole that fits two devices: live codewords 0 to 6 clean, an error e
    # of device k in hole 7 alone with e (X_k + X_j) = P, so that the hole
    # fits k as a plain error and j as a poisoned codeword. Rule 1 leaves it
    # out and nothing is corrected or counted. When device k then fails
    # whole, the live codewords name k and the burst is corrected on k.
    for k in range(DEVICES):
        for j in range(DEVICES):
            if j == k:
                continue
            error = gf_div(POISON_P, locator(k) ^ locator(j))
            data = int.from_bytes(rng.bytes(64), "little")
            user = encode_user(data)
            burst = symbol_error(data, user, 7, k, error)
            corrected, statuses, named = decode_burst_device(*burst, None, 0, 0x80)
            name = f"hole that fits devices {j} and {k}"
            check(name, fits(burst, 7) == {j, k} and named is None and corrected == burst[0]
                  and list(statuses) == [CLEAN] * 7 + [UNCORRECTABLE]
                  and checked_ignore(*burst, None, 0, 0x80) == 0x80
                  and record_syndromes(*burst, 0, 0x80) is None
                  and not uncorrectable_record(burst, 0, 0x80), f"{statuses}, device {named}")
            whole = apply_device_error(data, user, k,
                                       device_pattern(rng, range(7)) | error << 56)
            corrected, statuses, named = decode_burst_device(*whole, None, 0, 0x80)
            check(f"{name}, then device {k} fails whole",
                  named == k and list(statuses) == [CORRECTED] * CODEWORDS
                  and all(codeword_bits(corrected, cw) == codeword_bits(data, cw)
                          for cw in range(7))
                  and checked_ignore(*whole, None, 0, 0x80) == 0
                  and record_syndromes(*whole, 0, 0x80) == pair_of(whole, 0),
                  f"{statuses}, device {named}")

    # Live codeword 0 with an error of device d, hole 1 with an error that
    # fits devices without d, holes 2 to 7 otherwise clean. Rule 4 leaves
    # hole 1 out only when another hole with errors fits d; a clean or
    # poisoned hole, or one that fits no device, does not.
    for device in range(DEVICES):
        data = int.from_bytes(rng.bytes(64), "little")
        user = encode_user(data)
        marked = encode_user(data, poison_mask=1 << 2)
        other = (device + 1 + int(rng.integers(0, DEVICES - 1))) % DEVICES
        while True:
            errors = [int(v) for v in rng.integers(1, 256, 3)]
            base = symbol_error(data, user, 0, device, errors[0])
            base = symbol_error(*base, 1, other, errors[1])
            if device not in fits(base, 1):
                break
        name = f"one live codeword of device {device}, hole 1 fits {sorted(fits(base, 1))}"

        def failed_check(burst, ignored):
            corrected, statuses, named = decode_burst_device(*burst, None, 0, 0xFE)
            return (named is None and corrected == burst[0]
                    and all(statuses[cw] == UNCORRECTABLE for cw in range(CODEWORDS)
                            if decode_codeword(codeword_symbols(*burst, cw))[0] != POISONED)
                    and checked_ignore(*burst, None, 0, 0xFE) == ignored
                    and uncorrectable_record(burst, 0, 0xFE)
                    and record_syndromes(*burst, 0, 0xFE) == pair_of(burst, 0))

        def corrected_on(burst, ignored, hole_status):
            corrected, statuses, named = decode_burst_device(*burst, None, 0, 0xFE)
            return (named == device and statuses[0] == CORRECTED
                    and codeword_bits(corrected, 0) == codeword_bits(data, 0)
                    and statuses[2] == hole_status
                    and all(statuses[cw] == UNCORRECTABLE for cw in range(CODEWORDS)
                            if (ignored >> cw) & 1)
                    and checked_ignore(*burst, None, 0, 0xFE) == ignored
                    and not uncorrectable_record(burst, 0, 0xFE)
                    and record_syndromes(*burst, 0, 0xFE) == pair_of(burst, 0))

        # hole 2 with an error of device d: rule 4
        check(f"{name}, hole 2 fits it", corrected_on(
            symbol_error(*base, 2, device, errors[2]), 0x02, CORRECTED))
        # hole 2 poisoned with an error of device d fits d as j: rule 4
        poisoned = symbol_error(*symbol_error(*symbol_error(data, marked, 0, device, errors[0]),
                                              1, other, errors[1]), 2, device, errors[2])
        check(f"{name}, poisoned hole 2 fits it",
              device in fits(poisoned, 2) and corrected_on(poisoned, 0x02, POISONED))
        # no other hole with errors: the limit of one live codeword
        check(f"{name}, no other hole with errors", failed_check(base, 0))
        # hole 2 poisoned and without errors corroborates nothing
        poisoned = symbol_error(*symbol_error(data, marked, 0, device, errors[0]),
                                1, other, errors[1])
        check(f"{name}, poisoned hole 2 without errors", failed_check(poisoned, 0))
        # hole 2 stale: left out by rule 2, and it corroborates nothing
        check(f"{name}, stale hole 2", failed_check(stale(*base, (2,)), 0x04))
        # hole 1 stale instead, no other error: rule 2 alone
        alone = stale(*symbol_error(data, user, 0, device, errors[0]), (1,))
        corrected, statuses, named = decode_burst_device(*alone, None, 0, 0xFE)
        check(f"one live codeword of device {device}, stale hole 1",
              named == device and list(statuses) == [CORRECTED, UNCORRECTABLE] + [CLEAN] * 6
              and codeword_bits(corrected, 0) == codeword_bits(data, 0)
              and checked_ignore(*alone, None, 0, 0xFE) == 0x02
              and record_syndromes(*alone, 0, 0xFE) == pair_of(alone, 0), f"{statuses}")
    return failures


def self_test(count=1000, seed=7):
    failures = 0
    try:
        import galois
        import reedsolo
    except ImportError as missing:
        print(f"cannot check the codec: {missing}")
        return 1

    field = galois.GF(2**8, irreducible_poly=FIELD_POLY, primitive_element=2)
    # RS(10,8) is the (255,253) code shortened to eight message symbols
    code = galois.ReedSolomon(255, 253, c=0, field=field)
    codec = reedsolo.RSCodec(nsym=2, nsize=255, fcr=0, prim=FIELD_POLY, generator=2, c_exp=8)
    rng = np.random.default_rng(seed)

    # galois encodes the whole set in one call, as one call per message is slow
    messages = rng.integers(0, 256, (count, 8))
    encoded = code.encode(field(messages))
    for index in range(count):
        message = [int(v) for v in messages[index]]
        mine = message + check_symbols(message)
        theirs = [int(v) for v in encoded[index]]
        other = list(codec.encode(bytes(message)))
        if mine != theirs or mine != other:
            print(f"encode {message}: {mine} galois {theirs} reedsolo {other}")
            failures += 1
        s0, s1 = syndromes(mine)
        if s0 or s1:
            print(f"codeword {mine} has syndromes {s0} {s1}")
            failures += 1

        # every single-symbol error is corrected and named
        position = int(rng.integers(0, 10))
        error = int(rng.integers(1, 256))
        bad = list(mine)
        bad[position] ^= error
        status, device, fixed = decode_codeword(bad)
        if status != CORRECTED or device != position or fixed != mine:
            print(f"single error at {position} gives {status} {device}")
            failures += 1
        try:
            repaired = list(codec.decode(bytes(bad))[1])
            if repaired != mine:
                print("reedsolo repairs differently")
                failures += 1
        except reedsolo.ReedSolomonError:
            print("reedsolo fails on a single error")
            failures += 1

        # poison is never corrected, and survives an erasure of any device
        poisoned = mine[:8] + [mine[8] ^ POISON_E, mine[9] ^ POISON_E]
        if decode_codeword(poisoned)[0] != POISONED:
            print("poison not reported")
            failures += 1
        failed = int(rng.integers(0, 10))
        erased = list(poisoned)
        erased[failed] ^= int(rng.integers(1, 256))
        if decode_codeword(erased, failed)[0] != POISONED:
            print(f"poison lost in erasure mode on device {failed}")
            failures += 1
        clean_erased = list(mine)
        clean_erased[failed] ^= int(rng.integers(0, 256))
        status, _, fixed = decode_codeword(clean_erased, failed)
        if status not in (CLEAN, CORRECTED) or fixed != mine:
            print(f"erasure of device {failed} not corrected")
            failures += 1

    # correction only where exactly one symbol change gives a codeword
    for trial in range(3000):
        message = [int(v) for v in rng.integers(0, 256, 8)]
        bad = message + check_symbols(message)
        errors = 1 + trial % 3
        for position in rng.choice(DEVICES, errors, replace=False):
            bad[int(position)] ^= int(rng.integers(1, 256))
        if trial == 0:
            bad = message + check_symbols(message)
            bad[3] ^= 0x01
            bad[4] ^= 0x02
        status, device, _ = decode_codeword(bad)
        found = single_fix(bad)
        expected = (CORRECTED, found[0]) if len(found) == 1 else (UNCORRECTABLE, None)
        if status == POISONED and not found:
            continue
        if (status, device) != expected:
            print(f"symbols {bad}: decoded {status} {device}, search gives {found}")
            failures += 1

    failures += device_check_test(rng)
    failures += hole_check_test(rng)
    failures += live_rule_test(rng)
    failures += hole_rules_test(rng)

    # burst layout: one device fault is one symbol in every codeword
    for device in range(DEVICES):
        data = int.from_bytes(rng.bytes(64), "little")
        user = encode_user(data)
        pattern = int.from_bytes(rng.bytes(8), "little") | 1
        bad_data, bad_user = apply_device_error(data, user, device, pattern)
        corrected, statuses = decode_burst(bad_data, bad_user)
        if corrected != data or UNCORRECTABLE in statuses or POISONED in statuses:
            print(f"device {device} fault not corrected in a burst: {statuses}")
            failures += 1
        corrected, statuses = decode_burst(bad_data, bad_user, failed_device=device)
        if corrected != data or UNCORRECTABLE in statuses:
            print(f"device {device} fault not corrected in erasure mode")
            failures += 1

    # zero data has zero check bytes
    if encode_user(0) != 0:
        print("zero data has non-zero check bytes")
        failures += 1
    return failures


if __name__ == "__main__":
    errors = self_test()
    print("TEST PASSED" if errors == 0 else f"TEST FAILED ({errors} errors)")
    sys.exit(1 if errors else 0)
