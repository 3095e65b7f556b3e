"""Gain engine directed cases: python -m slk_model.gain.cases <name> <folder>."""

import argparse
import os
import sys

import numpy as np

from . import files
from .model import GainModel
from . import spec

RESET_CLOCKS = 16
ALL_CHANNELS = (1 << spec.CHANNELS) - 1
# Clock of a TRACK or CTRL write's pready relative to its setup
READY = spec.REGISTER_CLOCKS - 1
# Clocks from a batch end to its update entering the loop, from the design
L_TRACK = 5
# Flags the reset FLAG_REJECT_MASK lets through
PASSED_FLAGS = (spec.FLAG_SECOND_TRIGGER, spec.FLAG_RIDING, spec.FLAG_RATIO_INVALID, spec.FLAG_AFTER_LOSS,
                1 << 11, 1 << 15)


def log(text):
    print(f"cases: {text}", flush=True)


def address(channel, offset):
    return spec.channel_address(channel, offset)


class Case:
    """Commands and beats of one case, judged by the model when saved."""

    def __init__(self, name, seed):
        self.name = name
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.cmds = files.CommandWriter()
        self.beats = [[]]
        self.meta = {"name": name, "seed": seed, "kind": "directed", "checks": [], "marks": {}}
        self.models = None

    # Registers
    @property
    def clock(self):
        return self.cmds.clock

    def at(self, clock):
        self.cmds.at(clock)
        return self

    def wait(self, clocks):
        self.cmds.wait(clocks)
        return self

    def after_stream(self, margin):
        """Move past the last beat by a margin, or stay if the commands are later."""
        self.at(max(self.clock, self.free_beat() + margin))
        return self

    def write(self, address_, data, strobe=0xF, intent=None):
        access = self.cmds.write(address_, data, strobe)
        access.intent = intent
        return access

    def read(self, address_):
        access = self.cmds.read(address_)
        access.intent = None
        return access

    def write_ready_at(self, ready, address_, data, strobe=0xF, intent=None):
        """A write whose pready falls in clock ready."""
        self.at(ready - READY)
        return self.write(address_, data, strobe, intent)

    def globals(self, **values):
        for name, value in values.items():
            self.write(spec.GLOBAL_OFFSET[name.upper()], value, intent="ok")

    def channel(self, channel, peak=None, half_width=None, code_min=None, code_max=None, code=None):
        for offset, value in ((spec.CODE_MIN, code_min), (spec.CODE_MAX, code_max), (spec.PEAK, peak),
                              (spec.HALF_WIDTH, half_width), (spec.CODE, code)):
            if value is not None:
                self.write(address(channel, offset), value & 0xFFFFFFFF, intent="ok")

    def ctrl(self, enable, masks=0):
        return self.write(spec.CTRL, (spec.CTRL_ENABLE if enable else 0) | masks, intent="ok")

    def track(self, mask):
        return self.write(spec.TRACK, mask, intent="ok")

    def read_counters(self):
        for name in spec.COUNTERS:
            self.read(spec.COUNTER_OFFSET[name])
            self.read(spec.COUNTER_OFFSET[name] + 4)

    def read_channel(self, channel, words=spec.CHANNEL_WORDS):
        for name in words:
            self.read(address(channel, 4 * spec.CHANNEL_WORDS.index(name)))

    def read_globals(self):
        for offset in range(0, spec.TIMEOUT + 4, 4):
            self.read(offset)

    # Stream
    def free_beat(self):
        segment = self.beats[-1]
        return segment[-1][0] + 1 if segment else 0

    def beat(self, clock, last, data):
        segment = self.beats[-1]
        if segment and clock <= segment[-1][0]:
            raise ValueError(f"{self.name}: beat at clock {clock} overlaps the one before")
        segment.append((clock, last, data & ((1 << 128) - 1)))

    def fill(self):
        """Random contents for the fields the engine ignores."""
        return int(self.rng.integers(0, 1 << 62)) | int(self.rng.integers(0, 1 << 62)) << 62

    def record(self, channel, energy, clock, klass=None, flags=None):
        """One record whose second beat is in clock (its t_r)."""
        if klass is None:
            klass = int(self.rng.integers(0, 3))
        if flags is None:
            flags = int(self.rng.choice(PASSED_FLAGS)) if self.rng.random() < 0.3 else 0
        first, second = spec.make_record(channel, energy, klass, flags)
        ignored = self.fill()
        first |= ignored & ~(0xF << 56 | 0x3 << 85 | 0xFFFF << 88) & ((1 << 128) - 1)
        second |= self.fill() & ~(0xFFFFFFFF << 64) & ((1 << 128) - 1)
        self.beat(clock - 1, 0, first)
        self.beat(clock, 1, second)
        return clock

    def gap(self, busy=0.5, longest=12):
        """A random mix of back-to-back records and gaps."""
        return 0 if self.rng.random() < busy else int(self.rng.integers(1, longest + 1))

    def records(self, items, start=None, busy=0.5, longest=12):
        """Records (channel, energy) from a clock with random gaps; returns their t_r."""
        clock = self.free_beat() if start is None else start
        clocks = []
        for channel, energy in items:
            clock += self.gap(busy, longest)
            clocks.append(self.record(channel, energy, clock + 1))
            clock += 2
        return clocks

    def batch(self, channel, peak, half_width, left, right, start=None, busy=0.5, longest=12):
        """Left and right windowed records of one channel in random order; returns their t_r."""
        sides = [0] * left + [1] * right
        self.rng.shuffle(sides)
        items = [(channel, self.window_energy(peak, half_width, side)) for side in sides]
        return self.records(items, start, busy, longest)

    def window_energy(self, peak, half_width, side):
        if side == 0:
            return int(self.rng.integers(peak - half_width, peak))
        return int(self.rng.integers(peak, peak + half_width))

    def reset(self, clocks=RESET_CLOCKS):
        self.cmds.reset(clocks)
        self.beats.append([])

    def reset_in_access(self, offset, clocks):
        """A reset from clock offset of the access placed last, which the engine abandons."""
        access = self.cmds.reset_in_access(offset, clocks)
        self.beats.append([])
        return access

    def mark(self, name, value):
        self.meta["marks"][name] = value

    # Model of the planned case
    def transferred(self, segment):
        limit = self.cmds.resets[segment] if segment < len(self.cmds.resets) else None
        return [beat for beat in self.beats[segment] if limit is None or beat[0] < limit]

    def plan(self):
        self.models = []
        for segment, accesses in enumerate(self.cmds.planned):
            for access in accesses:
                access.expect_error = None
                access.expect = None
            end = self.cmds.resets[segment] if segment < len(self.cmds.resets) else self.cmds.clock
            model = GainModel()
            model.run(self.transferred(segment), accesses, end)
            self.models.append(model)
        return self.models[-1]

    def finish(self, margin=64):
        """Read every register once the stream and the loop are quiet."""
        self.at(max(self.clock, self.free_beat() + margin))
        self.read(spec.STATUS)
        self.read_globals()
        self.read_counters()
        for channel in range(spec.CHANNELS):
            self.read_channel(channel)
        self.read(spec.STATUS)
        self.cmds.end()

    def review(self):
        """Say where the model's verdict differs from the intent of a write."""
        disagreements = 0
        for segment, accesses in enumerate(self.cmds.planned):
            for access in accesses:
                if access.intent is None:
                    continue
                intended = access.intent == "refused"
                if bool(access.expect_error) != intended:
                    disagreements += 1
                    log(f"{self.name}: NOTE segment {segment} {access.describe()} meant "
                        f"{access.intent}, the model says {'refused' if access.expect_error else 'ok'}")
        return disagreements

    def save(self, folder):
        os.makedirs(folder, exist_ok=True)
        self.plan()
        disagreements = self.review()

        # Write no command file for a case the model judges otherwise, so make cannot take it as built
        if disagreements:
            log(f"{self.name}: ERROR {disagreements} writes judged otherwise than the case meant")
            return 1
        self.cmds.save(os.path.join(folder, "cmds.txt"))
        files.write_beats(os.path.join(folder, "beats.txt"), self.beats)
        self.meta["end"] = self.cmds.clock
        self.meta["segments"] = len(self.beats)
        files.write_case_json(os.path.join(folder, "case.json"), self.meta)
        records = sum(len(self.transferred(index)) for index in range(len(self.beats))) // 2
        accesses = sum(len(planned) for planned in self.cmds.planned)
        log(f"{self.name}: {accesses} accesses, {records} records, {len(self.beats)} segments, "
            f"END at clock {self.cmds.clock}")
        return 0


CASES = {}


def case(function):
    CASES[function.__name__] = function
    return function


def start(test, track=ALL_CHANNELS, masks=0, **values):
    """Settings while disabled, then enable and track."""
    test.globals(**values)
    test.ctrl(True, masks)
    test.track(track)


FAST = dict(batch_log2=4, loop_gain=255, loop_shift=0, settle=64)


def interleave(test, queues):
    """Merge lists of records at random, each list kept in its own order."""
    queues = [list(queue) for queue in queues if queue]
    items = []
    while queues:
        index = int(test.rng.integers(0, len(queues)))
        items.append(queues[index].pop(0))
        if not queues[index]:
            queues.pop(index)
    return items


