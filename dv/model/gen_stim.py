#!/usr/bin/env python3
"""Expand a scenario (dv/tests/cases/<name>.scn) into a stimulus file for the top testbench."""

import argparse
import bisect
import os
import sys
from collections import defaultdict
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import cbd_model  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
CASES = ROOT / "dv" / "tests" / "cases"
OUT = ROOT / "build" / "top"

ACCESS_SPACING = 16
ACCESS_PUSH_LIMIT = 1000
WIDE_REGISTERS = {
    "FRAME_LENGTH": ("FRAME_LENGTH_LO", "FRAME_LENGTH_HI"),
    "FRAME_START": ("FRAME_START_LO", "FRAME_START_HI"),
    "T_REF": ("T_REF_LO", "T_REF_HI"),
    "APPLY_TIME": ("APPLY_TIME_LO", "APPLY_TIME_HI"),
    "TIME_SET": ("TIME_SET_LO", "TIME_SET_HI"),
    "LM_BASE": ("LM_BASE_LO", "LM_BASE_HI"),
    "FR_BASE": ("FR_BASE_LO", "FR_BASE_HI"),
}
RING_DEFAULTS = dict(LM_BASE=0x10_0000, LM_SIZE=4096, FR_BASE=0x80_0000, FR_SIZE=1024)

# Sweep settings for random runs outside the suite. Without CBD_SEED a scenario keeps its own seeds.
SWEEP_SEED = os.environ.get("CBD_SEED") or None
SWEEP_KNOBS = os.environ.get("CBD_KNOBS", "0") not in ("", "0")


class ScenarioError(Exception):
    pass


