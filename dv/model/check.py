#!/usr/bin/env python3
"""Compare a top testbench run (.out) with the reference model on the same stimulus."""

import argparse
import bisect
import sys
from collections import Counter, defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import cbd_model  # noqa: E402
from check_bus import Burst, BusChecker  # noqa: E402
from cbd_model import POS_INF, bits_of  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
DECAY_LIMIT = 2.0 ** -22
SHOWN = 25
HOST_POINTERS = {("R", 0x110), ("R", 0x130), ("W", 0x10C), ("W", 0x12C)}
CAPTURE_MASK = {0x048: 0x1FFFF, 0x050: 0xFFFFFF}


class Observed:
    """The lines of a .out file."""

    def __init__(self, text):
        self.refused = []
        self.registers = []
        self.lm = []
        self.fr = []
        self.dma_stall = None
        self.dma_spans = []
        self.busy_exact = False
        self.full_ticks = {}
        self.full_spans = defaultdict(list)
        self.stall_ticks = None
        self.stall_spans = []
        self.accepts = {}
        self.reset_outstanding = []
        self.reset_beats = []
        self.irq_rises = []
        self.irq_falls = None
        self.accept_responses = {}
        self.dma_in = []
        self.dma_bursts = None
        self.bursts = []
        self.decided = []
        self.latency_max = None
        self.cycles = None
        self.tready = []
        self.tready_edges = None
        self.problems = []
        for number, line in enumerate(text.splitlines(), 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            try:
                self._parse(words)
            except (ValueError, IndexError):
                self.problems.append(f".out line {number} not understood: '{line}'")
        if self.tready_edges is None:
            self.problems.append("no tready_edges line, so the TREADY edges are unknown")
        elif self.tready_edges != len(self.tready):
            self.problems.append(f"{len(self.tready)} tready lines, tready_edges says "
                                 f"{self.tready_edges}")

    def _parse(self, words):
        key = words[0]
        number = lambda text: int(text, 0)
        if key == "refused":
            # refused <first> <link> <data> [<last>]: offered and held from first to last
            first = number(words[1])
            last = number(words[4]) if len(words) > 4 else first
            self.refused.append((first, number(words[2]), int(words[3], 16), last))
        elif key == "regread":
            self.registers.append(("R", number(words[1]), number(words[2]), number(words[3]),
                                   self._response(words[4])))
        elif key == "regwrite":
            self.registers.append(("W", number(words[1]), number(words[2]), None,
                                   self._response(words[3])))
        elif key == "lm":
            self.lm.append(int(words[1], 16))
        elif key == "fr":
            self.fr.append(int(words[1], 16))
        elif key == "dma_stall_ticks":
            self.dma_stall = number(words[1])
        elif key == "dma_stall":
            self.dma_spans.append((number(words[1]), number(words[2])))
        elif key == "busy_exact":
            self.busy_exact = True
        elif key == "fifo_full_ticks":
            self.full_ticks[number(words[1])] = number(words[2])
        elif key == "fifo_full":
            self.full_spans[number(words[1])].append((number(words[2]), number(words[3])))
        elif key == "sorter_stall_ticks":
            self.stall_ticks = number(words[1])
        elif key == "sorter_stall":
            self.stall_spans.append((number(words[1]), number(words[2])))
        elif key == "axil_accept":
            self.accepts.setdefault(number(words[1]), []).append(
                (number(words[2]), number(words[3])))
            if len(words) > 4:
                self.accept_responses.setdefault(number(words[1]), []).append(number(words[4]))
        elif key == "reset_outstanding":
            self.reset_outstanding.append((number(words[1]), number(words[2])))
        elif key == "reset_wbeats":
            self.reset_beats.append((number(words[1]), number(words[2])))
        elif key == "irq_rise":
            self.irq_rises.append(number(words[1]))
        elif key == "irq_falls":
            self.irq_falls = self.irq_falls or []
        elif key == "irq_fall":
            self.irq_falls = self.irq_falls or []
            self.irq_falls.append(number(words[1]))
        elif key == "dma_in":
            self.dma_in.append((number(words[1]), number(words[2]), int(words[3], 16)))
        elif key == "dma_bursts":
            self.dma_bursts = number(words[1])
        elif key == "burst":
            fields = [number(word) for word in words[1:8]]
            fields = [None if value < 0 else value for value in fields[:2]] + fields[2:4] + \
                [None if value < 0 else value for value in fields[4:6]] + fields[6:]
            self.bursts.append(Burst(len(self.bursts), *fields))
        elif key == "beat":
            self.bursts[-1].beats.append(int(words[1], 16))
        elif key == "decided":
            self.decided.append((number(words[1]), number(words[2])))
        elif key == "latency_max":
            self.latency_max = number(words[1])
        elif key == "cycles":
            self.cycles = number(words[1])
        elif key == "tready":
            self.tready.append((number(words[1]), number(words[2]), number(words[3])))
        elif key == "tready_edges":
            self.tready_edges = number(words[1])
        else:
            raise ValueError(key)

    @staticmethod
    def _response(text):
        if text not in ("OKAY", "SLVERR"):
            raise ValueError(text)
        return text


class Checker:
    def __init__(self, stim, observed):
        self.stim = stim
        self.observed = observed
        self.failures = list(observed.problems)
        self.short_frames = stim.frame_loss or stim.bus_frame_loss
        self.info = []
        self.busy_compared = Counter()
        self.silent_exact = 0
        self.silent_open = 0
        self.offsets = {}
        self.busy_total = Counter()
        self.matched = self._match_registers()
        responses = {index: entry[4] for index, entry in self.matched.items()}
        refused = {(cycle, link) for cycle, link, _, _ in observed.refused}
        capacity = full_at = None
        if stim.episodes and observed.full_ticks:
            full_at = self._fit_write_lag(refused, responses)
        if stim.episodes and full_at is None:
            capacity = self._fit_capacity(refused, responses)
        self.model = cbd_model.Model(stim, refused=refused, responses=responses, capacity=capacity,
                                     full_at=full_at, tready=self._tready())
        self.failures += [f"model: {error}" for error in self.model.errors]
        self.info += [f"model note: {note}" for note in dict.fromkeys(self.model.notes)]

    def _tready(self):
        return self.observed.tready if self.observed.tready_edges is not None else None

    # Register accesses

    def _match_registers(self):
        matched = {}
        pending = list(self.stim.accesses)
        host = 0
        cut = 0
        for entry in self.observed.registers:
            kind, _, address = entry[0], entry[1], entry[2]
            # The testbench drops an access that a reset cut before its response
            while pending and (kind, address) not in HOST_POINTERS and \
                    not (pending[0].kind == kind and pending[0].address == address) and \
                    any(pending[0].cycle < start <= entry[1] for start, _ in self.stim.resets):
                pending.pop(0)
                cut += 1
            if pending and pending[0].kind == kind and pending[0].address == address:
                matched[pending.pop(0).index] = entry
            elif (kind, address) in HOST_POINTERS:
                host += 1
            else:
                self.failures.append(f"register access {kind} 0x{address:x} at {entry[1]} does not "
                                     "follow the stimulus order")
                return matched
        for access in pending:
            self.failures.append(f"register access {access.index} ({access.kind} "
                                 f"0x{access.address:x} at {access.cycle}) never completed")
        if host:
            self.info.append(f"{host} host pointer accesses skipped")
        if cut:
            self.info.append(f"{cut} register accesses cut by reset")
        return matched

    def check_registers(self):
        model = self.model
        checked = unchecked = 0
        for access in self.stim.accesses:
            entry = self.matched.get(access.index)
            if entry is None:
                continue
            seen = entry[4]
            predicted = model.control.responses[access.index]
            wanted = access.response or predicted
            if predicted and access.response and predicted != access.response:
                wanted = predicted
            where = f"access {access.index} ({access.kind} 0x{access.address:x} at {access.cycle})"
            if wanted and seen != wanted:
                self.failures.append(f"{where}: response {seen}, expected {wanted}")
            if access.kind != "R" or seen != "OKAY":
                continue
            data = entry[3]
            if access.expect is not None:
                checked += 1
                if data != access.expect:
                    self.failures.append(f"{where}: read 0x{data:08x}, scenario expects "
                                         f"0x{access.expect:08x}")
            if access.index in self.stim.masked:
                checked += 1
                mask, value = self.stim.masked[access.index]
                if data & mask != value & mask:
                    self.failures.append(f"{where}: read 0x{data:08x}, scenario expects "
                                         f"0x{value:08x} under mask 0x{mask:08x}")
            prediction = model.predict_read(access)
            if prediction is None and access.address & cbd_model.WORD_ADDRESS == 0x880:
                prediction = self._records_lost_read(access)
            if prediction is None:
                unchecked += access.expect is None and access.index not in self.stim.masked
                continue
            checked += 1
            problem = self._compare_read(access, data, prediction)
            if problem:
                self.failures.append(f"{where}: {problem}")
        self.info.append(f"register reads checked {checked}, left to the scenario {unchecked}")

    def _compare_read(self, access, data, prediction):
        kind = prediction[0]
        if kind == "exact":
            _, value, mask = prediction
            if data & mask != value & mask:
                return f"read 0x{data:08x}, model 0x{value & mask:08x} under mask 0x{mask:08x}"
            return None
        if kind == "range":
            _, low, high, _ = prediction
            if (data - low) % (1 << 32) > high - low:
                return f"read 0x{data:08x}, model range 0x{low:x} to 0x{high:x}"
            return None
        _, low_address, low, high = prediction
        earlier = [entry for index, entry in sorted(self.matched.items())
                   if index < access.index and entry[0] == "R" and entry[2] == low_address]
        if not earlier:
            return None
        captured = low + (earlier[-1][3] - low) % (1 << 32)
        if captured > high:
            return None
        expected = (captured >> 32) & CAPTURE_MASK[low_address]
        if data != expected:
            return f"read 0x{data:x}, the captured high word is 0x{expected:x}"
        return None

    def _records_lost_read(self, access):
        """FRAME_RECORDS_LOST once every frame of the run has been written or dropped."""
        lost = getattr(self, "frame_records_lost", {})
        result = self.model.run_at(access.cycle)
        if result is None or lost.get(result.run.number) is None:
            return None
        if not result.frames or result.run.stop_done is None:
            return None
        settled = max(frame.closed[1] for frame in result.frames) + cbd_model.FRAME_DRAIN + \
            cbd_model.RECORD_SETTLE
        if access.cycle <= settled:
            return None
        return ("exact", min(lost[result.run.number], 0xFFFFFFFF), 0xFFFFFFFF)

    # Link ports

    def check_refusals(self):
        """Words are held until taken, so every word line is a handshake and every refused span
        ends at the handshake of the same word, or at the end of the run."""
        taken = {(cycle, link): value for cycle, link, value in self.stim.words}
        timed = {key for key, value in taken.items() if value >> 62 in (0, 2)}

        # The ingress closes a running port for one cycle to file a held drop, and only after
        # taking a single or heartbeat in each of the cycles 6 to 3 before it
        def closed_for_drop(cycle, link, first, last):
            return first == last and all((cycle - back, link) in timed for back in range(3, 7))

        wrong = []
        closed = 0
        for first, link, value, last in self.observed.refused:
            if last < first:
                wrong.append(f"refused span {first} to {last} on link {link} is empty")
                continue
            if (last + 1, link) in taken:
                if taken[(last + 1, link)] != value:
                    wrong.append(f"word refused from {first} on link {link} changed before it "
                                 "was taken")
            elif self.observed.cycles is not None and last < self.observed.cycles:
                wrong.append(f"word refused from {first} to {last} on link {link} was never "
                             "taken")
            for cycle in range(first, last + 1):
                if self._port_state(cycle, link) is not True:
                    continue
                if not closed_for_drop(cycle, link, first, last):
                    wrong.append(f"word at cycle {cycle} link {link} refused, TREADY should be "
                                 "high")
                    break
                closed += 1
        for cycle, link, _ in self.stim.words:
            if self._port_state(cycle, link) is False:
                wrong.append(f"word at cycle {cycle} link {link} taken, TREADY should be low")
        if closed:
            self.info.append(f"port closed for a held drop in {closed} cycles with a word offered")
        self.failures += wrong

    def _port_state(self, cycle, link):
        if (cycle, link) in self.model.port:
            return self.model.port[(cycle, link)]
        return self.model.control.port_state(cycle, link)

    # Overflow capacity

    def _fit_write_lag(self, refused, responses):
        """Fit the cycles from taking a single to writing it into its FIFO from the first burst,
        then decide every burst single by the FIFO occupancy the testbench saw at its write.

        How many singles a blocked link keeps beyond its FIFO depends on the words held behind it,
        heartbeats included, so the occupancy decides and not a fitted count.
        """
        spans = {link: sorted(found) for link, found in self.observed.full_spans.items()}

        def full(link, cycle):
            chosen = spans.get(link, [])
            index = bisect.bisect_right(chosen, (cycle, POS_INF)) - 1
            return index >= 0 and chosen[index][0] <= cycle <= chosen[index][1]

        def free_after(link, cycle):
            while full(link, cycle):
                chosen = spans[link]
                cycle = chosen[bisect.bisect_right(chosen, (cycle, POS_INF)) - 1][1] + 1
            return cycle

        def dropped_at(link, held, lag):
            # The ingress keeps one single that finds the FIFO full and writes it at the first free
            # entry. A single written in that same cycle finds the entry taken and waits in turn.
            dropped = set()
            release = None
            for single in held:
                write = single.cycle + lag
                if release is not None and write > release:
                    release = None
                if release == write:
                    release = free_after(link, write + 1)
                elif full(link, write):
                    if release is None:
                        release = free_after(link, write)
                    else:
                        dropped.add(single.cycle)
            return dropped

        model = cbd_model.Model(self.stim, refused=refused, responses=responses, capacity=None,
                                tready=self._tready())
        observed = self._observed_frames()
        bursts = [(episode.link, held) for result in model.results
                  for number, episode in enumerate(self.stim.episodes)
                  for held in [result.ingress.episode_singles.get(number)] if held]
        for result in model.results:
            for number, episode in enumerate(self.stim.episodes):
                held = result.ingress.episode_singles.get(number)
                if not held:
                    continue
                index = result.table.index(held[0].time)
                frame = result.frames[index] if 0 <= index < len(result.frames) else None
                key = (frame.index, frame.start & cbd_model.TICK_MASK) if frame else None
                counts = observed.get(key)
                if counts is None:
                    return None
                dropped = counts.get((episode.link, cbd_model.ITEM["overflow"]), 0)
                lags = [lag for lag in range(cbd_model.LANE + 1)
                        if len(dropped_at(episode.link, held, lag)) == dropped]
                if not lags:
                    self.failures.append(f"no write lag up to {cbd_model.LANE} cycles gives the "
                                         f"{dropped} overflow drops of the first burst")
                    return None
                self.info.append(f"overflow burst of {len(held)} singles dropped {dropped}, write "
                                 f"lag {lags[0]} to {lags[-1]} cycles")
                verdicts = [{(link, cycle) for link, singles in bursts
                             for cycle in dropped_at(link, singles, lag)} for lag in lags]
                sure = set.intersection(*verdicts)
                either = set.union(*verdicts)

                def full_at(link, cycle):
                    if (link, cycle) in sure:
                        return True
                    return False if (link, cycle) not in either else None

                return full_at
        return None

    def _fit_capacity(self, refused, responses):
        """Fit the storage behind a blocked link FIFO from the first burst (see the test plan)."""
        model = cbd_model.Model(self.stim, refused=refused, responses=responses, capacity=None,
                                tready=self._tready())
        observed = self._observed_frames()
        for result in model.results:
            for number, episode in enumerate(self.stim.episodes):
                held = result.ingress.episode_singles.get(number)
                if not held:
                    continue
                index = result.table.index(held[0].time)
                frame = result.frames[index] if 0 <= index < len(result.frames) else None
                key = (frame.index, frame.start & cbd_model.TICK_MASK) if frame else None
                counts = observed.get(key)
                if counts is None:
                    self.failures.append("the frame of the first overflow burst is missing")
                    return cbd_model.FIFO_DEPTH
                dropped = counts.get((episode.link, cbd_model.ITEM["overflow"]), 0)
                capacity = len(held) - dropped
                self.info.append(f"overflow burst of {len(held)} singles kept {capacity}")
                if not cbd_model.FIFO_DEPTH <= capacity <= cbd_model.FIFO_DEPTH + 32:
                    self.failures.append(f"a blocked link kept {capacity} singles, outside "
                                         f"{cbd_model.FIFO_DEPTH} to {cbd_model.FIFO_DEPTH + 32}")
                return capacity
        return cbd_model.FIFO_DEPTH

    def _observed_frames(self):
        counts = {}
        for records in self._split(self.observed.fr):
            header = records[0]
            key = (bits_of(header, 83, 52), bits_of(header, 48, 0))
            counts[key] = {(bits_of(value, 123, 119), bits_of(value, 118, 114)):
                           bits_of(value, 39, 0) for value in records if value >> 124 == 0xA}
        return counts

    # Frames

    def _split(self, records):
        frames = []
        for value in records:
            if value >> 124 == cbd_model.REC_HEADER:
                frames.append([value])
            elif frames:
                frames[-1].append(value)
            else:
                self.failures.append(f"frame record {value:032x} before any header")
        return frames

    def check_frames(self):
        expected = self.model.frames()
        position = 0
        self.frame_pairs = []
        for records in self._split(self.observed.fr):
            header = records[0]
            index, start = bits_of(header, 83, 52), bits_of(header, 48, 0)
            found = None
            for candidate in range(position, len(expected)):
                frame = expected[candidate]
                if frame.index == index and frame.start & cbd_model.TICK_MASK == start:
                    found = candidate
                    break
            if found is None:
                self.failures.append(f"frame {index} starting at tick {start} is not in the model")
                continue
            for skipped in expected[position:found]:
                if skipped.required and not self.short_frames:
                    self.failures.append(f"frame {skipped.index} of run {skipped.run} is missing")
            position = found + 1
            self.frame_pairs.append((expected[found], records))
        for frame in expected[position:]:
            if frame.required and not self.short_frames:
                self.failures.append(f"frame {frame.index} of run {frame.run} is missing")
        self.offsets = self._run_offsets()
        for frame, records in self.frame_pairs:
            self._compare_frame(frame, records)
        self.info.append(f"frames compared {len(self.frame_pairs)} of {len(expected)} modelled, "
                         f"{self.silent_exact} silent tick counters decided to the tick, "
                         f"{self.silent_open} left open by when W opens or closes the frame")
        if self.stim.frame_loss:
            self._check_frame_loss(expected)

    def _run_offsets(self):
        """Local time minus cycle count of every run whose stop the ports and its truncated frame
        show. It must agree with the model's local time, exactly unless a TIME_LOAD left that
        bracketed, and then it decides the busy ticks of the run's frames."""
        offsets = {}
        for frame, records in self.frame_pairs:
            if not frame.truncated or len(records) < 2 or records[1] >> 124 != cbd_model.REC_TIMES:
                continue
            length = bits_of(records[1], 39, 0)
            if length == 0:
                continue
            result = self.model.result_of(frame)
            offset = self.model.run_offset(result, frame.start + length)
            if offset is None:
                continue
            run = result.run
            slack = 0 if self.model.control.local_exact(run.start) else cbd_model.WRITE_EFFECT
            if abs(offset - run.offset) > slack:
                self.failures.append(f"run {frame.run}: stop time {frame.start + length} from the "
                                     f"truncated frame, local time {run.stop_cycle + run.offset} "
                                     f"in the stop cycle {run.stop_cycle} seen at the ports")
                continue
            offsets[frame.run] = offset
        return offsets

    def _check_frame_loss(self, expected):
        """Each header reports the frame records lost since the previous header was written, and
        FRAME_RECORDS_LOST the records lost since start, both taken from the frames found."""
        total = cbd_model.frames_record_count(self.stim.links)
        found = {id(frame): records for frame, records in self.frame_pairs}
        self.frame_records_lost = {}
        lost = 0
        reported = 0
        run = None
        for frame in expected:
            if frame.run != run:
                # Only the first run starts with nothing lost before its first header
                run, lost = frame.run, (0 if frame.run == 0 else None)
                self.frame_records_lost[run] = 0
            records = found.get(id(frame))
            if records is not None:
                header_lost = bits_of(records[0], 123, 92)
                if lost is not None and header_lost != lost:
                    self.failures.append(f"run {frame.run} frame {frame.index}: header reports "
                                         f"{header_lost} frame records lost, {lost} are missing "
                                         "since the previous header")
                reported += lost is not None
                lost = 0
            missing = total - (len(records) if records is not None else 0)
            if not frame.required:
                missing = None
            if lost is not None:
                lost = None if missing is None else lost + missing
            if self.frame_records_lost[run] is not None:
                self.frame_records_lost[run] = (None if missing is None
                                                else self.frame_records_lost[run] + missing)
        self.info.append(f"frame records lost checked in {reported} headers, per run "
                         f"{self.frame_records_lost}")

    def _compare_frame(self, frame, records):
        links = self.stim.links
        total = cbd_model.frames_record_count(links)
        name = f"run {frame.run} frame {frame.index}"
        # Reset empties the DMA, so a frame not yet due at a reset can be cut after any record
        cut = not frame.required and self.model.result_of(frame).run.ended_by_reset
        if len(records) != total and not self.short_frames and not (cut and len(records) < total):
            self.failures.append(f"{name}: {len(records)} records, expected {total}")
        header = records[0]
        if bits_of(header, 84, 84) != int(frame.truncated):
            self.failures.append(f"{name}: truncated flag {bits_of(header, 84, 84)}")
        if not self.short_frames and bits_of(header, 123, 92):
            self.failures.append(f"{name}: header reports {bits_of(header, 123, 92)} lost")
        if bits_of(header, 91, 85) or bits_of(header, 51, 49):
            self.failures.append(f"{name}: header reserved bits set")
        mant = None
        self.end_tick = None
        for position, value in enumerate(records[1:], 1):
            if position == 1:
                mant = self._compare_times(frame, value, name)
            elif position < 2 + 19 * links:
                slot = position - 2
                module, item = slot // 19, cbd_model.MODULE_ITEMS[slot % 19]
                self._compare_counter(frame, value, module, item, mant, name)
            elif position < 7 + 19 * links:
                self._compare_global(frame, value, position - 2 - 19 * links, name)
            elif position == 7 + 19 * links:
                if value != (cbd_model.REC_TRAILER << 124 | frame.index << 92 | total << 76):
                    self.failures.append(f"{name}: trailer {value:032x}")
            else:
                self.failures.append(f"{name}: extra record {value:032x}")
        if len(records) == total:
            arrived = sum(bits_of(value, 39, 0) for value in records[2:2 + 19 * links]
                          if bits_of(value, 118, 114) <= cbd_model.ITEM["range"])
            if arrived != frame.arrivals:
                self.failures.append(f"{name}: outcomes add up to {arrived}, {frame.arrivals} "
                                     "singles counted in the frame")

    def _compare_times(self, frame, value, name):
        if value >> 124 != cbd_model.REC_TIMES or bits_of(value, 123, 80):
            self.failures.append(f"{name}: times record {value:032x}")
            return None
        length = bits_of(value, 39, 0)
        mant = bits_of(value, 71, 40)
        exponent = cbd_model.signed(bits_of(value, 79, 72), 8)
        low, high = frame.length
        if not low <= length <= high:
            self.failures.append(f"{name}: length {length}, expected {low} to {high}")
        elif frame.truncated:
            self.end_tick = frame.start + length
        error = cbd_model.decay_error(frame.factor(length), mant, exponent)
        if error >= DECAY_LIMIT:
            self.failures.append(f"{name}: decay factor 0x{mant:08x} x 2^{exponent} is off by "
                                 f"{error:.3g} relative")
        return mant

    def _compare_counter(self, frame, value, module, item, mant, name):
        what = f"{name} module {module} item {item}"
        if (value >> 124 != cbd_model.REC_MODULE or bits_of(value, 123, 119) != module
                or bits_of(value, 118, 114) != item or bits_of(value, 113, 112)):
            self.failures.append(f"{what}: record {value:032x} out of place")
            return
        raw = bits_of(value, 39, 0)
        corrected = bits_of(value, 111, 40)
        bounds = frame.counters.get((module, item))
        if item == cbd_model.ITEM["silent"]:
            bounds = self.model.silent_ticks(frame, module, self.end_tick,
                                             self.offsets.get(frame.run))
        if bounds is not None and not bounds[0] <= raw <= bounds[1]:
            span = f"{bounds[0]}" if bounds[0] == bounds[1] else f"{bounds[0]} to {bounds[1]}"
            label = cbd_model.OUTCOMES[item] if item < len(cbd_model.OUTCOMES) else item
            self.failures.append(f"{what} ({label}): {raw}, expected {span}")
        elif item == cbd_model.ITEM["silent"] and bounds is not None and bounds[0] != bounds[1]:
            # A frame that opens or closes while the link is silent leaves its count to W, which
            # no port shows. Local time after a TIME_LOAD is only known once the stop is seen.
            run = self.model.result_of(frame).run
            if self.offsets.get(frame.run) is None and not self.model.control.local_exact(run.start):
                self.failures.append(f"{what} (silent ticks): {raw}, and the model's {bounds[0]} "
                                     f"to {bounds[1]} is not decided to the tick, because no stop "
                                     "shows the local time after TIME_LOAD")
            else:
                self.silent_open += 1
        elif item == cbd_model.ITEM["silent"] and bounds is not None:
            self.silent_exact += 1
        if item == cbd_model.ITEM["fifo_full"]:
            self._compare_busy(frame, raw, self.observed.full_spans.get(module, []),
                               f"{what} (FIFO-full ticks)", "fifo_full")
        wanted = raw * mant if item in cbd_model.STAT_ITEMS and mant is not None else 0
        if corrected != wanted:
            self.failures.append(f"{what}: corrected {corrected}, expected {wanted}")

    def _compare_global(self, frame, value, item, name):
        what = f"{name} global {cbd_model.GLOBAL_ITEMS[item]}"
        if (value >> 124 != cbd_model.REC_GLOBAL or bits_of(value, 123, 119)
                or bits_of(value, 118, 114) != item or bits_of(value, 113, 40)):
            self.failures.append(f"{what}: record {value:032x} out of place")
            return
        bounds = frame.globals.get(item)
        if item == 1 and self.observed.dma_stall is not None:
            # Stall cycles as the bus monitor saw them, filed by the local time of each cycle
            spans = [(first, last + 1) for first, last in self.observed.dma_spans]
            result = self.model.result_of(frame)
            bounds = self.model.busy_count(result, frame, spans, spans, self.end_tick,
                                           self.offsets.get(frame.run))
        raw = bits_of(value, 39, 0)
        if bounds is not None and not bounds[0] <= raw <= bounds[1]:
            self.failures.append(f"{what}: {raw}, expected {bounds[0]} to {bounds[1]}")
        if item == 0:
            self._compare_busy(frame, raw, self.observed.stall_spans, what, "sorter_stall")

    def _compare_busy(self, frame, raw, spans, what, kind):
        """FIFO-full or sorter stall ticks against the testbench's own count of busy cycles."""
        if not self.observed.full_ticks or self.observed.stall_ticks is None:
            return
        cycles = [(first, last + 1) for first, last in spans]
        result = self.model.result_of(frame)
        low, high = self.model.busy_count(result, frame, cycles, cycles, self.end_tick,
                                          self.offsets.get(frame.run))
        self.busy_total[kind] += raw
        if low == high:
            self.busy_compared[kind] += 1
        elif self.observed.busy_exact:
            self.failures.append(f"{what}: {raw}, and the testbench count of {low} to {high} is "
                                 "not decided to the tick")
            return
        if not low <= raw <= high:
            span = f"{low}" if low == high else f"{low} to {high}"
            self.failures.append(f"{what}: {raw}, the testbench counts {span}")

    # List-mode records and conservation

    def check_records(self):
        pairs = self.model.pairs()
        everything = Counter(record for record, _, _ in pairs)
        required = Counter(record for record, _, needed in pairs if needed)
        seen = Counter(self.observed.lm)
        stray = seen - everything
        for record in list(stray.elements())[:SHOWN]:
            self.failures.append(f"list-mode record {record:032x} was never formed by the model")
        if self.stim.lossless:
            missing = required - seen
            for record in list(missing.elements())[:SHOWN]:
                self.failures.append(f"list-mode record {record:032x} is missing")
            if missing:
                self.failures.append(f"{sum(missing.values())} list-mode records missing")
        owners = defaultdict(list)
        for record, frame, _ in pairs:
            owners[record].append(frame)
        found = Counter()
        for record in (seen & everything).elements():
            frame = owners[record].pop(0) if owners[record] else None
            if frame is not None:
                found[id(frame)] += 1
        self._conservation(found)
        self.info.append(f"list-mode records found {sum(seen.values())}, formed by the model "
                         f"{sum(everything.values())}, required {sum(required.values())}")

    def _losses(self, records):
        first = 2 + 19 * self.stim.links
        return sum(bits_of(value, 39, 0) for value in records[first + 2:first + 5])

    def _conservation(self, found):
        links = self.stim.links
        formed = lost = written = 0
        stall = 0
        for frame, records in self.frame_pairs:
            if len(records) != cbd_model.frames_record_count(links):
                continue
            first = 2 + 19 * links
            globals_ = [bits_of(value, 39, 0) for value in records[first:first + 5]]
            stall += globals_[1]
            losses = globals_[2] + globals_[3] + globals_[4]
            if not self.stim.mem_errors and globals_[4]:
                self.failures.append(f"run {frame.run} frame {frame.index}: records lost to a bus "
                                     "error with no error response")
            if frame.required and not self.stim.mem_errors:
                if frame.formed != found[id(frame)] + losses:
                    self.failures.append(
                        f"run {frame.run} frame {frame.index}: {frame.formed} pairs, "
                        f"{found[id(frame)]} records found and {losses} counted lost")
            if frame.required:
                formed += frame.formed
                written += found[id(frame)]
                lost += losses
        if self.stim.bus_frame_loss and not self.stim.frame_loss:
            # Frame records cut by a bus error count under lost_bus as well, in some later
            # frame. A run whose last frame was cut hides the losses filed there, so it is
            # left out.
            total = cbd_model.frames_record_count(links)
            globals_end = 2 + 19 * links + 5
            lengths = {id(frame): len(records) for frame, records in self.frame_pairs}
            for result in self.model.results:
                required = [frame for frame in result.frames if frame.required]
                if not required:
                    continue
                name = f"run {result.run.number}"
                formed = sum(frame.formed for frame in required)
                written = sum(found[id(frame)] for frame in required)
                missing = sum(total - lengths.get(id(frame), 0) for frame in required)
                counted = [records for frame, records in self.frame_pairs
                           if frame in required and len(records) >= globals_end]
                lost = sum(self._losses(records) for records in counted)
                # Losses filed in a frame whose global counters were cut are not seen
                exact = len(counted) == len(required)
                if formed + missing < written + lost or (exact and
                                                          formed + missing != written + lost):
                    self.failures.append(f"{name}: {formed} pairs and {missing} frame records "
                                         f"missing, {written} records found and {lost} counted "
                                         "lost")
                self.info.append(f"bus error: {name} {missing} frame records missing, {lost} "
                                 f"records counted lost, {'exact' if exact else 'at most'}")
        elif self.stim.mem_errors and formed != written + lost:
            self.failures.append(f"{formed} pairs in complete frames, {written} records found and "
                                 f"{lost} counted lost")
        monitor = self.observed.dma_stall
        spanned = sum(last + 1 - first for first, last in self.observed.dma_spans)
        if monitor is None:
            self.failures.append("no dma_stall_ticks line")
        elif spanned != monitor:
            self.failures.append(f"dma_stall lines cover {spanned} cycles, the bus monitor counts "
                                 f"{monitor}")
        elif stall > monitor:
            self.failures.append(f"frames count {stall} DMA stall ticks, the bus monitor {monitor}")
        elif self.stim.mem_stall == 0 and monitor:
            self.failures.append(f"bus monitor counts {monitor} stall ticks with a memory that "
                                 "never stalls")
        self.info.append(f"DMA stall ticks: frames {stall}, bus monitor {monitor}")
        self._busy_totals()

    def _busy_totals(self):
        observed = self.observed
        if not observed.full_ticks or observed.stall_ticks is None:
            if observed.busy_exact:
                self.failures.append("busy_exact without fifo_full_ticks or sorter_stall_ticks lines")
            return
        totals = [(f"link {link} FIFO-full", observed.full_spans.get(link, []), ticks)
                  for link, ticks in sorted(observed.full_ticks.items())]
        totals.append(("sorter stall", observed.stall_spans, observed.stall_ticks))
        for name, spans, ticks in totals:
            spanned = sum(last + 1 - first for first, last in spans)
            if spanned != ticks:
                self.failures.append(f"{name} spans cover {spanned} cycles, the testbench counts "
                                     f"{ticks}")
        links = self.stim.links
        self.info.append(
            f"busy ticks against the testbench count: {self.busy_compared['fifo_full']} of "
            f"{links * len(self.frame_pairs)} FIFO-full and {self.busy_compared['sorter_stall']} "
            f"of {len(self.frame_pairs)} sorter stall counters exact, frames count "
            f"{self.busy_total['fifo_full']} FIFO-full and {self.busy_total['sorter_stall']} "
            f"sorter stall ticks, testbench {sum(observed.full_ticks.values())} and "
            f"{observed.stall_ticks} in every cycle")

    def check_covers(self):
        """Counters the scenario exists to exercise must be nonzero somewhere."""
        for name in self.stim.covers:
            total = 0
            for _, records in self.frame_pairs:
                for value in records[2:]:
                    kind, item = value >> 124, bits_of(value, 118, 114)
                    if (kind == cbd_model.REC_MODULE and name in cbd_model.ITEM
                            and item == cbd_model.ITEM[name]):
                        total += bits_of(value, 39, 0)
                    if (kind == cbd_model.REC_GLOBAL and name in cbd_model.GLOBAL_ITEMS
                            and item == cbd_model.GLOBAL_ITEMS.index(name)):
                        total += bits_of(value, 39, 0)
            if name not in cbd_model.ITEM and name not in cbd_model.GLOBAL_ITEMS:
                self.failures.append(f"unknown cover point {name}")
            elif total == 0:
                self.failures.append(f"cover point {name} never counted")
            else:
                self.info.append(f"cover {name}: {total}")

    # Reset

    def check_reset(self):
        stim, observed = self.stim, self.observed
        if stim.accept_first:
            firsts = {start + length for start, length in stim.resets}
            wanted = [access for access in stim.accesses if access.cycle in firsts]
            if not wanted:
                self.failures.append("accept_first: no access in the first cycle after a reset")
            for access in wanted:
                handshakes = observed.accepts.get(access.cycle)
                where = (f"access {access.index} ({access.kind} 0x{access.address:x} at "
                         f"{access.cycle})")
                if not handshakes:
                    self.failures.append(f"{where}: no axil_accept line")
                    continue
                address, data = handshakes[0]
                late = address != access.cycle or (access.kind == "W" and data != access.cycle)
                if late:
                    self.failures.append(f"{where}: taken at {address} and {data}, the slave must "
                                         "take it in the first cycle after reset")
        if stim.reset_outstanding:
            if not observed.reset_outstanding:
                self.failures.append("reset_outstanding: no reset_outstanding line")
            elif not any(bursts for _, bursts in observed.reset_outstanding):
                self.failures.append("no reset came with AXI4 bursts outstanding")
            else:
                self.info.append("bursts outstanding at reset: " + ", ".join(
                    f"{bursts} at {cycle}" for cycle, bursts in observed.reset_outstanding))

    def check_run_totals(self):
        """Items 0 to 10 of every frame of a run add up to the singles its link ports took."""
        if not self.stim.run_total:
            return
        refused = {(entry[0], entry[1]) for entry in self.observed.refused}
        starts = sorted(result.run.start for result in self.model.results)
        frames = defaultdict(list)
        for frame, records in self.frame_pairs:
            frames[frame.run].append((frame, records))
        for result in self.model.results:
            run = result.run
            later = [start for start in starts if start > run.start]
            later += [start for start, _ in self.stim.resets if start > run.start]
            limit = min(later) if later else POS_INF
            taken = sum(1 for cycle, link, value in self.stim.words
                        if value >> 62 == 0 and run.start <= cycle < limit
                        and (cycle, link) not in refused)
            name = f"run {run.number}"
            written = frames.get(run.number, [])
            if run.ended_by_reset or len(written) != len(result.frames):
                self.failures.append(f"{name}: {len(written)} of {len(result.frames)} frames "
                                     "written, so its singles cannot be summed")
                continue
            counted = 0
            for _, records in written:
                counters = records[2:2 + 19 * self.stim.links]
                counted += sum(bits_of(value, 39, 0) for value in counters
                               if bits_of(value, 118, 114) <= cbd_model.ITEM["range"])
            if counted != taken:
                self.failures.append(f"{name}: the link ports took {taken} singles, its frames "
                                     f"count {counted} outcomes")
            else:
                self.info.append(f"{name}: {taken} singles taken and counted")

    def check_stop_boundary(self):
        """Some run must stop exactly on a frame boundary, seen at the link ports."""
        if not self.stim.stop_boundary:
            return
        compared = {id(frame) for frame, _ in self.frame_pairs}
        seen = [result.run for result in self.model.results if result.run.stop_seen is not None]
        found = [result.run.number for result in self.model.results
                 if result.run.stop_seen is not None and len(result.frames) > 1
                 and result.frames[-1].truncated and result.frames[-1].length == (0, 0)
                 and id(result.frames[-1]) in compared and id(result.frames[-2]) in compared]
        if not found:
            self.failures.append(f"stop_boundary: none of the {len(seen)} stops seen at the "
                                 "ports fell on a frame boundary")
        else:
            self.info.append(f"stop_boundary: {len(seen)} stops seen at the ports, run "
                             f"{found[0]} stopped on a boundary")

    # Interrupt

    def _irq_possible(self, bit, cycle):
        """Whether IRQ_STATUS bit may be set and enabled somewhere in the write window before
        cycle."""
        control = self.model.control
        first = cycle - cbd_model.WRITE_EFFECT
        enables = [control.value_at(0x024, when) for when in (first, cycle)]
        if all(value is not None and not value >> bit & 1 for value in enables):
            return False
        unknown = ((bit == cbd_model.IRQ_DMA_ERROR and self.stim.mem_errors)
                   or (bit in (cbd_model.IRQ_FRAME_LOST, cbd_model.IRQ_FRAME_WRITTEN)
                       and self.short_frames))
        if unknown:
            return True
        track = control.segment_at(cycle)["irq"][bit]
        return any(track.at(when) != 0 for when in range(first, cycle + 1))

    def check_irq(self):
        """o_irq rises only while an enabled IRQ_STATUS bit may be set, and a read that finds an
        enabled bit set comes after a rise."""
        control = self.model.control
        rises = self.observed.irq_rises
        for rise in rises:
            if not any(self._irq_possible(bit, rise) for bit in range(cbd_model.IRQ_BITS)):
                self.failures.append(f"o_irq rises at {rise} with no enabled IRQ_STATUS bit set")
        # A read that finds an enabled bit set after one that found none needs a rise between
        quiet_since = None
        for access in self.stim.accesses:
            entry = self.matched.get(access.index)
            if access.kind != "R" or access.address & cbd_model.WORD_ADDRESS != 0x020:
                continue
            if entry is None or entry[4] != "OKAY":
                continue
            enables = {control.value_at(0x024, when)
                       for when in range(access.cycle - 2 * cbd_model.WRITE_EFFECT,
                                         access.cycle + 1)}
            if len(enables) != 1 or None in enables:
                quiet_since = None
                continue
            if not entry[3] & enables.pop():
                quiet_since = access.cycle
                continue
            since = -1 if quiet_since is None else quiet_since
            if not any(since < rise <= access.cycle + cbd_model.WRITE_EFFECT for rise in rises):
                self.failures.append(f"access {access.index} at {access.cycle}: enabled "
                                     f"IRQ_STATUS bits 0x{entry[3]:02x} set, o_irq did not rise "
                                     f"since cycle {since}")
        self.info.append(f"o_irq rises {len(rises)}")

    def check_latency(self):
        if not self.stim.latency:
            return
        bound = self.model.latency_bound()
        seen = self.observed.latency_max
        if seen is None:
            self.failures.append("no latency_max line")
        elif seen > bound:
            self.failures.append(f"decision latency {seen} cycles, bound {bound}")
        else:
            self.info.append(f"decision latency {seen} cycles, bound {bound}")

    def run(self):
        self.check_refusals()
        self.check_frames()
        self.check_registers()
        self.check_records()
        self.check_covers()
        self.check_reset()
        self.check_run_totals()
        self.check_stop_boundary()
        self.check_irq()
        bus = BusChecker(self)
        bus.check_bursts()
        bus.check_irq_level()
        bus.check_irq_meet()
        self.check_latency()
        if self.observed.cycles is None:
            self.failures.append("no cycles line")
        return not self.failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("name")
    parser.add_argument("--stim", help="stimulus as the testbench sent it "
                        "(default build/top/<name>.sent.stim)")
    parser.add_argument("--out", help="testbench output (default build/top/<name>.out)")
    args = parser.parse_args()
    stim_path = Path(args.stim or ROOT / "build" / "top" / f"{args.name}.sent.stim")
    out_path = Path(args.out or ROOT / "build" / "top" / f"{args.name}.out")
    for path in (stim_path, out_path):
        if not path.exists():
            print(f"FAIL {args.name} missing {path}")
            return 1
    try:
        stim = cbd_model.Stimulus(stim_path.read_text(), args.name)
    except ValueError as error:
        print(f"FAIL {args.name} {error}")
        return 1
    checker = Checker(stim, Observed(out_path.read_text()))
    passed = checker.run()
    for line in checker.info:
        print(f"  {line}")
    if passed:
        print(f"PASS {args.name}")
        return 0
    print(f"FAIL {args.name} ({len(checker.failures)} differences)")
    for line in checker.failures[:SHOWN]:
        print(f"  {line}")
    return 1


if __name__ == "__main__":
    sys.exit(main())
