"""DMA write bursts and the interrupt level of a top testbench run, against the model."""

import bisect
from collections import defaultdict

import cbd_model
from cbd_model import POS_INF

RING_BLOCKS = (0x100, 0x120)
RING_NAMES = ("list-mode", "frame")
RECORD_BYTES = 16
BURST_MAX = 16
PAGE_BYTES = 4096
OUTSTANDING_MAX = 4
FLUSH_TIMEOUT = 0x03C
COMMAND = 0x014
ERROR_CLEAR = 1 << 2
IRQ_STATUS = 0x020
IRQ_ENABLE = 0x024
MEET_LEAD = 100


def ring_of(record):
    kind = record >> 124
    if kind in (cbd_model.REC_PROMPT, cbd_model.REC_DELAYED):
        return 0
    if cbd_model.REC_HEADER <= kind <= cbd_model.REC_TRAILER:
        return 1
    return None


class Burst:
    def __init__(self, number, issue, accept, address, length, last, response, resp):
        self.number = number
        self.issue = issue
        self.accept = accept
        self.address = address
        self.length = length
        self.last = last
        self.response = response
        self.resp = resp
        self.beats = []
        self.ring = None
        self.ready = None
        self.complete_from = None
        self.live = True

    def __str__(self):
        return f"burst {self.number} at 0x{self.address:x} issued {self.issue}"


