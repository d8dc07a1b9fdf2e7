#!/usr/bin/env python3
"""Self-tests of the reference model on small cases worked out by hand."""

import math
import sys
import unittest
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import cbd_model  # noqa: E402
import check  # noqa: E402

NAME = "refmodel_selftest"
NS = 57.6


def settings(**changes):
    base = dict(energy_low=350, energy_high=650, pileup_reject=True, window=230, delay=14400,
                policy=cbd_model.POLICY_DISCARD, frame_length=20000, frame_start=1000, t_ref=0,
                rate_mant=0, rate_shift=0, apply_time=-1, accept=(0xFF,) * 8)
    base.update(changes)
    return cbd_model.Settings(**base)


def single(time, link, energy=511, pileup=0, sequence=0):
    return cbd_model.Single(time=time, link=link, energy=energy, crystal=link, pileup=pileup,
                            cycle=0, seq=sequence)


def sort(singles, **changes):
    stream = sorted(singles, key=lambda each: each.key)
    return cbd_model.Sorter(stream, cbd_model.SetTimeline([settings(**changes)]), 16, 64)


def prompt_pairs(sorter):
    return sorted((pair.a.link, pair.b.link) for pair in sorter.pairs
                  if pair.kind == cbd_model.REC_PROMPT)


class WindowEdge(unittest.TestCase):
    def test_exactly_window_apart_pairs(self):
        a, b = single(1_000_000, 0), single(1_000_230, 4)
        sorter = sort([a, b])
        self.assertEqual(prompt_pairs(sorter), [(0, 4)])
        self.assertEqual((a.outcome, b.outcome), ("paired", "paired"))
        self.assertEqual(sorter.pairs[0].offset, 230)

    def test_one_unit_further_does_not(self):
        a, b = single(1_000_000, 0), single(1_000_231, 4)
        sorter = sort([a, b])
        self.assertEqual(prompt_pairs(sorter), [])
        self.assertEqual((a.outcome, b.outcome), ("unpaired", "unpaired"))

    def test_delayed_edges(self):
        a = single(1_000_000, 0)
        first = single(1_000_000 + 14400, 4)
        last = single(1_000_000 + 14400 + 230, 5)
        beyond = single(1_000_000 + 14400 + 231, 6)
        sorter = sort([a, first, beyond], policy=cbd_model.POLICY_ALL)
        delayed = [(pair.a.link, pair.b.link, pair.offset) for pair in sorter.pairs
                   if pair.kind == cbd_model.REC_DELAYED]
        self.assertEqual(delayed, [(0, 4, 0)])
        sorter = sort([single(1_000_000, 0), last])
        delayed = [(pair.b.link, pair.offset) for pair in sorter.pairs if pair.kind == 2]
        self.assertEqual(delayed, [(5, 230)])


class OutcomeStore(unittest.TestCase):
    # One window of 1024 units, then WINDOW 1 from tick 8001, on the 16-entry small build
    def test_short_windows_behind_a_long_one(self):
        apply_units = 8001 * cbd_model.UNITS_PER_TICK
        timeline = cbd_model.SetTimeline([settings(window=1024),
                                          settings(window=1, apply_time=8001)])
        long = single(apply_units - 10, 0)
        short = [single(apply_units + 5 * number, 1 + number % 7, sequence=number)
                 for number in range(35)]
        edge = single(apply_units + 1014, 2, sequence=40)
        after = [single(apply_units + 1015, 3, sequence=41),
                 single(apply_units + 1016, 4, sequence=42)]
        stream = sorted([long, *short, edge, *after], key=lambda each: each.key)
        cbd_model.Sorter(stream, timeline, 16, 64)

        # 31 short windows and the long one make 32 undecided openers
        self.assertEqual(long.outcome, "multiple")
        self.assertEqual({each.outcome for each in short[:31]}, {"multiple"})
        self.assertEqual({each.outcome for each in short[31:]}, {"window_full"})
        self.assertEqual(edge.outcome, "window_full")
        self.assertEqual([each.outcome for each in after], ["paired", "paired"])


