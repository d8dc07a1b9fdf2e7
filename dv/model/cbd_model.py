"""Transaction-level reference model of cbd_top, driven by a stimulus file."""

import bisect
import heapq
import math
from collections import defaultdict
from dataclasses import dataclass, field, replace

import numpy as np

# Time
UNITS_PER_TICK = 128
TIME_BITS = 56
TICK_BITS = 49
LINK_TIME_BITS = 40
TIME_MASK = (1 << TIME_BITS) - 1
TICK_MASK = (1 << TICK_BITS) - 1
LOW_MASK = (1 << LINK_TIME_BITS) - 1
EPOCH_MASK = 0xFFFF
EPOCH_SLACK = 1 << 38

# Limits from the specification
WINDOW_MAX = 1024
DELAY_MAX = 32767
CLOSE_DELAY = DELAY_MAX + WINDOW_MAX + 1
FAR_AHEAD = 1 << 31
FAR_CHECK = 3
HOLD_TICKS = 6
FIFO_DEPTH = 64
HOLD_DEPTH = 4
FRAME_LEN_MAX = (1 << 40) - (1 << 23)
COUNT_MASK = (1 << 40) - 1
RECORD_BURST = 16
NEG_INF = -(1 << 62)
POS_INF = 1 << 62

BUILDS = {
    "large": dict(links=32, window_depth=32, delay_depth=128),
    "small": dict(links=8, window_depth=16, delay_depth=64),
}

# Timing slack, in cycles. The model never relies on the exact cycle of an internal step: it
# brackets each one with these margins and calls a case ambiguous when the stimulus lands
# inside a bracket.
WRITE_EFFECT = 12
WRITE_NOMINAL = 4
PIPE = 64
SILENCE_SLACK = 8
FRAME_DRAIN = 4000
STOP_DRAIN = (150, 12000)
RECORD_SETTLE = 8000
MALFORMED_SETTLE = 32
LANE = 16
# A word is checked this many cycles after it is taken
ORDER_CHECK = 5

# Outcomes and counter items
OUTCOMES = ["overflow", "order", "late", "energy", "pileup", "paired", "geometry", "multiple",
            "unpaired", "window_full", "range"]
ITEM = {name: number for number, name in enumerate(OUTCOMES)}
ITEM.update(delay_skip=11, dead=12, fifo_full=13, silent=14,
            qualified=16, prompts=17, delayeds=18, multiples=19)
MODULE_ITEMS = list(range(15)) + [16, 17, 18, 19]
STAT_ITEMS = (16, 17, 18, 19)
GLOBAL_ITEMS = ["sorter_stall", "dma_stall", "lost_buffer", "lost_ring", "lost_bus"]

POLICY_DISCARD, POLICY_ALL, POLICY_HIGHEST = 0, 1, 2

REC_PROMPT, REC_DELAYED = 0x1, 0x2
REC_HEADER, REC_TIMES, REC_MODULE, REC_GLOBAL, REC_TRAILER = 0x8, 0x9, 0xA, 0xB, 0xC

# IRQ_STATUS bits
IRQ_APPLIED, IRQ_ARM_REFUSED, IRQ_FRAME_WRITTEN, IRQ_DMA_ERROR = 0, 1, 2, 3
IRQ_FRAME_LOST, IRQ_SYNC_MISMATCH, IRQ_STOPPED = 4, 5, 6
IRQ_BITS = 7

WORD_ADDRESS = 0xFFFC
SILENT_TIMEOUT_MIN = 64
RING_SIZE_MIN = 16