class BusChecker:
    def __init__(self, checker):
        self.checker = checker
        self.stim = checker.stim
        self.observed = checker.observed
        self.model = checker.model
        self.control = checker.model.control
        self.failures = checker.failures
        self.info = checker.info
        self.skipped = defaultdict(int)
        self.checked = defaultdict(int)

    def fail(self, message):
        self.failures.append(message)

    # Segments between resets

    def _segments(self):
        edges = [(0, None)]
        for start, length in sorted(self.stim.resets):
            edges[-1] = (edges[-1][0], start)
            edges.append((start + length, None))
        end = self.observed.cycles if self.observed.cycles is not None else POS_INF
        return [(first, last if last is not None else end + 1) for first, last in edges]

    def _handshakes(self, access):
        """Address, data and response cycles of a register access, or None."""
        entry = self.checker.matched.get(access.index)
        found = self.observed.accepts.get(access.cycle)
        responses = self.observed.accept_responses.get(access.cycle)
        if entry is None or not found or not responses:
            return None
        return found[0][0], found[0][1], responses[0]

    # Bursts

    def check_bursts(self):
        observed = self.observed
        if observed.dma_bursts is None:
            self.fail("no dma_bursts line, so the burst log is missing")
            return
        if observed.dma_bursts != len(observed.bursts):
            self.fail(f"dma_bursts says {observed.dma_bursts}, {len(observed.bursts)} burst lines")
            return
        for first, last in self._segments():
            bursts = [burst for burst in observed.bursts
                      if first <= max(cycle for cycle in (burst.issue, burst.accept, burst.last, -1)
                                      if cycle is not None) < last]
            arrivals = [(cycle, ring, data) for cycle, ring, data in observed.dma_in
                        if first <= cycle < last]
            self._check_segment(first, last, bursts, arrivals)
        self.info.append(
            f"bursts {len(observed.bursts)}, records handed to the DMA {len(observed.dma_in)}; "
            + ", ".join(f"{name} {count}" for name, count in sorted(self.checked.items()))
            + ("; not decided: " + ", ".join(f"{name} {count}" for name, count in
                                             sorted(self.skipped.items()))
               if self.skipped else ""))

    def _errors(self, first, last, bursts):
        """Cycles from each error response to the DMA_ERROR_CLEAR write that ends it."""
        clears = []
        for access in self.stim.accesses:
            if (access.kind == "W" and access.address & cbd_model.WORD_ADDRESS == COMMAND
                    and access.data & ERROR_CLEAR and first <= access.cycle < last):
                cycles = self._handshakes(access)
                if cycles is not None and self.checker.matched[access.index][4] == "OKAY":
                    clears.append(cycles[1])
        spans = []
        for burst in bursts:
            if burst.response is None or burst.resp == 0:
                continue
            if spans and spans[-1][1] >= burst.response:
                continue
            after = [cycle for cycle in clears if cycle >= burst.response]
            spans.append((burst.response, min(after) if after else last))
        return spans

    def _check_segment(self, first, last, bursts, arrivals):
        for burst in bursts:
            rings = {ring_of(beat) for beat in burst.beats}
            if len(rings) != 1 or None in rings:
                if burst.beats:
                    self.fail(f"{burst}: beats of record kinds "
                              f"{sorted({beat >> 124 for beat in burst.beats})}")
                continue
            burst.ring = rings.pop()
        errors = self._errors(first, last, bursts)
        self._check_addresses(bursts, errors)
        self._check_order(bursts, arrivals, errors)

    def _layout(self, ring, cycle):
        block = RING_BLOCKS[ring]
        values = [self.control.value_at(block + offset, cycle) for offset in (0, 4, 8)]
        if None in values:
            return None
        return values[0] | values[1] << 32, values[2]

    def _check_addresses(self, bursts, errors):
        """Alignment, length, 4 KB, the ring of each burst and the slot it must start at."""
        allocated = [0, 0]
        acknowledged = [0, 0]
        layout = [None, None]
        changes = [sorted(self.control.ring_changes[block]) for block in RING_BLOCKS]
        since = [None, None]
        events = [(burst.accept, 1, burst) for burst in bursts if burst.accept is not None]
        events += [(burst.response, 0, burst) for burst in bursts if burst.response is not None]
        for cycle, kind, burst in sorted(events, key=lambda event: (event[0], event[1],
                                                                     event[2].number)):
            if kind == 0:
                if not burst.live or burst.ring is None:
                    continue
                if burst.resp != 0:
                    # Every burst behind the failed one is dropped, and both rings go back
                    for other in bursts:
                        if other.number > burst.number and other.accept is not None and \
                                other.accept <= cycle:
                            other.live = False
                    allocated = list(acknowledged)
                    continue
                size = layout[burst.ring][1] if layout[burst.ring] else None
                if size:
                    acknowledged[burst.ring] = (acknowledged[burst.ring] + burst.length) % size
                continue
            if any(start < burst.issue < end for start, end in errors):
                self.fail(f"{burst} while the DMA was stopped by a bus error")
            address, length = burst.address, burst.length
            if address % RECORD_BYTES or not 1 <= length <= BURST_MAX:
                self.fail(f"{burst}: {length} beats at an address not 16-byte aligned or a "
                          "length outside 1 to 16")
            if address // PAGE_BYTES != (address + length * RECORD_BYTES - 1) // PAGE_BYTES:
                self.fail(f"{burst}: {length} beats cross a 4 KB boundary")
            if burst.last is not None and len(burst.beats) != length:
                self.fail(f"{burst}: AWLEN gives {length} beats, WLAST came after "
                          f"{len(burst.beats)}")
            ring = burst.ring
            if ring is None:
                continue
            found = self._layout(ring, cycle)
            if found is None:
                self.skipped["ring layout"] += 1
                continue
            base, size = found
            if size == 0:
                self.fail(f"{burst}: {RING_NAMES[ring]} records while the ring is off")
                continue
            moved = [change for change in changes[ring]
                     if (since[ring] is None or change > since[ring]) and change <= cycle]
            if layout[ring] != found or moved:
                allocated[ring] = acknowledged[ring] = 0
                layout[ring] = found
            since[ring] = cycle
            end = base + size * RECORD_BYTES
            if not base <= address or address + length * RECORD_BYTES > end:
                self.fail(f"{burst}: {length} beats outside the {RING_NAMES[ring]} ring "
                          f"0x{base:x} to 0x{end:x}")
                continue
            wanted = base + allocated[ring] * RECORD_BYTES
            if address != wanted:
                self.fail(f"{burst}: {RING_NAMES[ring]} ring continues at 0x{wanted:x}")
            allocated[ring] = ((address - base) // RECORD_BYTES + length) % size
            self.checked["bursts placed"] += 1

    # Flush timing and turns

    def _embed(self, written, arrivals):
        """Earliest and latest arrival index of every written record, keeping their order."""
        where = defaultdict(list)
        for index, (_, data) in enumerate(arrivals):
            where[data].append(index)
        earliest = []
        previous = -1
        for data in written:
            places = where.get(data, [])
            position = bisect.bisect_right(places, previous)
            if position == len(places):
                return None, None
            previous = places[position]
            earliest.append(previous)
        latest = [None] * len(written)
        following = len(arrivals)
        for place in range(len(written) - 1, -1, -1):
            places = where[written[place]]
            position = bisect.bisect_left(places, following) - 1
            following = places[position]
            latest[place] = following
        return earliest, latest

    def _flush_timeouts(self, start, end):
        """FLUSH_TIMEOUT values that can be in force between two cycles."""
        values = {self.control.value_at(FLUSH_TIMEOUT, start - cbd_model.WRITE_EFFECT)}
        for when, value in self.control.reg_history[FLUSH_TIMEOUT]:
            if start - cbd_model.WRITE_EFFECT < when <= end:
                values.add(value)
        for when in self.control.unknown_regs[FLUSH_TIMEOUT]:
            if when <= end:
                values.add(None)
        return values

    def _check_order(self, bursts, arrivals, errors):
        complete = [burst for burst in bursts if burst.ring is not None and burst.issue is not None]
        complete.sort(key=lambda burst: burst.issue)
        issues = defaultdict(list)
        for burst in complete:
            issues[burst.issue].append(burst)
        accepts = sorted(burst.accept for burst in bursts if burst.accept is not None)
        responses = sorted(burst.response for burst in bursts if burst.response is not None)
        waits = sorted((burst.issue, burst.accept) for burst in bursts if burst.accept is not None)

        def stopped(cycle):
            return any(start <= cycle < end for start, end in errors)

        def free(cycle):
            # A decision in a cycle sees the handshakes of earlier cycles only, and raises
            # AWVALID in the next one
            if stopped(cycle):
                return False
            position = bisect.bisect_right(waits, (cycle, POS_INF))
            if position and waits[position - 1][0] <= cycle <= waits[position - 1][1]:
                return False
            held = bisect.bisect_right(accepts, cycle) - bisect.bisect_left(responses, cycle)
            return held < OUTSTANDING_MAX

        for ring in (0, 1):
            mine = [burst for burst in complete if burst.ring == ring]
            written = [beat for burst in mine for beat in burst.beats]
            handed = [(cycle, data) for cycle, kind, data in arrivals if kind == ring]
            earliest, latest = self._embed(written, handed)
            if earliest is None:
                self.fail(f"{RING_NAMES[ring]} bursts write records that were never handed to "
                          "the DMA in that order")
                continue
            unique = [early == late for early, late in zip(earliest, latest)]
            position = 0
            for burst in mine:
                burst.ready = self._ready(burst, position, earliest, unique, handed, errors)
                position += len(burst.beats)

        for burst in complete:
            if burst.ready is None:
                continue
            due, reason, full_from = burst.ready
            cut = (burst.address + burst.length * RECORD_BYTES) % PAGE_BYTES == 0
            layout = self._layout(burst.ring, burst.accept)
            if layout:
                cut |= burst.address + burst.length * RECORD_BYTES == \
                    layout[0] + layout[1] * RECORD_BYTES
            # A burst that reaches a 4 KB boundary or the end of the ring cannot grow, so it
            # may go once its last record is in the buffer
            earliest = min(due, burst.complete_from) if cut else due
            if burst.issue < earliest + 1:
                self.fail(f"{burst}: issued before {reason}, due from {due + 1}")
                continue
            if burst.length < BURST_MAX and not cut and full_from is not None and \
                    full_from < burst.issue:
                self.fail(f"{burst}: {burst.length} beats while 16 records were waiting from "
                          f"{full_from}")
            # The first free decision cycle from the due one. An earlier burst of the same ring
            # may take it, and so may one burst of the other ring after each of those.
            cycle, passed, late = due, False, False
            while cycle < burst.issue - 1:
                if not free(cycle):
                    cycle += 1
                    continue
                others = [other for other in issues.get(cycle + 1, []) if other is not burst]
                if others and others[0].ring == burst.ring and others[0].number < burst.number:
                    passed = False
                    cycle += 1
                    continue
                if others and others[0].ring != burst.ring and not passed:
                    passed = True
                    cycle += 1
                    continue
                self.fail(f"{burst}: {reason} from {due}, the bus was free in {cycle}, but "
                          f"AWVALID rose only in {burst.issue}")
                late = True
                break
            if not late:
                self.checked["bursts timed"] += 1

        # Turns: after a burst of one ring, a ready burst of the other ring goes next
        for previous, burst in zip(complete, complete[1:]):
            if previous.ring != burst.ring:
                continue
            waiting = [other for other in complete
                       if other.ring != burst.ring and other.issue > burst.issue]
            if not waiting or waiting[0].ready is None:
                continue
            if waiting[0].ready[0] < burst.issue - 1:
                self.fail(f"{burst} follows a {RING_NAMES[burst.ring]} burst, but {waiting[0]} "
                          f"of the other ring was due from {waiting[0].ready[0] + 1}")
            else:
                self.checked["turns"] += 1

    def _ready(self, burst, position, earliest, unique, handed, errors):
        """(decision cycle, rule, first cycle with 16 waiting) of a burst, or None."""
        if burst.last is None and len(burst.beats) < burst.length:
            # A reset or the end of the run cut the data, so the records behind it are not known
            self.skipped["data cut before WLAST"] += 1
            return None
        if not burst.beats or not unique[position]:
            self.skipped["records matched ambiguously"] += 1
            return None
        oldest = handed[earliest[position]][0]
        if any(oldest <= end and start <= burst.issue for start, end in errors):
            self.skipped["around a bus error"] += 1
            return None
        timeouts = self._flush_timeouts(oldest, burst.issue)
        if len(timeouts) != 1 or None in timeouts:
            self.skipped["FLUSH_TIMEOUT changed"] += 1
            return None
        timeout = timeouts.pop()
        final = position + len(burst.beats) - 1
        if not unique[final]:
            self.skipped["records matched ambiguously"] += 1
            return None
        burst.complete_from = handed[earliest[final]][0] + 1
        # A record handed over in cycle c is in the buffer from c + 1, and a timeout of zero
        # still needs that cycle
        due = oldest + max(timeout, 1)
        reason = f"the record handed over in {oldest} waited FLUSH_TIMEOUT {timeout}"
        full_from = None
        sixteenth = position + BURST_MAX - 1
        if sixteenth < len(earliest):
            if not unique[sixteenth]:
                self.skipped["records matched ambiguously"] += 1
                return None
            full_from = handed[earliest[sixteenth]][0] + 1
            if full_from < due:
                due, reason = full_from, "16 records were waiting"
        return due, reason, full_from

    # Interrupt level

    def check_irq_level(self):
        observed = self.observed
        if observed.irq_falls is None:
            self.fail("no irq_fall lines, so o_irq is not logged as a level")
            return
        edges = sorted([(cycle, 1) for cycle in observed.irq_rises] +
                       [(cycle, 0) for cycle in observed.irq_falls])
        for (cycle, level), (following, next_level) in zip(edges, edges[1:]):
            if level == next_level:
                self.fail(f"o_irq edges at {cycle} and {following} go the same way")
                return
        unknown = set()
        if self.stim.mem_errors:
            unknown.add(cbd_model.IRQ_DMA_ERROR)
        if self.stim.frame_loss or self.stim.bus_frame_loss:
            unknown |= {cbd_model.IRQ_FRAME_LOST, cbd_model.IRQ_FRAME_WRITTEN}
        high_cycles = low_cycles = 0
        for first, last in self._segments():
            segment = self.control.segment_at(first)
            tracks, enables = self._irq_tracks(segment, first, last)
            points = {first, last}
            for track in tracks:
                for low, high, _ in track.events:
                    points.update((low, high))
            for low, high, _ in enables:
                points.update((low, high))
            points.update(cycle for cycle, _ in edges)
            points = sorted(point for point in points if first <= point < last)
            for point, following in zip(points, points[1:] + [last]):
                wanted = self._irq_wanted(tracks, enables, point, unknown)
                if wanted is None:
                    continue
                seen = self._level(edges, point)
                if seen != wanted:
                    self.fail(f"o_irq {'low' if wanted else 'high'} in {point}, where an enabled "
                              f"IRQ_STATUS bit {'must' if wanted else 'cannot'} be set")
                    return
                if wanted:
                    high_cycles += following - point
                else:
                    low_cycles += following - point
        self.info.append(f"o_irq level decided in {high_cycles} cycles high and {low_cycles} low")

    @staticmethod
    def _level(edges, cycle):
        position = bisect.bisect_right(edges, (cycle, 1)) - 1
        return edges[position][1] if position >= 0 else 0

    def _irq_tracks(self, segment, first, last):
        """Status tracks with each clear narrowed to its handshakes, and the enable writes."""
        clears = {}
        enables = []
        for access in self.stim.accesses:
            if access.kind != "W" or not first <= access.cycle < last:
                continue
            address = access.address & cbd_model.WORD_ADDRESS
            if address not in (IRQ_STATUS, IRQ_ENABLE):
                continue
            cycles = self._handshakes(access)
            window = (access.cycle, access.cycle + cbd_model.WRITE_EFFECT)
            if cycles is not None:
                window = (max(cycles[0], cycles[1]) + 1, cycles[2])
            if address == IRQ_STATUS:
                clears[access.cycle] = window
            elif self.checker.matched.get(access.index, [None] * 5)[4] == "OKAY":
                enables.append((window[0], window[1], access.data & 0x7F))
        tracks = []
        for track in segment["irq"]:
            narrowed = cbd_model.BitTrack()
            for low, high, value in track.events:
                if value == 0 and low in clears and high == low + cbd_model.WRITE_EFFECT:
                    low, high = clears[low]
                narrowed.add(low, high, value)
            tracks.append(narrowed)
        return tracks, enables

    @staticmethod
    def _irq_wanted(tracks, enables, cycle, unknown):
        """1 when an enabled bit must be set, 0 when none can be, None when undecided."""
        value, possible = 0, {0}
        for low, high, written in enables:
            if high <= cycle:
                value, possible = written, {written}
            elif low <= cycle:
                possible = {value, written}
        could = must = False
        for bit, track in enumerate(tracks):
            state = None if bit in unknown else track.at(cycle)
            enabled = {word >> bit & 1 for word in possible}
            if state == 0 or enabled == {0}:
                continue
            could = True
            if state == 1 and enabled == {1}:
                must = True
        if must:
            return 1
        return None if could else 0

    # A clear meeting a set of the same IRQ_STATUS bit

    def check_irq_meet(self):
        """Each clear of the bit near a time sync pulse is followed by a read. A read that finds
        the bit clear needs a rise and fall of o_irq since the lead-in, and one clear must meet a
        rise in the cycle its fall would have come."""
        bit = self.stim.irq_meet
        if bit is None:
            return
        edges = sorted([(cycle, 1) for cycle in self.observed.irq_rises] +
                       [(cycle, 0) for cycle in self.observed.irq_falls or []])
        status = [access for access in self.stim.accesses
                  if access.address & cbd_model.WORD_ADDRESS == IRQ_STATUS]
        trials = []
        pulses = self.stim.syncs
        for clear, read in zip(status, status[1:]):
            near = any(abs(pulse - clear.cycle) < MEET_LEAD for pulse in pulses)
            if clear.kind == "W" and clear.data >> bit & 1 and read.kind == "R" and near:
                entry = self.checker.matched.get(read.index)
                if entry is None or entry[4] != "OKAY":
                    self.fail(f"irq_meet: read at {read.cycle} has no OKAY response")
                    return
                trials.append((clear.cycle, read.cycle, entry[3] >> bit & 1))
        if not trials:
            self.fail("irq_meet: no clear followed by a read")
            return
        offsets = set()
        kept = []
        lead = MEET_LEAD
        for clear, read, value in trials:
            inside = [(cycle, level) for cycle, level in edges if clear - lead < cycle <= read]
            rises = [cycle for cycle, level in inside if level]
            falls = [cycle for cycle, level in inside if not level]
            if value == 0:
                if not rises or not falls or falls[-1] < rises[0]:
                    self.fail(f"irq_meet: the clear at {clear} left the bit clear, but o_irq did "
                              "not rise and fall before it, so a set was lost")
                    continue
                offsets.add(falls[-1] - clear)
            else:
                kept.append((clear, rises, falls))
        if len(offsets) != 1:
            self.fail(f"irq_meet: the clears took effect at offsets {sorted(offsets)}, so the "
                      "meeting cycle is not placed")
            return
        offset = offsets.pop()
        met = [clear for clear, rises, falls in kept
               if rises == [clear + offset] and not falls]
        if not met:
            self.fail(f"irq_meet: no set came in the cycle of a clear (offset {offset})")
            return
        self.info.append(f"irq_meet: {len(trials)} clears, the bit stayed set where the set met "
                         f"the clear at {met[0] + offset}")
