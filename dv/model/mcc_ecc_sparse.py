#!/usr/bin/env python3
# ============================================================================
# mcc_ecc_sparse.py : two-device faults on sparse bursts, hole rule
# ============================================================================

"""Decodes two-device faults on bursts with few live granules, once with the
holes checked as live codewords and once with the hole rule of the Interface
specification (section 4.9), and prints per rule how often the live granules
read uncorrectable or poisoned, wrong as good, or right.

Usage: mcc_ecc_sparse.py FAULTS LIVE_GRANULES POISONED_HOLES(0/1) [SEED]
"""

import sys

import numpy as np

import mcc_ecc

# Pattern mix of the two-device target (test plan): whole-device 40,
# single-DQ 30, single-beat 30
MIX = ((0, 40), (1, 30), (2, 30))


def pattern(rng):
    roll = int(rng.integers(0, 100))
    kind = 2
    for name, share in MIX:
        if roll < share:
            kind = name
            break
        roll -= share
    errors = [0] * 8
    if kind == 0:
        errors = [int(value) for value in rng.integers(1, 256, 8)]
    elif kind == 1:
        lane = int(rng.integers(0, 4))
        beats = int(rng.integers(1, 1 << 16))
        for j in range(8):
            errors[j] = (((beats >> (2 * j)) & 1) << lane) | (((beats >> (2 * j + 1)) & 1) << (4 + lane))
    else:
        beat = int(rng.integers(0, 16))
        errors[beat // 2] = int(rng.integers(1, 16)) << (4 * (beat % 2))
    nibbles = 0
    for j, error in enumerate(errors):
        nibbles |= (error & 0xF) << (8 * j) | (error >> 4) << (8 * j + 4)
    return nibbles


def main():
    faults, live_count, poisoned = (int(value) for value in sys.argv[1:4])
    rng = np.random.default_rng(int(sys.argv[4]) if len(sys.argv) > 4 else 5)
    live = (1 << live_count) - 1
    holes = 0xFF & ~live
    counts = {"as live": [0, 0, 0], "hole rule": [0, 0, 0]}
    for _ in range(faults):
        data = int.from_bytes(rng.bytes(64), "little")
        user = mcc_ecc.encode_user(data, poison_mask=holes if poisoned else 0)
        first, second = (int(value) for value in rng.choice(mcc_ecc.DEVICES, 2, replace=False))
        bad = mcc_ecc.apply_device_error(data, user, first, pattern(rng))
        bad = mcc_ecc.apply_device_error(*bad, second, pattern(rng))
        for name, hole_mask in (("as live", 0), ("hole rule", holes)):
            corrected, statuses = mcc_ecc.decode_burst(*bad, None, 0, hole_mask)
            if any(status in (mcc_ecc.UNCORRECTABLE, mcc_ecc.POISONED)
                   for status in statuses[:live_count]):
                counts[name][0] += 1
            elif (corrected ^ data) & ((1 << (64 * live_count)) - 1):
                counts[name][1] += 1
            else:
                counts[name][2] += 1
    print(f"{faults} two-device faults, {live_count} live granules, "
          f"{'poisoned' if poisoned else 'clean'} holes")
    for name, (failed, wrong, right) in counts.items():
        print(f"  {name:9}  uncorrectable {100 * failed / faults:6.2f} %  "
              f"wrong as good {wrong}  right {right}")


if __name__ == "__main__":
    main()