def accept_rows(pattern, links):
    """ACCEPT rows for a named table: all, none, same, or oppositeK (the opposite 2K+1 modules)."""
    rows = []
    for row in range(links):
        bits = 0
        for column in range(row, links):
            distance = (column - row) % links
            if pattern == "all":
                accepted = True
            elif pattern == "none":
                accepted = False
            elif pattern == "same":
                accepted = column == row
            elif pattern.startswith("opposite"):
                spread = int(pattern[len("opposite"):])
                accepted = abs(distance - links // 2) <= spread
            else:
                raise ScenarioError(f"unknown acceptance table '{pattern}'")
            bits |= int(accepted) << column
        rows.append(bits)
    return rows


class Generator:
    def __init__(self, text, name):
        self.name = name
        self.lines = []
        for number, raw in enumerate(text.splitlines(), 1):
            words = raw.split("#", 1)[0].split()
            if words:
                self.lines.append((number, words))
        self.build = "small"
        self.links = cbd_model.BUILDS["small"]["links"]
        self.seed = 1
        self.header = []
        self.directives = [f"#@ scenario {name}"]
        self.accesses = []
        self.expanded = 0
        self.words = []
        self.rises = []
        self.spans = []
        self.syncs = []
        self.resets = []
        self.end = None
        self.frame_len_min = 20000
        self.time_events = []
        self.frame_start = 0
        self.energy = (0, 1023)
        self.window = 230
        self.delay = 14400
        self.lateness = 1024
        self.next_access = 0
        self.sweep = None if SWEEP_SEED is None else int(SWEEP_SEED, 0)
        self.knobs = None
        if self.sweep is not None and SWEEP_KNOBS:
            self.knobs = self.draw_knobs(np.random.default_rng(self.sweep * 15485863 + 17))

    # Sweep seeds and knobs

    def reseed(self, seed):
        """A scenario seed moved by the sweep seed. A sweep failure is kept as a scenario by adding
        1000 times the sweep seed to its seed line and to every seed= and mem seed it gives."""
        if self.sweep is None:
            return seed
        return seed + 1000 * self.sweep

    @staticmethod
    def draw_knobs(rng):
        window = int(rng.integers(1, 1025))
        return dict(rate=float(rng.uniform(0.25, 1.0)),
                    lateness=float(rng.uniform(0.0, 1.0)),
                    WINDOW=window,
                    DELAY=int(rng.integers(window + 1, 32768)),
                    POLICY=int(rng.integers(0, 3)),
                    stall=int(rng.integers(1, 51)))

    def describe_knobs(self):
        if self.knobs is None:
            return []
        text = " ".join(f"{key}={value:.3f}" if isinstance(value, float) else f"{key}={value}"
                        for key, value in self.knobs.items())
        return [f"# sweep seed {self.sweep} knobs {text}"]

    # Time base, as the model sees it at the nominal write effect

    def local(self, cycle):
        value, since = 0, 0
        for when, kind, amount in sorted(self.time_events):
            if when > cycle:
                break
            if kind == "reset":
                value, since = 0, when
            else:
                value, since = amount, when
        return value + cycle - since

    def cycle_of(self, tick, after):
        """First cycle at or after 'after' whose local time is at least tick."""
        starts = sorted({after} | {when for when, _, _ in self.time_events if when > after})
        for number, start in enumerate(starts):
            if self.local(start) > tick and number > 0:
                continue
            cycle = start + max(0, tick - self.local(start))
            if number + 1 == len(starts) or cycle < starts[number + 1]:
                return cycle
        raise ScenarioError(f"local time never reaches tick {tick} after cycle {after}")

    # Expressions

    def evaluate(self, text, cycle=0, local=None):
        names = dict(L=self.local(cycle) if local is None else local, S=self.frame_start, C=cycle, ms=450_000, us=450,
                     NS=57.6, W=self.window, D=self.delay)
        try:
            value = eval(text, {"__builtins__": {}, "int": int, "round": round}, names)
        except Exception as error:
            raise ScenarioError(f"cannot evaluate '{text}': {error}") from None
        return int(value)

    # Registers

    def access(self, cycle, kind, name, data=0, response=None, strobe=None):
        if self.next_access - cycle > ACCESS_PUSH_LIMIT:
            raise ScenarioError(f"access wanted at {cycle} waits until {self.next_access}: "
                                "register commands must come in cycle order")
        cycle = max(cycle, self.next_access)
        self.next_access = cycle + ACCESS_SPACING
        address = name if isinstance(name, int) else self.address(name)
        if kind == "W":
            line = f"reg {cycle} W {address} {data & 0xFFFFFFFF}"
            if response or strobe is not None:
                line += f" {response or 'OKAY'}"
            if strobe is not None:
                line += f" {strobe}"
        else:
            line = f"reg {cycle} R {address}"
            if data is not None:
                line += f" {data & 0xFFFFFFFF}"
        self.accesses.append((cycle, line))
        return cycle

    def address(self, name):
        try:
            return cbd_model.register_address(name)
        except KeyError:
            if name.startswith("0x") or name.isdigit():
                return int(name, 0)
            raise ScenarioError(f"unknown register '{name}'") from None

    def write_named(self, cycle, name, value, response=None):
        """Write a register by name, splitting the wide ones into their LO and HI words."""
        if name in WIDE_REGISTERS:
            low, high = WIDE_REGISTERS[name]
            cycle = self.access(cycle, "W", low, value & 0xFFFFFFFF, response)
            return self.access(cycle, "W", high, value >> 32, response)
        if name == "ENERGY" and isinstance(value, tuple):
            self.energy = value
            value = value[0] | value[1] << 16
        if name == "ACCEPT":
            for row, bits in enumerate(accept_rows(value, self.links)):
                cycle = self.access(cycle, "W", f"ACCEPT{row}", bits, response)
            return cycle
        if name == "WINDOW":
            self.window = value
        if name == "DELAY":
            self.delay = value
        if name == "LATENESS":
            self.lateness = value
        return self.access(cycle, "W", name, value, response)

    def setting(self, text, cycle):
        name, _, value = text.partition("=")
        if name == "ENERGY":
            low, high = value.split(":")
            return name, (self.evaluate(low), self.evaluate(high))
        if name == "ACCEPT":
            return name, value
        return name, self.evaluate(value, cycle)

    # Commands

    def run(self):
        # Time loads first, so that every later line sees the local time it will have
        for number, words in self.lines:
            if words[0] not in ("reset", "time_load", "sync"):
                continue
            if words[0] == "reset":
                words[1] = str(self.reset_start(words))
            cycle = int(words[1], 0)
            if words[0] == "reset":
                self.time_events.append((cycle + int(words[2], 0), "reset", 0))
            elif words[0] == "time_load" and "SLVERR" not in words:
                value = self.evaluate(words[2])
                self.time_events.append((cycle + 2 * ACCESS_SPACING + cbd_model.WRITE_NOMINAL,
                                         "load", value))
            elif words[0] == "sync" and "load" in words:
                self.time_events.append((cycle + 1, "load", self.pending_time_set(number)))
        for number, words in self.lines:
            try:
                self.command(words)
            except (ScenarioError, ValueError, IndexError) as error:
                raise ScenarioError(f"{self.name}.scn:{number}: {error}") from None
        if self.end is None:
            raise ScenarioError(f"{self.name}.scn: no end")
        return self.text()

    def reset_start(self, words):
        """First reset cycle, drawn under spread= from the scenario seed and the cycle given."""
        cycle = int(words[1], 0)
        options = dict(word.split("=", 1) for word in words if "=" in word)
        if "spread" not in options:
            return cycle
        seed = next((int(other[1], 0) for _, other in self.lines if other[0] == "seed"), self.seed)
        rng = np.random.default_rng([self.reseed(seed), cycle])
        return cycle + int(rng.integers(0, int(options["spread"], 0) + 1))

    def pending_time_set(self, number):
        """TIME_SET as the scenario last set it before this line."""
        value = 0
        for other, words in self.lines:
            if other >= number:
                break
            if words[0] == "time_set":
                value = self.evaluate(words[2])
        return value

    def command(self, words):
        key = words[0]
        options = dict(word.split("=", 1) for word in words if "=" in word)
        if key == "build":
            self.build = words[1]
            self.links = cbd_model.BUILDS[self.build]["links"]
        elif key == "seed":
            self.seed = int(words[1], 0)
        elif key == "end":
            self.end = int(words[1], 0)
        elif key == "frame_len_min":
            self.frame_len_min = int(words[1], 0)
        elif key == "mem":
            stall = self.knobs["stall"] if self.knobs else int(words[1], 0)
            self.header.append(f"mem {stall} {self.reseed(int(words[2], 0))}")
        elif key in ("host", "mem_error"):
            self.header.append(" ".join(words))
        elif key == "expect":
            self.directives.append("#@ " + " ".join(words[1:]))
        elif key == "episode":
            self.directives.append("#@ episode " + " ".join(words[1:5]))
        elif key == "write":
            cycle = int(words[1], 0)
            name = words[2]
            value = self.evaluate(words[3], cycle)
            response = words[4] if len(words) > 4 and words[4] in ("OKAY", "SLVERR") else None
            strobe = int(options["strobe"], 0) if "strobe" in options else None
            if name in WIDE_REGISTERS and strobe is None:
                self.write_named(cycle, name, value, response)
            else:
                self.access(cycle, "W", name, value, response, strobe)
        elif key == "read":
            cycle = int(words[1], 0)
            if len(words) > 3 and "/" in words[3]:
                mask, value = (self.evaluate(part) for part in words[3].split("/"))
                cycle = self.access(cycle, "R", words[2], None)
                index = len(self.accesses) - 1 + self.expanded
                self.directives.append(f"#@ expect {index} {mask} {value}")
            else:
                value = self.evaluate(words[3], cycle) if len(words) > 3 else None
                self.access(cycle, "R", words[2], value)
        elif key == "set":
            cycle = int(words[1], 0)
            for text in words[2:]:
                name, value = self.setting(text, cycle)
                if self.knobs and name in ("WINDOW", "DELAY", "POLICY"):
                    value = self.knobs[name]
                cycle = self.write_named(cycle, name, value) + ACCESS_SPACING
        elif key == "rings":
            cycle = int(words[1], 0)
            for name, value in RING_DEFAULTS.items():
                value = self.evaluate(options[name]) if name in options else value
                cycle = self.write_named(cycle, name, value) + ACCESS_SPACING
        elif key == "start":
            cycle = int(words[1], 0)
            response = words[2] if len(words) > 2 and words[2] in ("OKAY", "SLVERR") else None
            enable = cycle + 2 * ACCESS_SPACING
            if "at" in options:
                self.frame_start = self.evaluate(options["at"], enable)
            else:
                ahead = self.evaluate(options.get("ahead", "2000"), enable)
                self.frame_start = self.local(enable) + ahead
            self.write_named(cycle, "FRAME_START", self.frame_start & cbd_model.TICK_MASK)
            self.access(enable, "W", "CONTROL", 1, response)
        elif key == "stop":
            response = words[2] if len(words) > 2 else None
            self.access(int(words[1], 0), "W", "CONTROL", 0, response)
        elif key == "time_set":
            self.write_named(int(words[1], 0), "TIME_SET", self.evaluate(words[2]))
        elif key == "time_load":
            planned = int(words[1], 0) + 2 * ACCESS_SPACING
            cycle = self.write_named(int(words[1], 0), "TIME_SET", self.evaluate(words[2]))
            response = words[3] if len(words) > 3 else None
            cycle = self.access(cycle + ACCESS_SPACING, "W", "COMMAND", cbd_model.COMMAND_TIME_LOAD,
                                response)
            if cycle != planned:
                raise ScenarioError(f"time_load command lands at {cycle}, not {planned}")
        elif key == "arm":
            self.arm(words, options)
        elif key == "arm_near":
            self.arm_near(words, options)
        elif key == "sync":
            self.syncs.append(int(words[1], 0))
        elif key == "reset":
            self.resets.append((int(words[1], 0), int(words[2], 0)))
            self.next_access = int(words[1], 0) + int(words[2], 0)
        elif key == "poisson":
            self.poisson(words, options)
        elif key in ("single", "heartbeat", "epoch", "word"):
            self.directed(key, words, options)
        elif key == "epochs":
            first, last, link = (int(word, 0) for word in words[1:4])
            step = int(options.get("step", "1000"), 0)
            for cycle in range(first, last + 1, step):
                self.directed("epoch", ["epoch", str(cycle), str(link), "auto"], {})
        elif key == "dense":
            self.dense(words, options)
        elif key == "burst":
            first, count, link = (int(word, 0) for word in words[1:4])
            step = int(options.get("step", "1"), 0)
            extra = [word for word in words[4:] if not word.startswith("step=")]
            for number in range(count):
                cycle = first + number * step
                self.directed("single", ["single", str(cycle), str(link), *extra],
                              dict(word.split("=", 1) for word in extra))
        else:
            raise ScenarioError(f"unknown command '{key}'")

    def arm(self, words, options):
        cycle = int(words[1], 0)
        response = options.get("expect")
        for text in words[2:]:
            if text.startswith(("at=", "expect=")):
                continue
            name, value = self.setting(text, cycle)
            cycle = self.write_named(cycle, name, value, options.get("shadow")) + ACCESS_SPACING
        if "at" in options:
            apply_time = self.evaluate(options["at"], cycle)
            cycle = self.write_named(cycle, "APPLY_TIME", apply_time & cbd_model.TICK_MASK,
                                     options.get("shadow")) + ACCESS_SPACING
        self.access(cycle, "W", "COMMAND", cbd_model.COMMAND_ARM, response)

    def arm_near(self, words, options):
        """Shadow writes, then an arm that the testbench places a few ticks past the W it reads."""
        cycle = int(words[1], 0)
        for text in words[2:]:
            if text.startswith("lead="):
                continue
            name, value = self.setting(text, cycle)
            cycle = self.write_named(cycle, name, value) + ACCESS_SPACING
        cycle = self.access(cycle, "W", "APPLY_TIME_HI", self.local(cycle) >> 32) + ACCESS_SPACING
        cycle = max(cycle, self.next_access)
        self.next_access = cycle + 4 * ACCESS_SPACING
        # The testbench sends four accesses for this line
        self.expanded += 3
        self.accesses.append((cycle, f"arm_near {cycle} {self.evaluate(options['lead'])}"))

    # Link words

    def add_word(self, cycle, link, value, movable=False):
        self.words.append((cycle, link, value & 0xFFFF_FFFF_FFFF_FFFF, movable))

    def directed(self, key, words, options):
        link = int(words[2], 0)
        movable = words[1] == "auto"
        if "rise" in options:
            self.after_rise(key, words, options)
            return
        if movable:
            # Arrive with the lag of the heartbeat background, so the link stays in order.
            tick = self.evaluate(options["t"])
            units = self.evaluate(options.get("u", "0"))
            lag = self.evaluate(options.get("lag", "100"))
            after = self.evaluate(options.get("after", "0"))
            cycle = self.cycle_of(tick + lag + -(-units // cbd_model.UNITS_PER_TICK), after)
        else:
            cycle = int(words[1], 0)
        if key == "word":
            self.add_word(cycle, link, int(words[3], 16))
            return
        if key == "epoch":
            text = words[3]
            if text == "auto":
                value = (self.local(cycle) * cbd_model.UNITS_PER_TICK >> 40) & 0xFFFF
            else:
                value = self.evaluate(text, cycle)
            self.add_word(cycle, link, 1 << 62 | value)
            return
        units = self.evaluate(options.get("t", "L-100"), cycle) * cbd_model.UNITS_PER_TICK
        units += self.evaluate(options.get("u", "0"), cycle)
        low = units & cbd_model.LOW_MASK
        if key == "heartbeat":
            dead = self.evaluate(options.get("dead", "0"))
            self.add_word(cycle, link, 2 << 62 | dead << 40 | low, movable)
            return
        energy = self.evaluate(options.get("e", "511"))
        crystal = self.evaluate(options.get("x", str(link)))
        pileup = self.evaluate(options.get("p", "0"))
        self.add_word(cycle, link, pileup << 61 | crystal << 50 | energy << 40 | low, movable)

    def after_rise(self, key, words, options):
        """A single or heartbeat offered a set number of cycles after TREADY rises, with L the
        local time of that cycle."""
        if key not in ("single", "heartbeat") or words[1] == "auto":
            raise ScenarioError("rise= needs a single or heartbeat at a cycle")
        cycle, link = int(words[1], 0), int(words[2], 0)
        offset = self.evaluate(options["rise"])
        if offset < 1:
            raise ScenarioError("rise= must be at least one cycle")
        units = self.evaluate(options.get("t", "L"), cycle, local=0) * cbd_model.UNITS_PER_TICK
        units += self.evaluate(options.get("u", "0"), cycle)
        low = units & cbd_model.LOW_MASK
        if key == "heartbeat":
            value = 2 << 62 | self.evaluate(options.get("dead", "0")) << 40 | low
        else:
            value = (self.evaluate(options.get("p", "0")) << 61
                     | self.evaluate(options.get("x", str(link))) << 50
                     | self.evaluate(options.get("e", "511")) << 40 | low)
        self.rises.append((cycle, link, offset, value))

    def poisson(self, words, options):
        """Background traffic, drawn by the behavioural detectors of the testbench."""
        first, last = int(words[1], 0), int(words[2], 0)
        seed = self.reseed(self.evaluate(options.get("seed", str(self.seed)))) * 7919 + first
        rate = float(options.get("rate", "0.0178"))
        late_low, late_high = (int(part) for part in options.get(
            "lateness", f"0:{self.lateness - 128}").split(":"))
        if self.knobs:
            rate *= self.knobs["rate"]
            if "lateness" not in options:
                late_high = int(late_high * self.knobs["lateness"])
        period = int(options.get("heartbeat", "64"))
        inside = float(options.get("inwindow", "0.6"))
        pileup = float(options.get("pileup", "0.0"))
        dead_low, dead_high = (int(part) for part in options.get("dead", "0:0").split(":"))
        epochs = int(options.get("epochs", "auto") == "auto")
        begin = -1
        if "begin" in options:
            begin = self.evaluate(options["begin"], first) * cbd_model.UNITS_PER_TICK
        quiet = ",".join(f"{int(low, 0)}:{int(high, 0)}" for low, high in
                         (span.split(":") for span in options.get("quiet", "").split(",") if span))
        if not 0 <= late_low <= late_high or period < 1 or dead_low > dead_high:
            raise ScenarioError("poisson needs 0 <= lateness low <= high, heartbeat >= 1 and "
                                "dead low <= high")
        energy_low, energy_high = self.energy
        fields = [f"seed={seed}", f"rate={rate!r}", f"heartbeat={period}",
                  f"lateness={late_low}:{late_high}", f"inwindow={inside!r}", f"pileup={pileup!r}",
                  f"dead={dead_low}:{dead_high}", f"dead_from={self.frame_start}",
                  f"energy={energy_low}:{energy_high}", f"begin={begin}", f"epochs={epochs}"]
        if quiet:
            fields.append(f"quiet={quiet}")
        for link in self.link_list(options.get("links", "all")):
            self.spans.append((first, f"poisson {first} {last} {link} " + " ".join(fields)))

    def dense(self, words, options):
        """A run of qualified arrivals with a set number of prompt partners each, and unqualified
        fillers between them that space the arrivals by a set number of stream items."""
        first, count = int(words[1], 0), int(words[2], 0)
        rng = np.random.default_rng(self.reseed(self.evaluate(options.get("seed", str(self.seed))))
                                    * 104729 + first)
        primer_link = int(options.get("primer", "0"), 0)
        links = self.link_list(options.get("links", f"1-{self.links - 1}"))
        low, high = (int(part) for part in options.get("partners", "6:10").split(":"))
        lead = int(options.get("lead", "0"), 0)
        energy = self.evaluate(options.get("e", "500"))
        filler_energy = self.evaluate(options.get("filler", "100"))
        window = self.window
        start = (self.local(first) - 100) * cbd_model.UNITS_PER_TICK

        # Primers on a module that does not pair with itself give the first arrivals partners
        spacing = window // high
        eligible = [start + number * spacing for number in range(high)]
        items = [(time, primer_link, energy) for time in eligible]
        earliest = eligible[-1] + 1
        previous = None
        for _ in range(count):
            available = sum(1 for other in eligible if earliest - other <= window)
            wanted = int(rng.integers(low, max(low, min(high, available)) + 1))
            position = len(eligible) - wanted - 1
            time = max(earliest, eligible[position] + window + 1 if position >= 0 else earliest)
            partners = sum(1 for other in eligible if time - other <= window)
            if not low <= partners <= high:
                raise ScenarioError(f"dense arrival at {time} units has {partners} partners")
            if previous is not None:
                gap = previous + lead
                fillers = [items[-1][0] + number + 1 for number in range(gap - 1)]
                if fillers and fillers[-1] >= time:
                    raise ScenarioError("no room for the fillers of a dense arrival")
                items += [(filler, None, filler_energy) for filler in fillers]
            items.append((time, None, energy))
            eligible.append(time)
            previous = partners
            earliest = time + high + 1

        # Each link takes its words in time order, one a cycle, from the first cycle
        sent = defaultdict(int)
        turn = 0
        for time, link, value in items:
            if link is None:
                link = links[turn % len(links)]
                turn += 1
            cycle = first + sent[link]
            sent[link] += 1
            self.add_word(cycle, link, value << 40 | link << 50 | time & cbd_model.LOW_MASK)

    def link_list(self, text):
        if text == "all":
            return list(range(self.links))
        chosen = []
        for part in text.split(","):
            low, _, high = part.partition("-")
            chosen += list(range(int(low), int(high or low) + 1))
        return chosen

    # Output

    def settle_words(self):
        """Give every word its own cycle on its link, keeping each link in time order.

        Directed heartbeats and singles placed by time may move a few cycles off a taken one, to
        the nearest cycle that keeps the link's words in order.
        """
        placed = defaultdict(dict)
        loose = []
        for cycle, link, value, movable in self.words:
            if movable:
                loose.append((cycle, link, value))
            elif cycle in placed[link]:
                raise ScenarioError(f"two words on link {link} at cycle {cycle}")
            else:
                placed[link][cycle] = value
        order = {link: sorted(cycles) for link, cycles in placed.items()}
        for cycle, link, value in sorted(loose, key=lambda word: (word[1], word[0])):
            taken = placed[link]
            cycles = order.setdefault(link, [])
            for shift in (0, 1, -1, 2, -2, 3, -3, 4, -4):
                candidate = cycle + shift
                if candidate in taken:
                    continue
                if shift == 0 or self.fits(taken, cycles, candidate, value):
                    break
            else:
                raise ScenarioError(f"no free cycle near {cycle} on link {link}")
            taken[candidate] = value
            bisect.insort(cycles, candidate)
        self.words = sorted((cycle, link, value) for link, taken in placed.items()
                            for cycle, value in taken.items())

    @staticmethod
    def fits(taken, cycles, candidate, value):
        """Whether a word can go at this cycle without breaking the time order of its link."""
        if value >> 62 not in (0, 2):
            return True
        position = bisect.bisect_left(cycles, candidate)
        for neighbour, earlier in ((position - 1, True), (position, False)):
            if not 0 <= neighbour < len(cycles):
                continue
            other = taken[cycles[neighbour]]
            if other >> 62 not in (0, 2):
                continue
            difference = (value & cbd_model.LOW_MASK) - (other & cbd_model.LOW_MASK)
            ahead = cbd_model.signed(difference, cbd_model.LINK_TIME_BITS)
            if (earlier and ahead < 0) or (not earlier and ahead > 0):
                return False
        return True

    def text(self):
        self.settle_words()
        lines = [f"# Generated by dv/model/gen_stim.py from dv/tests/cases/{self.name}.scn",
                 f"build {self.build}", f"frame_len_min {self.frame_len_min}"]
        lines += self.directives
        lines += self.describe_knobs()
        if not any(line.startswith("mem ") for line in self.header):
            stall = self.knobs["stall"] if self.knobs else 0
            lines.append(f"mem {stall} {self.reseed(1)}")
        if not any(line.startswith("host ") for line in self.header):
            lines.append("host 64 64")
        lines += self.header
        for when, kind, amount in sorted(self.time_events):
            lines.append(f"timebase {when} {amount if kind == 'load' else 0}")
        events = [(cycle, 0, line) for cycle, line in self.accesses]
        events += [(cycle, 1, f"sync {cycle}") for cycle in self.syncs]
        events += [(cycle, 2, f"reset {cycle} {length}") for cycle, length in self.resets]
        events += [(cycle, 3, line) for cycle, line in self.spans]
        events += [(cycle, 4, f"word {cycle} {link} {value:016x}")
                   for cycle, link, value in self.words]
        events += [(cycle, 5, f"rise {cycle} {link} {offset} {value:016x}")
                   for cycle, link, offset, value in sorted(self.rises)]
        events.sort(key=lambda event: (event[0], event[1]))
        lines += [line for _, _, line in events]
        lines.append(f"end {self.end}")
        return "\n".join(lines) + "\n"


def generate(name, cases=CASES):
    path = Path(cases) / f"{name}.scn"
    if not path.exists():
        raise ScenarioError(f"no scenario {path}")
    return Generator(path.read_text(), name).run()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("name", help="scenario name, without .scn")
    parser.add_argument("-o", "--output", help="stimulus file (default build/top/<name>.stim)")
    args = parser.parse_args()
    try:
        text = generate(args.name)
    except ScenarioError as error:
        print(f"FAIL {args.name} {error}")
        return 1
    output = Path(args.output) if args.output else OUT / f"{args.name}.stim"
    output.parent.mkdir(parents=True, exist_ok=True)
    output.write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
