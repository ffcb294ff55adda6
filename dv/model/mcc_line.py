#!/usr/bin/env python3
# ============================================================================
# mcc_line.py : reference line encodings and packing
# ============================================================================

import sys

import numpy as np

LINE_BYTES = 64
GRANULE_BYTES = 8

# code: (base bytes, delta bytes, delta count, granules); code 7 is raw
ENCODINGS = {
    0: (0, 0, 0, 0),
    1: (8, 0, 0, 1),
    2: (8, 1, 8, 2),
    3: (8, 2, 8, 3),
    4: (8, 4, 8, 5),
    5: (4, 1, 16, 3),
    6: (4, 2, 16, 5),
    7: (0, 0, 0, 8),
}

GRANULES = {code: entry[3] for code, entry in ENCODINGS.items()}

_SIGNED = {1: np.int8, 2: np.int16, 4: np.int32}


def granules(code):
    return GRANULES[code]


def _as_line(data):
    raw = bytes(data)
    if len(raw) != LINE_BYTES:
        raise ValueError(f"line must be {LINE_BYTES} bytes, got {len(raw)}")
    return raw


def _words(raw, base_bytes):
    kind = np.uint64 if base_bytes == 8 else np.uint32
    return np.frombuffer(raw, dtype=np.dtype(kind).newbyteorder("<"))


def _deltas(words):
    # Wrapped difference against word 0, viewed as signed of the word width
    with np.errstate(over="ignore"):
        diff = words - words[0]
    return diff.view(np.int64 if words.dtype.itemsize == 8 else np.int32)


def fits(raw, code):
    """True when the line can be stored exactly in the given encoding."""
    raw = _as_line(raw)
    if code == 0:
        return not any(raw)
    if code == 7:
        return True
    base_bytes, delta_bytes, _, _ = ENCODINGS[code]
    words = _words(raw, base_bytes)
    if code == 1:
        return bool(np.all(words == words[0]))
    deltas = _deltas(words)
    info = np.iinfo(_SIGNED[delta_bytes])
    return bool(np.all((deltas >= info.min) & (deltas <= info.max)))


def pack(raw, code):
    """Stored bytes of a line in one encoding, padded to whole granules."""
    raw = _as_line(raw)
    if not fits(raw, code):
        raise ValueError(f"line does not fit encoding {code}")
    base_bytes, delta_bytes, _, count = ENCODINGS[code]
    if code == 0:
        return b""
    if code == 7:
        return raw
    words = _words(raw, base_bytes)
    out = bytearray(raw[:base_bytes])
    if code != 1:
        deltas = _deltas(words).astype(_SIGNED[delta_bytes])
        out += deltas.astype(np.dtype(_SIGNED[delta_bytes]).newbyteorder("<")).tobytes()
    out += bytes(count * GRANULE_BYTES - len(out))
    return bytes(out)


def encode_line(data):
    """Return (code, packed bytes) with the fewest granules, ties to the lowest code."""
    raw = _as_line(data)
    best = None
    for code in range(8):
        if fits(raw, code) and (best is None or GRANULES[code] < GRANULES[best]):
            best = code
    return best, pack(raw, best)


def decode_line(code, packed):
    """Expand stored bytes back to the 64-byte line."""
    packed = bytes(packed)
    base_bytes, delta_bytes, delta_count, count = ENCODINGS[code]
    if len(packed) < count * GRANULE_BYTES:
        raise ValueError(f"code {code} needs {count} granules, got {len(packed)} bytes")
    if code == 0:
        return bytes(LINE_BYTES)
    if code == 7:
        return packed[:LINE_BYTES]
    if code == 1:
        return packed[:8] * 8
    kind = np.uint64 if base_bytes == 8 else np.uint32
    wide = np.int64 if base_bytes == 8 else np.int32
    base = np.frombuffer(packed[:base_bytes], dtype=np.dtype(kind).newbyteorder("<"))[0]
    delta_type = np.dtype(_SIGNED[delta_bytes]).newbyteorder("<")
    stop = base_bytes + delta_bytes * delta_count
    deltas = np.frombuffer(packed[base_bytes:stop], dtype=delta_type)
    with np.errstate(over="ignore"):
        words = deltas.astype(wide).view(kind) + kind(base)
    return words.astype(np.dtype(kind).newbyteorder("<")).tobytes()


def place(burst, first_granule, packed):
    """Return a 64-byte burst with a packed line written at its first granule."""
    out = bytearray(burst)
    start = first_granule * GRANULE_BYTES
    if start + len(packed) > LINE_BYTES:
        raise ValueError("line crosses the burst")
    out[start:start + len(packed)] = packed
    return bytes(out)


def extract(burst, first_granule, code):
    """Decode the line stored at a granule of a 64-byte burst."""
    start = first_granule * GRANULE_BYTES
    return decode_line(code, burst[start:start + GRANULES[code] * GRANULE_BYTES])


# ============================================================================
# Self-test
# ============================================================================

def _words_to_line(values, width):
    return b"".join(int(v % (1 << (8 * width))).to_bytes(width, "little") for v in values)


def _fits_scalar(raw, code):
    # Independent fit check with Python integers
    if code == 0:
        return raw == bytes(LINE_BYTES)
    if code == 7:
        return True
    width = ENCODINGS[code][0]
    modulus = 1 << (8 * width)
    words = [int.from_bytes(raw[i:i + width], "little") for i in range(0, LINE_BYTES, width)]
    if code == 1:
        return len(set(words)) == 1
    delta_bits = 8 * ENCODINGS[code][1]
    for word in words:
        diff = (word - words[0]) % modulus
        signed = diff - modulus if diff >= modulus // 2 else diff
        if not -(1 << (delta_bits - 1)) <= signed < (1 << (delta_bits - 1)):
            return False
    return True