class Triple(unittest.TestCase):
    # a opens the window, b and c are both candidates with the same energy
    def triple(self, policy, accept=(0xFF,) * 8):
        a = single(2_000_000, 0, energy=400)
        b = single(2_000_050, 3, energy=600, sequence=1)
        c = single(2_000_100, 5, energy=600, sequence=2)
        sorter = sort([a, b, c], policy=policy, accept=accept)
        return sorter, a, b, c

    def test_discard(self):
        sorter, a, b, c = self.triple(cbd_model.POLICY_DISCARD)
        # b's own window holds c alone, so b-c is checked even though a's window is discarded
        self.assertEqual(prompt_pairs(sorter), [(3, 5)])
        self.assertEqual((a.outcome, b.outcome, c.outcome), ("multiple", "paired", "paired"))

    def test_highest_takes_earlier_on_tie(self):
        sorter, a, b, c = self.triple(cbd_model.POLICY_HIGHEST)
        self.assertEqual(prompt_pairs(sorter), [(0, 3), (3, 5)])
        self.assertTrue(all(pair.multiple == (pair.a is a) for pair in sorter.pairs))
        self.assertEqual((a.outcome, b.outcome, c.outcome), ("paired",) * 3)

    def test_all(self):
        sorter = self.triple(cbd_model.POLICY_ALL)[0]
        self.assertEqual(prompt_pairs(sorter), [(0, 3), (0, 5), (3, 5)])

    def test_geometry(self):
        # Only modules 3 and 5 are accepted: a is checked against b under highest, rejected
        accept = tuple(1 << 5 if row == 3 else 0 for row in range(8))
        sorter, a = self.triple(cbd_model.POLICY_HIGHEST, accept)[:2]
        self.assertEqual(prompt_pairs(sorter), [(3, 5)])
        self.assertEqual(a.outcome, "geometry")

    def test_multiples_statistic(self):
        sorter, a = self.triple(cbd_model.POLICY_DISCARD)[:2]
        multiples = [entry for entry in sorter.stats if entry[0] == cbd_model.ITEM["multiples"]]
        self.assertEqual(multiples, [(cbd_model.ITEM["multiples"], 0, a.time)])


class Chain(unittest.TestCase):
    def test_both_pairs_examined(self):
        a = single(3_000_000, 0)
        b = single(3_000_000 + round(3 * NS), 4, sequence=1)
        c = single(3_000_000 + round(6 * NS), 7, sequence=2)
        sorter = sort([a, b, c])
        self.assertEqual(prompt_pairs(sorter), [(0, 4), (4, 7)])
        self.assertEqual((a.outcome, b.outcome, c.outcome), ("paired",) * 3)


class FrameStraddle(unittest.TestCase):
    def test_pair_counts_in_frame_of_earlier_single(self):
        run_settings = settings()
        run = cbd_model.Run(number=0, segment=0, start=0, offset=0, frame_start=1000,
                            base=run_settings, links=8)
        table = cbd_model.FrameTable(run, cbd_model.SetTimeline([run_settings]))
        boundary = 21000 * cbd_model.UNITS_PER_TICK
        a, b = single(boundary - 100, 1), single(boundary + 50, 5)
        sorter = sort([a, b])
        prompts = [entry for entry in sorter.stats if entry[0] == cbd_model.ITEM["prompts"]]
        self.assertEqual({table.index(entry[2]) for entry in prompts}, {0})
        self.assertEqual((table.index(a.time), table.index(b.time)), (0, 1))