# STATUS bits
ST_RUNNING, ST_STOPPING, ST_ARMED, ST_DMA_IDLE, ST_DMA_ERROR, ST_CLOSING = range(6)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def bits_of(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def union(spans):
    """Half-open spans joined into sorted disjoint ones."""
    joined = []
    for first, last in sorted(span for span in spans if span[1] > span[0]):
        if joined and first <= joined[-1][1]:
            joined[-1] = (joined[-1][0], max(joined[-1][1], last))
        else:
            joined.append((first, last))
    return joined


def covered(spans, window):
    """Number of cycles of disjoint spans inside a half-open window."""
    first, last = window
    return sum(max(0, min(end, last) - max(start, first)) for start, end in spans)


def frames_record_count(links):
    return 8 + 19 * links


# Register map

REGISTER_NAMES = {
    "ID": 0x000, "BUILD": 0x004, "CONTROL": 0x010, "COMMAND": 0x014, "STATUS": 0x018,
    "IRQ_STATUS": 0x020, "IRQ_ENABLE": 0x024, "LINK_ENABLE": 0x030, "SILENT_TIMEOUT": 0x034,
    "LATENESS": 0x038, "FLUSH_TIMEOUT": 0x03C, "TIME_SET_LO": 0x040, "TIME_SET_HI": 0x044,
    "TIME_NOW_LO": 0x048, "TIME_NOW_HI": 0x04C, "WMARK_LO": 0x050, "WMARK_HI": 0x054,
    "FRAME_INDEX": 0x058,
    "LM_BASE_LO": 0x100, "LM_BASE_HI": 0x104, "LM_SIZE": 0x108, "LM_RD_PTR": 0x10C,
    "LM_WR_PTR": 0x110,
    "FR_BASE_LO": 0x120, "FR_BASE_HI": 0x124, "FR_SIZE": 0x128, "FR_RD_PTR": 0x12C,
    "FR_WR_PTR": 0x130,
    "ENERGY": 0x200, "PILEUP": 0x204, "WINDOW": 0x208, "DELAY": 0x20C, "POLICY": 0x210,
    "FRAME_LENGTH_LO": 0x214, "FRAME_LENGTH_HI": 0x218, "FRAME_START_LO": 0x21C,
    "FRAME_START_HI": 0x220, "T_REF_LO": 0x224, "T_REF_HI": 0x228, "RATE_MANT": 0x22C,
    "RATE_SHIFT": 0x230, "APPLY_TIME_LO": 0x234, "APPLY_TIME_HI": 0x238,
    "FRAME_RECORDS_LOST": 0x880, "FRAMES_WRITTEN": 0x884,
}

COMMAND_ARM, COMMAND_TIME_LOAD, COMMAND_DMA_ERROR_CLEAR = 1, 2, 4

SHADOW_FIELDS = {
    0x200: (0x03FF03FF, 0x03FF0000), 0x204: (0x1, 1), 0x208: (0x7FF, 230),
    0x20C: (0x7FFF, 14400), 0x210: (0x3, 0), 0x214: (0xFFFFFFFF, 450_000_000),
    0x218: (0xFF, 0), 0x21C: (0xFFFFFFFF, 0), 0x220: (0x1FFFF, 0), 0x224: (0xFFFFFFFF, 0),
    0x228: (0x1FFFF, 0), 0x22C: (0xFFFFFFFF, 0), 0x230: (0x7F, 0), 0x234: (0xFFFFFFFF, 0),
    0x238: (0x1FFFF, 0),
}
RING_CONFIG = {0x100, 0x104, 0x108, 0x120, 0x124, 0x128}


@dataclass
class Register:
    name: str
    access: str
    mask: int
    reset: int = 0


def register_map(links):
    """Address to Register for one build."""
    all_links = (1 << links) - 1
    regs = {
        0x000: Register("ID", "RO", 0xFFFFFFFF, 0x43424430),
        0x004: Register("BUILD", "RO", 0xFFFFFFFF),
        0x010: Register("CONTROL", "RW", 0x1),
        0x014: Register("COMMAND", "WO", 0x7),
        0x018: Register("STATUS", "RO", 0x3F),
        0x020: Register("IRQ_STATUS", "RW1C", 0x7F),
        0x024: Register("IRQ_ENABLE", "RW", 0x7F),
        0x030: Register("LINK_ENABLE", "RW", all_links, all_links),
        0x034: Register("SILENT_TIMEOUT", "RW", 0xFFFFF, 256),
        0x038: Register("LATENESS", "RW", 0xFFFF, 1024),
        0x03C: Register("FLUSH_TIMEOUT", "RW", 0xFFFF, 256),
        0x040: Register("TIME_SET_LO", "RW", 0xFFFFFFFF),
        0x044: Register("TIME_SET_HI", "RW", 0x1FFFF),
        0x048: Register("TIME_NOW_LO", "RO", 0xFFFFFFFF),
        0x04C: Register("TIME_NOW_HI", "RO", 0x1FFFF),
        0x050: Register("WMARK_LO", "RO", 0xFFFFFFFF),
        0x054: Register("WMARK_HI", "RO", 0xFFFFFF),
        0x058: Register("FRAME_INDEX", "RO", 0xFFFFFFFF),
        0x880: Register("FRAME_RECORDS_LOST", "RO", 0xFFFFFFFF),
        0x884: Register("FRAMES_WRITTEN", "RO", 0xFFFFFFFF),
    }
    for prefix, base in (("LM", 0x100), ("FR", 0x120)):
        regs[base] = Register(prefix + "_BASE_LO", "RW", 0xFFFFFFF0)
        regs[base + 4] = Register(prefix + "_BASE_HI", "RW", 0xFFFFFFFF)
        regs[base + 8] = Register(prefix + "_SIZE", "RW", 0xFFFFFF)
        regs[base + 12] = Register(prefix + "_RD_PTR", "RW", 0xFFFFFF)
        regs[base + 16] = Register(prefix + "_WR_PTR", "RO", 0xFFFFFF)
    names = {address: name for name, address in REGISTER_NAMES.items()}
    for address, (mask, reset) in SHADOW_FIELDS.items():
        regs[address] = Register(names[address], "SHADOW", mask, reset)
        regs[address + 0x100] = Register("ACTIVE_" + names[address], "RO", mask, reset)
    for row in range(links):
        regs[0x400 + 4 * row] = Register(f"ACCEPT{row}", "SHADOW", all_links, all_links)
        regs[0x480 + 4 * row] = Register(f"ACTIVE_ACCEPT{row}", "RO", all_links, all_links)
        regs[0x800 + 4 * row] = Register(f"MALFORMED{row}", "RO", 0xFFFFFFFF)
    return regs


def register_address(name, links=32):
    """Address of a register name as the scenarios spell it (ACCEPT3, MALFORMED5, ...)."""
    if name in REGISTER_NAMES:
        return REGISTER_NAMES[name]
    for prefix, base in (("ACTIVE_ACCEPT", 0x480), ("ACCEPT", 0x400), ("MALFORMED", 0x800)):
        if name.startswith(prefix) and name[len(prefix):].isdigit():
            return base + 4 * int(name[len(prefix):])
    if name.startswith("ACTIVE_") and name[7:] in REGISTER_NAMES:
        return REGISTER_NAMES[name[7:]] + 0x100
    raise KeyError(name)


# Stimulus file

@dataclass
class Access:
    index: int
    cycle: int
    kind: str
    address: int
    data: int = 0
    response: str = None
    expect: int = None
    strobe: int = 0xF


@dataclass
class Episode:
    link: int
    first: int
    last: int
    unblock: int


class Stimulus:
    """One stimulus file, as the testbench reads it."""

    def __init__(self, text, name="stimulus"):
        self.name = name
        self.build = None
        self.frame_len_min = 20000
        self.mem_stall = 0
        self.mem_seed = 0
        self.mem_errors = []
        self.host_period = 0
        self.host_max = 0
        self.accesses = []
        self.words = []
        self.syncs = []
        self.resets = []
        self.end = None
        self.lossless = False
        self.frame_loss = False
        self.bus_frame_loss = False
        self.latency = False
        self.episodes = []
        self.covers = []
        self.masked = {}
        self.accept_first = False
        self.reset_outstanding = False
        self.run_total = False
        self.irq_meet = None
        self.stop_boundary = False
        self.timeout = None
        self.scenario = name
        for number, line in enumerate(text.splitlines(), 1):
            try:
                self._parse(line)
            except (ValueError, IndexError, KeyError) as error:
                raise ValueError(f"{name}:{number}: cannot parse '{line}' ({error})") from None
        if self.build not in BUILDS:
            raise ValueError(f"{name}: no build line")
        if self.end is None:
            raise ValueError(f"{name}: no end line")
        config = BUILDS[self.build]
        self.links = config["links"]
        self.window_depth = config["window_depth"]
        self.delay_depth = config["delay_depth"]
        self.words.sort(key=lambda word: (word[0], word[1]))

    def _parse(self, line):
        if line.startswith("#@"):
            self._directive(line[2:].split())
            return
        words = line.split("#", 1)[0].split()
        if not words:
            return
        key = words[0]
        number = lambda text: int(text, 0)
        if key == "build":
            self.build = words[1]
        elif key == "frame_len_min":
            self.frame_len_min = number(words[1])
        elif key == "mem":
            self.mem_stall, self.mem_seed = number(words[1]), number(words[2])
        elif key == "mem_error":
            self.mem_errors.append(number(words[1]))
        elif key == "host":
            self.host_period, self.host_max = number(words[1]), number(words[2])
        elif key == "reg":
            cycle, kind, address = number(words[1]), words[2], number(words[3])
            access = Access(len(self.accesses), cycle, kind, address)
            if kind == "W":
                access.data = number(words[4])
                if len(words) > 5:
                    access.response = words[5]
                if len(words) > 6:
                    access.strobe = number(words[6])
            elif kind == "R":
                if len(words) > 4:
                    access.expect = number(words[4])
            else:
                raise ValueError("access kind")
            if access.response not in (None, "OKAY", "SLVERR"):
                raise ValueError("response")
            self.accesses.append(access)
        elif key == "word":
            self.words.append((number(words[1]), number(words[2]), int(words[3], 16)))
        elif key == "sync":
            self.syncs.append(number(words[1]))
        elif key == "reset":
            self.resets.append((number(words[1]), number(words[2])))
        elif key == "end":
            self.end = number(words[1])
        else:
            raise ValueError("unknown line")

    def _directive(self, words):
        if not words:
            return
        key = words[0]
        if key == "scenario":
            self.scenario = words[1]
        elif key == "lossless":
            self.lossless = True
        elif key == "frame_loss":
            self.frame_loss = True
        elif key == "bus_frame_loss":
            self.bus_frame_loss = True
        elif key == "latency":
            self.latency = True
        elif key == "episode":
            self.episodes.append(Episode(*[int(word, 0) for word in words[1:5]]))
        elif key == "expect":
            self.masked[int(words[1])] = (int(words[2], 0), int(words[3], 0))
        elif key == "cover":
            self.covers.append(words[1])
        elif key == "accept_first":
            self.accept_first = True
        elif key == "reset_outstanding":
            self.reset_outstanding = True
        elif key == "run_total":
            self.run_total = True
        elif key == "irq_meet":
            self.irq_meet = int(words[1], 0)
        elif key == "stop_boundary":
            self.stop_boundary = True
        elif key == "timeout":
            self.timeout = int(words[1], 0)
        else:
            raise ValueError("unknown directive")


# Acquisition settings

@dataclass(frozen=True)
class Settings:
    energy_low: int
    energy_high: int
    pileup_reject: bool
    window: int
    delay: int
    policy: int
    frame_length: int
    frame_start: int
    t_ref: int
    rate_mant: int
    rate_shift: int
    apply_time: int
    accept: tuple

    @classmethod
    def from_registers(cls, regs, links):
        energy = regs[0x200]
        return cls(
            energy_low=energy & 0x3FF,
            energy_high=(energy >> 16) & 0x3FF,
            pileup_reject=bool(regs[0x204] & 1),
            window=regs[0x208] & 0x7FF,
            delay=regs[0x20C] & 0x7FFF,
            policy=regs[0x210] & 3,
            frame_length=regs[0x214] | (regs[0x218] & 0xFF) << 32,
            frame_start=regs[0x21C] | (regs[0x220] & 0x1FFFF) << 32,
            t_ref=regs[0x224] | (regs[0x228] & 0x1FFFF) << 32,
            rate_mant=regs[0x22C],
            rate_shift=regs[0x230] & 0x7F,
            apply_time=regs[0x234] | (regs[0x238] & 0x1FFFF) << 32,
            accept=tuple(regs[0x400 + 4 * row] for row in range(links)),
        )

    def problem(self, frame_len_min):
        """Why the set cannot be armed or started, or None."""
        if self.window == 0 or self.window > WINDOW_MAX:
            return "WINDOW out of range"
        if self.delay <= self.window:
            return "DELAY not above WINDOW"
        if not frame_len_min <= self.frame_length <= FRAME_LEN_MAX:
            return "frame length out of range"
        if self.energy_low > self.energy_high:
            return "ENERGY_LOW above ENERGY_HIGH"
        if self.policy == 3:
            return "POLICY 3"
        return None

    def accepts(self, module_a, module_b):
        row, column = min(module_a, module_b), max(module_a, module_b)
        return bool((self.accept[row] >> column) & 1)

    def qualifies(self, energy, pileup):
        if not self.energy_low <= energy <= self.energy_high:
            return "energy"
        if pileup and self.pileup_reject:
            return "pileup"
        return None


# Control and register file

class BitTrack:
    """A status bit whose set and clear events are each known to lie within a cycle window."""

    def __init__(self):
        self.events = []

    def add(self, low, high, value):
        self.events.append((low, max(low, high), value))

    def at(self, cycle):
        """Value at this cycle, or None when the windows leave it open."""
        happened = [event for event in self.events if event[0] <= cycle]
        sure = [event for event in happened if event[1] <= cycle]
        values = set()
        if not sure:
            values.add(0)
        for event in happened:
            later = any(other[0] > min(event[1], cycle) and other[1] <= cycle for other in sure)
            if not later:
                values.add(event[2])
        return values.pop() if len(values) == 1 else None


@dataclass
class Arm:
    cycle: int
    settings: Settings
    status: str = "pending"
    clear: tuple = (POS_INF, POS_INF)


@dataclass
class Run:
    number: int
    segment: int
    start: int
    offset: int
    frame_start: int
    base: Settings
    links: int
    arms: list = field(default_factory=list)
    stop: int = None
    stop_seen: int = None
    stop_cycle: int = None
    end: int = None
    ended_by_reset: bool = False
    stop_done: tuple = None
    lateness: list = field(default_factory=list)
    silent_timeout: list = field(default_factory=list)
    link_enable: list = field(default_factory=list)

    @property
    def key(self):
        return (self.segment, self.start)

    @property
    def stopped(self):
        """The stop took effect. A reset after that only cuts the stop short."""
        return self.stop is not None and (not self.ended_by_reset
                                          or self.end > self.stop + WRITE_EFFECT)

    def local(self, cycle):
        return cycle + self.offset

    def stop_ticks(self):
        """Local time of the stop, as the bracket the write can take effect in, or exactly
        when a link port showed TREADY fall."""
        if self.stop_seen is not None:
            return (self.local(self.stop_seen), self.local(self.stop_seen))
        return (self.local(self.stop), self.local(self.stop + WRITE_EFFECT))

    def applied_sets(self):
        return [self.base] + [arm.settings for arm in self.arms if arm.status == "applied"]

    def timeline_value(self, timeline, cycle):
        value = timeline[0][1]
        for when, new in timeline:
            if when <= cycle:
                value = new
        return value

    def enabled(self, link, cycle):
        """True, False or None (inside the window of a LINK_ENABLE write)."""
        value = self.timeline_value(self.link_enable, cycle)
        states = {(value >> link) & 1}
        for when, mask in self.link_enable[1:]:
            if when - WRITE_NOMINAL <= cycle <= when - WRITE_NOMINAL + WRITE_EFFECT:
                states.add((mask >> link) & 1)
                states.add((self.timeline_value(self.link_enable, when - 1) >> link) & 1)
        return bool(states.pop()) if len(states) == 1 else None


class Control:
    """Register file, start and stop, arming and the time base, processed in cycle order."""

    def __init__(self, stim, watermarks=None, observed_responses=None):
        self.stim = stim
        self.links = stim.links
        self.map = register_map(stim.links)
        self.watermarks = watermarks or {}
        self.observed = observed_responses or {}
        self.responses = [None] * len(stim.accesses)
        self.effective = [None] * len(stim.accesses)
        self.errors = []
        self.notes = []
        self.runs = []
        self.segments = []
        self.reg_history = defaultdict(list)
        self.unknown_regs = defaultdict(list)
        self.ring_changes = defaultdict(list)
        self._reset_state(0, 0)

    # State

    def _reset_state(self, cycle, local_value):
        self.regs = {address: reg.reset for address, reg in self.map.items()}
        self.regs[0x004] = self.links | self.stim.window_depth << 8 | self.stim.delay_depth << 16
        self.segment = len(self.segments)
        self.segments.append(dict(cycle=cycle, time_base=[(cycle, local_value, True)],
                                  irq=[BitTrack() for _ in range(IRQ_BITS)],
                                  status=[BitTrack() for _ in range(6)]))
        self.running = None
        self.stopping = None
        self.armed = None
        self.active = Settings.from_registers(self.regs, self.links)
        self.active_since = cycle
        self.lateness = [(cycle, self.regs[0x038])]
        self.silent_timeout = [(cycle, self.regs[0x034])]
        self.link_enable = [(cycle, self.regs[0x030])]
        for address in self.regs:
            self.reg_history[address].append((cycle, self.regs[address]))

    @property
    def irq(self):
        return self.segments[self.segment]["irq"]

    @property
    def status(self):
        return self.segments[self.segment]["status"]

    def local(self, cycle):
        segment = self.segment_at(cycle)
        value = None
        for when, base, _ in segment["time_base"]:
            if when <= cycle:
                value = base + cycle - when
        return value

    def local_exact(self, cycle):
        segment = self.segment_at(cycle)
        exact = True
        for when, _, sure in segment["time_base"]:
            if when <= cycle:
                exact = sure
        return exact

    def segment_at(self, cycle):
        chosen = self.segments[0]
        for segment in self.segments:
            if segment["cycle"] <= cycle:
                chosen = segment
        return chosen

    def _write_reg(self, address, value, cycle):
        self.regs[address] = value
        self.reg_history[address].append((cycle, value))

    def _unknown(self, address, cycle):
        self.unknown_regs[address].append(cycle)

    def value_at(self, address, cycle):
        """Register content at a cycle, or None if an undecided write touched it."""
        value = None
        for when, content in self.reg_history[address]:
            if when <= cycle:
                value = content
        for when in self.unknown_regs[address]:
            if when <= cycle and all(reset["cycle"] <= when for reset in self.segments
                                     if reset["cycle"] <= cycle):
                return None
        return value

    # Processing

    def process(self):
        stim = self.stim
        events = [(reset[0], 0, "reset", reset) for reset in stim.resets]
        events += [(cycle, 1, "sync", cycle) for cycle in stim.syncs]
        events += [(access.cycle, 2, "access", access) for access in stim.accesses]
        events.sort(key=lambda event: (event[0], event[1], getattr(event[3], "index", 0)))
        for cycle, _, kind, payload in events:
            self._advance(cycle)
            if kind == "reset":
                self._reset(*payload)
            elif kind == "sync":
                self._sync(cycle)
            else:
                self._access(payload)
        self._advance(stim.end)
        if self.running:
            self.running.end = stim.end
        if self.stopping:
            self.stopping.end = self.stopping.end or stim.end

    def _advance(self, cycle):
        if self.armed and self.armed.clear[1] <= cycle:
            self._finish_arm(self.armed)
        if self.stopping and self.stopping.stop_done[1] <= cycle:
            self.stopping = None

    def _finish_arm(self, arm):
        self.armed = None
        self.active = arm.settings
        self.active_since = arm.clear[1]
        for address in SHADOW_FIELDS:
            self.reg_history[address + 0x100].append((arm.clear[0], None))
            self.reg_history[address + 0x100].append((arm.clear[1], self._active_word(address)))
        for row in range(self.links):
            self.reg_history[0x480 + 4 * row].append((arm.clear[0], None))
            self.reg_history[0x480 + 4 * row].append((arm.clear[1], arm.settings.accept[row]))

    def _active_word(self, address):
        return self.regs[address] & SHADOW_FIELDS[address][0]

    def _reset(self, cycle, length):
        for run in (self.running, self.stopping):
            if run:
                run.end = cycle
                run.ended_by_reset = True
                for arm in run.arms:
                    if arm.status == "pending":
                        arm.status = "cancelled"
        self._reset_state(cycle + length, 0)

    def _sync(self, cycle):
        time_set = self.regs[0x040] | self.regs[0x044] << 32
        segment = self.segments[self.segment]
        if self.running or self.stopping:
            expected = self.local(cycle)
            exact = self.local_exact(cycle)
            difference = (expected & TICK_MASK) - time_set
            if difference == 0 and exact:
                return
            if abs(difference) > 2 * WRITE_EFFECT or exact:
                self.irq[IRQ_SYNC_MISMATCH].add(cycle, cycle + PIPE, 1)
            else:
                self.irq[IRQ_SYNC_MISMATCH].add(cycle, POS_INF, 1)
                self.errors.append(f"sync at {cycle}: local time too close to TIME_SET to decide")
            return
        segment["time_base"].append((cycle + 1, time_set, True))

    def _respond(self, access, predicted):
        self.responses[access.index] = predicted
        if predicted is not None:
            if access.response and access.response != predicted:
                self.errors.append(f"access {access.index} at {access.cycle}: scenario expects "
                                   f"{access.response}, model says {predicted}")
            self.effective[access.index] = predicted
        else:
            self.effective[access.index] = access.response or self.observed.get(access.index)
        return self.effective[access.index]

    def _access(self, access):
        cycle = access.cycle
        address, data = access.address & WORD_ADDRESS, access.data
        access = replace(access, address=address)
        reg = self.map.get(address)
        if access.kind == "R":
            self._respond(access, "SLVERR" if reg is None else "OKAY")
            return
        if access.strobe != 0xF or reg is None or reg.access == "RO":
            self._respond(access, "SLVERR")
            return
        if reg.access == "SHADOW":
            self._shadow_write(access)
        elif address == 0x010:
            self._control_write(access)
        elif address == 0x014:
            self._command_write(access)
        elif address == 0x034 and data & reg.mask < SILENT_TIMEOUT_MIN:
            self._respond(access, "SLVERR")
        elif address == 0x020:
            self._respond(access, "OKAY")
            for bit in range(IRQ_BITS):
                if data >> bit & 1:
                    self.irq[bit].add(cycle, cycle + WRITE_EFFECT, 0)
        elif address in RING_CONFIG:
            self._ring_write(access)
        else:
            self._respond(access, "OKAY")
            self._write_reg(address, data & reg.mask, cycle)
            effect = cycle + WRITE_NOMINAL
            if address == 0x030:
                self.link_enable.append((effect, data & reg.mask))
            elif address == 0x034:
                self.silent_timeout.append((effect, data & reg.mask))
            elif address == 0x038:
                self.lateness.append((effect, data & reg.mask))

    def _shadow_write(self, access):
        cycle = access.cycle
        armed = self._armed_state(cycle)
        if armed is None:
            outcome = self._respond(access, None)
        else:
            outcome = self._respond(access, "SLVERR" if armed else "OKAY")
        reg = self.map[access.address]
        if outcome == "OKAY":
            self._write_reg(access.address, access.data & reg.mask, cycle)
        elif outcome is None:
            self._unknown(access.address, cycle)
            self.errors.append(f"access {access.index} at {cycle}: shadow write while the armed "
                               "bit may be clearing")

    def _largest_since(self, address, cycle):
        """Largest value a register held from this cycle on."""
        history = self.reg_history[address]
        values = [value for when, value in history if when > cycle and value is not None]
        before = [value for when, value in history if when <= cycle and value is not None]
        return max(values + before[-1:] + [0])

    def _armed_state(self, cycle):
        if self.armed is None:
            return False
        if cycle < self.armed.clear[0]:
            return True
        return None

    def _ring_write(self, access):
        cycle = access.cycle
        address = access.address
        reg = self.map[address]
        value = access.data & reg.mask
        quiet = self.running is None and self.stopping is None and not self.stim.mem_errors
        if quiet and self.runs:
            last = self.runs[-1]
            # A part burst of list-mode records can wait FLUSH_TIMEOUT after the stop
            flush = self._largest_since(0x03C, last.start)
            if last.segment == self.segment:
                quiet = last.stop is not None and \
                    cycle > last.stop + STOP_DRAIN[1] + RECORD_SETTLE + flush
        busy = self.running is not None or (self.stopping is not None
                                            and cycle < self.stopping.stop_done[0])
        if address & 0x1F == 0x08 and 0 < value < RING_SIZE_MIN:
            predicted = "SLVERR"
        elif busy:
            predicted = "SLVERR"
        else:
            predicted = "OKAY" if quiet else None
        outcome = self._respond(access, predicted)
        if outcome == "OKAY":
            if value != self.regs[address]:
                # A new layout starts the ring again from slot zero
                pointers = address & ~0x1F
                self._write_reg(pointers + 0x0C, 0, cycle)
                self._write_reg(pointers + 0x10, 0, cycle)
                self.ring_changes[pointers].append(cycle)
            self._write_reg(address, value, cycle)
        elif outcome is None:
            self._unknown(address, cycle)
            pointers = address & ~0x1F
            self._unknown(pointers + 0x0C, cycle)
            self._unknown(pointers + 0x10, cycle)

    def _control_write(self, access):
        cycle = access.cycle
        enable = access.data & 1
        if self.stopping and cycle < self.stopping.stop_done[0]:
            stopping = True
        elif self.stopping:
            stopping = None
        else:
            stopping = False
        if enable:
            if self.running:
                self._respond(access, "OKAY")
                return
            if stopping is None:
                outcome = self._respond(access, None)
                self.errors.append(f"access {access.index} at {cycle}: ENABLE while the stop may "
                                   "still be draining")
                if outcome != "OKAY":
                    return
            elif stopping:
                self._respond(access, "SLVERR")
                return
            self._start(access)
            return
        self._respond(access, "OKAY")
        self._write_reg(0x010, 0, cycle)
        if self.running:
            self._stop(cycle)

    def _start(self, access):
        cycle = access.cycle
        shadow = Settings.from_registers(self.regs, self.links)
        problem = shadow.problem(self.stim.frame_len_min)
        local = self.local(cycle)
        ahead = signed(shadow.frame_start - local, TICK_BITS)
        if problem is None and ahead < 0:
            problem = "FRAME_START behind local time"
        if problem is None and ahead <= WRITE_EFFECT:
            self.errors.append(f"access {access.index} at {cycle}: FRAME_START within the write "
                               "window of local time")
            outcome = self._respond(access, None)
            if outcome != "OKAY":
                return
        elif problem:
            self._respond(access, "SLVERR")
            return
        else:
            self._respond(access, "OKAY")
        self._write_reg(0x010, 1, cycle)
        run = Run(number=len(self.runs), segment=self.segment, start=cycle, offset=local - cycle,
                  frame_start=local + ahead, base=replace(shadow, apply_time=-1), links=self.links)
        run.lateness = self.lateness
        run.silent_timeout = self.silent_timeout
        run.link_enable = self.link_enable
        self.runs.append(run)
        self.running = run
        self.armed = None
        self.active = shadow
        effect = (cycle, cycle + WRITE_EFFECT)
        for address in SHADOW_FIELDS:
            self.reg_history[address + 0x100].append((effect[0], None))
            self.reg_history[address + 0x100].append((effect[1], self._active_word(address)))
        for row in range(self.links):
            self.reg_history[0x480 + 4 * row].append((effect[0], None))
            self.reg_history[0x480 + 4 * row].append((effect[1], shadow.accept[row]))
        self.status[ST_RUNNING].add(*effect, 1)

    def _stop(self, cycle):
        run = self.running
        run.stop = cycle
        run.end = cycle + WRITE_EFFECT
        run.stop_done = (cycle + STOP_DRAIN[0], cycle + STOP_DRAIN[1])
        self.running = None
        self.stopping = run
        effect = (cycle, cycle + WRITE_EFFECT)
        self.status[ST_RUNNING].add(*effect, 0)
        self.status[ST_STOPPING].add(*effect, 1)
        self.status[ST_STOPPING].add(*run.stop_done, 0)
        self.irq[IRQ_STOPPED].add(*run.stop_done, 1)
        if self.armed:
            arm = self.armed
            watermark = self.watermarks.get(run.key)
            apply_units = arm.settings.apply_time * UNITS_PER_TICK
            if watermark is None:
                arm.status = "cancelled"
            else:
                low = watermark.low(cycle)
                high = watermark.high(cycle + WRITE_EFFECT + PIPE)
                if high < apply_units:
                    arm.status = "cancelled"
                elif low > apply_units:
                    arm.status = "applied"
                else:
                    arm.status = "ambiguous"
                    self.errors.append(f"stop at {cycle}: apply marker may or may not be inserted")
            if arm.status == "cancelled":
                arm.clear = effect
                self.armed = None
                self.status[ST_ARMED].add(*effect, 0)
            else:
                self.irq[IRQ_APPLIED].add(*arm.clear, 1)
                self.status[ST_ARMED].add(*arm.clear, 0)

    def _command_write(self, access):
        cycle = access.cycle
        data = access.data & self.map[0x014].mask
        if bin(data).count("1") > 1:
            self._respond(access, "SLVERR")
            return
        outcome = "OKAY"
        if data & COMMAND_TIME_LOAD:
            if self.running or self.stopping:
                outcome = "SLVERR"
                if self.stopping and cycle >= self.stopping.stop_done[0]:
                    outcome = None
            else:
                time_set = self.regs[0x040] | self.regs[0x044] << 32
                segment = self.segments[self.segment]
                segment["time_base"].append((cycle + WRITE_NOMINAL, time_set, False))
        if data & COMMAND_ARM:
            outcome = self._arm(access) if outcome == "OKAY" else outcome
        self._respond(access, outcome)

    def _arm(self, access):
        cycle = access.cycle
        shadow = Settings.from_registers(self.regs, self.links)
        refusal = shadow.problem(self.stim.frame_len_min)
        run = self.running
        if run is None:
            refusal = refusal or "not running"
        armed = self._armed_state(cycle)
        if armed is None:
            self.errors.append(f"access {access.index} at {cycle}: ARM while the previous set may "
                               "still be armed")
            return None
        if armed:
            refusal = refusal or "already armed"
        apply_units = shadow.apply_time * UNITS_PER_TICK
        watermark = self.watermarks.get(run.key) if run else None
        if refusal is None and watermark is not None:
            low = watermark.low(cycle)
            high = watermark.high(cycle + WRITE_EFFECT)
            apply_linear = run.local(cycle) * UNITS_PER_TICK + signed(
                apply_units - run.local(cycle) * UNITS_PER_TICK, TIME_BITS)
            if apply_linear <= low:
                refusal = "APPLY_TIME not later than W"
            elif apply_linear <= high:
                # Inside the bracket of W either answer is legal, so the one the block gave
                # decides, and what follows from it is checked
                seen = self.observed.get(access.index)
                if seen is None:
                    self.errors.append(f"access {access.index} at {cycle}: APPLY_TIME too close "
                                       "to W")
                    return None
                if seen == "SLVERR":
                    refusal = "APPLY_TIME not later than W as the block saw it"
        if refusal:
            self.irq[IRQ_ARM_REFUSED].add(cycle, cycle + WRITE_EFFECT, 1)
            return "SLVERR"
        apply_linear = run.local(cycle) + signed(shadow.apply_time - run.local(cycle), TICK_BITS)
        arm = Arm(cycle=cycle, settings=replace(shadow, apply_time=apply_linear))
        if watermark is not None:
            units = apply_linear * UNITS_PER_TICK
            arm.clear = (watermark.first_above(units, "high", cycle),
                         watermark.first_above(units, "low", cycle) + PIPE + FRAME_DRAIN)
        else:
            arm.clear = (cycle, POS_INF)
        run.arms.append(arm)
        self.armed = arm
        self.status[ST_ARMED].add(cycle, cycle + WRITE_EFFECT, 1)
        if arm.clear[1] < POS_INF:
            arm.status = "applied"
            self.irq[IRQ_APPLIED].add(*arm.clear, 1)
            self.status[ST_ARMED].add(*arm.clear, 0)
        return "OKAY"

    # Queries for the datapath

    def port_state(self, cycle, link):
        """Whether a word offered at this cycle is taken: True, False or None (undecided)."""
        # TREADY is low in reset and stays low after it, because reset stops acquisition
        for start, length in self.stim.resets:
            if start <= cycle <= start + length:
                return False
        for run in self.runs:
            if cycle < run.start or cycle > (run.end if run.end is not None else POS_INF):
                continue
            if cycle <= run.start + WRITE_EFFECT:
                return None
            if run.stop is not None and cycle >= run.stop:
                return None if cycle <= run.stop + WRITE_EFFECT else False
            if run.ended_by_reset and cycle >= run.end:
                return False
            return run.enabled(link, cycle)
        return False

    def signature(self):
        return [(run.key, run.stop, tuple(arm.status for arm in run.arms)) for run in self.runs]


# Link ingress

@dataclass
class Single:
    time: int
    link: int
    energy: int
    crystal: int
    pileup: int
    cycle: int
    seq: int
    outcome: str = None
    frame: int = None

    @property
    def key(self):
        return (self.time, self.link, self.seq)


class Ingress:
    """Time extension, epoch and order checks, and the FIFO drops of every link of one run."""

    def __init__(self, run, control, words, episodes=(), capacity=None, full_at=None):
        self.run = run
        self.links = control.links
        self.singles = []
        self.drops = []
        self.dead = []
        self.malformed = []
        self.accepted = defaultdict(list)
        self.bounds = defaultdict(list)
        self.first_word = {}
        self.errors = []
        self.episode_singles = defaultdict(list)
        self.episode_kept = {}
        epoch = {}
        previous = {}
        for cycle, link, value in words:
            kind = value >> 62
            reference = run.local(cycle) * UNITS_PER_TICK
            if kind == 3:
                self.malformed.append((link, cycle))
                continue
            if kind == 1:
                if bits_of(value, 61, 16) or not self._epoch_ok(value & EPOCH_MASK, reference,
                                                                 cycle):
                    self.malformed.append((link, cycle))
                    continue
                epoch[link] = value & EPOCH_MASK
                # An epoch word restarts the silence timer only once the link has a bound
                if link in previous:
                    self._accept(link, cycle)
                continue
            low = value & LOW_MASK
            if link in epoch:
                time = reference + signed((epoch[link] << LINK_TIME_BITS | low) - reference,
                                          TIME_BITS)
            else:
                time = reference + signed(low - reference, LINK_TIME_BITS)
            # A word 2^31 units or more ahead of local time is an order error counted by local time
            if time - reference >= FAR_AHEAD:
                if kind == 2:
                    self.malformed.append((link, cycle))
                else:
                    local = reference + FAR_CHECK * UNITS_PER_TICK
                    self.drops.append(("far", link, local, cycle))
                continue
            if link in previous and time < previous[link]:
                if kind == 2:
                    self.malformed.append((link, cycle))
                else:
                    self.drops.append(("order", link, time, cycle))
                continue
            previous[link] = time
            self._accept(link, cycle)
            self.bounds[link].append((cycle, time))
            if kind == 2:
                self.dead.append((link, time, bits_of(value, 61, 40), cycle))
                continue
            single = Single(time=time, link=link, energy=bits_of(value, 49, 40),
                            crystal=bits_of(value, 60, 50), pileup=bits_of(value, 61, 61),
                            cycle=cycle, seq=len(self.singles) + len(self.drops))
            episode = self._episode(episodes, link, cycle)
            if episode is not None:
                held = self.episode_singles[episode]
                held.append(single)
                if full_at is not None:
                    # The FIFO occupancy the testbench saw decides, at the fitted write lag
                    full = full_at(link, cycle)
                    if full is None:
                        self.errors.append(f"single on link {link} at cycle {cycle} may or may "
                                           "not find its FIFO full")
                    if full:
                        self.episode_kept.setdefault(episode, len(held) - 1)
                        self.drops.append(("overflow", link, time, cycle))
                        continue
                elif capacity is not None and len(held) > capacity:
                    self.episode_kept.setdefault(episode, capacity)
                    self.drops.append(("overflow", link, time, cycle))
                    continue
            self.singles.append(single)

    def find_lagging(self, end):
        """Nominal lagging spans (onset, end) per link, from the in-order bounds and local time.

        Behind cycles count only while the link is not silent by its timer, silence ends a lag, and
        the count starts again at the revival.
        """
        run = self.run
        self.lagging = {}
        for link, taken in self.accepted.items():
            times = dict(self.bounds.get(link, []))
            spans = []
            bound = streak = onset = None
            for number, cycle in enumerate(taken):
                following = taken[number + 1] if number + 1 < len(taken) else end
                timeout = run.timeline_value(run.silent_timeout, cycle)
                silence = cycle + timeout + 1
                if cycle in times:
                    bound = times[cycle]
                if bound is not None:
                    lateness = run.timeline_value(run.lateness, cycle)
                    if bound >= (run.local(cycle) - lateness) * UNITS_PER_TICK:
                        if onset is not None:
                            spans.append((onset, cycle))
                        onset = None
                        streak = cycle + (bound // UNITS_PER_TICK + lateness + 1
                                          - run.local(cycle))
                    elif streak is None:
                        streak = cycle
                if onset is None and streak is not None:
                    if streak + timeout < min(following, silence):
                        onset = streak + timeout
                if silence < following:
                    if onset is not None:
                        spans.append((onset, silence))
                    onset = streak = None
            if onset is not None:
                spans.append((onset, end))
            if spans:
                self.lagging[link] = spans
        return self.lagging

    def lagging_at(self, link, cycle, slack=0):
        """Whether the link may lag in this cycle, its onset and end widened by slack."""
        return any(onset - slack <= cycle < finish + slack
                   for onset, finish in self.lagging.get(link, []))

    def _accept(self, link, cycle):
        self.accepted[link].append(cycle)
        self.first_word.setdefault(link, cycle)

    def _epoch_ok(self, value, reference, cycle):
        reference &= TIME_MASK
        local_epoch = reference >> LINK_TIME_BITS
        low = reference & LOW_MASK
        slack = (WRITE_EFFECT + PIPE) * UNITS_PER_TICK
        if value == local_epoch:
            return True
        if value == (local_epoch + 1) & EPOCH_MASK:
            edge = (1 << LINK_TIME_BITS) - EPOCH_SLACK
            if abs(low - edge) < slack:
                self.errors.append(f"epoch word at {cycle} too close to the acceptance edge")
            return low >= edge
        if value == (local_epoch - 1) & EPOCH_MASK:
            if abs(low - EPOCH_SLACK) < slack:
                self.errors.append(f"epoch word at {cycle} too close to the acceptance edge")
            return low < EPOCH_SLACK
        return False

    @staticmethod
    def _episode(episodes, link, cycle):
        for number, episode in enumerate(episodes):
            if episode.link == link and episode.first <= cycle <= episode.last:
                return number
        return None


# Watermark

FIXED, SILENT, NOTHING, REVIVING = 0, 1, 2, 3


class Watermark:
    """Lower and upper estimates of the published watermark W of one run, in time units.

    Each link offers its last accepted time, or local time minus LATENESS while silent. The
    estimates bracket the silence onsets, the revival and the pipeline, and W is the running
    maximum of the smallest offer.
    """

    def __init__(self, run, ingress, end_cycle):
        self.run = run
        self.start_units = run.frame_start * UNITS_PER_TICK
        self.first = run.start
        self.last = end_cycle
        self.changes = {}
        lat_cycles = np.array([when for when, _ in run.lateness], dtype=np.int64)
        lat_values = np.array([value for _, value in run.lateness], dtype=np.int64)
        self.lateness = (lat_cycles, lat_values)
        for variant in ("low", "high"):
            self.changes[variant] = [self._link_changes(ingress, link, variant)
                                     for link in range(run.links)]
        grid = {run.start, run.start + WRITE_EFFECT, end_cycle}
        grid.update(range(run.start, end_cycle + 1, 2048))
        for variant in ("low", "high"):
            for cycles, _, _ in self.changes[variant]:
                for cycle in cycles.tolist():
                    grid.add(cycle)
                    grid.add(cycle - 1)
        self.grid = np.array(sorted(cycle for cycle in grid if cycle >= run.start), dtype=np.int64)
        self.running = {}
        for variant in ("low", "high"):
            smallest = self._smallest(self.grid, variant)
            self.running[variant] = np.maximum.accumulate(np.maximum(smallest, self.start_units))

    def _link_changes(self, ingress, link, variant):
        run = self.run
        high = variant == "high"
        changes = []
        # Reading: whether a link is silent before its first word after start is not specified,
        # so the high estimate takes it as silent and the low one as offering nothing.
        start = run.start if high else run.start + WRITE_EFFECT
        changes.append((start, SILENT if high else NOTHING, 0))
        events = [(cycle, 0, None) for cycle in ingress.accepted.get(link, [])]
        events += [(cycle, 1, time) for cycle, time in ingress.bounds.get(link, [])]
        for when, mask in run.link_enable[1:]:
            events.append((when - WRITE_NOMINAL, 2, (mask >> link) & 1))
        events.sort(key=lambda event: (event[0], event[1]))
        bound = None
        last_word = start
        reviving_until = NEG_INF
        silent = high
        enabled = bool(run.timeline_value(run.link_enable, run.start) >> link & 1)
        if not enabled:
            silent = True
            changes.append((start, SILENT, 0))
        for cycle, kind, value in events:
            if kind == 2:
                if not value and enabled:
                    onset = cycle if high else cycle + WRITE_EFFECT + SILENCE_SLACK
                    # A bound still on its way from a word taken before the disable lands before
                    # the silence, so that it cannot hide the silence in the estimate
                    for number, change in enumerate(changes):
                        if change[1] == FIXED and change[0] >= onset:
                            changes[number] = (onset - 1, FIXED, change[2])
                    changes.append((onset, SILENT, 0))
                    silent = True
                enabled = bool(value)
                continue
            timeout = run.timeline_value(run.silent_timeout, last_word)
            if not silent and cycle - last_word > timeout and enabled:
                onset = last_word + timeout + (-SILENCE_SLACK if high else SILENCE_SLACK)
                changes.append((onset, SILENT, 0))
                silent = True
            if kind == 0:
                last_word = cycle
                if silent:
                    revive = cycle + PIPE if high else cycle
                    reviving_until = revive
                    changes.append((revive, FIXED if bound is not None else NOTHING, bound or 0))
                    silent = False
                continue
            bound = value if bound is None else max(bound, value)
            update = max(cycle, reviving_until) if high else cycle + PIPE
            # While the silent offer may still stand, the word's own bound can already be above it,
            # so the high estimate takes the larger of the two from the cycle after the take on
            if high and cycle < reviving_until:
                changes.append((cycle + 1, REVIVING, bound))
            changes.append((update, FIXED, bound))
        if enabled and not silent:
            timeout = run.timeline_value(run.silent_timeout, last_word)
            onset = last_word + timeout + (-SILENCE_SLACK if high else SILENCE_SLACK)
            changes.append((onset, SILENT, 0))
        changes.sort(key=lambda change: change[0])
        changes = self._overlay_lagging(changes, ingress, link, high)
        if run.stop is not None:
            # Once stopped, every link offers the stop time plus the close delay. No stream ends
            # before the stop cycle, where the ports show it.
            low_stop, high_stop = run.stop_ticks()
            cut = run.stop if high else run.stop + WRITE_EFFECT + PIPE
            if high and run.stop_cycle is not None:
                cut = run.stop_cycle
            offer = (high_stop if high else low_stop) * UNITS_PER_TICK + CLOSE_DELAY + 1
            changes = [change for change in changes if change[0] < cut] + [(cut, FIXED, offer)]
        cycles = np.array([change[0] for change in changes], dtype=np.int64)
        modes = np.array([change[1] for change in changes], dtype=np.int64)
        values = np.array([change[2] for change in changes], dtype=np.int64)
        return cycles, modes, values

    @staticmethod
    def _overlay_lagging(changes, ingress, link, high):
        """A lagging link offers the silent bound, as a silent one does, until a word ends it."""
        for onset, finish in ingress.lagging.get(link, []):
            first = onset - SILENCE_SLACK if high else onset + SILENCE_SLACK
            last = finish + SILENCE_SLACK + PIPE if high else finish
            if last <= first:
                continue
            resume = None
            for change in changes:
                if change[0] <= last:
                    resume = change
            kept = [change for change in changes if change[0] < first or change[0] >= last]
            kept.append((first, SILENT, 0))
            if resume is not None and resume[0] < last:
                kept.append((last, resume[1], resume[2]))
            changes = sorted(kept, key=lambda change: change[0])
        return changes

    def _silent_offer(self, cycles, variant):
        shift = PIPE if variant == "high" else -PIPE
        lat_cycles, lat_values = self.lateness
        index = np.searchsorted(lat_cycles, cycles, side="right") - 1
        lateness = lat_values[np.maximum(index, 0)]
        return (cycles + shift + self.run.offset - lateness) * UNITS_PER_TICK

    def _smallest(self, cycles, variant):
        smallest = np.full(len(cycles), POS_INF, dtype=np.int64)
        silent = self._silent_offer(cycles, variant)
        for link_cycles, modes, values in self.changes[variant]:
            index = np.searchsorted(link_cycles, cycles, side="right") - 1
            clipped = np.maximum(index, 0)
            mode = modes[clipped]
            offer = np.where(mode == FIXED, values[clipped],
                             np.where(mode == SILENT, silent,
                                      np.where(mode == REVIVING, np.maximum(silent, values[clipped]),
                                               NEG_INF)))
            offer = np.where(index < 0, NEG_INF, offer)
            smallest = np.minimum(smallest, offer)
        return np.minimum(smallest, self._hold(cycles, variant))

    def _hold(self, cycles, variant):
        """W stays before local time minus HOLD_TICKS until a stop has set the last frame. The low
        estimate gives the hold PIPE cycles to follow local time, and a tick more for its strict edge."""
        run = self.run
        if variant == "high":
            hold = (cycles + run.offset - HOLD_TICKS) * UNITS_PER_TICK
            lift = run.stop
        else:
            hold = (cycles - PIPE + run.offset - HOLD_TICKS - 1) * UNITS_PER_TICK
            lift = None if run.stop is None else run.stop + WRITE_EFFECT + PIPE
        if lift is not None:
            hold = np.where(cycles >= lift, POS_INF, hold)
        return hold

    def at(self, cycles, variant):
        cycles = np.atleast_1d(np.asarray(cycles, dtype=np.int64))
        index = np.searchsorted(self.grid, cycles, side="right") - 1
        before = np.where(index >= 0, self.running[variant][np.maximum(index, 0)],
                          self.start_units)
        now = np.maximum(self._smallest(cycles, variant), self.start_units)
        return np.where(cycles < self.first, self.start_units, np.maximum(before, now))

    def low(self, cycle):
        return int(self.at([cycle], "low")[0])

    def high(self, cycle):
        return int(self.at([cycle], "high")[0])

    def first_above(self, units, variant, after):
        """First cycle at or after 'after' where the estimate passes units, or POS_INF."""
        running = self.running[variant]
        candidates = np.nonzero((running > units) & (self.grid >= after))[0]
        if len(candidates) == 0:
            return POS_INF
        index = int(candidates[0])
        high = int(self.grid[index])
        low = max(after, int(self.grid[index - 1]) if index > 0 else after)
        if low >= high or int(self.at([low], variant)[0]) > units:
            return low if low <= high and int(self.at([low], variant)[0]) > units else high
        while high - low > 1:
            middle = (low + high) // 2
            if int(self.at([middle], variant)[0]) > units:
                high = middle
            else:
                low = middle
        return high


# Coincidence sorter

class SetTimeline:
    """The settings in force at a time: the start set, then each applied arm from its APPLY_TIME."""

    def __init__(self, sets):
        self.sets = sets
        self.units = [NEG_INF] + [each.apply_time * UNITS_PER_TICK for each in sets[1:]]

    def at(self, units):
        return self.sets[bisect.bisect_right(self.units, units) - 1]


@dataclass
class Pair:
    kind: int
    a: Single
    b: Single
    multiple: bool
    offset: int

    def record(self):
        return (self.kind << 124 | int(self.multiple) << 119 | self.b.energy << 109
                | self.a.energy << 99 | self.b.link << 94 | self.a.link << 89
                | self.b.crystal << 78 | self.a.crystal << 67 | self.offset << 56
                | (self.a.time & TIME_MASK))


class Sorter:
    """Qualification, prompt and delayed windows, the multiples policy and single outcomes."""

    def __init__(self, stream, sets, window_depth, delay_depth):
        self.sets = sets
        self.pairs = []
        self.stats = []
        qualified = []
        for single in stream:
            reason = sets.at(single.time).qualifies(single.energy, single.pileup)
            if reason:
                single.outcome = reason
                continue
            qualified.append(single)
            self.stats.append((ITEM["qualified"], single.link, single.time))
        self.qualified = qualified
        self.times = [single.time for single in qualified]
        self.flags = defaultdict(set)
        self._prompt(window_depth)
        self._delayed(window_depth, delay_depth)
        for single in qualified:
            flags = self.flags[id(single)]
            for outcome in ("window_full", "paired", "geometry", "multiple"):
                if outcome in flags:
                    single.outcome = outcome
                    break
            else:
                single.outcome = "unpaired"

    def _prompt(self, depth):
        open_ends = []
        opened_ends = []
        oldest_open = 0
        for index, opener in enumerate(self.qualified):
            while open_ends and open_ends[0] < opener.time:
                heapq.heappop(open_ends)

            # Undecided openers, from the oldest open window on
            while oldest_open < len(opened_ends) and opened_ends[oldest_open] < opener.time:
                oldest_open += 1
            undecided = len(opened_ends) - oldest_open

            if len(open_ends) >= depth or undecided >= 2 * depth:
                # Table order puts window_full ahead of paired for a single that opens nothing.
                self.flags[id(opener)].add("window_full")
                continue
            window = self.sets.at(opener.time).window
            end = opener.time + window
            heapq.heappush(open_ends, end)
            opened_ends.append(end)
            last = bisect.bisect_right(self.times, end, lo=index + 1)
            self._resolve(opener, self.qualified[index + 1:last], opener.time, end, REC_PROMPT, 0)

    def _delayed(self, window_depth, delay_depth):
        line = []
        previous_due = None
        due = []
        for opener in self.qualified:
            while line and line[0] <= opener.time:
                heapq.heappop(line)
            settings = self.sets.at(opener.time)
            opens = opener.time + settings.delay
            if len(line) >= delay_depth or (previous_due is not None and opens < previous_due):
                self.stats.append((ITEM["delay_skip"], opener.link, opener.time))
                continue
            heapq.heappush(line, opens)
            previous_due = opens
            due.append((opens, opener, settings.window, settings.delay))
        open_ends = []
        for opens, opener, window, delay in due:
            while open_ends and open_ends[0] < opens:
                heapq.heappop(open_ends)
            if len(open_ends) >= window_depth:
                self.stats.append((ITEM["delay_skip"], opener.link, opener.time))
                continue
            end = opens + window
            heapq.heappush(open_ends, end)
            first = bisect.bisect_left(self.times, opens)
            last = bisect.bisect_right(self.times, end)
            self._resolve(opener, self.qualified[first:last], opens, end, REC_DELAYED, delay)

    def _resolve(self, opener, candidates, opens, end, kind, delay):
        # A window keeps the policy in force when it opened. A pair is checked against the table in
        # force when it is formed: as its candidate arrives under all, at the window's end otherwise.
        settings = self.sets.at(opens)
        count = len(candidates)
        if count == 0:
            return
        multiple = count > 1
        if kind == REC_PROMPT and multiple:
            self.stats.append((ITEM["multiples"], opener.link, opener.time))
            for single in [opener, *candidates]:
                self.flags[id(single)].add("multiple")
        if not multiple:
            checked = candidates
        elif settings.policy == POLICY_ALL:
            checked = candidates
        elif settings.policy == POLICY_HIGHEST:
            best = max(range(count), key=lambda number: (candidates[number].energy, -number))
            checked = [candidates[best]]
        else:
            checked = []
        item = ITEM["prompts"] if kind == REC_PROMPT else ITEM["delayeds"]
        for number, other in enumerate(checked):
            formed = other.time if settings.policy == POLICY_ALL else end
            accepted = self.sets.at(formed).accepts(opener.link, other.link)
            # Under all, a record leaves as its candidate arrives, so it can only tell whether an
            # earlier candidate was already there.
            marked = number > 0 if settings.policy == POLICY_ALL else multiple
            if kind == REC_PROMPT:
                mark = "paired" if accepted else "geometry"
                self.flags[id(opener)].add(mark)
                self.flags[id(other)].add(mark)
            if not accepted:
                continue
            offset = other.time - opener.time - delay
            self.pairs.append(Pair(kind, opener, other, marked, offset))
            self.stats.append((item, opener.link, opener.time))
            if other.link != opener.link:
                self.stats.append((item, other.link, opener.time))


# Frames and decay

def decay_factor(start, length, t_ref, rate_mant, rate_shift):
    """F = 2^x1 g(x2) in float64, as (fraction, power of two) so that F = fraction x 2^power."""
    offset = signed(start - t_ref, TICK_BITS)
    product = offset * rate_mant
    whole = product >> rate_shift
    fraction = (product - (whole << rate_shift)) / float(1 << rate_shift)
    x2 = length * rate_mant / float(1 << rate_shift)
    if x2 == 0.0:
        g = 1.0
    else:
        scaled = x2 * math.log(2.0)
        g = scaled / -math.expm1(-scaled)
    return 2.0 ** fraction * g, whole


def decay_error(expected, mant, exponent):
    """Relative error of mant x 2^exponent against the float64 factor."""
    fraction, power = expected
    if mant == 0:
        return float("inf")
    return abs(mant * 2.0 ** (exponent - power) / fraction - 1.0)


@dataclass
class Frame:
    run: int
    index: int
    start: int
    settings: Settings
    length: tuple = None
    truncated: bool = False
    opened: tuple = (0, 0)
    closed: tuple = (POS_INF, POS_INF)
    required: bool = False
    counters: dict = field(default_factory=dict)
    globals: dict = field(default_factory=dict)
    arrivals: int = 0
    formed: int = 0

    def factor(self, length):
        settings = self.settings
        return decay_factor(self.start, length, settings.t_ref, settings.rate_mant,
                            settings.rate_shift)


class FrameTable:
    """Frame boundaries of one run, each frame with the settings bound to it."""

    def __init__(self, run, sets):
        self.run = run
        self.sets = sets
        self.starts = [run.frame_start]
        self.bound = []

    def _extend(self, tick):
        while self.starts[-1] <= tick and len(self.starts) < 100000:
            settings = self.sets.at(self.starts[-1] * UNITS_PER_TICK)
            self.bound.append(settings)
            self.starts.append(self.starts[-1] + settings.frame_length)

    def index(self, units):
        tick = units // UNITS_PER_TICK
        if tick < self.starts[0]:
            return -1
        self._extend(tick)
        return bisect.bisect_right(self.starts, tick) - 1

    def start(self, index):
        self._extend(self.starts[0])
        while len(self.starts) <= index + 1:
            self._extend(self.starts[-1])
        return self.starts[index]

    def settings(self, index):
        self.start(index)
        return self.bound[index]


# Whole block

@dataclass
class RunResult:
    run: Run
    ingress: Ingress
    watermark: Watermark
    frames: list
    table: FrameTable
    pairs: list
    late: list
    stream: list
    ready: tuple = None


class Model:
    """Runs the stimulus through every stage and keeps what the checker compares.

    Where the stimulus leaves a decision to cycle timing (a word offered while TREADY may be
    changing, a write whose response depends on a busy flag), the observed behaviour is taken
    as given and everything that follows from it is checked exactly. Cases that the stimulus
    leaves truly open are listed in errors, so the scenario gets fixed instead of the check.
    """

    def __init__(self, stim, refused=(), responses=None, capacity=None, full_at=None,
                 tready=None):
        self.stim = stim
        self.full_at = full_at
        self.tready = defaultdict(list)
        for cycle, link, level in sorted(tready or ()):
            self.tready[link].append((cycle, level))
        self.tready_seen = tready is not None
        self.refused = set(refused)
        self.capacity = FIFO_DEPTH if capacity is None else capacity
        self.errors = []
        self.notes = []
        self.port = {}
        self.results = []
        watermarks = {}
        signature = None
        ingested = {}
        taken = {(cycle, link) for cycle, link, _ in stim.words}
        for _ in range(4):
            control = Control(stim, watermarks, responses)
            control.process()
            results = []
            for run in control.runs:
                run.stop_seen = self._stop_seen(run, taken)
                run.stop_cycle = self._stop_cycle(run)
                key = (run.key, run.stop, run.stop_seen, run.stop_cycle, run.end,
                       run.ended_by_reset, tuple(run.link_enable), tuple(run.lateness),
                       tuple(run.silent_timeout))
                if key not in ingested:
                    ingested[key] = self._ingest(control, run)
                results.append(replace(ingested[key], run=run))
            watermarks = {result.run.key: result.watermark for result in results}
            if control.signature() == signature:
                break
            signature = control.signature()
        else:
            self.errors.append("arming and the watermark estimate did not settle")
        self.control = control
        self.errors += control.errors
        self.notes += control.notes
        self.results = results
        for result in results:
            self._datapath(result)
        self._frame_irqs()

    # Per run

    def _segment_end(self, run):
        later = [start for start, _ in self.stim.resets if start >= run.start]
        return min(later) if later else self.stim.end

    def _ingest(self, control, run):
        stim = self.stim
        end = run.end if run.end is not None else stim.end
        words = []
        for cycle, link, value in stim.words:
            if cycle < run.start or cycle > end:
                continue
            state = control.port_state(cycle, link)
            self.port[(cycle, link)] = state
            if state or (state is None and (cycle, link) not in self.refused):
                words.append((cycle, link, value))
        ingress = Ingress(run, control, words, stim.episodes, self.capacity, self.full_at)
        lag_end = run.stop if run.stop is not None else max(end, self._segment_end(run))
        ingress.find_lagging(lag_end)
        watermark = Watermark(run, ingress, max(end, self._segment_end(run)))
        return RunResult(run=run, ingress=ingress, watermark=watermark, frames=[], table=None,
                         pairs=[], late=[], stream=[])

    def _datapath(self, result):
        run, ingress, watermark = result.run, result.ingress, result.watermark
        self.errors += ingress.errors
        sets = SetTimeline(run.applied_sets())
        table = FrameTable(run, sets)
        result.table = table
        late, stream = self._merge(run, ingress, watermark)
        result.late, result.stream = late, stream
        held = []
        if run.stopped:
            # Singles at or past the close point of the last frame never leave the merge
            close_low, close_high = (tick * UNITS_PER_TICK + CLOSE_DELAY
                                     for tick in run.stop_ticks())
            for single in stream:
                if close_low <= single.time < close_high:
                    self.errors.append(f"single at {single.time} units may lie on either side of "
                                       "the close point of the last frame")
            held = [single for single in stream if single.time >= close_low]
            stream = [single for single in stream if single.time < close_low]
        sorter = Sorter(stream, sets, self.stim.window_depth, self.stim.delay_depth)
        result.pairs = sorter.pairs
        result.ready = self._run_ready(run)
        frames = self._frames(result)
        result.frames = frames
        counts = defaultdict(lambda: [0, 0])

        def add(frame, module, item, low, high=None):
            entry = counts[(frame, module, item)]
            entry[0] += low
            entry[1] += low if high is None else high

        last = len(frames) - 1
        stop_low = stop_high = None
        if run.stop is not None:
            stop_low, stop_high = (tick * UNITS_PER_TICK for tick in run.stop_ticks())
        for single in stream + held:
            if stop_low is not None and single.time >= stop_low:
                if single.time < stop_high:
                    self.errors.append(f"single at {single.time} units may lie on either side of "
                                       "the stop time")
                single.frame = last
                single.outcome = "range"
            else:
                single.frame = table.index(single.time)
            if not 0 <= single.frame <= last:
                self.errors.append(f"single at {single.time} units lies outside the frames")
                continue
            add(single.frame, single.link, ITEM[single.outcome], 1)
        for single in late:
            place = self._place(result, single.time, single.cycle, single.cycle + 2 * PIPE)
            if place is None:
                continue
            single.frame, outcome = place[0], "range" if place[1] else "late"
            add(single.frame, single.link, ITEM[outcome], 1)
        filings = self._held_drops(run, ingress.drops)
        for (outcome, link, time, cycle), filing in zip(ingress.drops, filings):
            # A single dropped for order or overflow at or after the stop time is still range
            if stop_low is not None and time >= stop_low:
                if time < stop_high:
                    self.errors.append(f"dropped single at {time} units may lie on either side "
                                       "of the stop time")
                if filing == "full":
                    self.errors.append(f"dropped single at {time} units on link {link} found its "
                                       "store full and lies after the stop time")
                add(last, link, ITEM["range"], 1)
                continue
            first, end = (cycle, cycle + LANE) if filing in (None, "full") else filing
            place = self._place(result, time, first, end)
            if place is not None and outcome == "far":
                add(place[0], link, ITEM["order"], 1)
            elif place is not None:
                add(place[0], link, ITEM["range" if place[1] else outcome], 1)
        # The sorter takes singles past the stop time in the slot of the last frame
        slot = (lambda index: min(index, last)) if stop_low is not None else (lambda index: index)
        for item, link, time in sorter.stats:
            frame = slot(table.index(time))
            if 0 <= frame <= last:
                add(frame, link, item, 1)
        for pair in sorter.pairs:
            frame = slot(table.index(pair.a.time))
            if 0 <= frame <= last:
                frames[frame].formed += 1
        for link, time, dead, cycle in ingress.dead:
            if dead == 0:
                continue
            if stop_low is not None and time >= stop_low:
                if time < stop_high:
                    self.errors.append(f"heartbeat at {time} units may lie on either side of the "
                                       "stop time")
                add(last, link, ITEM["dead"], dead)
                continue
            place = self._place(result, time, cycle, cycle + LANE)
            if place is None:
                continue
            # Reading: dead ticks of a heartbeat whose frame is not open go to the nearest open one.
            if place[1]:
                self.notes.append(f"dead ticks of a heartbeat outside the open frames (link {link},"
                                  f" cycle {cycle}) counted in the nearest open frame")
            add(place[0], link, ITEM["dead"], dead)
        self._silence(result, add)
        self._episodes(result, add)
        for frame in frames:
            for module in range(run.links):
                for item in MODULE_ITEMS:
                    low, high = counts.get((frame.index, module, item), (0, 0))
                    frame.counters[(module, item)] = (low, high)
                    if item <= ITEM["range"]:
                        frame.arrivals += low
            length = frame.length[1]
            frame.globals = {0: (0, length), 1: (0, length)}
            for item in (2, 3, 4):
                frame.globals[item] = (0, 0) if self.stim.lossless else None

    def _held_drops(self, run, drops):
        """When each drop is filed. A drop stamped at or after local time three cycles after the take
        waits in its link's store until local time passes its stamp, and one that finds the store
        full is filed when it is checked. Gives a cycle bracket for a held drop, None for one filed
        when checked and "full" for one that found the store full."""
        filings = []
        store = defaultdict(list)
        for outcome, link, time, cycle in drops:
            lead = time // UNITS_PER_TICK - run.local(cycle) - FAR_CHECK
            if outcome == "far" or lead < 0:
                filings.append(None)
                continue
            check = cycle + ORDER_CHECK
            held = store[link]
            sure = sum(1 for release, _ in held if release > check)
            maybe = sum(1 for release, end in held if release <= check < end)
            if sure >= HOLD_DEPTH:
                filings.append("full")
                continue
            if sure + maybe >= HOLD_DEPTH:
                self.errors.append(f"drop on link {link} at cycle {cycle} may or may not find its "
                                   "store full")
                filings.append("full")
                continue
            release = cycle + FAR_CHECK + lead
            held.append((release, release + PIPE))
            filings.append((release, release + PIPE + LANE))
        return filings

    def _merge(self, run, ingress, watermark):
        """Split the singles into late ones and the released stream, in merge order."""
        singles = ingress.singles
        if not singles:
            return [], []
        cycles = np.array([single.cycle for single in singles], dtype=np.int64)
        # The root checks a single only after its take, so W as published in that cycle is a floor
        low_before = watermark.at(cycles, "low")
        high_before = watermark.at(cycles - PIPE, "high")
        # A revived link cannot push W past its own first single once the leaf holds it, so only
        # its silent offer can, until then.
        high_after = np.maximum(watermark.at(cycles, "high"),
                                watermark._silent_offer(cycles + PIPE, "high"))
        late, stream = [], []
        for number, single in enumerate(singles):
            accepted = ingress.accepted[single.link]
            position = bisect.bisect_left(accepted, single.cycle)
            previous = accepted[position - 1] if position > 0 else None
            awake = previous is not None and single.cycle - previous < (
                run.timeline_value(run.silent_timeout, previous) - SILENCE_SLACK)
            if awake:
                awake = not any(previous - WRITE_EFFECT <= when - WRITE_NOMINAL <= single.cycle
                                for when, _ in run.link_enable[1:])
            if awake:
                awake = not ingress.lagging_at(single.link, single.cycle, SILENCE_SLACK + PIPE)
            if single.time < int(low_before[number]):
                late.append(single)
                single.outcome = "late"
                continue
            ceiling = high_before[number] if awake else high_after[number]
            ceiling = min(int(ceiling), self._silent_ceiling(run, single.cycle, watermark))
            if single.time < ceiling:
                self.errors.append(f"single on link {single.link} at cycle {single.cycle} may or "
                                   "may not be late")
            stream.append(single)
        stream.sort(key=lambda single: single.key)
        return late, stream

    @staticmethod
    def _silent_ceiling(run, cycle, watermark):
        """Lowest time a single taken in this cycle needs so that W cannot have passed it.

        W never passes the link's own offers. Its bound comes from words in order before the
        single, and the silent bound (local time minus LATENESS minus 8 ticks) may still be
        offered for SILENCE_SLACK cycles after the take. So whatever the other links offer, a
        single at or above every silent bound up to then is not late.
        """
        last = cycle + SILENCE_SLACK
        highest = watermark.start_units
        for number, (when, value) in enumerate(run.lateness):
            if when - WRITE_NOMINAL > last:
                break
            end = last
            if number + 1 < len(run.lateness):
                end = min(end, run.lateness[number + 1][0] - WRITE_NOMINAL + WRITE_EFFECT
                          + SILENCE_SLACK)
            if end < run.start:
                continue
            highest = max(highest, (run.local(end) - value - SILENCE_SLACK) * UNITS_PER_TICK)
        return highest + 1

    def _stop_seen(self, run, taken):
        """The first cycle with TREADY low after a stop write, where a link took a word in the
        cycle before and had its next word refused from that cycle."""
        if not run.stopped:
            return None
        if any(abs(when - run.stop) <= 2 * WRITE_EFFECT for when, _ in run.link_enable[1:]):
            return None
        seen = [cycle for cycle, link in self.refused
                if run.stop <= cycle <= run.stop + WRITE_EFFECT and (cycle - 1, link) in taken]
        return min(seen) if seen else None

    def _frames(self, result):
        run, table, watermark = result.run, result.table, result.watermark
        segment_end = self._segment_end(run)
        if run.stopped:
            low, high = run.stop_ticks()
            last = table.index(low * UNITS_PER_TICK)
            if table.index(high * UNITS_PER_TICK) != last:
                self.errors.append(f"stop at cycle {run.stop} lands on a frame boundary")
            # A stop before FRAME_START leaves frame 0 as the last frame, empty
            last = max(last, 0)
        else:
            reach = watermark.high(segment_end) // UNITS_PER_TICK
            times = [single.time for single in result.ingress.singles]
            if times:
                reach = max(reach, max(times) // UNITS_PER_TICK)
            last = max(table.index(reach * UNITS_PER_TICK), 0) + 1
        frames = []
        for index in range(last + 1):
            start = table.start(index)
            settings = table.settings(index)
            frame = Frame(run=run.number, index=index, start=start, settings=settings,
                          length=(settings.frame_length, settings.frame_length))
            if run.stopped and index == last:
                low, high = run.stop_ticks()
                frame.truncated = True
                frame.length = (max(low - start, 0), max(high - start, 0))
                frame.closed = (run.stop + WRITE_EFFECT, run.stop + WRITE_EFFECT + 4 * PIPE)
            else:
                units = table.start(index + 1) * UNITS_PER_TICK + CLOSE_DELAY
                frame.closed = (watermark.first_above(units, "high", run.start),
                                watermark.first_above(units, "low", run.start) + PIPE)
            if index < 2:
                # Ticks count from the first cycle of the run, when TREADY rises
                frame.opened = result.ready
            else:
                before = frames[index - 2].closed
                frame.opened = (before[0], min(POS_INF, before[1] + FRAME_DRAIN))
            frame.required = frame.closed[1] + FRAME_DRAIN + RECORD_SETTLE < segment_end
            frames.append(frame)
        return frames

    def _place(self, result, time, first, last):
        """Frame that counts an event of this time seen between two cycles, and whether as range."""
        frames = result.frames
        index = result.table.index(time)
        run = result.run
        sure, maybe = [], []
        for frame in frames:
            closed = frame.closed[0]
            # The last frame closes only once the merge has drained every word taken before the stop
            if frame.truncated and first <= run.stop + WRITE_EFFECT:
                closed = POS_INF
            if first >= frame.opened[1] and last < closed:
                sure.append(frame.index)
            elif not (last < frame.opened[0] or first >= frame.closed[1]):
                maybe.append(frame.index)
        if index in sure:
            return index, False
        if sure and index not in maybe:
            # A stale event goes to the oldest open frame and one ahead to the newest, which only
            # needs that end of the open set to be decided.
            if index < sure[0] and not [each for each in maybe if each < sure[0]]:
                return sure[0], True
            if index > sure[-1] and not [each for each in maybe if each > sure[-1]]:
                return sure[-1], True
        self.errors.append(f"event at {time} units seen at cycle {first}: the open frames are not "
                           "decided then")
        return None

    def _silence(self, result, add):
        """Silent ticks per frame, from the cycles that take words restarting the silence timer."""
        run = result.run
        result.silent = {}
        for link in range(run.links):
            sure, possible = self._silent_cycles(result, link)
            result.silent[link] = (sure, possible)
            for frame in result.frames:
                low, high = self.busy_count(result, frame, sure, possible)
                if high:
                    add(frame.index, link, ITEM["silent"], low, high)

    def frame_cycles(self, result, frame, end_tick=None, offset=None):
        """Cycles whose ticks a frame can count, as (surely, possibly) half-open spans.

        The frame takes the cycles whose local time lies in it while it is open. The end of a
        truncated frame is the stop time, known from its length once the frame is seen. After a
        TIME_LOAD the local time is only bracketed, unless the offset of local time to the cycle
        count is given (see run_offset).
        """
        run = result.run
        finish = frame.start + frame.length[1]
        shortest = frame.start + frame.length[0]
        if end_tick is not None:
            finish = shortest = end_tick
        slack = 0 if offset is not None or self.control.local_exact(run.start) else WRITE_EFFECT
        offset = run.offset if offset is None else offset
        first, last = frame.start - offset, shortest - offset
        sure = (max(first + slack, frame.opened[1]), min(last - slack, frame.closed[0]))
        first, last = frame.start - offset, finish - offset
        possible = (max(first - slack, frame.opened[0]), min(last + slack, frame.closed[1]))
        return sure, possible

    def busy_count(self, result, frame, sure, possible, end_tick=None, offset=None):
        """Busy ticks of a frame from sure and possible cycle spans, as (low, high)."""
        window_sure, window_possible = self.frame_cycles(result, frame, end_tick, offset)
        return covered(sure, window_sure), covered(possible, window_possible)

    @staticmethod
    def run_offset(result, end_tick):
        """Local time minus cycle count in a run, from the stop time (the end of the truncated
        frame as found) and the stop cycle seen at the ports, or None."""
        if result.run.stop_cycle is None or end_tick is None:
            return None
        return end_tick - result.run.stop_cycle

    def _edges(self, link, first, last, level):
        """Cycles from first to last in which TREADY of a link went to this level."""
        edges = self.tready.get(link, [])
        position = bisect.bisect_left(edges, (first, -1))
        found = []
        while position < len(edges) and edges[position][0] <= last:
            if edges[position][1] == level:
                found.append(edges[position][0])
            position += 1
        return found

    def _run_ready(self, run):
        """The first cycle of a run, in which TREADY of the enabled links rises, as (early, late).

        The testbench records every TREADY edge. Where no edge dates the start, the start write
        bracket is kept and the case is reported, because the silent ticks then are not exact.
        """
        bracket = (run.start + 1, run.start + WRITE_EFFECT + 1)
        enabled = [link for link in range(run.links)
                   if run.timeline_value(run.link_enable, run.start) >> link & 1]
        rises = [self._edges(link, *bracket, 1)[:1] for link in enabled]
        cycles = {found[0] for found in rises if found}
        if enabled and len(cycles) == 1 and all(rises):
            cycle = cycles.pop()
            return (cycle, cycle)
        if not self.tready_seen:
            self.errors.append("no TREADY edges recorded, so the first cycle of a run is unknown")
        else:
            self.errors.append(f"start at {run.start}: TREADY of the enabled links did not rise "
                               "together within the write bracket")
        return bracket

    def _stop_cycle(self, run):
        """The stop cycle, the first in which the stop holds TREADY of the enabled links low, or
        None when no edge shows it."""
        if run.stop is None or run.ended_by_reset:
            return None
        enabled = [link for link in range(run.links)
                   if run.timeline_value(run.link_enable, run.stop) >> link & 1]
        falls = set()
        for link in enabled:
            rises = self._edges(link, run.stop, run.stop + WRITE_EFFECT + 2, 1)
            found = [fall for fall in self._edges(link, run.stop, run.stop + WRITE_EFFECT + 1, 0)
                     if fall + 1 not in rises]
            falls.add(found[0] if found else None)
        return falls.pop() if len(falls) == 1 else None

    def _enable_changes(self, result, link):
        """Cycles in which a LINK_ENABLE write changed the link's TREADY, as (early, late, enabled).

        A disable drops TREADY and an enable raises it, each within the write bracket. The edge
        that stays is taken, because a running port can also close for a single cycle.
        """
        run = result.run
        enabled = bool(run.timeline_value(run.link_enable, run.start) >> link & 1)
        changes = [(*result.ready, enabled)]
        finish = run.stop if run.stop is not None else (run.end if run.end is not None
                                                        else self._segment_end(run))
        for when, mask in run.link_enable[1:]:
            write = when - WRITE_NOMINAL
            value = bool(mask >> link & 1)
            if write <= run.start or write >= finish or value == changes[-1][2]:
                continue
            last = write + WRITE_EFFECT + 1
            if value:
                found = self._edges(link, write, last, 1)[:1]
            else:
                falls = self._edges(link, write, last, 0)
                rises = self._edges(link, write, last + 1, 1)
                found = [fall for fall in falls if not any(rise == fall + 1 for rise in rises)]
                found = found[-1:]
            if found:
                changes.append((found[0], found[0], value))
            elif last >= finish:
                # The stop closed the port first, and no tick counts after it
                changes.append((finish, finish, value))
            else:
                self.errors.append(f"LINK_ENABLE write at {write}: no TREADY edge on link {link} "
                                   "within the write bracket")
                changes.append((write, last, value))
        return changes

    def _silent_cycles(self, result, link):
        """Silent cycles of a link as half-open spans, surely silent and possibly silent.

        A cycle is silent more than SILENT_TIMEOUT cycles after the last cycle that took a word
        restarting the timer, or after the first cycle of the run, through the cycle that takes the
        next one, and from a disable until the next such word. The run start and the enable changes
        are taken from the TREADY edges, so both spans are the same unless an edge was missing.
        """
        run, ingress = result.run, result.ingress
        taken = ingress.accepted.get(link, [])
        end = self._segment_end(run) + 1
        sure, possible = [], []
        references = [result.ready]
        references += [(cycle, cycle) for cycle in taken]
        revivals = taken + [end]
        for (early, late), revival in zip(references, revivals):
            timeout = run.timeline_value(run.silent_timeout, late)
            possible.append((early + timeout + 1, revival + 1))
            sure.append((late + timeout + 1, revival + 1))
        changes = self._enable_changes(result, link)
        for (early, late, value), following in zip(changes, changes[1:] + [(end, end, True)]):
            if value:
                continue
            revival = next((cycle for cycle in taken if cycle >= following[0]), end)
            possible.append((early, revival + 1))
            sure.append((late, revival + 1))
        return union(sure), union(possible)

    def _episodes(self, result, add):
        """FIFO-full ticks of the blocked-merge bursts."""
        ingress = result.ingress
        for number, episode in enumerate(self.stim.episodes):
            held = ingress.episode_singles.get(number, [])
            if not held or not result.run.start <= episode.first <= (result.run.end or POS_INF):
                continue
            capacity = ingress.episode_kept.get(number, self.capacity)
            if len(held) < capacity or capacity < 1:
                continue
            full_from = held[capacity - 1].cycle
            place = result.table.index(result.run.local(full_from) * UNITS_PER_TICK)
            ticks = episode.unblock - full_from
            add(place, episode.link, ITEM["fifo_full"], max(0, ticks), ticks + 2 * PIPE)

    # Whole stimulus

    def _frame_irqs(self):
        for result in self.results:
            segment = self.control.segment_at(result.run.start)
            for frame in result.frames:
                if frame.closed[0] < POS_INF:
                    segment["irq"][IRQ_FRAME_WRITTEN].add(frame.closed[0],
                                                          frame.closed[1] + FRAME_DRAIN, 1)

    def frames(self):
        return [frame for result in self.results for frame in result.frames]

    def result_of(self, frame):
        return next(result for result in self.results if result.run.number == frame.run)

    def silent_ticks(self, frame, link, end_tick=None, offset=None):
        """Silent ticks of a frame, once the stop time and the local time offset of its run are
        known where they are."""
        result = self.result_of(frame)
        sure, possible = result.silent[link]
        return self.busy_count(result, frame, sure, possible, end_tick, offset)

    def pairs(self):
        """(record, frame, required) for every accepted pair."""
        listed = []
        for result in self.results:
            for pair in result.pairs:
                index = result.table.index(pair.a.time)
                if result.run.stopped:
                    index = min(index, len(result.frames) - 1)
                frame = result.frames[index] if 0 <= index < len(result.frames) else None
                listed.append((pair.record(), frame, bool(frame and frame.required)))
        return listed

    def latency_bound(self):
        lateness = max(value for _, value in self.control.lateness)
        delay = max([0] + [each.delay for result in self.results
                           for each in result.run.applied_sets()])
        return lateness + -(-delay // UNITS_PER_TICK) + 64

    # Register reads

    def run_at(self, cycle):
        chosen = None
        for result in self.results:
            if result.run.start <= cycle and self.control.segment_at(cycle)["cycle"] <= \
                    result.run.start:
                chosen = result
        return chosen

    def predict_read(self, access):
        """('exact', value, mask), ('range', low, high, width) or None when the model cannot say."""
        control = self.control
        cycle = access.cycle
        address = access.address & WORD_ADDRESS
        reg = control.map.get(address)
        if reg is None:
            return None
        segment = control.segment_at(cycle)
        result = self.run_at(cycle)
        if address == 0x014:
            return ("exact", 0, 0xFFFFFFFF)
        if address == 0x018:
            _, value, mask = self._bits(segment["status"][:3], cycle)
            if not self.stim.mem_errors:
                mask |= 1 << ST_DMA_ERROR
                idle = self._dma_idle(segment, cycle)
                if idle is not None:
                    mask |= 1 << ST_DMA_IDLE
                    value |= idle << ST_DMA_IDLE
            return ("exact", value, mask)
        if address == 0x020:
            tracks = list(segment["irq"])
            value, mask = self._bits(tracks, cycle)[1:]
            unknown = 0
            if self.stim.mem_errors:
                unknown |= 1 << IRQ_DMA_ERROR
            if self.stim.frame_loss or self.stim.bus_frame_loss:
                # Whether a frame that lost records counts as written is left open
                unknown |= 1 << IRQ_FRAME_LOST | 1 << IRQ_FRAME_WRITTEN
            return ("exact", value & ~unknown, mask & ~unknown)
        if address in (0x048, 0x04C):
            low = control.local(cycle)
            high = control.local(cycle + WRITE_EFFECT)
            if not control.local_exact(cycle):
                low -= WRITE_EFFECT
                high += WRITE_EFFECT
            if address == 0x048:
                return ("range", low & TICK_MASK, high & TICK_MASK, 32)
            return ("capture", 0x048, low & TICK_MASK, high & TICK_MASK)
        if address in (0x050, 0x054):
            if result is None:
                return None
            low = result.watermark.low(cycle) & TIME_MASK
            high = result.watermark.high(cycle + WRITE_EFFECT) & TIME_MASK
            if address == 0x050:
                return ("range", low, high, 32)
            return ("capture", 0x050, low, high)
        if address == 0x058:
            if result is None or (result.run.stop is not None and cycle >= result.run.stop):
                return None
            closed = [frame for frame in result.frames if frame.closed[1] <= cycle]
            pending = [frame for frame in result.frames
                       if frame.closed[0] <= cycle + WRITE_EFFECT < frame.closed[1]]
            return None if pending else ("exact", len(closed), 0xFFFFFFFF)
        if 0x800 <= address < 0x880:
            link = (address - 0x800) // 4
            if result is None:
                return ("exact", 0, 0xFFFFFFFF)
            seen = [when for number, when in result.ingress.malformed if number == link]
            if any(cycle - MALFORMED_SETTLE < when <= cycle + WRITE_EFFECT for when in seen):
                return None
            count = sum(1 for when in seen if when <= cycle)
            return ("exact", min(count, 0xFFFFFFFF), 0xFFFFFFFF)
        if address == 0x880:
            if self.stim.frame_loss or self.stim.bus_frame_loss:
                return None
            return ("exact", 0, 0xFFFFFFFF)
        if address == 0x884:
            if result is None:
                return ("exact", 0, 0xFFFFFFFF)
            done = [frame for frame in result.frames if frame.closed[1] + FRAME_DRAIN <= cycle]
            pending = [frame for frame in result.frames
                       if frame.closed[0] <= cycle + WRITE_EFFECT < frame.closed[1] + FRAME_DRAIN]
            if pending or self.stim.frame_loss or self.stim.bus_frame_loss:
                return None
            return ("exact", len(done), 0xFFFFFFFF)
        if address in (0x110, 0x130):
            return ("exact", 0, 0xFFFFFFFF) if self._ring_untouched(address, cycle) else None
        if address in (0x10C, 0x12C):
            if self.stim.host_period and not self._ring_untouched(address + 4, cycle):
                return None
        # Reading: only the named fields are compared, and LINK_ENABLE and ACCEPT on NUM_LINKS bits.
        value = control.value_at(address, cycle)
        if value is None:
            return None
        return ("exact", value & reg.mask, reg.mask)

    def _runs_in_segment(self, segment, cycle):
        return [run for run in self.control.runs
                if segment["cycle"] <= run.start <= cycle
                and self.control.segment_at(run.start) is segment]

    def _dma_idle(self, segment, cycle):
        """DMA idle bit where no record can be on its way: before the first start of a segment,
        and once the last run has stopped and its records have settled."""
        runs = self._runs_in_segment(segment, cycle)
        if not runs:
            return 1
        last = runs[-1]
        flush = self.control._largest_since(0x03C, last.start)
        if last.stop is not None and last.stop_done and \
                cycle > last.stop_done[1] + RECORD_SETTLE + flush:
            return 1
        return None

    def _ring_untouched(self, pointer_address, cycle):
        """WR_PTR is still zero: no run has started since the segment began or the ring's layout
        last changed."""
        segment = self.control.segment_at(cycle)
        block = pointer_address & ~0x1F
        since = max([segment["cycle"]] + [when for when in self.control.ring_changes[block]
                                          if segment["cycle"] <= when <= cycle])
        if any(since <= when <= cycle for when in self.control.unknown_regs[block + 0x10]):
            return False
        return not any(since <= run.start <= cycle for run in self._runs_in_segment(segment, cycle))

    @staticmethod
    def _bits(tracks, cycle):
        value = mask = 0
        for bit, track in enumerate(tracks):
            state = track.at(cycle)
            if state is None:
                continue
            mask |= 1 << bit
            value |= state << bit
        return ("exact", value, mask)