def strobe_clocks(model, channel):
    return {clock for clock, mask, _codes in model.strobes if mask >> channel & 1}


# Registers
@case
def registers(seed=1):
    test = Case("registers", seed)
    test.meta["checks"] = ["reset values", "clamping", "byte strobes", "errors", "atomic counter reads"]

    # Reset values
    test.read_globals()
    test.read_counters()
    for channel in (0, 7, 15):
        test.read_channel(channel)
    for offset in range(spec.CHANNEL_MAPPED_END, spec.CHANNEL_STRIDE, 4):
        test.read(address(3, offset))

    # Settings with clamping, read back
    for name, offset, width, low, high, _reset in spec.GLOBALS:
        for value in (0xFFFFFFFF, 0, low, high, int(test.rng.integers(0, 1 << 32))):
            test.write(offset, value, intent="ok")
            test.read(offset)
    test.write(spec.BATCH_LOG2, 3, intent="ok")
    test.read(spec.BATCH_LOG2)
    test.write(spec.BATCH_LOG2, 0x10, intent="ok")
    test.read(spec.BATCH_LOG2)
    for channel in (0, 9, 15):
        for value in (0xFFFFFFFF, 0x80000000, 0x7FFFFFFF, 0):
            test.write(address(channel, spec.PEAK), value, intent="ok")
            test.read(address(channel, spec.PEAK))
            test.write(address(channel, spec.HALF_WIDTH), value, intent="ok")
            test.read(address(channel, spec.HALF_WIDTH))
        test.write(address(channel, spec.CODE_MAX), 0xFFFFFFFF, intent="ok")
        test.write(address(channel, spec.CODE_MIN), 0xABCD0123, intent="ok")
        test.read(address(channel, spec.CODE_MIN))
        test.write(address(channel, spec.CODE), 0xFFFF4567, intent="ok")
        test.read(address(channel, spec.CODE))
    test.write(spec.CTRL, 0xFFFFF0FE, intent="ok")
    test.read(spec.CTRL)
    test.write(spec.TRACK, 0xFFFF0000, intent="ok")
    test.read(spec.TRACK)

    # Byte strobes, partial and zero
    test.write(spec.SETTLE, 0x11223344, 0x5, intent="ok")
    test.read(spec.SETTLE)
    test.write(spec.SETTLE, 0xAABBCCDD, 0xA, intent="ok")
    test.read(spec.SETTLE)
    test.write(spec.MAX_STEP, 0x00FFFFFF, 0x4, intent="ok")
    test.read(spec.MAX_STEP)
    test.write(spec.FLAG_REJECT_MASK, 0x0000A500, 0x2, intent="ok")
    test.read(spec.FLAG_REJECT_MASK)
    test.write(spec.DEADBAND, 0xFFFFFFFF, 0x0, intent="ok")
    test.read(spec.DEADBAND)
    test.write(address(4, spec.PEAK), 0x80000000, 0x8, intent="ok")
    test.read(address(4, spec.PEAK))
    test.write(address(4, spec.CODE), 0x00001200, 0x2, intent="ok")
    test.read(address(4, spec.CODE))
    test.write(address(5, spec.CODE), 0x00000000, 0x0, intent="ok")
    test.read(address(5, spec.CODE))
    test.write(spec.CTRL, 0x00000001, 0x0, intent="ok")
    test.read(spec.CTRL)
    test.write(spec.TRACK, 0x0000FFFF, 0x1, intent="ok")
    test.read(spec.TRACK)
    test.write(spec.TRACK, 0, intent="ok")

    # Read-only words, with every byte and with none
    for word in (spec.ID, spec.VERSION, spec.COUNTER_OFFSET["RECORDS"], spec.COUNTER_OFFSET["FRAME_ERRORS"] + 4,
                 address(2, spec.LAST), address(2, spec.COUNT), address(2, spec.STATE), address(2, spec.BATCHES)):
        test.write(word, 0x5A5A5A5A, intent="refused")
        test.write(word, 0, 0x0, intent="refused")
        test.read(word)

    # Unmapped and misaligned addresses
    for word in (0x0040, 0x007C, 0x00D0, 0x03FC, address(6, 0x24), address(6, 0x3C), spec.CHANNEL_END,
                 0x0800, 0x8000, 0xFFFC):
        test.read(word)
        test.write(word, 0xFFFFFFFF, intent="refused")
    for word in (0x0001, 0x0002, 0x0003, 0x000A, 0x0081, 0x0412, 0x07E3):
        test.read(word)
        test.write(word, 0xFFFFFFFF, intent="refused")

    # Counters under traffic: low then high, high alone, low of one and high of another
    test.ctrl(True)
    clocks = test.records([(channel % 16, int(test.rng.integers(-1 << 31, 1 << 31))) for channel in range(120)],
                          start=test.clock + 4, busy=0.8, longest=3)
    test.at(clocks[10])
    for name in spec.COUNTERS[:4]:
        test.read(spec.COUNTER_OFFSET[name])
        test.read(spec.COUNTER_OFFSET[name] + 4)
    test.read(spec.COUNTER_OFFSET["SELECTED"] + 4)
    test.read(spec.COUNTER_OFFSET["RECORDS"])
    test.read(spec.COUNTER_OFFSET["WINDOWED"] + 4)
    test.at(clocks[-1] + 10)
    test.read(spec.COUNTER_OFFSET["RECORDS"])
    test.read(spec.COUNTER_OFFSET["RECORDS"] + 4)
    test.ctrl(False)
    test.read(spec.STATUS)
    test.finish()
    return test


@case
def first_clock(seed=1):
    test = Case("first_clock", seed)
    test.meta["checks"] = ["APB access and stream beat in clock 0 after the power-up and commanded resets",
                           "every strobe in clock 0"]
    test.record(0, 100, 1)
    test.read(spec.ID)
    test.channel(1, peak=100, half_width=50)
    start(test, track=0x0002, **FAST)
    test.records([(1, 90), (1, 120), (1, 60)], start=test.clock + 2)
    test.after_stream(20)
    test.read(address(1, spec.COUNT))
    test.read(spec.COUNTER_OFFSET["RECORDS"])

    # Commanded reset, then a write and a record in clock 0
    test.reset(RESET_CLOCKS)
    test.record(1, 100, 1)
    test.write(spec.CTRL, spec.CTRL_ENABLE, intent="ok")
    test.records([(2, 5), (3, 6)], start=2)
    test.read(spec.COUNTER_OFFSET["RECORDS"])
    test.read(spec.COUNTER_OFFSET["RECORDS"] + 4)

    # A one-clock reset, then a code write in clock 0
    test.reset(1)
    test.record(4, -1, 1, klass=0, flags=0)
    test.write(address(4, spec.CODE), 0x1234, intent="ok")
    test.read(address(4, spec.CODE))
    test.finish()
    return test


# Windows
def edge_energies(peak, half_width):
    return (peak - half_width - 1, peak - half_width, peak - 1, peak, peak + half_width - 1, peak + half_width)