class Decay(unittest.TestCase):
    def direct(self, start, length, t_ref, mant, shift):
        rate = mant * 2.0 ** -shift
        x1, x2 = (start - t_ref) * rate, length * rate
        g = 1.0 if x2 == 0 else x2 * math.log(2) / -math.expm1(-x2 * math.log(2))
        return 2.0 ** x1 * g

    def test_factor_matches_float64(self):
        cases = [(10**12, 450_000, 0, 0xBDF1_4DAE, 73), (3 * 10**11, 9 * 10**8, 10**9,
                                                           0x824F_FF4B, 66),
                 (5 * 10**10, 450_000_000, 5 * 10**10, 0x824F_FF4B, 66), (100, 20000, 0, 0, 0)]
        for start, length, t_ref, mant, shift in cases:
            fraction, power = cbd_model.decay_factor(start, length, t_ref, mant, shift)
            value = fraction * 2.0 ** power
            self.assertLess(abs(value / self.direct(start, length, t_ref, mant, shift) - 1), 1e-12)

    def test_error_measure(self):
        expected = cbd_model.decay_factor(10**12, 450_000, 0, 0xBDF1_4DAE, 73)
        mant, exponent = ideal_factor(expected)
        self.assertLess(cbd_model.decay_error(expected, mant, exponent), 2.0 ** -30)
        self.assertGreater(cbd_model.decay_error(expected, mant + 4096, exponent), 2.0 ** -22)


class Extension(unittest.TestCase):
    def stim(self, words):
        lines = ["build small", "reg 10 W 528 0", "reg 40 W 540 3000", "reg 60 W 16 1"]
        lines += [f"word {cycle} {link} {value:016x}" for cycle, link, value in words]
        lines.append("end 20000")
        return cbd_model.Stimulus("\n".join(lines), "extension")

    def test_nearest_and_order(self):
        near = (1 << 40) - 5
        words = [(200, 0, 2 << 62 | 100 * 128), (300, 0, 2 << 62 | 50 * 128),
                 (400, 1, 2 << 62 | near), (500, 2, 3 << 62), (600, 3, 1 << 62 | 7)]
        model = model_of(self.stim(words))
        ingress = model.results[0].ingress
        self.assertEqual(ingress.bounds[0], [(200, 100 * 128)])
        self.assertEqual(ingress.bounds[1], [(400, -5)])
        self.assertEqual(sorted(ingress.malformed), [(0, 300), (2, 500), (3, 600)])


def run_stim(words, extra=(), end=30000):
    """A small-build run: SILENT_TIMEOUT 1024, frames of 20000 ticks from tick 2000, start at 70."""
    lines = ["build small", "reg 5 W 52 1024", "reg 10 W 512 42598750", "reg 30 W 532 20000",
             "reg 50 W 540 2000", "reg 70 W 16 1", *extra]
    lines += [f"word {cycle} {link} {value:016x}" for cycle, link, value in sorted(words)]
    lines.append(f"end {end}")
    return cbd_model.Stimulus("\n".join(lines), "busy")


def nominal_tready(stim):
    """TREADY edges a testbench would record if every write took effect WRITE_NOMINAL cycles on."""
    control = cbd_model.Control(stim)
    control.process()
    edges = []
    for run in control.runs:
        mask = run.timeline_value(run.link_enable, run.start)
        edges += [(run.start + cbd_model.WRITE_NOMINAL + 1, link, 1) for link in range(stim.links)
                  if mask >> link & 1]
        for when, new in run.link_enable[1:]:
            if when > run.start + cbd_model.WRITE_NOMINAL:
                edges += [(when, link, new >> link & 1) for link in range(stim.links)
                          if (new ^ mask) >> link & 1]
                mask = new
        if run.stop is not None:
            edges += [(run.stop + cbd_model.WRITE_NOMINAL, link, 0) for link in range(stim.links)
                      if mask >> link & 1]
    return sorted(edges)


def model_of(stim):
    return cbd_model.Model(stim, tready=nominal_tready(stim))


def heartbeat(cycle, lag=100, time=None):
    return 2 << 62 | ((cycle - lag) * 128 if time is None else time * 128)


