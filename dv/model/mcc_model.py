#!/usr/bin/env python3
# ============================================================================
# mcc_model.py : transaction-level reference model and DRAM image check
# ============================================================================
"""Replays a testbench transaction log and checks every response.

Usage: mcc_model.py TEST_DIR   (reads txn.log and, when present, dram.txt)
"""

import bisect
import collections
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import mcc_ecc  # noqa: E402
import mcc_line  # noqa: E402
import mcc_model_place as placing  # noqa: E402

OKAY, SLVERR, DECERR = 0, 2, 3
FIXED, INCR, WRAP = 0, 1, 2
ALL_BYTES = (1 << 64) - 1
CHUNK_MASK = (1 << 28) - 1
REG_CTRL = 0x004
REG_CAPACITY = 0x014
REG_RECOMP_THRESHOLD = 0x03C
RECOMP_THRESHOLD_RESET = 16
REG_CORR_LIMIT = 0x04C
REG_IRQ_STATUS = 0x060
IRQ_LOG_OVERFLOW = 1 << 7
CTRL_ENABLE = 1 << 0
CTRL_DEALLOC = 1 << 3
CTRL_SCRUB_EN = 1 << 4
CTRL_RECOMP_EN = 1 << 5
RESP_NAME = {OKAY: "OKAY", 1: "EXOKAY", SLVERR: "SLVERR", DECERR: "DECERR"}

# Record kinds a host line error is logged with (source 1)
KIND_CORRECTED, KIND_UNCORR, KIND_POISON, KIND_BAD_DESC, KIND_DS_RESP = 1, 2, 3, 4, 5
KIND_DECODE, KIND_NOT_INIT, KIND_DEV_FAILED = 6, 7, 9
HOST_KINDS = {KIND_UNCORR, KIND_POISON, KIND_BAD_DESC, KIND_DS_RESP, KIND_DECODE, KIND_NOT_INIT}
# Cycles after an INIT note in which a line may still be formed before the
# write takes effect, as for a change of ENABLE
INIT_SLACK = 4


# ============================================================================
# Burst addressing
# ============================================================================