def _directed():
    cases = []

    # zero and repeated word
    cases.append((bytes(64), 0, b""))
    rep = bytes(range(1, 9))
    cases.append((rep * 8, 1, rep))

    # 8-byte base, one-byte deltas, including a wrap below zero
    base = 0x1122334455667788
    values = [base + d for d in (0, 1, -1, 127, -128, 5, 0, 2)]
    packed = base.to_bytes(8, "little") + bytes([0, 1, 0xFF, 0x7F, 0x80, 5, 0, 2])
    cases.append((_words_to_line(values, 8), 2, packed))

    # 8-byte base, two-byte deltas
    values = [base + d for d in (0, 300, -300, 32767, -32768, 0, 1, 2)]
    packed = base.to_bytes(8, "little") + b"".join(
        (d % 65536).to_bytes(2, "little") for d in (0, 300, -300, 32767, -32768, 0, 1, 2))
    cases.append((_words_to_line(values, 8), 3, packed))

    # 8-byte base, four-byte deltas
    deltas = (0, 1 << 20, -(1 << 31), (1 << 31) - 1, 7, -9, 70000, 0)
    values = [base + d for d in deltas]
    packed = base.to_bytes(8, "little") + b"".join(
        (d % (1 << 32)).to_bytes(4, "little") for d in deltas)
    cases.append((_words_to_line(values, 8), 4, packed + bytes(40 - len(packed))))

    # 4-byte base, one-byte deltas (high halves differ, so no 8-byte code fits)
    base4 = 0x80000010
    deltas = [((i * 37) % 256) - 128 for i in range(16)]
    deltas[0] = 0
    deltas[1] = 100
    values = [base4 + d for d in deltas]
    packed = base4.to_bytes(4, "little") + bytes(d % 256 for d in deltas)
    cases.append((_words_to_line(values, 4), 5, packed + bytes(24 - len(packed))))

    # 4-byte base, two-byte deltas with a 32-bit wrap
    base4 = 0xFFFFFF00
    deltas = [0, 0x100, -0x7000, 0x7FFF, 3, -3, 0x1234, -0x1234, 0, 9, 8, 7, 6, 5, 4, 0x4000]
    values = [base4 + d for d in deltas]
    packed = base4.to_bytes(4, "little") + b"".join((d % 65536).to_bytes(2, "little") for d in deltas)
    cases.append((_words_to_line(values, 4), 6, packed + bytes(40 - len(packed))))

    # raw
    raw = bytes((i * 73 + 11) % 256 for i in range(64))
    cases.append((raw, 7, raw))
    return cases


def _random_line(rng):
    kind = rng.integers(0, 10)
    if kind == 0:
        return bytes(64)
    if kind == 1:
        return rng.bytes(8) * 8
    if kind in (2, 3, 4, 5):
        width = 8 if kind in (2, 3) else 4
        span = int(rng.choice([1, 2, 4, 8, 16, 31, 32, 33]))
        base = int.from_bytes(rng.bytes(width), "little")
        count = LINE_BYTES // width
        deltas = rng.integers(-(1 << (span - 1)), 1 << (span - 1), size=count, dtype=np.int64)
        deltas[0] = 0
        return _words_to_line([base + int(d) for d in deltas], width)
    if kind == 6:
        line = bytearray(64)
        line[int(rng.integers(0, 64))] = int(rng.integers(1, 256))
        return bytes(line)
    return rng.bytes(64)


def self_test(count=4000, seed=1):
    failures = 0

    for line, code, packed in _directed():
        got = encode_line(line)
        if got != (code, packed):
            print(f"directed code {code}: got {got[0]} {got[1].hex()} expected {packed.hex()}")
            failures += 1
        if decode_line(code, packed) != line:
            print(f"directed code {code}: decode mismatch")
            failures += 1

    rng = np.random.default_rng(seed)
    seen = set()
    for _ in range(count):
        line = _random_line(rng)
        code, packed = encode_line(line)
        seen.add(code)
        expected = min((c for c in range(8) if _fits_scalar(line, c)),
                       key=lambda c: (GRANULES[c], c))
        if code != expected:
            print(f"choice: {line.hex()} got {code} expected {expected}")
            failures += 1
        if len(packed) != GRANULES[code] * GRANULE_BYTES:
            print(f"length: code {code} packed {len(packed)} bytes")
            failures += 1
        if decode_line(code, packed) != line:
            print(f"round trip: {line.hex()} code {code}")
            failures += 1
        for other in range(8):
            if fits(line, other) != _fits_scalar(line, other):
                print(f"fit: {line.hex()} code {other}")
                failures += 1
            elif fits(line, other) and decode_line(other, pack(line, other)) != line:
                print(f"round trip: {line.hex()} forced code {other}")
                failures += 1

    # placement in a burst
    burst = bytes(64)
    line_a, line_b = _directed()[2][0], _directed()[5][0]
    code_a, packed_a = encode_line(line_a)
    code_b, packed_b = encode_line(line_b)
    burst = place(place(burst, 0, packed_a), GRANULES[code_a], packed_b)
    if extract(burst, 0, code_a) != line_a or extract(burst, GRANULES[code_a], code_b) != line_b:
        print("placement mismatch")
        failures += 1

    if seen != set(range(8)):
        print(f"random lines reached codes {sorted(seen)} only")
        failures += 1
    return failures


if __name__ == "__main__":
    errors = self_test()
    print("TEST PASSED" if errors == 0 else f"TEST FAILED ({errors} errors)")
    sys.exit(1 if errors else 0)