class SilentTicks(unittest.TestCase):
    def test_timeout_and_revival(self):
        # Words that restart the timer at 5000 and 9000: silent 6025 to 9000, the take included
        words = [(5000, 0, heartbeat(5000)), (9000, 0, heartbeat(9000))]
        words += [(cycle, 1, heartbeat(cycle)) for cycle in range(1000, 29000, 500)]
        model = model_of(run_stim(words))
        frame = model.results[0].frames[0]
        # From the frame start (the start's own silence begins before it), then 2976, then the rest
        self.assertEqual(frame.counters[(0, cbd_model.ITEM["silent"])],
                         (5001 - 2000 + 2976 + 22000 - 10025,) * 2)
        self.assertEqual(frame.counters[(1, cbd_model.ITEM["silent"])], (0, 0))

    def test_disabled_link_until_its_next_word(self):
        words = [(cycle, 1, heartbeat(cycle)) for cycle in range(1000, 29000, 500)]
        words += [(cycle, 2, heartbeat(cycle)) for cycle in range(1000, 29000, 500)]
        extra = ["reg 8000 W 48 251", "reg 8900 W 48 255"]
        model = model_of(run_stim(words, extra))
        # Silent from the TREADY fall after the disabling write through the take of the word at
        # 9000
        fall = 8000 + cbd_model.WRITE_NOMINAL
        self.assertEqual(model.results[0].frames[0].counters[(2, cbd_model.ITEM["silent"])],
                         (9001 - fall, 9001 - fall))


class Lagging(unittest.TestCase):
    def test_stopped_clock_lags_after_the_timeout(self):
        # Heartbeats stuck at tick 3000: behind from local time 4025, lagging 1024 cycles later.
        # After 12500 the link goes silent before its new bound has been behind that long.
        words = [(cycle, 1, heartbeat(cycle, time=3000)) for cycle in range(3100, 12000, 500)]
        words += [(12500, 1, heartbeat(12500))]
        words += [(cycle, 0, heartbeat(cycle)) for cycle in range(1000, 29000, 300)]
        model = model_of(run_stim(words))
        self.assertEqual(model.results[0].ingress.lagging, {1: [(5049, 12500)]})

    def test_late_singles_while_lagging(self):
        words = [(cycle, 1, heartbeat(cycle, time=3000)) for cycle in range(3100, 12000, 500)]
        words += [(9050, 1, 511 << 40 | 3000 * 128)]
        words += [(cycle, 0, heartbeat(cycle)) for cycle in range(1000, 29000, 50)]
        model = model_of(run_stim(words))
        self.assertEqual(model.errors, [])
        self.assertEqual([single.link for single in model.results[0].late], [1])


class Revival(unittest.TestCase):
    def test_singles_held_across_a_disable(self):
        # Link 2 is off from 8000 to 9600 and from 14000 to 15600. With LATENESS 1024, its first
        # single after each enable is taken 1000 ticks behind local time (released) or 1100 ticks
        # (late). The single 1050 ticks behind is left open by the specification.
        words = [(cycle, link, heartbeat(cycle)) for cycle in range(1000, 29000, 50)
                 for link in (0, 1, 2)
                 if not (link == 2 and (7950 < cycle < 9650 or 13950 < cycle < 15650))]
        words += [(9620, 2, 511 << 40 | (9620 - 1000) * 128),
                  (15620, 2, 511 << 40 | (15620 - 1100) * 128),
                  (15621, 2, 511 << 40 | (15621 - 1050) * 128)]
        extra = ["reg 8000 W 48 251", "reg 9600 W 48 255", "reg 14000 W 48 251",
                 "reg 15600 W 48 255"]
        model = model_of(run_stim(words, extra))
        self.assertEqual([single.cycle for single in model.results[0].late], [15620])
        self.assertEqual(model.errors, ["single on link 2 at cycle 15621 may or may not be late"])


