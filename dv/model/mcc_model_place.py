#!/usr/bin/env python3
# ============================================================================
# mcc_model_place.py : line placement rule of the descriptor pipeline
# ============================================================================
"""Placement of written lines, recompaction repacks and their self-test.

A layout is (codes, offsets, tail, slots): the 32 codes and granule offsets of
a segment, its tail and the number of chunk pointers in use, which are always
the lowest ones. Each function returns new layouts and never changes one.
"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import mcc_line  # noqa: E402

LINES = 32
GRANULES_PER_BURST = 8
GRANULES_PER_CHUNK = 64
SEGMENT_GRANULES = 256
EMPTY = ((0,) * LINES, (0,) * LINES, 0, 0)

# Outcomes of one write
PLACED, NEW_CHUNK, RECOMPACTED = "placed", "new chunk", "recompacted"


def slots_for(tail):
    return -(-tail // GRANULES_PER_CHUNK)


def at_tail(tail, size):
    """First granule of a line of the given size placed at the tail."""
    if tail // GRANULES_PER_BURST != (tail + size - 1) // GRANULES_PER_BURST:
        tail = -(-tail // GRANULES_PER_BURST) * GRANULES_PER_BURST
    return tail


def from_fields(fields):
    """Layout of an unpacked stored descriptor (codes, offsets, chunks, tail, ...)."""
    codes, offsets, chunks, tail = fields[0], fields[1], fields[2], fields[3]
    return (tuple(codes), tuple(offsets), tail, sum(1 for chunk in chunks if chunk))


def repack(layout, skip=None):
    """Live lines from offset 0 in ascending order of their offsets, none crossing a burst."""
    codes, offsets, _, slots = layout
    new_codes, new_offsets = list(codes), list(offsets)
    position = 0
    order = sorted((offsets[index], index) for index in range(LINES)
                   if codes[index] and index != skip)
    for _, index in order:
        size = mcc_line.granules(codes[index])
        position = at_tail(position, size)
        new_offsets[index] = position
        position += size
    if skip is not None:
        new_codes[skip], new_offsets[skip] = 0, 0
    return (tuple(new_codes), tuple(new_offsets), position, min(slots, slots_for(position)))


def place(layout, index, code, later=()):
    """Every layout the rule allows after a full-line write of one line, with its kind.

    A write that needs a new chunk may also find the stack empty, park and be
    placed by the recompaction its segment then runs. Later writes of the
    segment, as (index, code), may have parked beside it.
    """
    normal = place_normally(layout, index, code)
    outcomes = [normal] if normal is not None else []
    if normal is None or normal[1] == NEW_CHUNK:
        outcomes += [(packed, RECOMPACTED) for packed in recompact_for(layout, index, code)]
        outcomes += [(packed, RECOMPACTED)
                     for packed in recompact_set_for(layout, index, code, later)]
    return outcomes


def place_normally(layout, index, code):
    """(layout, kind) of a write placed without recompaction, or None past granule 256."""
    codes, offsets, tail, slots = layout
    new_codes, new_offsets = list(codes), list(offsets)
    old_code, offset = codes[index], offsets[index]
    new_codes[index] = code
    if code == 0:
        new_offsets[index] = 0
        if not any(new_codes):
            return EMPTY, PLACED
        return (tuple(new_codes), tuple(new_offsets), tail, slots), PLACED
    size = mcc_line.granules(code)
    if old_code and size <= mcc_line.granules(old_code):
        return (tuple(new_codes), tuple(new_offsets), tail, slots), PLACED
    if old_code and offset + mcc_line.granules(old_code) == tail \
            and offset // GRANULES_PER_BURST == (offset + size - 1) // GRANULES_PER_BURST:
        return (tuple(new_codes), tuple(new_offsets), offset + size, slots), PLACED
    start = at_tail(tail, size)
    if start + size > SEGMENT_GRANULES:
        return None
    new_offsets[index] = start
    needed = max(slots, slots_for(start + size))
    return ((tuple(new_codes), tuple(new_offsets), start + size, needed),
            NEW_CHUNK if needed > slots else PLACED)


def recompact_for(layout, index, code):
    """Layouts of a recompaction started by a growing write, with the line placed last.

    The repack leaves out the growing line or keeps its old copy until the
    retry, and the line is placed at its new size after the other lines in
    both. A line that does not fit in the chunks the segment holds stays
    parked after the repack, and is placed by the rule once a chunk is freed.
    """
    size = mcc_line.granules(code)
    results = []
    for skip in (index, None):
        packed = repack(layout, skip)
        codes, offsets, tail, _ = packed
        start = at_tail(tail, size)
        if start + size > layout[3] * GRANULES_PER_CHUNK:
            retried = place_normally(packed, index, code)
            if retried is not None:
                results.append(retried[0])
            continue
        new_codes, new_offsets = list(codes), list(offsets)
        new_codes[index], new_offsets[index] = code, start
        results.append((tuple(new_codes), tuple(new_offsets), start + size,
                        slots_for(start + size)))
    return results


def repack_last(layout, sizes):
    """Repack with the lines of sizes (index: new size) last, in offset order.

    The other lines move down in offset order. The growing lines keep their
    old copies, and the last of them is placed where its new size stays
    within one burst.
    """
    codes, offsets, _, slots = layout
    new_offsets = list(offsets)
    live = [(offsets[index], index) for index in range(LINES) if codes[index]]
    order = sorted(entry for entry in live if entry[1] not in sizes) + \
        sorted(entry for entry in live if entry[1] in sizes)
    position = 0
    for rank, (_, index) in enumerate(order):
        size = mcc_line.granules(codes[index])
        room = max(size, sizes[index]) if rank == len(order) - 1 and index in sizes else size
        position = at_tail(position, room)
        new_offsets[index] = position
        position += size
    return (tuple(codes), tuple(new_offsets), position, min(slots, slots_for(position)))


def recompact_set_for(layout, index, code, later, most=4):
    """Layouts of a recompaction that places several parked growing lines last.

    The lines of up to most later writes of the segment may have parked
    beside this one. The repack places each chosen set last, and this
    write's retry is then placed by the rule.
    """
    others = []
    for other, other_code in later:
        if other != index and other not in dict(others) and other_code:
            others.append((other, mcc_line.granules(other_code)))
    others = others[:most]
    results = []
    for chosen in range(1, 1 << len(others)):
        sizes = {index: mcc_line.granules(code)}
        sizes.update(others[bit] for bit in range(len(others)) if chosen >> bit & 1)
        retried = place_normally(repack_last(layout, sizes), index, code)
        if retried is not None and retried[0][3] <= layout[3]:
            results.append(retried[0])
    return results


def describe_difference(expected, stored):
    """First field in which a stored layout differs from an expected one."""
    for index in range(LINES):
        if expected[0][index] != stored[0][index] or \
                (expected[0][index] and expected[1][index] != stored[1][index]):
            return (f"line {index} stored as code {stored[0][index]} at granule "
                    f"{stored[1][index]}, the rule gives code {expected[0][index]} at granule "
                    f"{expected[1][index]}")
    if expected[2] != stored[2]:
        return f"tail stored as {stored[2]}, the rule gives {expected[2]}"
    return f"{stored[3]} chunks in use, the rule gives {expected[3]}"


# ============================================================================
# Self-test
# ============================================================================

def layout_of(lines, tail=None):
    """Layout from {index: (code, offset)}."""
    codes, offsets = [0] * LINES, [0] * LINES
    end = 0
    for index, (code, offset) in lines.items():
        codes[index], offsets[index] = code, offset
        end = max(end, offset + mcc_line.granules(code))
    tail = end if tail is None else tail
    return (tuple(codes), tuple(offsets), tail, slots_for(tail))


def self_test():
    failures = 0

    def expect(name, got, wanted):
        nonlocal failures
        if got != wanted:
            failures += 1
            print(f"FAIL {name}: {got} != {wanted}")

    # codes 2, 3 and 2 fill granules 0 to 6 of burst 0
    start = layout_of({0: (2, 0), 1: (3, 2), 2: (2, 5)})
    # no larger: stays, tail kept
    expect("no larger", place(start, 1, 5), [(layout_of({0: (2, 0), 1: (5, 2), 2: (2, 5)}, 7),
                                              PLACED)])
    # growing line not at the tail moves to the tail, rounded to the next burst
    expect("to tail", place(start, 0, 7)[0],
           (layout_of({0: (7, 8), 1: (3, 2), 2: (2, 5)}), PLACED))
    # line ending at the tail grows in place within its burst
    expect("at tail", place(start, 2, 3)[0], (layout_of({0: (2, 0), 1: (3, 2), 2: (3, 5)}),
                                               PLACED))
    # line ending at the tail that would cross its burst moves to the next one
    expect("tail crossing", place(start, 2, 4)[0],
           (layout_of({0: (2, 0), 1: (3, 2), 2: (4, 8)}), PLACED))
    # a line that was zero goes to the tail
    expect("from zero", place(start, 5, 1)[0],
           (layout_of({0: (2, 0), 1: (3, 2), 2: (2, 5), 5: (1, 7)}), PLACED))
    # a new chunk when the tail passes the chunks held, or a parked write
    # placed last by the recompaction
    full = layout_of({index: (7, 8 * index) for index in range(8)})
    outcomes = place(full, 8, 7)
    expect("new chunk", outcomes[0], (layout_of({index: (7, 8 * index) for index in range(9)}),
                                      NEW_CHUNK))
    # with no holes the repack changes nothing, and the parked write is
    # placed with a new chunk once one is freed
    expect("parked, no room", {result for result, _ in outcomes}, {outcomes[0][0]})
    holey = layout_of({index: (7, 8 * index) for index in range(1, 8)} | {8: (1, 0)}, 64)
    expect("parked, placed last", place(holey, 8, 7)[1:],
           [(layout_of({index: (7, 8 * index - 8) for index in range(1, 8)} | {8: (7, 56)}),
             RECOMPACTED),
            (layout_of({index: (7, 8 * index) for index in range(1, 8)} | {8: (7, 64)}),
             RECOMPACTED)])
    # lines 0 and 1 grow from one granule to three with lines 2 to 4 of one
    # granule and 5 to 7 raw: both go last, line 1 where three granules fit
    small = layout_of({index: (1, 8 * index) for index in range(5)}
                      | {index: (7, 8 * index) for index in range(5, 8)})
    expect("set last", repack_last(small, {0: 3, 1: 3}),
           layout_of({2: (1, 0), 3: (1, 1), 4: (1, 2), 5: (7, 8), 6: (7, 16), 7: (7, 24),
                      0: (1, 32), 1: (1, 33)}))
    expect("set retry", layout_of({2: (1, 0), 3: (1, 1), 4: (1, 2), 5: (7, 8), 6: (7, 16),
                                   7: (7, 24), 0: (3, 34), 1: (1, 33)})
           in recompact_set_for(small, 0, 3, [(1, 3)]), True)
    # zero lines and the empty segment
    expect("zero", place(start, 1, 0)[0], (layout_of({0: (2, 0), 2: (2, 5)}, 7), PLACED))
    expect("empty", place(layout_of({4: (2, 0)}), 4, 0), [(EMPTY, PLACED)])
    # repack in ascending offset, none crossing a burst
    holes = layout_of({0: (3, 9), 1: (5, 2), 2: (2, 20)})
    expect("repack", repack(holes), layout_of({1: (5, 0), 0: (3, 3), 2: (2, 6)}))
    # write-triggered recompaction places the growing line last
    expect("recompact", recompact_for(holes, 1, 7)[0],
           layout_of({0: (3, 0), 2: (2, 3), 1: (7, 8)}))
    print(f"placement self-test: {failures} failures")
    print("TEST FAILED" if failures else "TEST PASSED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(self_test())