@case
def window_edges(seed=1):
    test = Case("window_edges", seed)
    test.meta["checks"] = ["E at P - H - 1, P - H, P - 1, P, P + H - 1 and P + H on every channel"]
    settings = []
    for channel in range(spec.CHANNELS):
        peak = int(test.rng.integers(-200000, 200000))
        half_width = (1, 2, 3, 0, 1000)[channel % 5] if channel < 10 else int(test.rng.integers(1, 5000))
        settings.append((peak, half_width))
        test.channel(channel, peak=peak, half_width=half_width)
    start(test, batch_log2=4, loop_gain=16, loop_shift=2, settle=0)

    # Every edge of every channel, several rounds so that batches end
    items = []
    for _round in range(6):
        for channel, (peak, half_width) in enumerate(settings):
            for energy in edge_energies(peak, half_width):
                items.append((channel, energy))
    test.rng.shuffle(items)
    clocks = test.records(items, start=test.clock + 4)
    test.at(clocks[len(clocks) // 2])
    for channel in range(0, 16, 3):
        test.read_channel(channel, ("COUNT", "LAST", "STATE"))
    test.after_stream(30)
    test.read_counters()
    test.finish()
    return test


@case
def window_extremes(seed=1):
    test = Case("window_extremes", seed)
    test.meta["checks"] = ["windows at both ends of the signed TOTAL field", "bounds beyond 32 bits"]
    top = (1 << 31) - 1
    bottom = -(1 << 31)
    settings = [
        (top, 10), (top - 5, 100), (top, 0xFFFFFFFF), (bottom, 10), (bottom + 5, 100), (bottom, 0xFFFFFFFF),
        (0, 0xFFFFFFFF), (-1, 0x80000000), (0, 0x80000001), (top, 1), (bottom, 1), (bottom + 1, 2),
        (top - 1, 0x7FFFFFFF), (bottom + 0x7FFFFFFF, 0x80000000), (12345, 0), (-12345, 1),
    ]
    for channel, (peak, half_width) in enumerate(settings):
        test.channel(channel, peak=peak, half_width=half_width)
    start(test, batch_log2=4, loop_gain=1, loop_shift=4, settle=0)
    items = []
    for _round in range(4):
        for channel, (peak, half_width) in enumerate(settings):
            for energy in edge_energies(peak, half_width) + (top, bottom, 0, -1, top - 1, bottom + 1):
                if bottom <= energy <= top:
                    items.append((channel, energy))
    test.rng.shuffle(items)
    test.records(items, start=test.clock + 4)
    test.finish()
    return test


@case
def peak_outside(seed=1):
    test = Case("peak_outside", seed)
    test.meta["checks"] = ["a peak outside both windows counts out of window and moves no code",
                           "background that fills the batches leads to the run guard"]
    peak, half_width = 40000, 2000
    for channel in (2, 5):
        test.channel(channel, peak=peak, half_width=half_width)
    start(test, track=0x0024, batch_log2=4, loop_gain=64, loop_shift=0, settle=40, run_limit=4,
          masks=spec.IRQ_LOST)

    # The peak 20 % high, far outside both windows
    items = [(channel, int(test.rng.normal(1.2 * peak, 800))) for channel in (2, 5) * 200]
    test.records(items, start=test.clock + 4)
    test.after_stream(20)
    test.read_counters()
    test.read_channel(2)

    # Background falling with energy: more left than right in every batch
    clock = test.free_beat() + 10
    for _batch in range(6):
        clocks = test.batch(2, peak, half_width, 10, 6, start=clock)
        extra = [(5, int(test.rng.normal(1.2 * peak, 800))) for _ in range(8)]
        test.records(extra)
        clock = max(test.free_beat(), clocks[-1] + 50)
    test.after_stream(30)
    test.read(spec.STATUS)
    test.read_channel(2)
    test.read_counters()
    test.finish()
    return test


# Loop
@case
def limits_slew(seed=1):
    test = Case("limits_slew", seed)
    test.meta["checks"] = ["steps capped at MAX_STEP", "clamp at CODE_MIN and CODE_MAX", "AT_LIMIT and LIMIT",
                           "an unclamped update clears AT_LIMIT"]
    peak, half_width = 10000, 500

    # SETTLE first, because a code write settles with the value it finds
    test.globals(settle=40)
    test.channel(0, peak=peak, half_width=half_width, code_min=0x7FFA, code_max=0x8008)
    test.channel(1, peak=peak, half_width=half_width, code_min=0x7000, code_max=0x9000)
    test.channel(2, peak=peak, half_width=half_width, code_min=0, code_max=0xFFFF, code=0x0003)
    test.channel(3, peak=peak, half_width=half_width, code_min=0, code_max=0xFFFF, code=0xFFFC)
    start(test, track=0x000F, masks=spec.IRQ_LIMIT, batch_log2=4, loop_gain=255, loop_shift=0,
          max_step=0x300, settle=40)
    clock = test.clock + 4
    plans = [(0, 16), (0, 16), (0, 16), (16, 0), (16, 0), (16, 0), (16, 0), (16, 0), (10, 6), (3, 13)]
    for left, right in plans:
        for channel, (l, r) in ((0, (left, right)), (1, (left, right)), (2, (right, left)),
                                (3, (left, right))):
            test.batch(channel, peak, half_width, l, r, start=max(clock, test.free_beat()), busy=0.8, longest=3)
        clock = test.free_beat() + 60
        test.at(max(test.clock, clock - 40))
        test.read(spec.STATUS)
        test.read(address(0, spec.STATE))
        test.read(address(0, spec.CODE))
    test.write(spec.STATUS, spec.LIMIT, intent="ok")
    test.read(spec.STATUS)
    test.finish()
    return test


@case
def code_outside_limits(seed=1):
    test = Case("code_outside_limits", seed)
    test.meta["checks"] = ["a code outside newly written limits moves toward them by at most MAX_STEP",
                           "never away from them"]
    peak, half_width = 5000, 300
    test.globals(settle=40)
    test.channel(0, peak=peak, half_width=half_width, code=40000)
    test.channel(0, code_max=36000)
    test.channel(1, peak=peak, half_width=half_width, code=1000)
    test.channel(1, code_min=2000)
    test.read(address(0, spec.CODE))
    test.read(address(1, spec.CODE))
    start(test, track=0x0003, batch_log2=4, loop_gain=255, loop_shift=0, max_step=0x500, settle=40)

    # Away from the limits first, then toward them
    clock = test.clock + 4
    for code0, code1 in (((16, 0), (0, 16)), ((14, 2), (2, 14)), ((0, 16), (16, 0)), ((0, 16), (16, 0)),
                         ((2, 14), (14, 2)), ((16, 0), (0, 16))):
        test.batch(0, peak, half_width, code0[0], code0[1], start=clock, busy=0.7, longest=4)
        test.batch(1, peak, half_width, code1[0], code1[1], busy=0.7, longest=4)
        clock = test.free_beat() + 60
        test.at(max(test.clock, clock - 40))
        test.read(address(0, spec.CODE))
        test.read(address(0, spec.STATE))
        test.read(address(1, spec.CODE))
    test.finish()
    return test


@case
def polarity(seed=1):
    test = Case("polarity", seed)
    test.meta["checks"] = ["POLARITY 0 and 1 move the code in opposite senses for either sign of e"]
    peak, half_width = -3000, 700
    for channel in (6, 7):
        test.channel(channel, peak=peak, half_width=half_width)
    for polarity_value in (0, 1, 0):
        start(test, track=0x00C0, polarity=polarity_value, batch_log2=5, loop_gain=40, loop_shift=1, settle=50)
        clock = test.clock + 4
        for left, right in ((4, 28), (28, 4), (20, 12)):
            test.batch(6, peak, half_width, left, right, start=clock, busy=0.6, longest=6)
            test.batch(7, peak, half_width, right, left)
            clock = test.free_beat() + 70
        test.after_stream(30)
        test.read(address(6, spec.CODE))
        test.read(address(7, spec.CODE))
        test.ctrl(False)
        test.track(0)
    test.finish()
    return test


@case
def negative_rounding(seed=1):
    test = Case("negative_rounding", seed)
    test.meta["checks"] = ["steps round toward zero for both signs", "fraction-only updates strobe nothing"]
    peak, half_width = 800, 100
    for channel in range(4):
        test.channel(channel, peak=peak, half_width=half_width)

    # e from -15 to 15 with steps of a fraction of a code
    for gain, shift in ((5, 2), (3, 1), (255, 7), (7, 3)):
        start(test, track=0x000F, batch_log2=4, loop_gain=gain, loop_shift=shift, settle=40, run_limit=0)
        clock = test.clock + 4
        for batch in range(6):
            for channel in range(4):
                left = int(test.rng.integers(0, 17))
                if channel == 3:
                    left = (1, 15, 7, 9, 0, 16)[batch]
                test.batch(channel, peak, half_width, left, 16 - left, start=max(clock, test.free_beat()))
            clock = test.free_beat() + 50
        test.after_stream(30)
        for channel in range(4):
            test.read(address(channel, spec.CODE))
        test.read(spec.COUNTER_OFFSET["UPDATES"])
        test.ctrl(False)
        test.track(0)
    test.finish()
    return test


@case
def uncapped_steps(seed=1):
    test = Case("uncapped_steps", seed)
    test.meta["checks"] = ["steps set by the product of |e| and LOOP_GAIN, the shift and rounding toward zero alone",
                           "MAX_STEP above every step and equal to the largest", "both polarities, both signs of e",
                           "codes away from the limits"]
    peak, half_width = -18000, 1200
    settle = 40
    starts = (0x8000, 0x5A3C, 0xA1F7, 0x7001)

    # Imbalances of one batch, the signs alternating per channel so the codes stay near their start
    small = (2, 6, 14, 30, 50, 64, 4, 22, 62, 10)
    large = (1024, 1000, 514, 2, 998, 26)
    phases = [
        (6, ((1, 0), (3, 0), (255, 0), (37, 3), (200, 5), (129, 7), (77, 4), (255, 8)), small, 4, 3),
        (10, ((255, 0), (13, 9), (255, 12), (201, 15)), large, 2, 3),
        (15, ((255, 3),), (32766,), 1, 1),
    ]
    steps = []
    expected = []
    for number, (batch_log2, pairs, sizes, width, turns) in enumerate(phases):
        # One reset segment per batch size, so the counter rules hold in each
        if number:
            test.after_stream(10)
            test.reset(RESET_CLOCKS)
        size = 1 << batch_log2
        channels = range(width)
        accumulators = {channel: starts[channel] << spec.FRACTION_BITS for channel in channels}
        test.globals(settle=settle)
        for channel in channels:
            test.channel(channel, peak=peak, half_width=half_width, code=starts[channel])
        for polarity in (0, 1):
            for gain, shift in pairs:
                largest = max(sizes) * gain >> shift
                max_step = largest if (gain, shift) == (255, 0) else 0xFFFFFF
                test.after_stream(10)
                test.ctrl(False)
                start(test, track=sum(1 << channel for channel in channels), polarity=polarity,
                      batch_log2=batch_log2, loop_gain=gain, loop_shift=shift, max_step=max_step, settle=settle,
                      run_limit=0)
                clock = test.clock + 4
                for turn in range(turns):
                    queues = []
                    for channel in channels:
                        imbalance = sizes[int(test.rng.integers(0, len(sizes)))]
                        if (turn + channel + shift) % 2:
                            imbalance = -imbalance
                        left = (size - imbalance) // 2
                        sides = [0] * left + [1] * (size - left)
                        test.rng.shuffle(sides)
                        queues.append([(channel, test.window_energy(peak, half_width, side)) for side in sides])

                        # Move by the specification's step, with no cap and no clamp
                        magnitude = abs(imbalance) * gain // (1 << shift)
                        sign = 1 if imbalance > 0 else -1
                        accumulators[channel] += sign * magnitude if polarity else -sign * magnitude
                        steps.append((polarity, gain, shift, imbalance, magnitude, max_step))
                    test.records(interleave(test, queues), start=max(clock, test.free_beat()),
                                 busy=0.8 if batch_log2 < 15 else 1.0, longest=3)
                    clock = test.free_beat() + settle + 4
                    test.at(max(test.clock, clock - 2))
                    for channel in channels:
                        test.read(address(channel, spec.CODE))
                test.read(spec.COUNTER_OFFSET["UPDATES"])
        expected.append(accumulators)
    test.after_stream(20)
    test.read(spec.STATUS)

    # Check that every record counted, no step was capped or clamped, and the accumulators are those planned
    test.plan()
    low, high = 0x1000 << spec.FRACTION_BITS, 0xF000 << spec.FRACTION_BITS
    for accumulators, model in zip(expected, test.models):
        counts = model.counters()
        if counts["SETTLE_SKIPS"] or counts["OUT_OF_WINDOW"] or model.sticky & spec.LIMIT:
            raise ValueError("uncapped_steps: a record was skipped or out of window, or an update was clamped")
        for channel, accumulator in accumulators.items():
            if model.accumulator(channel) != accumulator or not low < accumulator < high:
                raise ValueError(f"uncapped_steps: channel {channel} ends at {model.accumulator(channel):#x}, "
                                 f"planned {accumulator:#x}")
    if [step for step in steps if step[4] > step[5]]:
        raise ValueError("uncapped_steps: a planned step exceeds MAX_STEP")
    test.mark("steps", steps)
    test.finish()
    return test


@case
def full_batch_imbalance(seed=1):
    test = Case("full_batch_imbalance", seed)
    test.meta["checks"] = ["a batch of 2^15 records all on one side, e = -32768 and e = +32768",
                           "the step |e| x 255 with no shift and no cap", "both moves raise the code, so a "
                           "magnitude off by one shows in the code as well as in the fraction"]
    channel, peak, half_width = 11, -70000, 3000
    settle = 64
    size = 1 << 15
    step = size * 255

    # Start from code 0, so that both batches raise the code without a clamp
    test.globals(settle=settle)
    test.channel(channel, peak=peak, half_width=half_width, code_min=0, code_max=0xFFFF, code=0)

    # Fill one batch on each side, e = -32768 with POLARITY 0 and e = +32768 with POLARITY 1
    plans = ((0, size, 0), (1, 0, size))
    reads = []
    for polarity, left, right in plans:
        test.ctrl(False)
        test.track(0)
        start(test, track=1 << channel, polarity=polarity, batch_log2=15, loop_gain=255, loop_shift=0,
              max_step=0xFFFFFF, settle=settle, deadband=0, run_limit=0)
        test.batch(channel, peak, half_width, left, right, start=test.clock + settle, busy=1.0)
        test.after_stream(spec.L_UPDATE + 8)
        reads.append((test.read(address(channel, spec.LAST)), test.read(address(channel, spec.CODE))))
        test.read(address(channel, spec.STATE))
        test.read(spec.COUNTER_OFFSET["UPDATES"])
    test.read(spec.STATUS)

    # Check the planned reads against the step rule
    model = test.plan()
    counts = model.counters()
    if counts["SETTLE_SKIPS"] or counts["OUT_OF_WINDOW"] or model.sticky & spec.LIMIT:
        raise ValueError("full_batch_imbalance: a record was skipped or out of window, or an update was clamped")
    accumulator = 0
    for (polarity, left, right), (last, code) in zip(plans, reads):
        accumulator += step
        want_code = accumulator >> spec.FRACTION_BITS | (accumulator & 0xFF) << 16
        if last.expect != left | right << 16 or code.expect != want_code:
            raise ValueError(f"full_batch_imbalance: LAST {last.expect:#x} and CODE {code.expect:#x}, planned "
                             f"{left | right << 16:#x} and {want_code:#x}")
        log(f"full_batch_imbalance: POLARITY {polarity}, L {left}, R {right}, e = {right - left:+d}, "
            f"step {step:#x}, CODE reads {want_code:#06x} after it")
    test.finish()
    return test


# Settle
@case
def settle_edges(seed=1):
    test = Case("settle_edges", seed)
    test.meta["checks"] = ["records SETTLE - 1 and SETTLE clocks after an acting batch end",
                           "the same after a CODE write", "SETTLE 0 and 1 skip nothing"]
    peak, half_width = 20000, 1000
    settle = 150
    test.channel(8, peak=peak, half_width=half_width)
    start(test, track=0x0100, batch_log2=4, loop_gain=128, loop_shift=0, settle=settle)
    marks = []

    # After acting batch ends
    # A record that counts belongs to the next batch, which is one record shorter
    clock = test.clock + 4
    carry = 0
    for offset in (settle - 1, settle, settle - 1, settle, settle + 1, settle - 2):
        clocks = test.batch(8, peak, half_width, 3, 13 - carry, start=clock, busy=0.7, longest=5)
        end = clocks[-1]
        test.record(8, peak + 1, end + offset)
        carry = 0 if 0 < offset < settle else 1
        marks.append((end, end + offset))
        test.at(max(test.clock, end + 20))
        test.read(address(8, spec.STATE))
        clock = end + settle + 20

    # After CODE writes, with tracking set again behind each
    for offset in (settle - 1, settle, settle - 1, settle):
        test.at(max(test.clock, test.free_beat() + 10))
        test.track(0)
        write = test.write(address(8, spec.CODE), 0x8000 + 4 * offset, intent="ok")
        test.track(0x0100)
        test.record(8, peak - 1, write.ready + offset)
        marks.append((write.ready, write.ready + offset))
        test.read(address(8, spec.STATE))
        test.at(write.ready + settle + 10)
        test.read(address(8, spec.COUNT))
        test.read(spec.COUNTER_OFFSET["SETTLE_SKIPS"])
    test.mark("settle_pairs", marks)

    # SETTLE 0 and 1 skip nothing
    for value in (0, 1, 2):
        test.after_stream(10)
        test.ctrl(False)
        start(test, track=0x0100, settle=value)
        clocks = test.batch(8, peak, half_width, 2, 14, start=test.clock + 4)
        test.records([(8, peak), (8, peak - 1)], start=clocks[-1] + 1, busy=1.0)
        test.after_stream(20)
        test.read(spec.COUNTER_OFFSET["SETTLE_SKIPS"])
    test.finish()
    return test


@case
def same_channel_spacing(seed=1):
    test = Case("same_channel_spacing", seed)
    test.meta["checks"] = ["records of one channel two and four clocks apart across an acting batch end"]
    peak, half_width = 3000, 200
    for channel in (9, 10):
        test.channel(channel, peak=peak, half_width=half_width)
    for settle in (3, 2, 64, 4, 5):
        start(test, track=0x0600, batch_log2=4, loop_gain=200, loop_shift=0, settle=settle)
        clock = test.clock + 4
        carry = 0
        for spacing in (2, 4, 2, 4):
            # A batch back to back, then the next records at the spacing; those that count open the next batch
            sides = [0] * 12 + [1] * (4 - carry)
            test.rng.shuffle(sides)
            items = [(9, test.window_energy(peak, half_width, side)) for side in sides]
            clocks = test.records(items, start=clock, busy=1.0)
            end = clocks[-1]
            test.record(9, peak, end + spacing)
            test.record(9, peak - 1, end + spacing + 2)
            test.record(10, peak, end + spacing + 4)
            carry = sum(1 for offset in (spacing, spacing + 2) if not 0 < offset < settle)
            clock = end + 100
        test.after_stream(20)
        test.read(spec.COUNTER_OFFSET["SETTLE_SKIPS"])
        test.read(address(9, spec.COUNT))
        test.ctrl(False)
        test.track(0)
    test.finish()
    return test


@case
def readout_stall(seed=1):
    test = Case("readout_stall", seed)
    test.meta["checks"] = ["a readout stall across a settle: queued records arrive after it and count"]
    peak, half_width = 60000, 3000
    for channel in range(4):
        test.channel(channel, peak=peak, half_width=half_width)
    start(test, track=0x000F, batch_log2=4, loop_gain=100, loop_shift=0)
    clock = test.clock + 4
    for stall in (5000, 4095, 4096, 8000):
        for channel in range(4):
            left = int(test.rng.integers(0, 5))
            test.batch(channel, peak, half_width, left, 16 - left, start=max(clock, test.free_beat()),
                       busy=0.6, longest=6)

        # The stall, then each channel's queue drains four clocks apart
        end = test.free_beat() - 1
        items = []
        for _index in range(8):
            for channel in range(4):
                items.append((channel, test.window_energy(peak, half_width, int(test.rng.integers(0, 2)))))
        test.records(items, start=end + stall, busy=1.0)
        test.at(max(test.clock, end + stall // 2))
        test.read(address(0, spec.STATE))
        test.after_stream(10)
        test.read(spec.COUNTER_OFFSET["SETTLE_SKIPS"])
        test.read(spec.COUNTER_OFFSET["WINDOWED"])
        clock = test.free_beat() + 5000
    test.finish()
    return test


@case
def readout_stall_spacing(seed=1):
    test = Case("readout_stall_spacing", seed)
    test.meta["checks"] = ["after a stall, queued records of one channel two and four clocks apart across an "
                           "acting batch end", "the same across the end of its settle, for the reset SETTLE after "
                           "a second stall and for short SETTLE values within one burst"]
    peak, half_width = 60000, 3000
    size = 16
    filled = 12
    queued = spec.RECORD_DEPTH
    for channel in (0, 1):
        test.channel(channel, peak=peak, half_width=half_width)
    ends = []
    skips = []

    def burst(channels, first, sides=None):
        """Each channel's queue of records back to back, channel by channel; returns (channel, t_r) pairs."""
        placed = []
        spacing = 2 * len(channels)
        for index in range(queued):
            for position, channel in enumerate(channels):
                side = 1 if sides is None else sides[index]
                when = first + spacing * index + 2 * position
                test.record(channel, test.window_energy(peak, half_width, side), when)
                placed.append((channel, when))
        return placed

    def scenario(channels, settle, stall, again):
        # Start tracking with empty batches, and fill each to four records short of its end once the settles are over
        test.after_stream(10)
        test.ctrl(False)
        start(test, track=sum(1 << channel for channel in channels), batch_log2=4, loop_gain=100, loop_shift=0,
              settle=settle, run_limit=0)
        sides = {channel: [0] * 3 + [1] * (filled - 3) for channel in channels}
        for channel in channels:
            test.rng.shuffle(sides[channel])
        items = interleave(test, [[(channel, test.window_energy(peak, half_width, side)) for side in sides[channel]]
                                  for channel in channels])
        quiet = max([test.clock + 4] + [end + spec.L_UPDATE + settled for owner, end, _when, settled in skips
                                         if owner in channels])
        test.records(items, start=quiet, busy=0.6, longest=6)

        # The stall, then the queues drain: the fourth record of each channel ends its batch
        placed = burst(channels, test.free_beat() + stall)
        batch_end = {}
        for channel in channels:
            mine = [when for owner, when in placed if owner == channel]
            batch_end[channel] = mine[size - filled - 1]
            ends.append((channel, batch_end[channel]))
            skips.extend((channel, batch_end[channel], when, settle) for when in mine[size - filled:])
        test.at(max(test.clock, test.free_beat() + 2))
        test.read(address(channels[0], spec.STATE))
        test.read(spec.COUNTER_OFFSET["SETTLE_SKIPS"])

        # A second stall ends three records ahead of the settle end
        if again:
            spacing = 2 * len(channels)
            placed = burst(channels, batch_end[channels[0]] + settle - 3 * spacing,
                           sides=[int(test.rng.integers(0, 2)) for _ in range(queued)])
            for channel in channels:
                skips.extend((channel, batch_end[channel], when, settle)
                             for owner, when in placed if owner == channel)
            test.at(max(test.clock, batch_end[channels[0]] + settle // 2))
            test.read(address(channels[0], spec.STATE))
        test.after_stream(10)
        test.read(spec.COUNTER_OFFSET["SETTLE_SKIPS"])
        test.read(spec.COUNTER_OFFSET["WINDOWED"])
        for channel in channels:
            test.read(address(channel, spec.COUNT))
            test.read(address(channel, spec.LAST))

    # The reset SETTLE over long stalls, then short ones inside one burst
    for channels, stall, again in (((0,), 5000, True), ((0, 1), 4095, True), ((1,), 4096, False)):
        scenario(channels, 4096, stall, again)
    for channels, settle in (((0,), 3), ((0,), 4), ((0,), 7), ((0,), 8), ((0, 1), 4), ((0, 1), 5), ((0, 1), 8),
                             ((0, 1), 9), ((0, 1), 13)):
        scenario(channels, settle, int(test.rng.integers(300, 1200)), False)
    test.read_counters()

    # Check the batch ends, and the skips against the settle rule
    model = test.plan()
    for channel, end in ends:
        if end + spec.L_UPDATE not in strobe_clocks(model, channel):
            raise ValueError(f"readout_stall_spacing: batch end of channel {channel} at {end} moved no code")
    expected = sum(1 for _channel, end, when, settle in skips if end < when < end + settle)
    if model.counters()["SETTLE_SKIPS"] != expected:
        raise ValueError(f"readout_stall_spacing: {model.counters()['SETTLE_SKIPS']} skips, the rule gives {expected}")
    test.mark("batch_ends", ends)
    test.mark("after_end", [(channel, when - end, settle) for channel, end, when, settle in skips])
    test.finish()
    return test


@case
def run_guard(seed=1):
    test = Case("run_guard", seed)
    test.meta["checks"] = ["a run just below RUN_LIMIT and at it", "a locked batch ends a run",
                           "release by clearing and setting TRACK", "RUN_LIMIT 0 and 1"]
    peak, half_width = 9000, 400
    for channel in (11, 12):
        test.channel(channel, peak=peak, half_width=half_width)
    start(test, track=0x1800, masks=spec.IRQ_LOST, batch_log2=4, loop_gain=20, loop_shift=0, settle=40,
          run_limit=3, deadband=2)

    def batches(plan, clock):
        for left, right in plan:
            test.batch(11, peak, half_width, left, right, start=max(clock, test.free_beat()), busy=0.7, longest=5)
            test.batch(12, peak, half_width, right, left)
            clock = test.free_beat() + 50
            test.at(max(test.clock, clock - 45))
            test.read(address(11, spec.STATE))
        return clock

    # Two of a sign, a change of sign, two again, a locked batch, two, then the third
    clock = batches([(2, 14), (3, 13), (13, 3), (12, 4), (8, 8), (1, 15), (2, 14), (4, 12), (0, 16)],
                    test.clock + 4)
    test.read(spec.STATUS)
    test.read_counters()
    test.write(spec.STATUS, spec.LOST, intent="ok")

    # Release by clearing and setting TRACK
    test.track(0x1000)
    test.track(0x1800)
    test.read(address(11, spec.STATE))
    clock = batches([(14, 2), (16, 0)], clock)

    # The guard off, then at one batch
    for limit in (0, 1):
        test.after_stream(10)
        test.ctrl(False)
        start(test, track=0x1800, masks=spec.IRQ_LOST, run_limit=limit)
        clock = batches([(0, 16), (1, 15), (2, 14), (3, 13)], test.clock + 4)
    test.finish()
    return test


@case
def run_guard_release(seed=1):
    test = Case("run_guard_release", seed)
    test.meta["checks"] = ["an acting batch right after a TRACK clear and set releases a held channel",
                           "another acting batch a few batches later", "the run restarts, so the guard fires again "
                           "only after RUN_LIMIT batches", "a half-filled held batch discarded at the release",
                           "release by ENABLE cleared and set", "a channel left held beside a released one"]
    peak, half_width = 12000, 600
    settle = 40
    both = 0x0240
    for channel in (6, 9):
        test.channel(channel, peak=peak, half_width=half_width)
    start(test, track=both, masks=spec.IRQ_LOST, batch_log2=4, loop_gain=64, loop_shift=0, settle=settle,
          run_limit=3, deadband=2)
    outcomes = []

    def play(plan, clock, busy=0.7):
        """One batch of each channel in plan {channel: (left, right, acts)}, interleaved; returns the next clock."""
        queues = []
        for channel, (left, right, _acts) in plan.items():
            sides = [0] * left + [1] * right
            test.rng.shuffle(sides)
            queues.append([(channel, test.window_energy(peak, half_width, side)) for side in sides])
        items = interleave(test, queues)
        clocks = test.records(items, start=max(clock, test.free_beat()), busy=busy, longest=4)
        for channel, (_left, _right, acts) in plan.items():
            end = max(when for when, (owner, _energy) in zip(clocks, items) if owner == channel)
            outcomes.append((channel, end, acts))
        return test.free_beat() + settle + 8

    def states():
        test.read(address(6, spec.STATE))
        test.read(address(9, spec.STATE))

    # Two acting batches of one sign, the third fires the guard, then held batches of both signs
    clock = test.clock + 4
    clock = play({6: (2, 14, True), 9: (14, 2, True)}, clock)
    clock = play({6: (3, 13, True), 9: (13, 3, True)}, clock)
    clock = play({6: (1, 15, False), 9: (12, 4, False)}, clock)
    clock = play({6: (11, 5, False), 9: (4, 12, False)}, clock)
    test.at(max(test.clock, clock))
    states()
    test.read(spec.STATUS)

    # Half a held batch of channel 6, then its release by TRACK; a record in the clock of the set is not taken
    test.records([(6, test.window_energy(peak, half_width, side)) for side in (0, 1, 1, 0, 1, 1, 1)],
                 start=max(clock, test.free_beat()))
    test.at(max(test.clock, test.free_beat() + 4))
    test.track(0x0200)
    release = test.track(both).ready
    test.record(6, peak, release)
    states()
    clock = play({6: (3, 13, True), 9: (3, 13, False)}, release + 1, busy=1.0)
    test.at(max(test.clock, clock - settle))
    states()

    # A locked batch, then acting batches of the other sign until the guard fires again
    clock = play({6: (8, 8, False), 9: (9, 7, False)}, clock)
    clock = play({6: (12, 4, True)}, clock)
    test.at(max(test.clock, clock - settle))
    states()
    clock = play({6: (13, 3, True)}, clock)
    clock = play({6: (15, 1, False)}, clock)
    test.at(max(test.clock, clock))
    states()
    test.write(spec.STATUS, spec.LOST, intent="ok")

    # Release of both by ENABLE, the first record of channel 6 in the clock tracking starts
    test.ctrl(False)
    release = test.ctrl(True, spec.IRQ_LOST).ready
    states()
    clock = play({6: (14, 2, True), 9: (2, 14, True)}, release, busy=1.0)
    clock = play({6: (13, 3, True), 9: (10, 6, True)}, clock)
    clock = play({6: (12, 4, False), 9: (9, 7, False)}, clock)
    test.at(max(test.clock, clock))
    states()

    # Release with records of channel 6 between the clear and the set, which are not taken
    test.track(0x0200)
    pause = test.clock + 8
    test.records([(6, test.window_energy(peak, half_width, 1)) for _ in range(6)], start=pause, busy=1.0)
    test.at(test.free_beat() + 2)
    release = test.track(both).ready
    clock = play({6: (4, 12, True)}, release + 1)
    clock = play({6: (5, 11, True), 9: (8, 8, False)}, clock)
    test.at(max(test.clock, clock))
    states()
    test.read_counters()

    # Check that exactly the batches meant to act moved their codes
    model = test.plan()
    for channel, end, acts in outcomes:
        if (end + spec.L_UPDATE in strobe_clocks(model, channel)) != acts:
            raise ValueError(f"run_guard_release: batch end of channel {channel} at {end} "
                             f"{'moved no code' if acts else 'moved the code'}")
    test.mark("batch_ends", outcomes)
    test.finish()
    return test


# Requests that meet
@case
def writes_while_running(seed=1):
    test = Case("writes_while_running", seed)
    test.meta["checks"] = ["CTRL, TRACK and STATUS written while running", "POLARITY refused while enabled",
                           "ENABLE changes in the clock of a record"]
    peak, half_width = 15000, 900
    for channel in range(16):
        test.channel(channel, peak=peak, half_width=half_width)
    start(test, track=ALL_CHANNELS, batch_log2=4, loop_gain=90, loop_shift=0, settle=30,
          masks=spec.IRQ_LIMIT | spec.IRQ_FRAME_ERROR)
    items = []
    for _index in range(1200):
        channel = int(test.rng.integers(0, 16))
        items.append((channel, test.window_energy(peak, half_width, int(test.rng.random() < 0.3))))
    clocks = test.records(items, start=test.clock + 4, busy=0.7, longest=4)

    # Writes spread over the stream
    test.at(clocks[50])
    test.write(spec.POLARITY, 1, intent="refused")
    test.read(spec.POLARITY)
    test.write(spec.CTRL, spec.CTRL_ENABLE | spec.IRQ_LOST | spec.IRQ_TIMEOUT, intent="ok")
    test.write(spec.TRACK, 0x00FF, intent="ok")
    test.write(spec.STATUS, spec.STICKY, intent="ok")
    test.write(spec.SETTLE, 10, intent="refused")
    test.at(clocks[300])
    test.write(spec.TRACK, 0xF0F0, intent="ok")
    test.read(spec.TRACK)
    test.write(spec.CTRL, spec.CTRL_ENABLE | spec.IRQ_LIMIT, 0x2, intent="ok")
    test.read(spec.CTRL)

    # ENABLE cleared with pready in a record's clock, set again in another's
    test.write_ready_at(clocks[500], spec.CTRL, 0, intent="ok")
    test.read(spec.STATUS)
    test.write_ready_at(clocks[520], spec.CTRL, spec.CTRL_ENABLE, intent="ok")
    test.at(clocks[700])
    for _index in range(20):
        test.write(spec.TRACK, int(test.rng.integers(0, 1 << 16)), intent="ok")
        test.wait(int(test.rng.integers(0, 30)))
    test.write(spec.STATUS, 0xFFFFFFFF, intent="ok")
    test.at(clocks[-1] + 20)
    test.ctrl(False)
    test.write(spec.POLARITY, 1, intent="ok")
    test.read(spec.POLARITY)
    test.finish()
    return test


@case
def track_at_batch_end(seed=1):
    test = Case("track_at_batch_end", seed)
    test.meta["checks"] = ["TRACK cleared in the clock of the channel's batch end",
                           "TRACK cleared at the last clock that cancels an update and one later"]
    peak, half_width = 7000, 500
    test.channel(13, peak=peak, half_width=half_width)
    test.channel(14, peak=peak, half_width=half_width)
    start(test, track=0x6000, batch_log2=4, loop_gain=200, loop_shift=0, settle=40)
    clock = test.clock + 8
    for offset in (0, spec.L_UPDATE - 2, spec.L_UPDATE - 1, 1, spec.L_UPDATE):
        clocks = test.batch(13, peak, half_width, 2, 14, start=clock, busy=0.8, longest=3)
        end = clocks[-1]
        test.write_ready_at(end + offset, spec.TRACK, 0x4000, intent="ok")
        test.read(address(13, spec.STATE))
        test.read(address(13, spec.LAST))
        test.at(end + 40)
        test.read(address(13, spec.CODE))
        test.read(address(13, spec.STATE))
        test.track(0x6000)
        clock = test.clock + 60

    # TRACK set and cleared in the clock of one of the channel's records
    test.after_stream(10)
    test.track(0x4000)
    record = max(test.clock, test.free_beat()) + 20
    test.record(13, peak, record)
    test.write_ready_at(record, spec.TRACK, 0x6000, intent="ok")
    later = test.records([(13, peak - 1)], start=record + 1, busy=1.0)[0]
    test.write_ready_at(later + 6, spec.TRACK, 0x4000, intent="ok")
    test.record(13, peak, later + 6)
    test.after_stream(20)
    test.read(address(13, spec.COUNT))
    test.finish()
    return test


@case
def code_after_track_clear(seed=1):
    test = Case("code_after_track_clear", seed)
    test.meta["checks"] = ["a host CODE write right after TRACK is cleared with an update in the loop"]
    peak, half_width = 2500, 250
    test.channel(15, peak=peak, half_width=half_width)
    test.channel(0, peak=peak, half_width=half_width)
    start(test, track=0x8001, batch_log2=4, loop_gain=200, loop_shift=0, settle=40)
    clock = test.clock + 8
    for offset, code, meet in ((0, 0x7000, 0), (1, 0x9000, -1), (3, 0x8000, 1), (spec.L_UPDATE - 2, 0x8100, 0),
                               (spec.L_UPDATE, 0x8200, -1)):
        clocks = test.batch(15, peak, half_width, 1, 15, start=clock, busy=0.8, longest=3)
        end = clocks[-1]
        other = test.batch(0, peak, half_width, 15, 1, start=end + 1, busy=1.0)[-1]
        test.write_ready_at(end + offset, spec.TRACK, 0x0001, intent="ok")
        test.write(address(15, spec.CODE), code, intent="ok")
        test.read(address(15, spec.CODE))

        # Another code write whose strobe meets channel 0's update, or comes a clock before or after it
        test.write_ready_at(other + spec.L_UPDATE - 1 + meet, address(15, spec.CODE), code + 1, intent="ok")
        test.read(address(15, spec.CODE))
        test.read(address(0, spec.CODE))
        test.read(address(15, spec.STATE))
        test.track(0x8001)
        clock = max(test.clock, test.free_beat()) + 80
    test.finish()
    return test


@case
def consecutive_batch_ends(seed=1):
    test = Case("consecutive_batch_ends", seed)
    test.meta["checks"] = ["two batch ends in consecutive records", "sixteen batch ends in consecutive records"]
    peak, half_width = 30000, 2000
    for channel in range(16):
        test.channel(channel, peak=peak, half_width=half_width)
    start(test, track=ALL_CHANNELS, batch_log2=4, loop_gain=150, loop_shift=0, settle=20)

    def round_robin(channels, clock):
        # Fifteen records of each channel, then the batch ends back to back
        items = []
        lasts = []
        for channel in channels:
            left = int(test.rng.integers(0, 17))
            sides = [0] * left + [1] * (16 - left)
            test.rng.shuffle(sides)
            items.extend((channel, test.window_energy(peak, half_width, side)) for side in sides[:-1])
            lasts.append((channel, test.window_energy(peak, half_width, sides[-1])))
        test.rng.shuffle(items)
        test.records(items, start=clock, busy=0.5, longest=3)
        return test.records(lasts, busy=1.0)

    clock = test.clock + 4
    for pair in ((0, 1), (5, 9), (15, 14)):
        round_robin(pair, clock)
        clock = test.free_beat() + 60
    for _round in range(3):
        order = [int(channel) for channel in test.rng.permutation(16)]
        round_robin(order, clock)
        clock = test.free_beat() + 60
        test.at(clock - 40)
        test.read(spec.COUNTER_OFFSET["UPDATES"])
        test.read(spec.COUNTER_OFFSET["BATCHES"])
    test.finish()
    return test


@case
def tracking_edges(seed=1):
    test = Case("tracking_edges", seed)
    test.meta["checks"] = ["a record in the clock its channel starts and stops tracking",
                           "in the clock of the TRACK write", "starting clears the batch, run and flags"]
    peak, half_width = 4000, 300
    for channel in (3, 4):
        test.channel(channel, peak=peak, half_width=half_width)
    start(test, track=0x0000, batch_log2=4, loop_gain=100, loop_shift=0, settle=30, run_limit=2)
    clock = test.clock + 20
    for offset in (0, 1, 2, 0, 1):
        # Start: the write's pready in clock p, tracking from p + 1
        ready = clock
        test.write_ready_at(ready, spec.TRACK, 0x0018, intent="ok")
        test.record(3, peak, ready + offset)
        test.record(4, peak - 1, ready + offset + 2)
        test.batch(3, peak, half_width, 1, 15, start=ready + 8, busy=0.8, longest=3)

        # Stop in the clock of a record
        # Let the update through except once
        stop = test.free_beat() + (6 if offset == 2 else 20)
        test.write_ready_at(stop, spec.TRACK, 0x0000, intent="ok")
        test.record(3, peak, stop + offset)
        test.record(4, peak, stop + offset + 2)
        test.at(stop + 30)
        test.read(address(3, spec.STATE))
        test.read(address(3, spec.COUNT))
        test.read(address(4, spec.COUNT))
        clock = test.clock + 40
    test.finish()
    return test


@case
def timeout_at_batch_end(seed=1):
    test = Case("timeout_at_batch_end", seed)
    test.meta["checks"] = ["a timeout tick in the clock of a batch end", "channels timing out together",
                           "a record in a timeout clock counts and is discarded", "TICKS read back"]
    peak, half_width = 11000, 600
    for channel in range(4):
        test.channel(channel, peak=peak, half_width=half_width)
    start(test, track=0x000F, masks=spec.IRQ_TIMEOUT, batch_log2=4, loop_gain=100, loop_shift=0, settle=40,
          timeout=1)
    tick = spec.TICK_PERIOD - 1

    # Channel 0 ends a batch in the tick clock, channel 2 has a record there
    sides = [0] * 5 + [1] * 11
    test.rng.shuffle(sides)
    items = [(0, test.window_energy(peak, half_width, side)) for side in sides[:-1]]
    test.records(items, start=tick - 400, busy=0.5, longest=6)
    test.record(2, peak, tick - 2)
    test.record(0, test.window_energy(peak, half_width, sides[-1]), tick)
    test.at(tick - 200)
    test.read(address(0, spec.STATE))
    test.at(tick + 10)
    test.read(spec.STATUS)
    for channel in range(4):
        test.read(address(channel, spec.STATE))
        test.read(address(channel, spec.COUNT))

    # Next tick: channel 0 times out with a record in that clock
    second = 2 * spec.TICK_PERIOD - 1
    test.batch(0, peak, half_width, 3, 3, start=second - 100, busy=0.7, longest=4)
    test.record(0, peak + 1, second)
    test.at(second + 10)
    test.read_counters()
    for channel in range(4):
        test.read(address(channel, spec.STATE))
        test.read(address(channel, spec.COUNT))
    test.write(spec.STATUS, spec.TIMEOUT_BIT, intent="ok")

    # Two ticks of timeout, with TRACK cleared and set between
    test.ctrl(False)
    start(test, track=0x000F, masks=spec.IRQ_TIMEOUT, timeout=2)
    third = 3 * spec.TICK_PERIOD - 1
    test.batch(1, peak, half_width, 8, 8, start=third - 300)
    test.at(third + 100)
    test.read(address(1, spec.STATE))
    test.track(0x000D)
    test.track(0x000F)
    fourth = 4 * spec.TICK_PERIOD - 1
    test.at(fourth + 10)
    test.read(address(1, spec.STATE))
    test.read(address(2, spec.STATE))
    test.finish()
    return test


@case
def framing(seed=1):
    test = Case("framing", seed)
    test.meta["checks"] = ["tlast on a first beat", "a second beat without tlast and resync",
                           "errors counted only while enabled", "FRAME_ERROR and irq"]
    peak, half_width = 500, 100
    test.channel(5, peak=peak, half_width=half_width)

    def damaged(clock):
        # A lone tlast beat, a record, a broken record, beats in resync, a record
        test.beat(clock, 1, test.fill())
        test.record(5, peak, clock + 2)
        test.beat(clock + 3, 0, test.fill())
        test.beat(clock + 4, 0, test.fill())
        test.beat(clock + 5, 0, test.fill())
        test.beat(clock + 7, 1, test.fill())
        test.record(5, peak - 1, clock + 9)
        test.beat(clock + 10, 1, test.fill())
        test.beat(clock + 11, 1, test.fill())
        test.record(5, peak + 1, clock + 13)
        return clock + 14

    clock = damaged(10)
    test.at(clock + 10)
    test.read(spec.COUNTER_OFFSET["FRAME_ERRORS"])
    test.read(spec.STATUS)
    start(test, track=0x0020, masks=spec.IRQ_FRAME_ERROR, batch_log2=4, settle=0)
    clock = damaged(test.clock + 4)
    test.at(clock + 10)
    test.read(spec.COUNTER_OFFSET["FRAME_ERRORS"])
    test.read(spec.COUNTER_OFFSET["RECORDS"])
    test.read(spec.STATUS)
    test.write(spec.STATUS, spec.FRAME_ERROR, intent="ok")
    test.read(spec.STATUS)

    # Clear the sticky bit in the clock of a new framing error
    error = test.clock + 20
    test.beat(error, 1, test.fill())
    test.write_ready_at(error, spec.STATUS, spec.FRAME_ERROR, intent="ok")
    test.read(spec.STATUS)
    clock = damaged(test.clock + 4)
    test.at(clock + 10)
    test.read(spec.COUNTER_OFFSET["FRAME_ERRORS"])
    test.finish()
    return test


@case
def refused_writes(seed=1):
    test = Case("refused_writes", seed)
    test.meta["checks"] = ["every refused write changes nothing", "pstrb 0 refused where a full write is"]
    test.channel(1, peak=100, half_width=10, code_min=0x1000, code_max=0x2000, code=0x1800)
    test.write(address(1, spec.CODE), 0x0FFF, intent="refused")
    test.write(address(1, spec.CODE), 0x2001, intent="refused")
    test.write(address(1, spec.CODE), 0x2000, intent="ok")
    test.write(address(1, spec.CODE), 0x0000, 0x0, intent="refused")
    test.write(address(1, spec.CODE), 0x1800, 0x0, intent="ok")
    test.write(address(1, spec.CODE), 0x00FF1F00, 0x6, intent="ok")
    test.write(address(1, spec.CODE), 0x00FF, 0x2, intent="refused")
    test.write(address(1, spec.CODE), 0x00002100, 0x2, intent="refused")
    test.write(address(1, spec.CODE_MIN), 0x2001, intent="refused")
    test.write(address(1, spec.CODE_MAX), 0x0FFF, intent="refused")
    test.write(address(1, spec.CODE_MIN), 0x2000, intent="ok")
    test.write(address(1, spec.CODE_MAX), 0x1FFF, intent="refused")
    test.write(address(1, spec.CODE_MAX), 0x1FFF, 0x0, intent="refused")
    test.write(address(1, spec.CODE_MIN), 0x0000, intent="ok")
    test.write(address(1, spec.CODE_MAX), 0x0100, intent="ok")
    test.read_channel(1)

    # Every global setting and every channel setting while running
    test.ctrl(True)
    test.track(0x0002)
    for _name, offset, _width, _low, high, _reset in spec.GLOBALS:
        test.write(offset, high, intent="refused")
        test.write(offset, 0, 0x0, intent="refused")
    for offset in (spec.PEAK, spec.HALF_WIDTH, spec.CODE_MIN, spec.CODE_MAX, spec.CODE):
        test.write(address(1, offset), 0x80, intent="refused")
        test.write(address(1, offset), 0x80, 0x0, intent="refused")
        test.write(address(2, offset), 0x80, intent="ok")
    test.read_globals()
    test.read_channel(1)
    test.read_channel(2)
    test.ctrl(False)
    for offset in (spec.PEAK, spec.HALF_WIDTH, spec.CODE):
        test.write(address(1, offset), 0x40, 0x0, intent="refused")
    test.track(0)
    test.write(spec.LOOP_GAIN, 0x40, 0x0, intent="ok")
    test.read_channel(1)
    test.finish()
    return test


@case
def refused_writes_in_update(seed=1):
    test = Case("refused_writes_in_update", seed)
    peak, half_width = 25000, 1500
    settle = 24
    targets = (3, 8, 12)
    background = [channel for channel in range(spec.CHANNELS) if channel not in targets]
    code_min, code_max = 0x4000, 0xC000
    for channel in range(spec.CHANNELS):
        test.channel(channel, peak=peak, half_width=half_width, code_min=code_min, code_max=code_max)
    start(test, track=ALL_CHANNELS, masks=spec.IRQ_LIMIT, batch_log2=4, loop_gain=100, loop_shift=0,
          settle=settle, run_limit=0)

    # Writes that only the running engine or the TRACK bit refuses
    def refused(kind, channel):
        if kind == "LOOP_GAIN":
            return spec.LOOP_GAIN, 0xFF
        if kind == "POLARITY":
            return spec.POLARITY, 1
        if kind == "CODE":
            return address(channel, spec.CODE), 0x6000
        if kind == "CODE_MIN":
            return address(channel, spec.CODE_MIN), 0x9000
        return address(channel, spec.CODE_MAX), 0x7000

    kinds = ("LOOP_GAIN", "POLARITY", "CODE", "CODE_MIN", "CODE_MAX")
    first = L_TRACK - 1
    groups = [list(range(lowest, spec.L_UPDATE + 1, spec.REGISTER_CLOCKS))
              for lowest in range(first, first + spec.REGISTER_CLOCKS)]

    # Every kind at every offset: each group of offsets once per turn of the kinds
    rounds = []
    for group in groups:
        for turn in range(len(kinds)):
            rounds.append([(offset, kinds[(turn + position) % len(kinds)]) for position, offset in enumerate(group)])

    placed = []
    ends = []
    clock = test.clock + 8
    for number, plan in enumerate(rounds):
        target = targets[number % len(targets)]
        left = int(test.rng.integers(1, 6))
        if number // len(targets) % 2:
            left = 16 - left
        sides = [0] * left + [1] * (16 - left)
        test.rng.shuffle(sides)
        mine = [(target, test.window_energy(peak, half_width, side)) for side in sides]
        others = [(int(test.rng.choice(background)),
                   test.window_energy(peak, half_width, int(test.rng.random() < 0.4))) for _ in range(24)]
        items = interleave(test, [mine[:-1], others]) + [mine[-1]]
        after = [(int(test.rng.choice(background)),
                  test.window_energy(peak, half_width, int(test.rng.random() < 0.4))) for _ in range(10)]
        clocks = test.records(items + after, start=max(clock, test.free_beat()), busy=0.7, longest=3)
        end = clocks[len(items) - 1]
        ends.append((target, end))

        # Refused writes with pready at the chosen offsets from the batch end
        for offset, kind in plan:
            where, value = refused(kind, target)
            test.write_ready_at(end + offset, where, value, intent="refused")
            placed.append((kind, offset, target, end))
        for where in (spec.LOOP_GAIN, spec.POLARITY, address(target, spec.CODE), address(target, spec.CODE_MIN),
                      address(target, spec.CODE_MAX)):
            test.read(where)
        clock = end + settle + 8
    test.after_stream(20)
    test.read(spec.STATUS)
    test.read_counters()

    # Check that every marked batch end sent an update that changed the code
    model = test.plan()
    for target, end in ends:
        if end + spec.L_UPDATE not in strobe_clocks(model, target):
            raise ValueError(f"refused_writes_in_update: batch end of channel {target} at {end} moved no code")
    reached = sorted({offset for _kind, offset, _target, _end in placed})
    for kind in kinds:
        offsets = sorted(offset for name, offset, _target, _end in placed if name == kind)
        if offsets != list(range(first, spec.L_UPDATE + 1)):
            raise ValueError(f"refused_writes_in_update: {kind} reached offsets {offsets}")
    test.meta["checks"] = [
        f"refused LOOP_GAIN, POLARITY, CODE, CODE_MIN and CODE_MAX writes with pready at t_b + {reached[0]} "
        f"to t_b + {reached[-1]} of an acting batch end, every kind at every offset",
        "each refused write changes nothing, and the update of that batch end changes the code"]
    test.mark("refused_writes", placed)
    test.finish()
    return test


@case
def reset_mid_traffic(seed=1):
    test = Case("reset_mid_traffic", seed)
    test.meta["checks"] = ["reset with records, batches and updates under way", "operation after it"]
    peak, half_width = 45000, 2500

    def run(length):
        for channel in range(16):
            test.channel(channel, peak=peak, half_width=half_width)
        start(test, track=ALL_CHANNELS, batch_log2=4, loop_gain=120, loop_shift=0, settle=30,
              masks=spec.IRQ_LIMIT)
        items = [(int(test.rng.integers(0, 16)), test.window_energy(peak, half_width, int(test.rng.random() < 0.35)))
                 for _ in range(length)]
        return test.records(items, start=test.clock + 4, busy=0.7, longest=5)

    clocks = run(900)
    test.at(clocks[400])
    test.read_counters()
    test.at(clocks[600])
    test.reset(RESET_CLOCKS)
    test.read(spec.CTRL)
    test.read(address(0, spec.CODE))
    clocks = run(900)
    test.at(clocks[500] + 1)
    test.reset(3)
    clocks = run(400)
    test.finish()
    return test


@case
def reset_mid_access(seed=1):
    test = Case("reset_mid_access", seed)
    test.meta["checks"] = ["a reset in the setup clock and in each access clock of a write and of a read, the "
                           "transfer abandoned with no response", "registers at their reset values after it, with "
                           "nothing of the abandoned write applied", "an access in clock 0 and normal operation "
                           "after every reset", "resets of 16, 1, 3 and 2 clocks, each 2 to 5 clocks after an "
                           "acting batch end, with its update in the loop"]
    peak, half_width = 21000, 900
    channel = 5

    # Writes the engine takes while running, writes it refuses then, and reads
    taken = ((spec.CTRL, spec.CTRL_ENABLE | spec.IRQ_LIMIT | spec.IRQ_LOST), (spec.TRACK, ALL_CHANNELS))
    refused = ((spec.LOOP_GAIN, 0x03), (address(channel, spec.CODE), 0x1234))
    reads = (spec.COUNTER_OFFSET["RECORDS"], address(channel, spec.CODE), address(channel, spec.STATE), spec.ID)
    aborted = []
    ends = []

    def operate():
        # Settings, a batch that acts, and the update in flight; SETTLE first, because the code write settles
        test.globals(settle=30)
        test.channel(channel, peak=peak, half_width=half_width, code=0x7000)
        start(test, track=1 << channel, masks=spec.IRQ_LIMIT, batch_log2=4, loop_gain=100, loop_shift=0,
              settle=30)
        clocks = test.batch(channel, peak, half_width, 3, 13, start=test.clock + 4, busy=0.7, longest=4)
        test.records([(channel, peak + 1), (channel, peak - 1)], start=clocks[-1] + 2, busy=1.0)
        return clocks[-1]

    def check_after(where):
        # Clock 0: the register the abandoned access named, then the rest of the state
        test.read(where)
        test.read(spec.CTRL)
        test.read(spec.TRACK)
        test.read(spec.LOOP_GAIN)
        test.read_channel(channel, ("CODE", "STATE", "COUNT"))
        test.read(spec.COUNTER_OFFSET["RECORDS"] + 4)

    # Writes and reads cut off in each of their four clocks
    plans = [(True, offset, taken[offset % 2]) for offset in range(spec.REGISTER_CLOCKS)]
    plans += [(True, offset, refused[offset % 2]) for offset in range(spec.REGISTER_CLOCKS)]
    plans += [(False, offset, (reads[offset], 0)) for offset in range(spec.REGISTER_CLOCKS)]
    lengths = (RESET_CLOCKS, 1, 3, 2)
    for number, (write, offset, (where, value)) in enumerate(plans):
        length = lengths[number % len(lengths)]
        end = operate()
        test.at(max(test.clock, end + 2))
        access = test.write(where, value) if write else test.read(where)
        test.reset_in_access(offset, length)
        aborted.append(("W" if write else "R", where, offset, length, access.setup, access.setup + offset - end))
        ends.append(end)
        check_after(where)
    ends.append(operate())
    test.at(ends[-1] + 40)
    test.read_channel(channel, ("CODE", "STATE", "LAST"))

    # Check that each segment's batch acted: its update is in flight when the reset falls, except the last
    test.plan()
    for model, end in zip(test.models[:-1], ends[:-1]):
        if model.channel_state(channel)["batches"] != 1 or model.channel_state(channel)["settle_start"] != end:
            raise ValueError(f"reset_mid_access: the batch of the segment ending near {end} did not act")
    if ends[-1] + spec.L_UPDATE not in strobe_clocks(test.models[-1], channel):
        raise ValueError("reset_mid_access: the last batch moved no code")
    test.mark("aborted", aborted)
    test.finish()
    return test


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the files of one gain engine case.")
    parser.add_argument("name", help="case name, or list")
    parser.add_argument("folder", nargs="?")
    parser.add_argument("--seed", type=int)
    args = parser.parse_args(argv)
    if args.name == "list":
        print("\n".join(sorted(CASES)))
        return 0
    if args.name not in CASES or not args.folder:
        print(f"cases: unknown case '{args.name}' or no folder", file=sys.stderr)
        return 2
    builder = CASES[args.name]
    test = builder() if args.seed is None else builder(args.seed)
    return test.save(args.folder)


if __name__ == "__main__":
    sys.exit(main())