class Stop(unittest.TestCase):
    def test_singles_after_the_stop_time(self):
        # Stop at 20000: one single 60 ticks past the stop time, one past the close point
        words = [(cycle, link, heartbeat(cycle)) for cycle in range(1000, 19900, 64)
                 for link in range(8)]
        words += [(19990, 2, 511 << 40 | (19990 + 60) * 128),
                  (19995, 3, 511 << 40 | (19995 + 700) * 128)]
        model = model_of(run_stim(words, ["reg 20000 W 16 0"], end=40000))
        self.assertEqual(model.errors, [])
        frame = model.results[0].frames[-1]
        self.assertTrue(frame.truncated)
        for link in (2, 3):
            self.assertEqual(frame.counters[(link, cbd_model.ITEM["range"])], (1, 1))
        qualified = cbd_model.ITEM["qualified"]
        self.assertEqual((frame.counters[(2, qualified)], frame.counters[(3, qualified)]),
                         ((1, 1), (0, 0)))


    def test_drops_and_dead_ticks_after_the_stop_time(self):
        # Stop at 20000: an order drop and a heartbeat past the boundary at 22000, taken just before
        words = [(cycle, link, heartbeat(cycle)) for cycle in range(1000, 19900, 64)
                 for link in range(8)]
        words += [(19990, 4, 511 << 40 | (19990 + 70) * 128),
                  (19995, 4, 511 << 40 | (19995 + 30) * 128),
                  (19996, 5, 2 << 62 | 9 << 40 | 22010 * 128)]
        model = model_of(run_stim(words, ["reg 20000 W 16 0"], end=40000))
        self.assertEqual(model.errors, [])
        frame = model.results[0].frames[-1]
        self.assertEqual(frame.counters[(4, cbd_model.ITEM["range"])], (2, 2))
        self.assertEqual(frame.counters.get((4, cbd_model.ITEM["order"]), (0, 0)), (0, 0))
        self.assertEqual(frame.counters[(5, cbd_model.ITEM["dead"])], (9, 9))