def beat_addr(start, length, size, burst, beat):
    count = 1 << size
    if burst == FIXED or beat == 0:
        return start
    if burst == WRAP:
        total = count * (length + 1)
        base = (start // total) * total
        return base + (start - base + count * beat) % total
    return ((start >> size) << size) + count * beat


def line_runs(txn):
    """Split a burst into its line requests: lists of beat numbers."""
    runs = []
    for beat in range(txn.length + 1):
        line = beat_addr(txn.addr, txn.length, txn.size, txn.burst, beat) >> 6
        if runs and (txn.burst == FIXED or runs[-1][0] == line):
            runs[-1][1].append(beat)
        else:
            runs.append((line, [beat]))
    return runs


def host_causes(error):
    """(kinds, DRAM addresses) pairs that the tracker record of a host error may carry.

    A host error is (cycle, line, kinds, drams) with an optional flag that is
    false when no record is owed, and an optional second pair of another
    cause that the model cannot tell apart. drams None allows any address.
    """
    causes = [(error[2], error[3])]
    if len(error) > 5 and error[5] is not None:
        causes.append(error[5])
    return causes


# ============================================================================
# Log records
# ============================================================================

class Txn:
    def __init__(self, number, write, cycle, ident, addr, length, size, burst):
        self.number = number
        self.write = write
        self.cycle = cycle
        self.ident = ident
        self.addr = addr
        self.length = length
        self.size = size
        self.burst = burst
        self.beats = {}
        self.done = None
        self.resp = None


class Version:
    __slots__ = ("start", "done", "data", "known", "source", "own", "alts")

    def __init__(self, start, done, data, known, source, own=None):
        self.start = start
        self.done = done
        self.data = data
        self.known = known
        self.source = source
        # a write's own strobes and bytes, and other contents the line may hold
        self.own = own
        self.alts = []


def same_contents(data, expected, known):
    if known == ALL_BYTES:
        return data == expected
    for index in range(64):
        if (known >> index) & 1 and data[index] != expected[index]:
            return False
    return True


def same_bytes(data, version):
    if same_contents(data, version.data, version.known):
        return True
    return any(same_contents(data, other, known) for other, known in version.alts)


def merged_into(base, own):
    mask, merged = own
    data = bytearray(base)
    for index in range(64):
        if (mask >> index) & 1:
            data[index] = merged[index]
    return bytes(data)


class Epoch:
    """Span from an init's completion to the next reset or init."""

    def __init__(self, command, done, capacity, config):
        self.command = command
        self.done = done
        self.end = None
        self.capacity = capacity
        self.config = config


class Model:
    def __init__(self, folder):
        self.folder = Path(folder)
        self.errors = []
        self.notes = []
        self.reads = {}
        self.writes = {}
        self.events = []
        self.dram = collections.defaultdict(list)
        self.dram_reads = collections.defaultdict(list)
        self.records = []
        self.free = None
        self.end = None
        self.config = None
        self.epochs = []
        self.resets = []
        self.ctrl = [(0, 0)]
        self.corr_limit = [(0, 256)]
        self.flushes = []
        self.deallocs = []
        self.checked = collections.Counter()
        self.tb_errors = 0
        self.fault_kinds = []
        self.refresh_count = 0
        self.command_cycles = []
        self.free_checks = []
        self.dealloc_frees = []
        self.threshold_writes = []
        self.capacity_writes = []
        self.drains = []
        self.log_dropped = False
        self.poison_maps = {}
        self.stored_tables = {}
        self.place_sims = {}
        self.flight = {}
        self.flight_lines = {}
        self.flight_segments = collections.defaultdict(set)

    def error(self, text):
        if len(self.errors) < 30:
            print(f"MODEL ERROR {text}")
        self.errors.append(text)

    # ------------------------------------------------------------------------
    # Parse
    # ------------------------------------------------------------------------

    def parse(self):
        path = self.folder / "txn.log"
        if not path.exists():
            self.error(f"no transaction log in {self.folder}")
            return False
        pending_init = None
        pending_dealloc = None
        start = None
        # Each done interrupt answers one command started and not yet done
        open_commands = {"FLUSH": 0, "DEALLOC": 0}
        for number, line in enumerate(path.read_text().splitlines(), 1):
            fields = line.split()
            if not fields:
                continue
            kind = fields[0]
            try:
                self.parse_record(kind, fields, line)
            except (ValueError, IndexError) as fault:
                self.error(f"txn.log:{number}: unparsed record ({fault}): {line[:80]}")
                continue
            if kind == "INIT":
                pending_init = int(fields[1])
            elif kind == "INITDONE":
                capacity = self.config["segments"] if self.config else 0
                self.close_epoch(pending_init)
                self.epochs.append(Epoch(pending_init, int(fields[1]), capacity, self.config))
            elif kind == "RESET":
                self.close_epoch(int(fields[1]))
                self.resets.append(int(fields[1]))
                open_commands = dict.fromkeys(open_commands, 0)
            elif kind == "DEALLOCRANGE":
                pending_dealloc = (int(fields[2]), int(fields[3]))
            elif kind == "DEALLOC":
                start = int(fields[1])
            elif kind == "DEALLOCDONE" and start is not None and pending_dealloc is not None:
                self.deallocs.append((start, int(fields[1])) + pending_dealloc)
            if kind in open_commands:
                open_commands[kind] += 1
            elif kind.endswith("DONE") and kind[:-4] in open_commands:
                if open_commands[kind[:-4]] == 0:
                    self.error(f"txn.log:{number}: {kind} with no {kind[:-4]} command running")
                else:
                    open_commands[kind[:-4]] -= 1
                    self.checked["command completions"] += 1
        return True

    def find_init_flights(self):
        """Requests in flight at an INIT written while the block was busy.

        Such a request is answered with any response (Interface
        specification, sections 6.1 and 6.6), so its data is not checked, and
        the lines of such writes are not known in the epoch that the init
        starts. A request taken within INIT_SLACK cycles of the INIT note may
        have been formed before the write took effect, so it counts as in
        flight. A reset between the request and the INIT ended it.
        """
        for epoch in self.epochs:
            if epoch.command is None:
                continue
            for kind, txns in (("w", self.writes), ("r", self.reads)):
                for txn in txns.values():
                    if (kind, txn.number) in self.flight:
                        continue
                    if txn.cycle >= epoch.command + INIT_SLACK:
                        continue
                    if txn.done is not None and txn.done < epoch.command:
                        continue
                    if any(txn.cycle <= reset <= epoch.command for reset in self.resets):
                        continue
                    self.flight[(kind, txn.number)] = epoch
                    if not txn.write:
                        continue
                    done = txn.done if txn.done is not None else float("inf")
                    for line, _ in line_runs(txn):
                        key = (id(epoch), line)
                        self.flight_lines[key] = max(self.flight_lines.get(key, 0), done)
                        self.flight_segments[id(epoch)].add(line >> 5)

    def flown(self, txn):
        """Epoch whose INIT the request was in flight at, or None."""
        return self.flight.get(("w" if txn.write else "r", txn.number))

    def close_epoch(self, cycle):
        if self.epochs and self.epochs[-1].end is None:
            self.epochs[-1].end = cycle

    def parse_record(self, kind, fields, line):
        if kind in ("AW", "AR"):
            txn = Txn(int(fields[1]), kind == "AW", int(fields[2]), int(fields[3], 16),
                      int(fields[4], 16), int(fields[5]), int(fields[6]), int(fields[7]))
            (self.writes if txn.write else self.reads)[txn.number] = txn
        elif kind == "W":
            txn = self.writes.get(int(fields[1]))
            if txn is None:
                self.notes.append(f"W beat before its AW: {line[:60]}")
                return
            txn.beats[int(fields[2])] = (int(fields[3]), int(fields[4], 16),
                                         bytes.fromhex(fields[5])[::-1])
        elif kind == "B":
            txn = self.writes[int(fields[1])]
            txn.done = int(fields[2])
            txn.resp = int(fields[3])
        elif kind == "R":
            txn = self.reads[int(fields[1])]
            txn.beats[int(fields[2])] = (int(fields[3]), int(fields[4]),
                                         bytes.fromhex(fields[5])[::-1])
            if int(fields[2]) == txn.length:
                txn.done = int(fields[3])
        elif kind == "DW":
            self.dram[int(fields[2], 16)].append((int(fields[1]), int(fields[3]),
                                                  int(fields[4], 16), int(fields[5], 16)))
        elif kind == "DR":
            self.dram_reads[int(fields[2], 16)].append((int(fields[1]), int(fields[3]),
                                                        int(fields[4], 16), int(fields[5], 16)))
        elif kind == "CFG":
            self.config = {"segments": int(fields[2]), "desc_base": int(fields[3], 16),
                           "stack_base": int(fields[4], 16), "chunk_first": int(fields[5], 16),
                           "chunk_last": int(fields[6], 16)}
        elif kind == "LW":
            cycle, addr, value = int(fields[1]), int(fields[2], 16), int(fields[3], 16)
            if addr == REG_CTRL:
                self.ctrl.append((cycle, value))
            elif addr == REG_CAPACITY:
                self.capacity_writes.append((cycle, value & 0x1FFFFFFF))
            elif addr == REG_CORR_LIMIT:
                self.corr_limit.append((cycle, value & 0xFFFF))
            elif addr == REG_RECOMP_THRESHOLD:
                self.threshold_writes.append((cycle, addr, value & 0xFF))
        elif kind == "LR":
            # A pop can clear OVERFLOW before the drain, but not the interrupt
            if int(fields[2], 16) == REG_IRQ_STATUS and int(fields[3], 16) & IRQ_LOG_OVERFLOW:
                self.log_dropped = True
        elif kind == "FLUSHDONE":
            self.flushes.append(int(fields[1]))
        elif kind == "ELOG":
            self.records.append((int(fields[1]), int(fields[2], 16), int(fields[3], 16),
                                 int(fields[4], 16), int(fields[5], 16), int(fields[6])))
        elif kind == "FREE":
            self.free = int(fields[2])
        elif kind == "FREECHECK":
            self.free_checks.append((int(fields[1]), int(fields[2])))
        elif kind == "DEALLOCFREE":
            self.dealloc_frees.append((int(fields[1]), int(fields[2])))
        elif kind == "LOGDRAIN":
            self.drains.append(int(fields[1]))
        elif kind == "END":
            self.end = int(fields[1])
        elif kind == "TBERR":
            self.tb_errors += 1
        elif kind == "FAULT":
            self.fault_kinds.append((int(fields[5]), int(fields[4])))
        elif kind == "NRR":
            self.refresh_count += 1
        elif kind in ("INIT", "FLUSH", "DEALLOC", "RESET"):
            self.command_cycles.append((kind, int(fields[1])))

    # ------------------------------------------------------------------------
    # State over time
    # ------------------------------------------------------------------------

    def ctrl_at(self, cycle):
        value = 0
        for when, written in self.ctrl:
            if when <= cycle:
                value = written
        return value

    def epoch_at(self, cycle):
        for epoch in self.epochs:
            if epoch.done <= cycle and (epoch.end is None or cycle < epoch.end):
                return epoch
        return None

    def served(self, cycle):
        """Epoch serving a request at this cycle, None for SLVERR, False when free."""
        for reset in self.resets:
            if reset <= cycle < reset + 2:
                return False
        for epoch in self.epochs:
            if epoch.command <= cycle < epoch.done:
                if cycle < epoch.command + INIT_SLACK and any(
                        flown is epoch for flown in self.flight.values()):
                    return False
                return None
        epoch = self.epoch_at(cycle)
        if epoch is None:
            return None
        previous = 0
        for when, value in self.ctrl:
            if (value ^ previous) & CTRL_ENABLE and abs(when - cycle) <= 4:
                return False
            previous = value
        return epoch if self.ctrl_at(cycle) & CTRL_ENABLE else None

    def capacity_lowered(self, segment, start, stop):
        """CAPACITY was written at or below segment after start and no later than stop."""
        return any(start < when <= stop and value <= segment
                   for when, value in self.capacity_writes)

    def enable_cleared(self, start, stop):
        """CTRL.ENABLE went from set to clear after start and no later than stop."""
        previous = 0
        for when, value in self.ctrl:
            if start < when <= stop and previous & CTRL_ENABLE and not value & CTRL_ENABLE:
                return True
            previous = value
        return False

    def dram_at(self, burst, cycle):
        history = self.dram.get(burst, [])
        best = None
        for when, resp, data, user in history:
            if when <= cycle and resp == OKAY:
                best = (data, user)
            elif when > cycle:
                break
        if best is None:
            garbage = 0
            for word in range(16):
                garbage |= (0xA5C30000 ^ burst) << (32 * word)
            return garbage, 0
        return best

    # ------------------------------------------------------------------------
    # Downstream writes are whole codewords
    # ------------------------------------------------------------------------

    def check_dram_writes(self):
        self.poisoned_writes = []
        for burst, history in self.dram.items():
            for cycle, resp, data, user in history:
                statuses = mcc_ecc.decode_burst(data, user)[1]
                poisoned = sum(1 << cw for cw, status in enumerate(statuses)
                               if status == mcc_ecc.POISONED)
                if poisoned:
                    self.poisoned_writes.append((cycle, burst, poisoned, resp))
                bad = [cw for cw, status in enumerate(statuses)
                       if status not in (mcc_ecc.CLEAN, mcc_ecc.POISONED)]
                if bad:
                    self.error(f"DRAM write at {cycle} to burst {burst:08x} has codewords {bad} "
                               f"that are not clean or poisoned")
                self.checked["dram writes"] += 1

    # ------------------------------------------------------------------------
    # Placement between flushes
    # ------------------------------------------------------------------------

    def interval_writes(self):
        """Line writes of every segment in AW order: (start, done, index, code, txn)."""
        writes = collections.defaultdict(list)
        for txn in sorted(self.writes.values(), key=lambda item: (item.cycle, item.number)):
            for position, (line, beats) in enumerate(line_runs(txn)):
                mask = 0
                merged = bytearray(64)
                for beat in beats:
                    if beat in txn.beats:
                        _, strobe, data = txn.beats[beat]
                        for index in range(64):
                            if (strobe >> index) & 1:
                                merged[index] = data[index]
                        mask |= strobe
                complete = all(beat in txn.beats for beat in beats)
                code = mcc_line.encode_line(bytes(merged))[0] \
                    if mask == ALL_BYTES and complete else None
                done = txn.done if txn.done is not None else float("inf")
                writes[line >> 5].append((txn.cycle, done, line & 31, code, txn))
        return writes

    def checkpoint_layouts(self, epoch, checkpoint):
        """Segment -> (layout, chunks) at a flush, or at init when checkpoint is None."""
        if checkpoint is None:
            return {}
        return {segment: (placing.from_fields(fields), fields[2])
                for segment, fields in self.stored_table(epoch, checkpoint)[0].items()}

    def check_placements(self):
        """Every stored placement follows the placement rule from the flush before it.

        The writes of a segment between two flushes are placed in AW order
        from the layout stored at the first flush (all zero after init). A
        recompaction may come between any two writes while RECOMP_EN is set,
        and a write that needs a chunk may park and be placed last by the
        recompaction of its segment when the stack can be empty. The stored
        layout at the second flush must be one of the layouts reached.
        Segments with a partial, failed or unfinished write, a deallocate or a
        bad descriptor in the interval are left out, with the reason counted.
        """
        self.stored_tables = {}
        self.place_sims = {}
        writes = self.interval_writes()
        for epoch in self.epochs:
            flushes = [flush for flush in self.flushes
                       if epoch.done <= flush and (epoch.end is None or flush < epoch.end)]
            total_chunks = epoch.config["chunk_last"] - epoch.config["chunk_first"] + 1
            for earlier, before, after in zip([None, None] + flushes, [None] + flushes, flushes):
                begun = epoch.done if before is None else before
                begun_earlier = epoch.done if earlier is None else earlier
                ends = after
                old = self.checkpoint_layouts(epoch, before)
                new = self.checkpoint_layouts(epoch, after)
                recomp = any(value & CTRL_RECOMP_EN and begun <= when <= after
                             for when, value in self.ctrl) or \
                    self.ctrl_at(begun) & CTRL_RECOMP_EN
                line_count = sum(1 for entries in writes.values() for entry in entries
                                 if begun <= entry[0] < ends)
                held = sum(layout[3] for layout, _ in old.values())
                # the stack can run empty only when the chunks in use may reach the range
                starved = held + line_count >= total_chunks
                segments = set(old) | set(new) | {segment for segment, entries in writes.items()
                                                  if any(begun <= entry[0] < ends
                                                         for entry in entries)}
                for segment in sorted(segments):
                    if segment >= epoch.capacity:
                        continue
                    entries = [entry for entry in writes.get(segment, [])
                               if begun <= entry[0] < ends]
                    carried = before is not None and any(
                        begun_earlier <= entry[0] < begun for entry in writes.get(segment, []))
                    sim = self.simulate_segment(epoch, segment, before, after, begun, ends,
                                                old.get(segment), new.get(segment), entries,
                                                recomp, starved, writes.get(segment, []),
                                                carried)
                    if sim is not None:
                        self.place_sims[(id(epoch), before, segment)] = sim

    def simulate_segment(self, epoch, segment, before, after, begun, ends, old, new, entries,
                         recomp, starved, every, carried=False):
        if segment in self.flight_segments.get(id(epoch), ()):
            self.checked["placements not checked: write in flight at the init"] += 1
            return None
        if any(start < begun <= done for start, done, _, _, _ in every):
            self.checked["placements not checked: write open across a flush"] += 1
            return None
        if any(start <= after and done >= begun and first <= segment < first + count
               for start, done, first, count in self.deallocs):
            self.checked["placements not checked: deallocate"] += 1
            return None
        if (before is not None and old is None and
                (epoch.config["desc_base"] >> 6) + segment in self.dram) or \
                (new is None and (epoch.config["desc_base"] >> 6) + segment in self.dram):
            self.checked["placements not checked: descriptor unreadable"] += 1
            return None
        for _, done, _, code, txn in entries:
            if code is None or txn.resp != OKAY or done > ends:
                self.checked["placements not checked: partial, failed or open write"] += 1
                return None
        start_layout = old[0] if old else placing.EMPTY
        stored = new[0] if new else placing.EMPTY
        if not entries and not recomp and start_layout == stored:
            return True
        # A write accepted while the candidate queue was full starts a
        # recompaction in offset order whatever RECOMP_EN says (Interface 4.4),
        # which may run after the next flush has stored the segment
        if not entries and not recomp and carried and placing.repack(start_layout) == stored:
            self.checked["segments recompacted after a flush for a write before it"] += 1
            return True

        # The writes are placed in AW order first. A write can wait in the line
        # check, so the pipeline may take a segment's writes in another order:
        # a write comes after every write whose B came before its AW and every
        # older write of its own line. When AW order does not give the stored
        # layout, every such order is tried, as states (writes placed, layout).
        count = len(entries)
        layouts = {start_layout}
        for position, (_, _, index, code, _) in enumerate(entries):
            later = [(entry[2], entry[3]) for entry in entries[position + 1:]]
            layouts = {result for layout in layouts
                       for source in ({layout, placing.repack(layout)} if recomp else {layout})
                       for result, kind in self.allowed(source, index, code, starved, later)}
            if len(layouts) > 256:
                break
        if any(layout == stored or (recomp and placing.repack(layout) == stored)
               for layout in layouts):
            self.checked["segments placed by the rule between flushes"] += 1
            return True
        before_of = [frozenset(other for other in range(count) if other != mine and (
            entries[other][1] < entries[mine][0] or
            (entries[other][2] == entries[mine][2] and entries[other][0] < entries[mine][0])))
            for mine in range(count)]
        states = {(frozenset(), start_layout)}
        for _ in range(count):
            following = set()
            for placed, layout in states:
                sources = {layout, placing.repack(layout)} if recomp else {layout}
                for mine in range(count):
                    if mine in placed or not before_of[mine] <= placed:
                        continue
                    _, _, index, code, _ = entries[mine]
                    later = [(entries[other][2], entries[other][3]) for other in range(count)
                             if other != mine and other not in placed]
                    for source in sources:
                        for result, _ in self.allowed(source, index, code, starved, later):
                            following.add((placed | {mine}, result))
            states = following
            if len(states) > 512:
                self.checked["placements not checked: too many orders"] += 1
                return None
        if any(layout == stored or (recomp and placing.repack(layout) == stored)
               for _, layout in states):
            self.checked["segments placed by the rule between flushes"] += 1
            return True
        plain = start_layout
        for _, _, index, code, _ in entries:
            plain = placing.place(plain, index, code)[0][0]
        self.error(f"segment {segment}: placement stored at the flush at {after} follows no "
                   f"order of the placement rule from "
                   f"{'init' if before is None else f'the flush at {before}'} over "
                   f"{count} writes ({placing.describe_difference(plain, stored)} in AW order)")
        return False

    @staticmethod
    def allowed(layout, index, code, starved, later=()):
        """Placements of one write, without the parked case when the stack cannot run empty."""
        outcomes = placing.place(layout, index, code, later)
        return [(result, kind) for result, kind in outcomes
                if not (kind == placing.RECOMPACTED and not starved
                        and outcomes[0][1] == placing.NEW_CHUNK)]

    def line_place_at(self, epoch, segment, index, cycle, before, after):
        """(code, burst, first granule) of a line at a cycle between two flushes, or None.

        A line keeps its offset until its own write moves it, a recompaction
        repacks it or its segment empties. With no write of the line in
        flight at the cycle and none after it but writes no larger than the
        line, and no recompaction possible, the line's offset at the cycle is
        the one stored at the later flush, in the chunk stored there.
        """
        if self.place_sims.get((id(epoch), before, segment)) is not True:
            return None
        line = segment * 32 + index
        begun = epoch.done if before is None else before
        ends = after
        writes = [entry for entry in self.writes_of_line.get(line, []) if begun <= entry[0] < ends]
        if any(start <= cycle <= done for start, done, _, _, _ in writes):
            return None
        if self.may_repack(epoch, segment, before, after):
            return None
        old_fields = self.stored_table(epoch, before)[0].get(segment) if before is not None else None
        code = old_fields[0][index] if old_fields else 0
        for start, done, full, data, number in writes:
            if not full or self.writes[number].resp != OKAY:
                return None
            if done < cycle:
                code = mcc_line.encode_line(data)[0]
        if code == 0:
            return 0, None, 0
        # every later write keeps the line's offset
        size = mcc_line.granules(code)
        for start, done, full, data, number in writes:
            if start > cycle:
                later = mcc_line.encode_line(data)[0]
                if later == 0 or mcc_line.granules(later) > size:
                    return None
                size = mcc_line.granules(later)
        if code == 0:
            return 0, None, 0
        fields = self.stored_table(epoch, after)[0].get(segment)
        if fields is None:
            return None
        offset = fields[1][index]
        chunk = fields[2][offset >> 6]
        if not chunk:
            return None
        return code, (chunk << 3) | ((offset >> 3) & 7), offset & 7

    def may_repack(self, epoch, segment, before, after):
        """A recompaction of the segment may run between two flushes.

        A threshold recompaction needs RECOMP_EN and holes at RECOMP_THRESHOLD.
        A write adds at most the granules of the line's largest earlier
        version plus 7 of rounding to the holes. A write starts one when the
        tail would pass granule 256, or when it needs a chunk and the stack
        is empty, which needs every chunk of the range in use.
        """
        key = (id(epoch), before, segment, "repack")
        if key in self.place_sims:
            return self.place_sims[key]
        begun = epoch.done if before is None else before
        enabled = any(value & CTRL_RECOMP_EN and begun <= when <= after
                      for when, value in self.ctrl) or self.ctrl_at(begun) & CTRL_RECOMP_EN
        at_begin = [value for when, _, value in self.threshold_writes if when <= begun]
        threshold = min([at_begin[-1] if at_begin else RECOMP_THRESHOLD_RESET]
                        + [value for when, _, value in self.threshold_writes
                           if begun < when <= after])
        earlier = self.stored_table(epoch, before)[0] if before is not None else {}
        fields = earlier.get(segment)
        tail, holes, sizes = 0, 0, [0] * 32
        if fields is not None:
            sizes = [mcc_line.granules(code) for code in fields[0]]
            tail = fields[3]
            holes = tail - sum(sizes)
        added = 0
        for index in range(32):
            previous = sizes[index]
            for start, _, full, data, _ in self.writes_of_line.get(segment * 32 + index, []):
                if not begun <= start <= after:
                    continue
                added += 1
                size = mcc_line.granules(mcc_line.encode_line(data)[0]) if full else None
                # a line no larger leaves the difference, a moved line its old
                # granules and the rounding of the tail to the next burst
                if size is not None and size <= previous:
                    holes += previous - size
                else:
                    holes += previous + 7
                previous = size if size is not None else 8
        total = epoch.config["chunk_last"] - epoch.config["chunk_first"] + 1
        held = sum(-(-other[3] // 64) for other in earlier.values())
        lines = sum(1 for entries in self.writes_of_line.values() for entry in entries
                    if begun <= entry[0] <= after)
        result = bool(enabled and holes >= threshold) \
            or tail + 15 * added > placing.SEGMENT_GRANULES or held + lines >= total
        self.place_sims[key] = result
        return result

    # ------------------------------------------------------------------------
    # Failed devices, from every decoded downstream read
    # ------------------------------------------------------------------------

    def replay_device_counts(self):
        self.failed_at = {}
        self.failures = []
        counts = collections.Counter()
        reads = sorted((cycle, burst, flip_data, flip_user)
                       for burst, events in self.dram_reads.items()
                       for cycle, resp, flip_data, flip_user in events if resp == OKAY)
        for cycle, burst, flip_data, flip_user in reads:
            if not (flip_data or flip_user) and burst in self.dram:
                continue
            subch = (burst >> 0) & 1
            rank = (burst >> 13) & 1
            place = subch * 20 + rank * 10
            erased = self.failed_device(place, cycle)
            data, user = self.dram_at(burst, cycle)
            ignore = self.ignore_mask(burst, cycle)
            # the fewest holes of the layouts stored around the read
            hole = min(self.hole_masks(burst, cycle),
                       key=lambda mask: (bin(mask).count("1"), mask))
            # holes that the live codewords leave out count as ignored
            ignore = mcc_ecc.checked_ignore(data ^ flip_data, user ^ flip_user, erased, ignore,
                                            hole)
            _, statuses, device = mcc_ecc.decode_burst_device(data ^ flip_data,
                                                              user ^ flip_user, erased,
                                                              ignore, hole)
            outside = [status for cw, status in enumerate(statuses) if not (ignore >> cw) & 1]
            if device is None or mcc_ecc.UNCORRECTABLE in outside:
                continue
            counts[place + device] += 1
            limit = self.limit_at(cycle)
            if limit and counts[place + device] >= limit and place + device not in self.failed_at:
                self.failed_at[place + device] = cycle
                self.failures.append((cycle, place + device, burst,
                                      mcc_ecc.record_syndromes(data ^ flip_data,
                                                               user ^ flip_user, ignore)))

    def limit_at(self, cycle):
        limit = 256
        for when, value in self.corr_limit:
            if when <= cycle:
                limit = value
        return limit

    def failed_device(self, place, cycle):
        for device in range(10):
            when = self.failed_at.get(place + device)
            if when is not None and when < cycle:
                return device
        return None

    # ------------------------------------------------------------------------
    # Placement at flush checkpoints
    # ------------------------------------------------------------------------

    def descriptor(self, epoch, segment, cycle):
        base = epoch.config["desc_base"] >> 6
        if base + segment not in self.dram:
            return None
        data, user = self.dram_at(base + segment, cycle)
        corrected, statuses = mcc_ecc.decode_burst(data, user)
        if any(status in (mcc_ecc.UNCORRECTABLE, mcc_ecc.POISONED) for status in statuses):
            return None
        return corrected

    @staticmethod
    def unpack(descriptor):
        codes = [(descriptor >> (3 * line)) & 7 for line in range(32)]
        offsets = [(descriptor >> (96 + 8 * line)) & 0xFF for line in range(32)]
        chunks = [(descriptor >> (352 + 28 * index)) & CHUNK_MASK for index in range(4)]
        tail = (descriptor >> 464) & 0x1FF
        poison = (descriptor >> 473) & 0xFFFFFFFF
        spare = descriptor >> 505
        return codes, offsets, chunks, tail, poison, spare

    def placement(self, epoch, line, cycle, strict=True):
        """(code, burst, granule, poisoned lines' granules, marked) of a line, or None.

        With strict clear, writes of the segment in flight since the flush are
        disregarded, which gives the line's last known place.
        """
        segment = line >> 5
        checkpoint = None
        for flush in self.flushes:
            if epoch.done <= flush <= cycle:
                checkpoint = flush
        if checkpoint is None:
            return None
        if strict and any(start <= cycle and done >= checkpoint
                          for start, done in self.segment_writes.get(segment, [])):
            return None
        if any(start <= cycle and done >= checkpoint and first <= segment < first + count
               for start, done, first, count in self.deallocs):
            return None
        if any(value & CTRL_RECOMP_EN and when <= cycle for when, value in self.ctrl
               if when >= epoch.command) or self.ctrl_at(checkpoint) & CTRL_RECOMP_EN:
            return None
        descriptor = self.descriptor(epoch, segment, checkpoint)
        if descriptor is None:
            return None
        codes, offsets, chunks, _, poison, _ = self.unpack(descriptor)
        index = line & 31
        code = codes[index]
        offset = offsets[index]
        burst = (chunks[offset >> 6] << 3) | ((offset >> 3) & 7)
        ignore = 0
        for other in range(32):
            other_offset = offsets[other]
            if (poison >> other) & 1 and codes[other] and \
                    (chunks[other_offset >> 6] << 3) | ((other_offset >> 3) & 7) == burst:
                for gran in range(mcc_line.granules(codes[other])):
                    ignore |= 1 << ((other_offset & 7) + gran)
        return code, burst, offset & 7, ignore, (poison >> index) & 1

    # ------------------------------------------------------------------------
    # Outcomes of a read through the stored burst
    # ------------------------------------------------------------------------

    def outcomes(self, place, start, stop):
        """Possible (resp, data) of a placed line read between two cycles."""
        code, burst, gran, ignore, marked = place
        if marked:
            return [(SLVERR, None, False)]
        if code == 0:
            return [(OKAY, bytes(64), False)]
        subch = burst & 1
        rank = (burst >> 13) & 1
        candidates = [event for event in self.dram_reads.get(burst, [])
                      if start <= event[0] <= stop]
        if not candidates:
            candidates = [(start, OKAY, 0, 0)]
        results = []
        size = mcc_line.granules(code)
        for cycle, resp, flip_data, flip_user in candidates:
            if resp != OKAY:
                results.append((SLVERR, None, True))
                continue
            data, user = self.dram_at(burst, cycle)
            erased = self.failed_device(subch * 20 + rank * 10, cycle)
            for hole in self.hole_masks(burst, cycle):
                corrected, statuses = mcc_ecc.decode_burst(data ^ flip_data, user ^ flip_user,
                                                           erased, ignore, hole)
                mine = statuses[gran:gran + size]
                if any(status in (mcc_ecc.UNCORRECTABLE, mcc_ecc.POISONED) for status in mine):
                    results.append((SLVERR, None, bool(flip_data or flip_user)))
                    continue
                line = mcc_line.extract(corrected.to_bytes(64, "little"), gran, code)
                results.append((OKAY, line, bool(flip_data or flip_user)))
        return results

    # ------------------------------------------------------------------------
    # Versions of every line
    # ------------------------------------------------------------------------

    def build_versions(self):
        self.versions = collections.defaultdict(list)
        self.segment_writes = collections.defaultdict(list)
        self.write_plan = []
        for txn in sorted(self.writes.values(), key=lambda item: item.cycle):
            for line, beats in line_runs(txn):
                self.segment_writes[line >> 5].append((txn.cycle, txn.done if txn.done is not None else float('inf')))
        operations = [(txn.cycle, 0, txn) for txn in self.writes.values()]
        operations += [(self.dealloc_write_cycle(entry[0], entry[1]), 1, entry)
                       for entry in self.deallocs]
        for issued, kind, item in sorted(operations, key=lambda op: (op[0], op[1])):
            if kind == 0:
                self.plan_write(item)
                continue
            start, done, first, count = item
            epoch = self.epoch_at(start)
            if epoch is None:
                continue
            for segment in range(first, min(first + count, epoch.capacity)):
                for line in range(segment * 32, segment * 32 + 32):
                    history = self.line_history(epoch, line)
                    # Starts stay in order for the reads' search
                    cleared = Version(max(start, history[-1].start), done, bytes(64), ALL_BYTES,
                                      "deallocate")
                    # A write accepted by the response of the CTRL write that
                    # starts the deallocate, and completed after the command
                    # was issued, leaves its line written or zero, a partial
                    # one merged into the earlier data or into zero (Interface
                    # specification, sections 3.3 and 6.3)
                    for version in history:
                        if version.own is None or not version.start <= issued \
                                or not start < version.done:
                            continue
                        cleared.alts.append((version.data, version.known))
                        if version.own[0] != ALL_BYTES:
                            cleared.alts.append((merged_into(bytes(64), version.own),
                                                 ALL_BYTES))
                        self.checked["writes that met a deallocate of their line"] += 1
                    history.append(cleared)

    def dealloc_write_cycle(self, start, done):
        """Response cycle of the CTRL write with DEALLOC set that a DEALLOC record announces.

        The record is noted before the register write is issued, and the host
        port takes AWs until DEALLOC_BUSY is set, so writes accepted up to the
        write's response still come before the deallocate.
        """
        for when, value in self.ctrl:
            if start <= when <= done and value & CTRL_DEALLOC:
                return when
        return start

    def line_history(self, epoch, line):
        key = (id(epoch), line)
        if key not in self.versions:
            if key in self.flight_lines:
                # a write in flight at the init may land before or after it
                self.versions[key] = [Version(epoch.done, max(epoch.done, self.flight_lines[key]),
                                              bytes(64), 0, "init with a write in flight")]
            else:
                self.versions[key] = [Version(epoch.done, epoch.done, bytes(64), ALL_BYTES,
                                              "init")]
        return self.versions[key]

    def plan_write(self, txn):
        epoch = self.served(txn.cycle)
        if self.flown(txn) is not None:
            # any response, and the line's content is not known afterwards
            self.checked["writes in flight at an init"] += 1
            if epoch not in (None, False):
                done = txn.done if txn.done is not None else float("inf")
                for line, _ in line_runs(txn):
                    history = self.line_history(epoch, line)
                    history.append(Version(txn.cycle, done, history[-1].data, 0,
                                           f"write {txn.number} in flight at an init"))
            return
        required = OKAY
        maybe_error = False
        # Lines formed after ENABLE is cleared get SLVERR, also in a burst
        # accepted before (Interface 5.3)
        if epoch not in (None, False) and self.enable_cleared(
                txn.cycle, txn.done if txn.done is not None else float("inf")):
            maybe_error = True
        effects = []
        for line, beats in line_runs(txn):
            if epoch is False:
                maybe_error = True
                near = self.epoch_at(txn.cycle)
                if near is not None:
                    effects.append((near, line, 0, bytes(64), False, True))
                continue
            if epoch is None:
                required = max(required, SLVERR)
                continue
            if (line >> 5) >= epoch.capacity:
                required = max(required, DECERR)
                continue
            mask = 0
            merged = bytearray(64)
            complete = True
            for beat in beats:
                if beat not in txn.beats:
                    complete = False
                    continue
                _, strobe, data = txn.beats[beat]
                for index in range(64):
                    if (strobe >> index) & 1:
                        merged[index] = data[index]
                mask |= strobe
            done = txn.done if txn.done is not None else float("inf")
            state = self.desc_state(epoch, line >> 5, txn.cycle, done)
            if state == "bad":
                required = max(required, SLVERR)
                self.checked["writes to a bad descriptor's segment"] += 1
                continue
            doubt = self.write_doubt(epoch, line, mask, txn.cycle, done, txn.number)
            if state == "either":
                doubt = doubt or True
                self.checked["writes with a bad descriptor, either outcome"] += 1
            if doubt == "poisoned":
                required = max(required, SLVERR)
                continue
            if doubt:
                maybe_error = True
            effects.append((epoch, line, mask, bytes(merged), complete, doubt))

        if txn.resp is not None:
            allowed = {required}
            if maybe_error and required == OKAY:
                allowed.add(SLVERR)
            if txn.resp not in allowed:
                self.error(f"write {txn.number} ({txn.addr:010x} len {txn.length} size {txn.size} "
                           f"burst {txn.burst}) answered {RESP_NAME.get(txn.resp)}, expected "
                           f"{' or '.join(RESP_NAME[value] for value in sorted(allowed))}")
            self.checked["write responses"] += 1

        failed = txn.resp is not None and txn.resp != OKAY
        for epoch, line, mask, merged, complete, doubt in effects:
            history = self.line_history(epoch, line)
            previous = history[-1]
            done = txn.done if txn.done is not None else float("inf")
            if failed or not complete:
                # content not specified after a failed or cut-off write
                history.append(Version(txn.cycle, done, previous.data, 0, f"write {txn.number}"))
                continue
            data = merged_into(previous.data, (mask, merged))
            # a partial write into a line of several possible contents knows its own bytes
            known = previous.known | mask if not previous.alts else mask
            history.append(Version(txn.cycle, done, data, known, f"write {txn.number}",
                                   (mask, merged)))

    def known_bad(self, epoch, line, start, stop):
        """The line's last known place reads as an error (marked, poisoned or uncorrectable)."""
        place = self.placement(epoch, line, stop, strict=False)
        return place is not None and any(resp != OKAY
                                         for resp, _, _ in self.outcomes(place, start, stop))

    def write_doubt(self, epoch, line, mask, start, done, number=None):
        """Why a write may fail: 'poisoned' when it must, True when it may, else False."""
        # writes of one line are carried out in AW order (Interface 3.3)
        state = self.mark_state(epoch, line, start, done, number, aw_order=True)
        if mask != ALL_BYTES and state == "set":
            self.checked["partial writes of marked lines"] += 1
            return "poisoned"
        # the write itself is not yet in flight at the cycle before its AW
        place = self.placement(epoch, line, start - 1)
        partial = mask != ALL_BYTES
        if place is None and partial and self.known_bad(epoch, line, start, done):
            return True
        if place is not None and partial:
            results = self.outcomes(place, start, done)
            if all(resp != OKAY for resp, _, _ in results):
                return "poisoned"
            if any(resp != OKAY for resp, _, _ in results):
                return True
        if self.error_events(start, done):
            return True
        return False

    def find_bad_events(self):
        """Cycles of downstream bus errors and of reads that decode uncorrectable."""
        bad = []
        for history in self.dram.values():
            bad += [cycle for cycle, resp, _, _ in history if resp != OKAY]
        for burst, events in self.dram_reads.items():
            for cycle, resp, flip_data, flip_user in events:
                if resp != OKAY:
                    bad.append(cycle)
                elif flip_data or flip_user:
                    data, user = self.dram_at(burst, cycle)
                    place = (burst & 1) * 20 + ((burst >> 13) & 1) * 10
                    statuses = mcc_ecc.decode_burst(data ^ flip_data, user ^ flip_user,
                                                    self.failed_device(place, cycle))[1]
                    if mcc_ecc.UNCORRECTABLE in statuses or mcc_ecc.POISONED in statuses:
                        bad.append(cycle)
        self.bad_events = sorted(bad)

    # ------------------------------------------------------------------------
    # Bad descriptors
    # ------------------------------------------------------------------------

    def find_desc_reads(self):
        """Every downstream read of a descriptor, per segment: (cycle, bad, strict)."""
        self.desc_reads = collections.defaultdict(list)
        for burst, events in self.dram_reads.items():
            for cycle, resp, flip_data, flip_user in events:
                epoch = self.epoch_at(cycle)
                if epoch is None:
                    continue
                segment = burst - (epoch.config["desc_base"] >> 6)
                if not 0 <= segment < epoch.capacity:
                    continue
                if resp != OKAY:
                    self.desc_reads[(id(epoch), segment)].append((cycle, True, False))
                    continue
                data, user = self.dram_at(burst, cycle)
                place = (burst & 1) * 20 + ((burst >> 13) & 1) * 10
                statuses = mcc_ecc.decode_burst(data ^ flip_data, user ^ flip_user,
                                                self.failed_device(place, cycle))[1]
                bad = any(status in (mcc_ecc.UNCORRECTABLE, mcc_ecc.POISONED)
                          for status in statuses)
                self.desc_reads[(id(epoch), segment)].append((cycle, bad, bad))
        for events in self.desc_reads.values():
            events.sort()

    def desc_state(self, epoch, segment, start, stop):
        """'bad' when SLVERR is required, 'either' when free, else None.

        An uncorrectable fill marks the cached entry bad, and a later fill
        shows that the entry has left the cache. Scrub reads of descriptors
        cannot be told from fills, so with scrub enabled a bad read only
        frees the outcome.
        """
        events = [event for event in self.desc_reads.get((id(epoch), segment), [])
                  if event[0] <= stop]
        cleared = [done for dealloc_start, done, first, count in self.deallocs
                   if first <= segment < first + count and dealloc_start <= stop]
        if any(done > start for done in cleared):
            return "either" if any(event[1] for event in events) else None
        if cleared:
            events = [event for event in events if event[0] > max(cleared)]
        bad = [index for index, event in enumerate(events) if event[1]]
        if not bad:
            return None
        last = events[bad[-1]]
        if last[0] >= start or bad[-1] != len(events) - 1 or not last[2]:
            return "either"
        scrub = any(value & CTRL_SCRUB_EN and when <= stop for when, value in self.ctrl
                    if when >= epoch.command) or self.ctrl_at(epoch.command) & CTRL_SCRUB_EN
        return "either" if scrub else "bad"

    def error_events(self, start, stop):
        index = bisect.bisect_left(self.bad_events, start)
        return index < len(self.bad_events) and self.bad_events[index] <= stop

    # ------------------------------------------------------------------------
    # Reads
    # ------------------------------------------------------------------------

    def check_reads(self):
        floors = {}
        self.host_errors = []
        for txn in sorted(self.reads.values(), key=lambda item: item.cycle):
            if txn.done is None:
                continue
            epoch = self.served(txn.cycle)
            for line, beats in line_runs(txn):
                first = txn.beats[beats[0]][0]
                responses = {txn.beats[beat][1] for beat in beats}
                datas = {txn.beats[beat][2] for beat in beats}
                where = f"read {txn.number} line {line << 6:010x} at {first}"
                self.checked["read lines"] += 1
                if len(responses) != 1:
                    self.error(f"{where}: beats of one line carry different RRESP {responses}")
                resp = responses.pop()
                if self.flown(txn) is not None:
                    # any response and any data (Interface 6.1)
                    self.checked["read lines in flight at an init"] += 1
                    if resp != OKAY:
                        self.host_errors.append((first, line, HOST_KINDS, None, False))
                    continue
                if epoch is False:
                    continue
                if epoch is None:
                    if resp != SLVERR:
                        self.error(f"{where}: answered {RESP_NAME.get(resp)} before init, "
                                   f"expected SLVERR")
                    self.host_errors.append((first, line, {KIND_NOT_INIT}, {0}))
                    continue
                if (line >> 5) >= epoch.capacity:
                    if resp != DECERR:
                        self.error(f"{where}: answered {RESP_NAME.get(resp)} above capacity, "
                                   f"expected DECERR")
                    self.host_errors.append((first, line, {KIND_DECODE}, {0}))
                    continue
                if resp == DECERR and self.capacity_lowered(line >> 5, txn.cycle, first):
                    # formed while a lower CAPACITY held (Interface 3.3 and 5.3)
                    self.checked["read lines above a lowered CAPACITY"] += 1
                    self.host_errors.append((first, line, {KIND_DECODE}, {0}))
                    continue
                if resp == SLVERR and self.enable_cleared(txn.cycle, first):
                    # formed after ENABLE was cleared (Interface 5.3)
                    self.checked["read lines after ENABLE was cleared"] += 1
                    self.host_errors.append((first, line, {KIND_NOT_INIT}, {0}))
                    continue
                if resp == OKAY and len(datas) != 1:
                    self.error(f"{where}: beats of one line carry different data")
                data = datas.pop()
                self.check_read_line(epoch, txn, line, first, resp, data, floors, where)

    def check_read_line(self, epoch, txn, line, first, resp, data, floors, where):
        state = self.desc_state(epoch, line >> 5, txn.cycle, first)
        if state == "bad":
            self.checked["reads of a bad descriptor's segment"] += 1
            if resp != SLVERR:
                self.error(f"{where}: answered {RESP_NAME.get(resp)}, expected SLVERR for the "
                           f"bad descriptor of segment {line >> 5}")
            self.host_errors.append((first, line, {KIND_BAD_DESC}, {0}))
            return
        # A bad read of the descriptor that may have left the cached entry
        # good, such as a scrub read (Interface 6.5), frees the outcome: SLVERR
        # comes from a bad entry, with a BAD_DESC record, or from the line as a
        # good entry gives it, with that line's record, such as POISON_READ
        # without DRAM for a marked line (Interface 5.5)
        bad_desc = None
        if state == "either":
            self.checked["reads with a bad descriptor, either outcome"] += 1
            if resp == SLVERR:
                bad_desc = ({KIND_BAD_DESC}, {0})
        marking = self.mark_state(epoch, line, txn.cycle, first)
        if marking == "set":
            self.checked["reads of marked lines"] += 1
            if resp != SLVERR:
                self.error(f"{where}: answered {RESP_NAME.get(resp)}, expected SLVERR for a line "
                           f"marked poisoned at {self.mark_since(epoch, line, txn.cycle)}")
            self.host_errors.append((first, line, {KIND_POISON}, {0}, True, bad_desc))
            return
        history = self.line_history(epoch, line)
        starts = [version.start for version in history]
        low = 0
        for index, version in enumerate(history):
            if version.done < txn.cycle:
                low = index
        low = max(low, floors.get((id(epoch), line), 0))
        high = bisect.bisect_left(starts, first) - 1
        window = list(range(low, max(high, low) + 1))

        place = self.placement(epoch, line, first)
        unmoved = None if place is not None or marking != "clear" \
            else self.unmoved_placement(epoch, line, txn.cycle, first)
        if place is not None:
            results = self.outcomes(place, txn.cycle, first)
        elif unmoved is not None:
            results = []
            for ignore in unmoved[1]:
                results += self.outcomes(unmoved[0][:3] + (ignore, 0), txn.cycle, first)
            self.checked["reads placed beside writes of their segment"] += 1
        else:
            results = [(OKAY, None, False)]
            if self.error_events(txn.cycle, first) or (
                    not self.replaced_since_flush(epoch, line, txn.cycle)
                    and self.known_bad(epoch, line, txn.cycle, first)) or (
                    marking is None and self.may_be_marked(epoch, line, txn.cycle, first)):
                results.append((SLVERR, None, True))

        accepted = False
        for expect_resp, expect_data, faulty in results:
            if resp != expect_resp:
                continue
            if resp != OKAY:
                accepted = True
                break
            if expect_data is not None and data != expect_data:
                continue
            if expect_data is not None and faulty:
                accepted = True
                break
            matches = [index for index in window if same_bytes(data, history[index])]
            if matches:
                floors[(id(epoch), line)] = matches[0]
                accepted = True
                break
            if expect_data is not None:
                self.error(f"{where}: data stored in DRAM is not the line's last write "
                           f"(versions {window[0]} to {window[-1]})")
                accepted = True
                break
        if bad_desc and not accepted:
            # only a bad entry answers SLVERR here
            self.host_errors.append((first, line) + bad_desc)
            return
        if resp != OKAY:
            self.host_errors.append((first, line) + self.read_error_causes(place, txn.cycle, first)
                                    + (True, bad_desc))
        if not accepted:
            kinds = sorted({RESP_NAME[item[0]] for item in results})
            if resp not in {item[0] for item in results}:
                self.error(f"{where}: answered {RESP_NAME.get(resp)}, expected {' or '.join(kinds)}")
            else:
                sources = ", ".join(history[index].source for index in window)
                self.error(f"{where}: data matches none of the writes it may see ({sources})")

    # ------------------------------------------------------------------------
    # Poison mark of each line
    # ------------------------------------------------------------------------

    def checkpoint_at(self, epoch, cycle):
        """Last flush of the epoch at or before a cycle, or None."""
        checkpoint = None
        for flush in self.flushes:
            if epoch.done <= flush <= cycle:
                checkpoint = flush
        return checkpoint

    def flush_start(self, flush):
        """Cycle at which the flush that completed at a cycle was written."""
        starts = [cycle for kind, cycle in self.command_cycles if kind == "FLUSH" and cycle <= flush]
        return starts[-1] if starts else flush

    def stored_table(self, epoch, checkpoint):
        """Segment -> unpacked descriptor and chunk -> segment, as stored at a flush."""
        key = (id(epoch), checkpoint)
        if key not in self.stored_tables:
            segments, owners = {}, {}
            base = epoch.config["desc_base"] >> 6
            for burst in self.dram:
                segment = burst - base
                if not 0 <= segment < epoch.capacity:
                    continue
                descriptor = self.descriptor(epoch, segment, checkpoint)
                if descriptor is None:
                    continue
                fields = self.unpack(descriptor)
                segments[segment] = fields
                for chunk in fields[2]:
                    if chunk:
                        owners[chunk] = segment
            self.stored_tables[key] = (segments, owners)
        return self.stored_tables[key]

    @staticmethod
    def line_place(fields, index):
        """(code, burst, first granule) of a line in an unpacked descriptor."""
        codes, offsets, chunks = fields[0], fields[1], fields[2]
        offset = offsets[index]
        return codes[index], (chunks[offset >> 6] << 3) | ((offset >> 3) & 7), offset & 7

    def line_writes_between(self, line, low, high, exclude=None):
        """Host writes of a line in flight at some cycle from low to high."""
        return [entry for entry in self.writes_of_line.get(line, [])
                if entry[0] <= high and entry[1] >= low and entry[4] != exclude]

    def segment_settled(self, epoch, segment, checkpoint, cycle):
        """No line of the segment can have moved since the flush.

        Lines move only in a recompaction or a deallocate. Threshold
        recompaction is excluded by RECOMP_EN having stayed clear, and a
        recompaction started by a write needs a line that grows.
        """
        if any(value & CTRL_RECOMP_EN and when <= cycle for when, value in self.ctrl
               if when >= epoch.command) or self.ctrl_at(checkpoint) & CTRL_RECOMP_EN:
            return False
        if any(start <= cycle and done >= checkpoint and first <= segment < first + count
               for start, done, first, count in self.deallocs):
            return False
        fields = self.stored_table(epoch, checkpoint)[0].get(segment)
        if fields is None:
            return False
        for index in range(32):
            size = mcc_line.granules(fields[0][index])
            for start, done, full, data, _ in self.writes_of_line.get(segment * 32 + index, []):
                if start > cycle or done < self.flush_start(checkpoint):
                    continue
                if not full or data is None:
                    return False
                grown = mcc_line.granules(mcc_line.encode_line(data)[0])
                if grown > size:
                    return False
                size = grown
        return True

    def build_marks(self):
        """Events that set, clear or cloud the poison mark of each line.

        The burst writer sets a line's mark when it writes every granule of
        the line poisoned, and the line's place is taken from the last flush.
        A full-line write clears the mark at its B, as does a partial write
        answered OKAY, and a deallocate clears the marks of its range. A line
        of a burst that completed before a poisoned write, which then found it
        uncorrectable, clears it earlier (early_clears). A line written since
        that flush may have moved, so a poisoned write over its old place
        leaves the mark unknown until the next clear.
        """
        self.stored_tables = {}
        self.mark_events = collections.defaultdict(list)
        self.early_cleared = {}
        self.unmapped_poison = []
        self.writes_of_line = collections.defaultdict(list)
        for txn in self.writes.values():
            runs = line_runs(txn)
            done = txn.done if txn.done is not None else float("inf")
            for line, beats in runs:
                mask = 0
                merged = bytearray(64)
                for beat in beats:
                    if beat in txn.beats:
                        _, strobe, data = txn.beats[beat]
                        for index in range(64):
                            if (strobe >> index) & 1:
                                merged[index] = data[index]
                        mask |= strobe
                complete = all(beat in txn.beats for beat in beats)
                full = mask == ALL_BYTES and complete
                self.writes_of_line[line].append((txn.cycle, done, full,
                                                  bytes(merged) if full else None, txn.number))
                epoch = self.epoch_at(txn.cycle)
                if epoch is None or (line >> 5) >= epoch.capacity:
                    continue
                events = self.mark_events[(id(epoch), line)]
                if txn.resp is None:
                    events.append((txn.cycle, "unknown", txn.number))
                elif txn.resp == OKAY:
                    events.append((done, "clear", txn.number))
                elif full or len(runs) > 1:
                    events.append((done, "unknown", txn.number))
                else:
                    events.append((done, "failed", txn.number))
        for entries in self.writes_of_line.values():
            entries.sort()
        for start, done, first, count in self.deallocs:
            epoch = self.epoch_at(start)
            if epoch is None:
                continue
            for segment in range(first, min(first + count, epoch.capacity)):
                for line in range(segment * 32, segment * 32 + 32):
                    self.mark_events[(id(epoch), line)] += [(start, "unknown", None),
                                                            (done, "clear", None)]

        for cycle, burst, poisoned, resp in sorted(self.poisoned_writes):
            epoch = self.epoch_at(cycle)
            if epoch is None:
                continue
            if self.decide_marks(epoch, cycle, burst, poisoned, resp):
                continue
            checkpoint = self.checkpoint_at(epoch, cycle)
            segment = None
            if checkpoint is not None:
                segments, owners = self.stored_table(epoch, checkpoint)
                segment = owners.get(burst >> 3)
            if segment is None:
                self.unmapped_poison.append(cycle)
                continue
            fields = segments[segment]
            settled = self.segment_settled(epoch, segment, checkpoint, cycle)
            if not settled:
                # lines may have moved into the burst since the flush
                self.cloud_moved_lines(epoch, cycle, burst, poisoned)
            for index in range(32):
                code, place, gran = self.line_place(fields, index)
                if code == 0 or place != burst:
                    continue
                granules = ((1 << mcc_line.granules(code)) - 1) << gran
                if not granules & poisoned:
                    continue
                line = segment * 32 + index
                certain = settled and resp == OKAY and granules & poisoned == granules \
                    and not self.line_writes_between(line, self.flush_start(checkpoint), cycle)
                self.mark_events[(id(epoch), line)].append(
                    (cycle, "set" if certain else "unknown", None))
                self.checked["poisoned lines written"] += 1
        self.early_clears()
        for events in self.mark_events.values():
            events.sort(key=lambda event: event[0])

    def early_clears(self):
        """Move the clear of a full write to its line's DRAM write where a poisoned write follows.

        A write line completes when its data is in DRAM, and a write burst's B
        waits for its last line (Interface specification, sections 3.2 and
        5.6), so a line of a burst can be in DRAM long before the B. A
        write group of another line of its storage burst that then reads it
        uncorrectable writes it poisoned and marks it (section 8, a write
        beside an uncorrectable neighbour), and the mark stays after the B.
        Where a poisoned write over the line's granules falls between the AW
        and the B, and a DRAM write of that burst after the AW and before the
        poisoned one already held the line's new data clean at those
        granules, the clear is taken at that DRAM write instead of the B.
        """
        for line, entries in self.writes_of_line.items():
            for aw, done, full, data, number in entries:
                if not full or self.writes[number].resp != OKAY:
                    continue
                epoch = self.epoch_at(aw)
                if epoch is None or (line >> 5) >= epoch.capacity:
                    continue
                code = mcc_line.encode_line(data)[0]
                if code == 0:
                    continue
                size = mcc_line.granules(code)
                landed = None
                for cycle, burst, poisoned, _ in self.poisoned_writes:
                    if not aw < cycle < done:
                        continue
                    for when, resp, stored, user in self.dram.get(burst, []):
                        if when >= cycle or (landed is not None and when >= landed):
                            break
                        if when <= aw or resp != OKAY:
                            continue
                        statuses = mcc_ecc.decode_burst(stored, user)[1]
                        raw = stored.to_bytes(64, "little")
                        if any(((((1 << size) - 1) << gran) & poisoned)
                               and all(status == mcc_ecc.CLEAN
                                       for status in statuses[gran:gran + size])
                               and mcc_line.extract(raw, gran, code) == data
                               for gran in range(9 - size)):
                            landed = when
                            break
                if landed is None:
                    continue
                events = self.mark_events[(id(epoch), line)]
                events.remove((done, "clear", number))
                events.append((landed, "clear", number))
                self.early_cleared[(line, number)] = landed
                self.checked["write clears taken at the line's DRAM write"] += 1

    def cloud_moved_lines(self, epoch, cycle, burst, poisoned):
        """Lines placed in the poisoned granules at the next flush get an open mark."""
        after = [flush for flush in self.flushes
                 if flush > cycle and (epoch.end is None or flush < epoch.end)]
        if not after:
            return
        segments, owners = self.stored_table(epoch, after[0])
        segment = owners.get(burst >> 3)
        if segment is None:
            return
        fields = segments[segment]
        for index in range(32):
            code, place, gran = self.line_place(fields, index)
            granules = ((1 << mcc_line.granules(code)) - 1) << gran
            if code and place == burst and granules & poisoned:
                self.mark_events[(id(epoch), segment * 32 + index)].append(
                    (cycle, "unknown", None))
                self.checked["poison marks left open"] += 1

    def stored_poisoned(self, fields, index, cycle):
        """A codeword of a line's stored place is poisoned at a cycle.

        The burst writer poisons the uncorrectable codewords of a line and
        marks the line, and a recompaction moves a marked line with its
        codewords as they are.
        """
        code, burst, gran = self.line_place(fields, index)
        if burst not in self.dram:
            return False
        data, user = self.dram_at(burst, cycle)
        statuses = mcc_ecc.decode_burst(data, user)[1]
        return any(status == mcc_ecc.POISONED
                   for status in statuses[gran:gran + mcc_line.granules(code)])

    def decide_marks(self, epoch, cycle, burst, poisoned, resp):
        """Marks of one poisoned write from the placements between the flushes around it.

        A mark sets a line's bit only if the line's current offset lies in the
        burst at the mark. The segments that own the burst's chunk at the
        flushes around the write must each have been placed by the rule, and
        a line whose place at the mark is not known gets an unknown mark.
        Returns False when no such placement is known, which leaves the write
        to the checks from the stored table alone.
        """
        before = self.checkpoint_at(epoch, cycle)
        after = [flush for flush in self.flushes
                 if flush > cycle and (epoch.end is None or flush < epoch.end)]
        if not after:
            return False
        owners = set()
        for checkpoint in ([before] if before is not None else []) + after[:1]:
            owner = self.stored_table(epoch, checkpoint)[1].get(burst >> 3)
            if owner is not None:
                owners.add(owner)
        if not owners or any(self.place_sims.get((id(epoch), before, segment)) is not True
                             for segment in owners):
            return False
        begun = epoch.done if before is None else before
        for segment in sorted(owners):
            earlier = self.stored_table(epoch, before)[0].get(segment) if before is not None \
                else None
            later = self.stored_table(epoch, after[0])[0].get(segment)
            for index in range(32):
                line = segment * 32 + index
                stored_in = any(fields is not None and fields[0][index] and
                                self.line_place(fields, index)[1] == burst
                                for fields in (earlier, later))
                place = self.line_place_at(epoch, segment, index, cycle, before, after[0])
                if place is None:
                    written = any(begun <= entry[0] <= cycle
                                  for entry in self.writes_of_line.get(line, []))
                    if stored_in or written:
                        self.mark_events[(id(epoch), line)].append((cycle, "unknown", None))
                        self.checked["poison marks left open"] += 1
                    continue
                code, place_burst, gran = place
                if code == 0 or place_burst != burst:
                    if stored_in:
                        self.checked["poison marks decided clear from placement"] += 1
                    continue
                granules = ((1 << mcc_line.granules(code)) - 1) << gran
                if not granules & poisoned:
                    continue
                kind = "set" if granules & poisoned == granules and resp == OKAY else "unknown"
                self.mark_events[(id(epoch), line)].append((cycle, kind, None))
                self.checked["poison marks decided set from placement" if kind == "set"
                             else "poison marks left open"] += 1
                self.checked["poisoned lines written"] += 1
        return True

    def mark_history(self, epoch, line, cycle):
        """Mark state of a line after every event before a cycle."""
        state, since = "clear", epoch.done
        for when, kind, _ in self.mark_events.get((id(epoch), line), []):
            if when >= cycle:
                break
            if kind == "failed":
                # a partial write refused for a marked line leaves it marked
                if state != "set":
                    state, since = "unknown", when
            elif kind != state:
                state, since = kind, when
        if state == "clear" and any(since < when < cycle for when in self.unmapped_poison):
            return "unknown", since
        return state, since

    def replaced_since_flush(self, epoch, line, cycle):
        """A full write of the line answered OKAY between the last flush and a cycle."""
        checkpoint = self.checkpoint_at(epoch, cycle)
        if checkpoint is None:
            return False
        begun = self.flush_start(checkpoint)
        return any(aw > begun and done < cycle and full and self.writes[number].resp == OKAY
                   for aw, done, full, _, number in self.writes_of_line.get(line, []))

    def mark_state(self, epoch, line, start, stop, exclude=None, aw_order=False):
        """'set' or 'clear' when the mark is known from start to stop, else None.

        With aw_order, start is the AW of a write, and host writes of the line
        whose AW follows it are carried out after it, so they are left out.
        """
        if not self.poisoned_writes:
            return "clear"
        if any(start < when <= stop and (exclude is None or source != exclude)
               and not (aw_order and self.later_write(source, start))
               for when, _, source in self.mark_events.get((id(epoch), line), [])):
            return None
        if any(not (aw_order and entry[0] > start)
               for entry in self.line_writes_between(line, start, stop, exclude)):
            return None
        state = self.mark_history(epoch, line, start)[0]
        return state if state in ("set", "clear") else None

    def later_write(self, source, aw):
        """A mark event comes from a host write whose AW follows a cycle."""
        return source is not None and source in self.writes and self.writes[source].cycle > aw

    def may_be_marked(self, epoch, line, start, stop):
        """The line's mark may be set at some cycle from start to stop."""
        if self.mark_history(epoch, line, start)[0] != "clear":
            return True
        return any(start < when <= stop and kind in ("set", "unknown", "failed")
                   for when, kind, _ in self.mark_events.get((id(epoch), line), []))

    def mark_since(self, epoch, line, cycle):
        return self.mark_history(epoch, line, cycle)[1]

    def unmoved_placement(self, epoch, line, start, stop):
        """Place of a line not written since the last flush, with its ignore masks.

        Other lines of the segment may be written meanwhile, which leaves this
        line where it is. A read may carry the marks of its burst or, when it
        meets a rewrite, every granule outside its own line.
        """
        checkpoint = self.checkpoint_at(epoch, start)
        if checkpoint is None or self.line_writes_between(line, self.flush_start(checkpoint), stop):
            return None
        segment = line >> 5
        if not self.segment_settled(epoch, segment, checkpoint, stop):
            return None
        fields = self.stored_table(epoch, checkpoint)[0][segment]
        code, burst, gran = self.line_place(fields, line & 31)
        if code == 0:
            return None
        marked = 0
        for index in range(32):
            other_code, other_burst, other_gran = self.line_place(fields, index)
            if index == line & 31 or other_code == 0 or other_burst != burst:
                continue
            state = self.mark_state(epoch, segment * 32 + index, start, stop)
            if state is None:
                return None
            if state == "set":
                marked |= ((1 << mcc_line.granules(other_code)) - 1) << other_gran
        own = ((1 << mcc_line.granules(code)) - 1) << gran
        return (code, burst, gran, marked, 0), {marked, 0xFF & ~own}

    def resolve_marks(self, epoch, line, flush, stored):
        """Decide open marks of poisoned writes from the mark stored at the next flush.

        When the line was clear before the open marks and no host write of it
        but a refused partial one ran since, a poisoned write is the only
        event that can set the mark. A clear stored mark then shows that none
        of the open marks set it, and a set one that the only one did.
        Returns True when the events were decided.
        """
        events = self.mark_events[(id(epoch), line)]
        before = [index for index, event in enumerate(events)
                  if event[0] < flush and event[1] in ("set", "clear")]
        if before and events[before[-1]][1] != "clear":
            return False
        start = events[before[-1]][0] if before else epoch.done
        open_marks = [event for index, event in enumerate(events)
                      if event[0] < flush and (not before or index > before[-1])]
        poisoned = [event for event in open_marks if event[1] == "unknown" and event[2] is None]
        refused = {event[2] for event in open_marks if event[1] == "failed"}
        if not poisoned or any(event not in poisoned and event[1] != "failed"
                               for event in open_marks):
            return False
        # a write whose line was in DRAM by the last decided event has run
        if any(entry[4] not in refused and self.early_cleared.get((line, entry[4]), flush) > start
               for entry in self.line_writes_between(line, start, flush)):
            return False
        # one poisoned write may give the line more than one open mark
        if stored and len({event[0] for event in poisoned}) != 1:
            return False
        for event in poisoned:
            events.remove(event)
        if stored:
            events.append((poisoned[0][0], "set", None))
        events.sort(key=lambda event: event[0])
        self.checked["open poison marks decided at the next flush"] += len(poisoned)
        return True

    def check_marks_at_flushes(self):
        """A flush stores exactly the marks that the events left set."""
        if not self.poisoned_writes:
            return
        poisoned_bursts = {burst for _, burst, _, _ in self.poisoned_writes}
        for epoch in self.epochs:
            flushes = [flush for flush in self.flushes
                       if epoch.done <= flush and (epoch.end is None or flush < epoch.end)]
            for flush in flushes:
                segments = self.stored_table(epoch, flush)[0]
                begun = self.flush_start(flush)
                lines = {line for key, line in self.mark_events if key == id(epoch)}
                lines |= {segment * 32 + index for segment, fields in segments.items()
                          for index in range(32) if (fields[4] >> index) & 1}
                for line in sorted(lines):
                    fields = segments.get(line >> 5)
                    if fields is None or fields[0][line & 31] == 0:
                        continue
                    if self.line_writes_between(line, begun, flush) or any(
                            start <= flush and done >= begun and first <= (line >> 5) < first + count
                            for start, done, first, count in self.deallocs):
                        continue
                    state, since = self.mark_history(epoch, line, flush)
                    stored = (fields[4] >> (line & 31)) & 1
                    if state == "unknown" and self.resolve_marks(epoch, line, flush, stored):
                        state, since = self.mark_history(epoch, line, flush)
                    # A quiet line's mark and its stored codewords agree at the
                    # flush: the writer marks every line it writes poisoned, and
                    # a line that moves is written with its own contents
                    if (stored or self.line_place(fields, line & 31)[1] in poisoned_bursts) \
                            and stored != self.stored_poisoned(fields, line & 31, flush):
                        self.error(f"flush at {flush}: line {line << 6:010x} is stored "
                                   f"{'marked' if stored else 'unmarked'}, but "
                                   f"{'none' if stored else 'some'} of its codewords "
                                   f"are poisoned")
                    self.checked["marks compared with stored codewords at flushes"] += 1
                    if state == "set" and not stored:
                        self.error(f"flush at {flush}: line {line << 6:010x} marked poisoned at "
                                   f"{since} is stored without its mark")
                    elif state == "clear" and stored:
                        self.error(f"flush at {flush}: line {line << 6:010x} is stored marked, "
                                   f"but no poisoned write has marked it since {since}")
                    if state in ("set", "clear"):
                        self.checked["marks compared at flushes"] += 1
                    # the stored mask is exact from here on
                    self.mark_events[(id(epoch), line)].append(
                        (flush, "set" if stored else "clear", None))
                    self.mark_events[(id(epoch), line)].sort(key=lambda event: event[0])

    # ------------------------------------------------------------------------
    # Marked lines, from the descriptor table of a flush
    # ------------------------------------------------------------------------

    def poison_map(self, epoch, checkpoint):
        """Burst -> granules of marked lines, as stored at a flush."""
        key = (id(epoch), checkpoint)
        if key in self.poison_maps:
            return self.poison_maps[key]
        marks = collections.defaultdict(int)
        base = epoch.config["desc_base"] >> 6
        for burst in self.dram:
            segment = burst - base
            if not 0 <= segment < epoch.capacity:
                continue
            descriptor = self.descriptor(epoch, segment, checkpoint)
            if descriptor is None:
                continue
            codes, offsets, chunks, _, poison, _ = self.unpack(descriptor)
            for line in range(32):
                if (poison >> line) & 1 and codes[line]:
                    offset = offsets[line]
                    marked = (chunks[offset >> 6] << 3) | ((offset >> 3) & 7)
                    for gran in range(mcc_line.granules(codes[line])):
                        marks[marked] |= 1 << ((offset & 7) + gran)
        self.poison_maps[key] = marks
        return marks

    def ignore_masks(self, burst, cycle, own_lines=True):
        """Ignore masks a read of the burst may carry: marks of the flushes around it."""
        epoch = self.epoch_at(cycle)
        if epoch is None:
            return {0}
        masks = set()
        before = [flush for flush in self.flushes if epoch.done <= flush <= cycle]
        after = [flush for flush in self.flushes
                 if flush > cycle and (epoch.end is None or flush < epoch.end)]
        for checkpoint in before[-1:] + after[:1]:
            masks.add(self.poison_map(epoch, checkpoint).get(burst, 0))
        if own_lines and len(masks) > 1 and before:
            # A read looked up before a mark and reaching the burst after it
            # leaves every codeword outside its own line out of the device check
            for own in self.line_spans(epoch, before[-1]).get(burst, []):
                masks.add(0xFF & ~own)
        if not masks:
            masks.add(0)
        return masks

    def line_spans(self, epoch, checkpoint):
        """Burst -> granule masks of its live lines, as stored at a flush."""
        key = (id(epoch), checkpoint, "spans")
        if key not in self.poison_maps:
            spans = collections.defaultdict(list)
            for fields in self.stored_table(epoch, checkpoint)[0].values():
                for index in range(32):
                    code, place, gran = self.line_place(fields, index)
                    if code:
                        spans[place].append(((1 << mcc_line.granules(code)) - 1) << gran)
            self.poison_maps[key] = spans
        return self.poison_maps[key]

    def ignore_mask(self, burst, cycle):
        masks = self.ignore_masks(burst, cycle, own_lines=False)
        return max(masks) if len(masks) == 1 else min(masks)

    # ------------------------------------------------------------------------
    # Records the codec must log
    # ------------------------------------------------------------------------

    def codec_record(self, burst, cycle, resp, flip_data, flip_user, ignore, hole=0):
        """(kind, dram, device, syndromes) due for one downstream read, or None.

        Both codec records name the lowest codeword outside the ignore mask
        whose syndromes are neither clean nor poisoned (Interface 4.9). Holes
        that the live codewords leave out of the check are treated as ignored
        codewords.
        """
        if resp != OKAY:
            return (KIND_DS_RESP, burst << 6, 0, frozenset({0}))
        data, user = self.dram_at(burst, cycle)
        data ^= flip_data
        user ^= flip_user
        place = (burst & 1) * 20 + ((burst >> 13) & 1) * 10
        erased = self.failed_device(place, cycle)
        # holes that the live codewords leave out count as ignored
        ignore = mcc_ecc.checked_ignore(data, user, erased, ignore, hole)
        _, statuses, device = mcc_ecc.decode_burst_device(data, user, erased, ignore, hole)
        outside = [status for cw, status in enumerate(statuses) if not (ignore >> cw) & 1]
        syndrome = frozenset({mcc_ecc.record_syndromes(data, user, ignore)})
        if mcc_ecc.UNCORRECTABLE in outside:
            return (KIND_UNCORR, burst << 6, 0, syndrome)
        if device is not None:
            return (KIND_CORRECTED, burst << 6, place + device, syndrome)
        return None

    def hole_masks(self, burst, cycle):
        """Hole masks a read of the burst may carry: granules outside live lines.

        The live lines are taken from the layouts stored at the flushes around
        the read. A burst of no segment's chunk has no holes.
        """
        epoch = self.epoch_at(cycle)
        if epoch is None:
            return {0}
        before = [flush for flush in self.flushes if epoch.done <= flush <= cycle]
        after = [flush for flush in self.flushes
                 if flush > cycle and (epoch.end is None or flush < epoch.end)]
        masks = set()
        for checkpoint in before[-1:] + after[:1]:
            if (burst >> 3) not in self.stored_table(epoch, checkpoint)[1]:
                masks.add(0)
                continue
            live = 0
            for span in self.line_spans(epoch, checkpoint).get(burst, []):
                live |= span
            masks.add(0xFF & ~live)
        return masks or {0}

    def scrub_masks(self, burst, cycle):
        """Hole masks a scrub read of the burst at a cycle may carry.

        The scrubber reads a segment's descriptor as stored in DRAM and then
        every burst below its tail in order, and takes the live lines of a
        burst from that descriptor (Interface 6.5), also when the pass
        resumes after a pause, flushes or a move of the burst's lines. A
        descriptor read counts when the segment then held the burst below its
        tail, SCRUB_EN was set at some time from that descriptor read to this
        read, and the bursts before it in the walk were each read, in order,
        between the two.
        """
        epoch = self.epoch_at(cycle)
        if epoch is None:
            return set()
        masks = set()
        for start, index, fields in self.scrub_walks(epoch).get(burst, []):
            if start >= cycle or not (self.ctrl_at(start) & CTRL_SCRUB_EN or any(
                    value & CTRL_SCRUB_EN for when, value in self.ctrl if start < when < cycle)):
                continue
            walk, after = fields[-1], start
            for earlier in walk[:index]:
                reads = [when for when, *_ in self.dram_reads.get(earlier, [])
                         if after < when < cycle]
                if not reads:
                    break
                after = min(reads)
            else:
                live = 0
                for line in range(32):
                    code, place, gran = self.line_place(fields, line)
                    if code and place == burst:
                        live |= ((1 << mcc_line.granules(code)) - 1) << gran
                masks.add(0xFF & ~live)
        return masks

    def scrub_walks(self, epoch):
        """Burst -> (descriptor read cycle, place in the walk, unpacked
        descriptor with its walk) for every descriptor read of the epoch."""
        key = (id(epoch), "scrub walks")
        if key not in self.stored_tables:
            walks = collections.defaultdict(list)
            base = epoch.config["desc_base"] >> 6
            for segment in range(epoch.capacity):
                for when, resp, _, _ in self.dram_reads.get(base + segment, []):
                    if resp != OKAY or when < epoch.done or (epoch.end is not None
                                                             and when > epoch.end):
                        continue
                    descriptor = self.descriptor(epoch, segment, when)
                    if descriptor is None:
                        continue
                    fields = self.unpack(descriptor)
                    chunks, tail = fields[2], fields[3]
                    walk = [(chunks[number >> 3] << 3) | (number & 7)
                            for number in range((tail + 7) // 8)]
                    for index, burst in enumerate(walk):
                        walks[burst].append((when, index, fields + (walk,)))
            self.stored_tables[key] = walks
        return self.stored_tables[key]

    def group_masks(self, burst, cycle):
        """Ignore masks of a write group's read of the burst at a cycle.

        The group's read holds in its ignore mask every granule that it
        writes, the marked lines and every granule outside the live lines
        (Interface 4.9). Line reads may come between a group's read and its
        write, so any read may be the group's, and the next write of the
        burst is then the group's. The granules it checks are those of live
        lines, not marked, that it writes back with their stored contents.
        """
        history = self.dram.get(burst, [])
        later = [entry for entry in history if entry[0] > cycle and entry[1] == OKAY]
        if not later:
            return set()
        epoch = self.epoch_at(cycle)
        if epoch is None:
            return set()
        old, _ = self.dram_at(burst, cycle)
        new = later[0][2]
        before = [flush for flush in self.flushes if epoch.done <= flush <= cycle]
        after = [flush for flush in self.flushes
                 if flush > cycle and (epoch.end is None or flush < epoch.end)]
        masks = set()
        for checkpoint in before[-1:] + after[:1]:
            live = 0
            for span in self.line_spans(epoch, checkpoint).get(burst, []):
                live |= span
            live &= ~self.poison_map(epoch, checkpoint).get(burst, 0)
            kept = 0
            for gran in range(8):
                shift = 64 * gran
                if (live >> gran) & 1 and (old >> shift) & ALL_BYTES == (new >> shift) & ALL_BYTES:
                    kept |= 1 << gran
            masks.add(0xFF & ~kept)
        return masks

    def codec_events(self):
        """Every downstream response that may owe a record: (cycle, options, required)."""
        events = []
        for burst, history in self.dram_reads.items():
            for cycle, resp, flip_data, flip_user in history:
                if resp == OKAY and not (flip_data or flip_user) and burst in self.dram:
                    continue
                options = {self.codec_record(burst, cycle, resp, flip_data, flip_user, mask, hole)
                           for mask in self.ignore_masks(burst, cycle)
                           for hole in self.hole_masks(burst, cycle)}
                # a scrub read decodes with the live lines of the descriptor
                # that the scrubber read, and no ignore mask
                older = self.scrub_masks(burst, cycle) - self.hole_masks(burst, cycle)
                if older:
                    self.checked["reads that may be scrub reads of an older layout"] += 1
                options |= {self.codec_record(burst, cycle, resp, flip_data, flip_user, 0, hole)
                            for hole in older}
                # a write group's read decodes with the group's mask
                options |= {self.codec_record(burst, cycle, resp, flip_data, flip_user, mask)
                            for mask in self.group_masks(burst, cycle)}
                required = None not in options and len({option[0] for option in options}) == 1
                events.append((cycle, options - {None}, required))
        for burst, history in self.dram.items():
            for cycle, resp, _, _ in history:
                if resp != OKAY:
                    events.append((cycle, {(KIND_DS_RESP, burst << 6, 0, frozenset({0}))}, True))
        for cycle, device, burst, syndrome in self.failures:
            events.append((cycle, {(KIND_DEV_FAILED, burst << 6, device, frozenset({syndrome}))},
                           True))
        events.sort(key=lambda event: event[0])
        return events

    # ------------------------------------------------------------------------
    # Host lines answered with an error
    # ------------------------------------------------------------------------

    def read_error_causes(self, place, start, stop):
        """Kinds and DRAM addresses a tracker record of a failed read may carry."""
        if place is None:
            return {KIND_UNCORR, KIND_POISON, KIND_DS_RESP}, None
        code, burst, gran, ignore, marked = place
        if marked:
            return {KIND_POISON}, {0}
        kinds = set()
        size = mcc_line.granules(code)
        for cycle, resp, flip_data, flip_user in self.dram_reads.get(burst, []):
            if not start <= cycle <= stop:
                continue
            if resp != OKAY:
                kinds.add(KIND_DS_RESP)
                continue
            data, user = self.dram_at(burst, cycle)
            erased = self.failed_device((burst & 1) * 20 + ((burst >> 13) & 1) * 10, cycle)
            for hole in self.hole_masks(burst, cycle):
                statuses = mcc_ecc.decode_burst(data ^ flip_data, user ^ flip_user, erased,
                                                ignore, hole)[1]
                mine = statuses[gran:gran + size]
                if mcc_ecc.UNCORRECTABLE in mine:
                    kinds.add(KIND_UNCORR)
                elif mcc_ecc.POISONED in mine:
                    kinds.add(KIND_POISON)
        return (kinds or {KIND_UNCORR, KIND_POISON, KIND_DS_RESP}), {burst << 6}

    def collect_write_errors(self):
        """Lines of writes answered with an error owe a tracker record.

        In a burst of several lines the response is the worst line's, so only
        lines that must fail (before init, above CAPACITY) owe one there, and
        the others may have one.
        """
        for txn in self.writes.values():
            if txn.resp in (None, OKAY):
                continue
            runs = line_runs(txn)
            if self.flown(txn) is not None:
                for line, _ in runs:
                    self.host_errors.append((txn.done, line, HOST_KINDS, None, False))
                continue
            epoch = self.served(txn.cycle)
            if epoch is False:
                continue
            for line, _ in runs:
                if epoch is None:
                    self.host_errors.append((txn.done, line, {KIND_NOT_INIT}, {0}))
                elif (line >> 5) >= epoch.capacity:
                    self.host_errors.append((txn.done, line, {KIND_DECODE}, {0}))
                else:
                    kinds = {KIND_UNCORR, KIND_POISON, KIND_BAD_DESC, KIND_DS_RESP}
                    if self.enable_cleared(txn.cycle, txn.done if txn.done is not None
                                           else float("inf")):
                        kinds.add(KIND_NOT_INIT)
                    self.host_errors.append((txn.done, line, kinds, None, len(runs) == 1))

    # ------------------------------------------------------------------------
    # Error log
    # ------------------------------------------------------------------------

    def drain_start(self, cycle):
        """Start of the drain that popped a record at this cycle."""
        starts = [start for start in self.drains if start <= cycle]
        return starts[-1] if starts else cycle

    def check_records(self):
        # a drain that pops no record still shows that none was owed
        if not self.records and not self.drains:
            return
        overflow = self.log_dropped or any(record[5] for record in self.records)
        codec = self.codec_events()
        codec_used = [False] * len(codec)
        host_used = [False] * len(self.host_errors)
        last_drain = (self.drain_start(max(record[0] for record in self.records))
                      if self.records else max(self.drains))
        for cycle, word, host, dram, syndrome, _ in self.records:
            kind, source, device = word & 0xF, (word >> 8) & 7, (word >> 16) & 0x3F
            syndrome &= 0xFFFF
            text = (f"record at {cycle} (kind {kind} source {source} host {host:010x} DRAM "
                    f"{dram:010x} device {device} syndrome {syndrome:04x})")
            self.checked["error records"] += 1
            if word & ~0x3F070F or dram & 0x3F or host & 0x3F:
                self.error(f"{text}: bits outside its fields")
            start = self.drain_start(cycle)
            if source == 0:
                if host:
                    self.error(f"{text}: codec record with a host address")
                match = None
                # the log takes records while a drain pops, so a record may
                # come from a response after the drain started
                for index, (when, options, _) in enumerate(codec):
                    if when > cycle or codec_used[index]:
                        continue
                    if any(option[:3] == (kind, dram, device) and syndrome in option[3]
                           for option in options):
                        match = index
                        break
                if match is None:
                    self.error(f"{text}: matches no downstream response")
                else:
                    codec_used[match] = True
            elif source == 1:
                if device or syndrome:
                    self.error(f"{text}: tracker record with a device or syndrome")
                match = None
                for index, (when, line, *_) in enumerate(self.host_errors):
                    if host_used[index] or when > start or line != host >> 6:
                        continue
                    if any(kind in kinds and (drams is None or dram in drams)
                           for kinds, drams in host_causes(self.host_errors[index])):
                        match = index
                        break
                if match is None:
                    self.error(f"{text}: matches no host line answered with that error")
                else:
                    host_used[match] = True
            elif source == 2:
                epoch = self.epoch_at(cycle)
                base = epoch.config["desc_base"] if epoch else 0
                segment = host >> 11
                if kind != KIND_BAD_DESC or host & 0x7FF or dram != base + 64 * segment \
                        or device or syndrome:
                    self.error(f"{text}: not a BAD_DESC record of the segment's descriptor")
                elif not any(bad and when <= start for when, bad, _ in
                             self.desc_reads.get((id(epoch), segment), [])):
                    self.error(f"{text}: the descriptor was never read uncorrectable")
            elif source == 3:
                if kind != 8 or host or dram or device or syndrome:
                    self.error(f"{text}: not a STACK_EMPTY record with zero fields")
            elif source == 4:
                uncorrectable = any(when <= start and any(option[0] == KIND_UNCORR
                                                          and option[1] == dram
                                                          for option in options)
                                    for when, options, _ in codec)
                if kind != 10 or host & 0x7FF or device or syndrome or not uncorrectable:
                    self.error(f"{text}: not a SCRUB_UNCORR record of a burst read uncorrectable")
            else:
                self.error(f"{text}: unknown source")
        if overflow:
            self.notes.append("error log overflowed, so record completeness and order are not "
                              "checked")
            return
        self.check_failure_order()
        # A reset empties the log, so what was owed before it is gone
        def cleared(when):
            return any(when < reset <= last_drain for reset in self.resets)

        for index, (when, options, required) in enumerate(codec):
            if required and not codec_used[index] and when + 40 < last_drain \
                    and not cleared(when):
                kind, dram = sorted(options)[0][:2]
                self.error(f"downstream response at {when} (burst {dram:010x}) owes a record of "
                           f"kind {kind} and has none")
        for index, (when, line, _, _, *optional) in enumerate(self.host_errors):
            if optional and not optional[0]:
                continue
            if not host_used[index] and when + 40 < last_drain and not cleared(when):
                kinds = set().union(*(kinds for kinds, _ in host_causes(self.host_errors[index])))
                self.error(f"host error on line {line << 6:010x} at {when} has no log record "
                           f"of kind {' or '.join(str(kind) for kind in sorted(kinds))}")

    def check_failure_order(self):
        """A DEV_FAILED record comes right after the CORRECTED record of its burst.

        The burst that takes a device to CORR_LIMIT is the one the failure
        record names, and the log writes the failure ahead of any later record.
        """
        previous = None
        for record in self.records:
            cycle, word, _, dram, syndrome, _ = record
            kind, source, device = word & 0xF, (word >> 8) & 7, (word >> 16) & 0x3F
            if source == 0 and kind == KIND_DEV_FAILED:
                self.checked["failure record order"] += 1
                if previous is None or previous[:4] != (KIND_CORRECTED, 0, dram, device) \
                        or previous[4] != syndrome & 0xFFFF:
                    self.error(f"DEV_FAILED record at {cycle} (device {device} DRAM {dram:010x}) "
                               f"does not directly follow the CORRECTED record of its burst")
            previous = (kind, source, dram, device, syndrome & 0xFFFF)

    # ------------------------------------------------------------------------
    # Chunk conservation at the testbench's audit points
    # ------------------------------------------------------------------------

    def check_free_counts(self):
        for cycle, free in self.free_checks:
            epoch = self.epoch_at(cycle)
            if epoch is None:
                self.error(f"chunk audit at {cycle} outside an initialised epoch")
                continue
            config = epoch.config
            owner = {}
            for segment in range(epoch.capacity):
                descriptor = self.descriptor(epoch, segment, cycle)
                if descriptor is None:
                    continue
                chunks = self.unpack(descriptor)[2]
                for chunk in chunks:
                    if not chunk:
                        continue
                    if not config["chunk_first"] <= chunk <= config["chunk_last"]:
                        self.error(f"audit at {cycle}: segment {segment} holds chunk {chunk:07x} "
                                   f"outside the range")
                    if chunk in owner:
                        self.error(f"audit at {cycle}: chunk {chunk:07x} held by segments "
                                   f"{owner[chunk]} and {segment}")
                    owner[chunk] = segment
            total = config["chunk_last"] - config["chunk_first"] + 1 \
                - (1 if config["chunk_first"] == 0 else 0)
            if free + len(owner) != total:
                self.error(f"audit at {cycle}: {free} free and {len(owner)} held chunks in a "
                           f"range of {total}")
            self.checked["chunk audits"] += 1

    def check_dealloc_frees(self):
        """FREE_CHUNKS read as a deallocate completes, from the last chunk audit.

        Every chunk of the range is then on the free stack, and the count is
        exact when nothing else took or freed a chunk since the audit: writes
        outside the range keep the size of their line, writes to the range in
        flight at the deallocate are zero writes, and no recompaction outside
        the range can free a chunk.
        """
        for cycle, free in self.dealloc_frees:
            where = f"FREE_CHUNKS at the deallocate completed at {cycle}"
            epoch = self.epoch_at(cycle)
            ranges = [entry for entry in self.deallocs if entry[1] <= cycle]
            audits = [entry for entry in self.free_checks if entry[0] <= cycle]
            if epoch is None or not ranges or not audits:
                self.error(f"{where}: no deallocate or chunk audit to predict it from")
                continue
            start, done, first, count = ranges[-1]
            audit, audit_free = audits[-1]
            if audit < epoch.done or audit > start:
                self.error(f"{where}: no chunk audit in the epoch before the deallocate")
                continue
            checkpoint = self.checkpoint_at(epoch, audit)
            if checkpoint is None:
                self.error(f"{where}: no flush before the chunk audit")
                continue
            segments = self.stored_table(epoch, checkpoint)[0]
            inside = range(first, min(first + count, epoch.capacity))
            threshold = 16
            recomp = bool(self.ctrl_at(audit) & CTRL_RECOMP_EN)
            for when, value in self.ctrl:
                if audit < when <= cycle and value & CTRL_RECOMP_EN:
                    recomp = True
            for when, address, value in self.threshold_writes:
                if when <= cycle:
                    threshold = value
            reason = None
            for line, entries in self.writes_of_line.items():
                segment = line >> 5
                for aw, finished, full, data, _ in entries:
                    if aw > cycle or finished < audit:
                        continue
                    if segment in inside:
                        if finished >= start and (not full or any(data)):
                            reason = f"write of range line {line << 6:010x} is not a zero write"
                        continue
                    fields = segments.get(segment)
                    size = mcc_line.granules(fields[0][line & 31]) if fields else None
                    if not full or size is None \
                            or mcc_line.granules(mcc_line.encode_line(data)[0]) != size:
                        reason = f"write of line {line << 6:010x} may change its chunks"
            if any(entry != ranges[-1] and entry[0] <= cycle and entry[1] >= audit
                   for entry in self.deallocs):
                reason = "another deallocate ran since the audit"
            if recomp:
                for segment, fields in segments.items():
                    if segment in inside:
                        continue
                    codes, _, _, tail, _, _ = fields
                    holes = tail - sum(mcc_line.granules(code) for code in codes)
                    if holes >= threshold:
                        reason = f"segment {segment} has {holes} holes and may be recompacted"
                        break
            if reason is not None:
                self.error(f"{where} cannot be predicted: {reason}")
                continue
            held = sum(1 for segment in inside if segment in segments
                       for chunk in segments[segment][2] if chunk)
            if free != audit_free + held:
                self.error(f"{where}: {free}, expected {audit_free} at the audit at {audit} and "
                           f"{held} chunks of segments {first} to {first + count - 1}")
            self.checked["free counts at deallocate completion"] += 1

    # ------------------------------------------------------------------------
    # Final DRAM image
    # ------------------------------------------------------------------------

    def check_image(self):
        path = self.folder / "dram.txt"
        if not path.exists():
            return False
        epoch = self.epochs[-1] if self.epochs else None
        if epoch is None or epoch.end is not None:
            self.error("DRAM image dumped without a live init")
            return True
        image = {}
        for line in path.read_text().splitlines():
            burst, data, user = line.split()
            image[int(burst, 16)] = (int(data, 16), int(user, 16))
        for burst, history in self.dram.items():
            last = [entry for entry in history if entry[1] == OKAY]
            if last and image.get(burst) != (last[-1][2], last[-1][3]):
                self.error(f"DRAM image of burst {burst:08x} differs from its last logged write")

        config = epoch.config
        desc_base = config["desc_base"] >> 6
        first_chunk, last_chunk = config["chunk_first"], config["chunk_last"]
        owner = {}
        granules_used = {}
        for segment in range(epoch.capacity):
            burst = desc_base + segment
            if burst not in image:
                self.error(f"descriptor of segment {segment} never written")
                continue
            data, user = image[burst]
            corrected, statuses = mcc_ecc.decode_burst(data, user)
            if any(status != mcc_ecc.CLEAN for status in statuses):
                self.error(f"descriptor of segment {segment} is stored with codewords {statuses}")
                continue
            codes, offsets, chunks, tail, poison, spare = self.unpack(corrected)
            if spare:
                self.error(f"descriptor of segment {segment} has spare bits {spare:x}")
            for index, chunk in enumerate(chunks):
                if chunk == 0:
                    continue
                if not first_chunk <= chunk <= last_chunk:
                    self.error(f"segment {segment} chunk {index} pointer {chunk:07x} out of range")
                if chunk in owner:
                    self.error(f"chunk {chunk:07x} belongs to segments {owner[chunk]} and {segment}")
                owner[chunk] = segment
            for index in range(32):
                line = segment * 32 + index
                self.check_image_line(epoch, image, segment, index, line, codes[index],
                                      offsets[index], chunks, tail, (poison >> index) & 1,
                                      granules_used)
        if self.free is None:
            self.error("no FREE_CHUNKS reading at the end")
        else:
            total = last_chunk - first_chunk + 1 - (1 if first_chunk == 0 else 0)
            if self.free + len(owner) != total:
                self.error(f"chunks lost: {self.free} free and {len(owner)} in use of {total}")
        self.checked["image segments"] += epoch.capacity
        return True

    def check_image_line(self, epoch, image, segment, index, line, code, offset, chunks, tail,
                         marked, granules_used):
        where = f"image segment {segment} line {index}"
        history = self.versions.get((id(epoch), line))
        if history is None and (id(epoch), line) in self.flight_lines:
            history = self.line_history(epoch, line)
        expected = history[-1] if history else Version(0, 0, bytes(64), ALL_BYTES, "init")
        if code == 0:
            if offset != 0:
                self.error(f"{where}: zero line with offset {offset}")
            if expected.known == ALL_BYTES and expected.data != bytes(64) and not marked:
                self.error(f"{where}: zero, but the last write ({expected.source}) was not")
            return
        size = mcc_line.granules(code)
        chunk = chunks[offset >> 6]
        gran = offset & 7
        if chunk == 0:
            self.error(f"{where}: offset {offset} lies in chunk {offset >> 6}, which is not held")
            return
        if gran + size > 8:
            self.error(f"{where}: code {code} at granule {gran} crosses its burst")
            return
        if offset + size > tail:
            self.error(f"{where}: ends at granule {offset + size}, above the tail {tail}")
        burst = (chunk << 3) | ((offset >> 3) & 7)
        for granule in range(gran, gran + size):
            if (burst, granule) in granules_used:
                self.error(f"{where}: granule {granule} of burst {burst:08x} also holds "
                           f"{granules_used[(burst, granule)]}")
            granules_used[(burst, granule)] = where
        if burst not in image:
            self.error(f"{where}: burst {burst:08x} never written")
            return
        data, user = image[burst]
        corrected, statuses = mcc_ecc.decode_burst(data, user)
        mine = statuses[gran:gran + size]
        if marked:
            if any(status != mcc_ecc.POISONED for status in mine):
                self.error(f"{where}: marked poisoned but stored {mine}")
            return
        if any(status != mcc_ecc.CLEAN for status in mine):
            self.error(f"{where}: stored with codewords {mine}")
            return
        stored = mcc_line.extract(corrected.to_bytes(64, "little"), gran, code)
        self.checked["image lines"] += 1
        if expected.alts and same_bytes(stored, expected):
            best = mcc_line.encode_line(stored)[0]
            if code != best:
                self.error(f"{where}: stored as code {code}, expected code {best}")
        elif expected.known == ALL_BYTES:
            if stored != expected.data:
                self.error(f"{where}: stored data differs from the last write ({expected.source})")
            best = mcc_line.encode_line(expected.data)[0]
            if code != best:
                self.error(f"{where}: stored as code {code}, expected code {best}")
        elif not same_bytes(stored, expected):
            self.error(f"{where}: stored data differs from the known bytes of the last write")

    # ------------------------------------------------------------------------
    # Cover points
    # ------------------------------------------------------------------------

    def cover(self):
        """Bins of the test plan's cover points reached by this log."""
        hit = collections.defaultdict(set)
        names = {FIXED: "FIXED", INCR: "INCR", WRAP: "WRAP"}
        length_bins = {1: "1", 2: "2", 4: "4", 8: "8", 16: "16", 256: "256"}
        spans = []
        for txn in list(self.writes.values()) + list(self.reads.values()):
            hit["burst type x size"].add(f"{names.get(txn.burst, 'INCR')} {1 << txn.size}")
            beats = txn.length + 1
            if beats in length_bins:
                hit["burst length"].add(length_bins[beats])
            elif 17 <= beats <= 64:
                hit["burst length"].add("17-64")
            if txn.resp is not None:
                hit["response"].add(f"B {RESP_NAME.get(txn.resp)}")
            for beat in txn.beats.values():
                if not txn.write:
                    hit["response"].add(f"R {RESP_NAME.get(beat[1])}")
            if not txn.write and txn.done is not None:
                spans.append((txn.cycle, 1))
                spans.append((txn.done, -1))
            if txn.write:
                for line, beats_of_line in line_runs(txn):
                    mask = 0
                    for beat in beats_of_line:
                        mask |= txn.beats.get(beat, (0, 0, b""))[1]
                    hit["strobes"].add("full line" if mask == ALL_BYTES else
                                       "empty" if mask == 0 else "partial")
        for history in getattr(self, "versions", {}).values():
            for version in history[1:]:
                if version.known == ALL_BYTES:
                    hit["encoding written"].add(str(mcc_line.encode_line(version.data)[0]))
        level = peak = 0
        for _, step in sorted(spans):
            level += step
            peak = max(peak, level)
        for low, high, name in ((1, 1, "1"), (2, 31, "2-31"), (32, 127, "32-127"),
                                (128, 1 << 30, "128+")):
            if peak >= low:
                hit["outstanding reads"].add(name)
        lines_open = collections.defaultdict(list)
        for txn in list(self.writes.values()) + list(self.reads.values()):
            if txn.done is not None:
                for line, _ in line_runs(txn):
                    lines_open[line].append((txn.cycle, txn.done, txn.write))
        for spans_of_line in lines_open.values():
            writes = [span for span in spans_of_line if span[2]]
            reads = [span for span in spans_of_line if not span[2]]
            if any(w[0] <= r[1] and r[0] <= w[1] for w in writes for r in reads):
                hit["read and write overlap"].add("same line in flight")
                break
        for burst, events in self.dram_reads.items():
            for cycle, resp, flip_data, flip_user in events:
                if resp != OKAY:
                    hit["decode result"].add("bus error")
                if not (flip_data or flip_user):
                    continue
                data, user = self.dram_at(burst, cycle)
                corrected, statuses = mcc_ecc.decode_burst(data ^ flip_data, user ^ flip_user)
                for status in set(statuses):
                    hit["decode result"].add(status)
                if mcc_ecc.CORRECTED in statuses and corrected != data:
                    hit["decode result"].add("miscorrected")
        for kind, device in self.fault_kinds:
            hit["fault pattern x device"].add(f"{('whole-device', 'single-DQ', 'single-beat')[kind]} "
                                              f"{device}")
        if self.refresh_count:
            hit["refresh port"].add("request accepted")
        for name, cycle, busy in self.commands:
            hit["commands"].add(f"{name} {'under traffic' if busy else 'idle'}")
        return hit

    def host_busy(self, cycle):
        for txn in list(self.writes.values()) + list(self.reads.values()):
            if txn.cycle <= cycle and (txn.done is None or txn.done >= cycle):
                return True
        return False

    # ------------------------------------------------------------------------
    # Run
    # ------------------------------------------------------------------------

    def run(self):
        if not self.parse():
            return 1
        if self.end is None:
            self.error("transaction log has no END record (the run did not finish)")
        self.find_init_flights()
        self.replay_device_counts()
        self.find_bad_events()
        self.find_desc_reads()
        self.check_dram_writes()
        self.check_placements()
        self.build_marks()
        self.check_marks_at_flushes()
        self.build_versions()
        self.check_reads()
        self.collect_write_errors()
        self.check_records()
        self.check_free_counts()
        self.check_dealloc_frees()
        imaged = self.check_image()
        self.commands = [(name, cycle, self.host_busy(cycle)) for name, cycle in self.command_cycles]
        hit = self.cover()
        for point in sorted(hit):
            print(f"cover: {point}: {', '.join(sorted(hit[point]))}")
        # The testbench samples these bins into its covergroups after the model has run
        with open(self.folder / "cover.txt", "w") as bins:
            for point in sorted(hit):
                for name in sorted(hit[point]):
                    bins.write(f"{point}\t{name}\n")
        if not imaged:
            self.notes.append("no DRAM image: the test ended without an initialised block")
        for note in self.notes[:10]:
            print(f"model: {note}")
        summary = ", ".join(f"{count} {name}" for name, count in sorted(self.checked.items()))
        print(f"model: checked {summary or 'nothing'}; {len(self.errors)} mismatches")
        if not self.checked:
            self.error("the log holds no transaction to check")
        return 1 if self.errors else 0


def main():
    if len(sys.argv) != 2:
        print(__doc__)
        return 2
    return Model(sys.argv[1]).run()


if __name__ == "__main__":
    sys.exit(main())