class ArmNearWatermark(unittest.TestCase):
    def model(self, apply_tick, response):
        # ARM is access 7, at cycle 8032. The heartbeats give W about 164 ticks behind local time.
        words = [(cycle, link, heartbeat(cycle)) for cycle in range(1000, 29000, 64)
                 for link in range(8)]
        extra = ["reg 8000 W 512 67043828", f"reg 8016 W 564 {apply_tick}", "reg 8032 W 20 1"]
        responses = {} if response is None else {7: response}
        stim = run_stim(words, extra)
        return cbd_model.Model(stim, responses=responses, tready=nominal_tready(stim))

    def bracket(self, model):
        watermark = model.results[0].watermark
        return watermark.low(8032), watermark.high(8032 + cbd_model.WRITE_EFFECT)

    def test_response_inside_the_bracket_decides(self):
        low, high = self.bracket(self.model(0, None))
        apply_tick = high // cbd_model.UNITS_PER_TICK
        self.assertLess(low, apply_tick * cbd_model.UNITS_PER_TICK)
        self.assertIn("APPLY_TIME too close to W", " ".join(self.model(apply_tick, None).errors))
        accepted = self.model(apply_tick, "OKAY")
        self.assertEqual(accepted.errors, [])
        self.assertEqual(accepted.control.responses[7], "OKAY")
        self.assertEqual([arm.status for arm in accepted.results[0].run.arms], ["applied"])
        refused = self.model(apply_tick, "SLVERR")
        self.assertEqual(refused.errors, [])
        self.assertEqual(refused.control.responses[7], "SLVERR")
        self.assertEqual(refused.results[0].run.arms, [])

    def test_response_outside_the_bracket_is_predicted(self):
        low, high = self.bracket(self.model(0, None))
        behind = self.model(low // cbd_model.UNITS_PER_TICK, "OKAY")
        self.assertEqual(behind.control.responses[7], "SLVERR")
        ahead = self.model(high // cbd_model.UNITS_PER_TICK + 1, "SLVERR")
        self.assertEqual(ahead.control.responses[7], "OKAY")


class EpochOnly(unittest.TestCase):
    def test_epoch_words_without_a_bound_leave_the_link_silent(self):
        # Link 3 sends only epoch words, so it is silent from the timeout after the start on
        words = [(cycle, 3, 1 << 62) for cycle in range(200, 29000, 256)]
        words += [(cycle, 0, heartbeat(cycle)) for cycle in range(1000, 29000, 300)]
        model = model_of(run_stim(words))
        self.assertEqual(model.results[0].ingress.accepted.get(3, []), [])
        frame = model.results[0].frames[0]
        self.assertEqual(frame.counters[(3, cbd_model.ITEM["silent"])], (20000, 20000))


class Ports(unittest.TestCase):
    def test_no_word_taken_in_or_right_after_reset(self):
        stim = run_stim([], ["reset 10000 16"])
        control = model_of(stim).control
        self.assertEqual([control.port_state(cycle, 0) for cycle in (9999, 10000, 10015, 10016)],
                         [True, False, False, False])

    def test_stop_cut_short_by_reset(self):
        # The stop at 25000 falls in frame 1. A reset after the write bracket leaves it truncated.
        words = [(cycle, 0, heartbeat(cycle)) for cycle in range(1000, 29000, 64)]
        for reset, stopped in ((25100, True), (25005, False)):
            stim = run_stim(words, ["reg 25000 W 16 0", f"reset {reset} 1"])
            result = cbd_model.Model(stim).results[0]
            self.assertEqual(result.run.stopped, stopped)
            self.assertEqual([frame.truncated for frame in result.frames][1], stopped)
            self.assertEqual(len(result.frames) == 2, stopped)

    def test_dma_stall_by_local_time(self):
        words = [(cycle, 0, heartbeat(cycle)) for cycle in range(1000, 29000, 64)]
        model = model_of(run_stim(words))
        result = model.results[0]
        frames = result.frames
        spans = [(21990, 22010)]
        counts = [model.busy_count(result, frame, spans, spans)[0] for frame in frames[:2]]
        self.assertEqual(counts, [10, 10])


def ideal_factor(expected):
    fraction, power = expected
    mantissa, exponent = math.frexp(fraction)
    mant = int(mantissa * 2.0 ** 32)
    if mant >= 1 << 32:
        mant >>= 1
        exponent += 1
    return mant, power + exponent - 32


def ideal_out(stim, model):
    """The .out a block exactly like the model would write."""
    lines = []
    for cycle, link, value in stim.words:
        state = model.port.get((cycle, link), model.control.port_state(cycle, link))
        if state is False:
            lines.append(f"refused {cycle} {link} {value:016x}")
    captured = {}
    for access in stim.accesses:
        response = model.control.responses[access.index] or access.response or "OKAY"
        if access.kind == "W":
            lines.append(f"regwrite {access.cycle} {access.address} {response}")
            continue
        prediction = model.predict_read(access)
        data = access.expect or 0
        if prediction and prediction[0] == "exact":
            data = prediction[1] & prediction[2]
        elif prediction and prediction[0] == "range":
            captured[access.address] = prediction[1]
            data = prediction[1] & 0xFFFFFFFF
        elif prediction:
            data = (captured.get(prediction[1], 0) >> 32) & check.CAPTURE_MASK[prediction[1]]
        if access.index in stim.masked:
            mask, value = stim.masked[access.index]
            data = data & ~mask | value & mask
        lines.append(f"regread {access.cycle} {access.address} {data} {response}")
    for record, _, _ in model.pairs():
        lines.append(f"lm {record:032x}")
    for frame in model.frames():
        if not frame.required:
            continue
        lines += [f"fr {record:032x}" for record in ideal_frame(stim, frame)]
    # No ring is set up, so the block writes no burst and never raises o_irq
    lines += ["dma_stall_ticks 0", "dma_bursts 0", "irq_falls 0", "latency_max 0",
              f"cycles {stim.end}"]
    edges = nominal_tready(stim)
    lines += [f"tready {cycle} {link} {level}" for cycle, link, level in edges]
    lines.append(f"tready_edges {len(edges)}")
    return "\n".join(lines) + "\n"


def ideal_frame(stim, frame):
    # A truncated frame ends at the stop cycle that nominal_tready gives
    length = frame.length[0]
    if frame.truncated and frame.length[1] > length:
        length += cbd_model.WRITE_NOMINAL
    mant, exponent = ideal_factor(frame.factor(length))
    records = [cbd_model.REC_HEADER << 124 | int(frame.truncated) << 84 | frame.index << 52
               | frame.start & cbd_model.TICK_MASK,
               cbd_model.REC_TIMES << 124 | (exponent & 0xFF) << 72 | mant << 40 | length]
    for module in range(stim.links):
        for item in cbd_model.MODULE_ITEMS:
            raw = frame.counters[(module, item)][0]
            corrected = raw * mant if item in cbd_model.STAT_ITEMS else 0
            records.append(cbd_model.REC_MODULE << 124 | module << 119 | item << 114
                           | corrected << 40 | raw)
    for item in range(5):
        records.append(cbd_model.REC_GLOBAL << 124 | item << 114)
    total = cbd_model.frames_record_count(stim.links)
    records.append(cbd_model.REC_TRAILER << 124 | frame.index << 92 | total << 76)
    return records


class RoundTrip(unittest.TestCase):
    def stim(self):
        # Every word lags local time by 100 ticks, so each link stays in order.
        lines = ["build small", "host 64 64", "#@ lossless",
                 "reg 10 W 512 42598750", "reg 30 W 532 20000", "reg 50 W 540 2000",
                 "reg 70 W 16 1"]
        words = {}
        for cycle in range(200, 30000, 64):
            for link in range(8):
                words[(cycle + link, link)] = 2 << 62 | (cycle + link - 100) * 128
        for tick in (2500, 12000, 24000):
            for link, offset in ((0, 0), (4, 100)):
                words[(tick + 100, link)] = 511 << 40 | tick * 128 + offset
        lines += [f"word {cycle} {link} {value:016x}" for (cycle, link), value in
                  sorted(words.items())]
        lines += ["reg 30000 W 16 0", "reg 45000 R 2180", "end 50000"]
        return cbd_model.Stimulus("\n".join(lines), "round_trip")

    def test_ideal_output_passes_and_a_flaw_fails(self):
        stim = self.stim()
        model = model_of(stim)
        self.assertEqual(model.errors, [])
        text = ideal_out(stim, model)
        checker = check.Checker(stim, check.Observed(text))
        self.assertTrue(checker.run(), checker.failures)
        self.assertEqual(len(checker.frame_pairs), 2)
        flawed = text.replace(next(line for line in text.splitlines() if line.startswith("lm ")),
                              "lm " + "0" * 32)
        checker = check.Checker(stim, check.Observed(flawed))
        self.assertFalse(checker.run())



class Bursts(unittest.TestCase):
    """Three list-mode records written as one burst once the oldest waited FLUSH_TIMEOUT."""

    def run_log(self, issue, address=0x10000, beats=3):
        stim = cbd_model.Stimulus("\n".join([
            "build small", "reg 10 W 256 65536", "reg 30 W 264 64", "reg 50 W 60 40",
            "end 3000"]), "bursts")
        model = model_of(stim)
        records = [1 << 124 | index for index in range(3)]
        lines = []
        for access in stim.accesses:
            lines.append(f"regwrite {access.cycle} {access.address} OKAY")
            lines.append(f"axil_accept {access.cycle} {access.cycle} {access.cycle} "
                         f"{access.cycle + 2}")
        lines += [f"dma_in {1000 + index} 0 0x{record:032x}" for index, record in
                  enumerate(records)]
        lines.append(f"burst {issue} {issue} 0x{address:x} {beats} {issue + 4} {issue + 9} 0")
        lines += [f"beat 0x{record:032x}" for record in records[:beats]]
        lines += ["dma_stall_ticks 0", "dma_bursts 1", "irq_falls 0", "latency_max 0",
                  "cycles 3000", "tready_edges 0"]
        checker = check.Checker(stim, check.Observed("\n".join(lines) + "\n"))
        self.assertEqual(model.errors, [])
        return checker.run(), checker.failures

    def test_on_time(self):
        passed, failures = self.run_log(1041)
        self.assertTrue(passed, failures)

    def test_early_late_and_misplaced(self):
        for issue, address in ((1040, 0x10000), (1042, 0x10000), (1041, 0x10010),
                               (1041, 0x103F0)):
            passed, _ = self.run_log(issue, address)
            self.assertFalse(passed, (issue, address))

    def test_a_part_burst_may_leave_records(self):
        passed, failures = self.run_log(1041, beats=2)
        self.assertTrue(passed, failures)


if __name__ == "__main__":
    result = unittest.main(exit=False, verbosity=1).result
    passed = result.wasSuccessful() and result.testsRun > 0
    print(f"{'PASS' if passed else 'FAIL'} {NAME}")
    sys.exit(0 if passed else 1)
