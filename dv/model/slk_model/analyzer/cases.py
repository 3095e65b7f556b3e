"""Analyzer test cases: python -m slk_model.analyzer.cases <name> <folder>."""

import argparse
import os
import sys

import numpy as np

from . import files
from . import generator as gen
from . import spec
from .model import SegmentModel

UNITS = spec.UNITS_PER_SAMPLE
ALL_CHANNELS = 0xFFFF
RESET_CLOCKS = 16


def log(text):
    print(f"cases: {text}", flush=True)


class Case:
    """Commands, beats and metadata of one case, judged by the model as it is built."""

    def __init__(self, name, seed, exact=True, kind="directed", bin_width=spec.BIN_WIDTH):
        self.name = name
        self.seed = seed
        self.bin_width = bin_width
        self.rng = np.random.default_rng(seed)
        self.cmds = files.CommandWriter()
        self.beats = [[]]
        self.meta = {"name": name, "seed": seed, "kind": kind, "exact": exact, "bin_width": bin_width,
                     "checks": [], "notes": []}
        self.models = None
        self.closed_models = []

    # Registers
    def write(self, address, data, strobe=0xF):
        return self.cmds.write(address, data, strobe)

    def read(self, address):
        return self.cmds.read(address)

    def at(self, clock):
        self.cmds.at(clock)
        return self

    def wait(self, clocks):
        self.cmds.wait(clocks)
        return self

    @property
    def clock(self):
        return self.cmds.clock

    def configure(self, **fields):
        for name, value in fields.items():
            self.write(spec.CONFIG_OFFSET[name], value)

    def ctrl(self, enable, masks=0):
        return self.write(spec.CTRL, (spec.CTRL_ENABLE if enable else 0) | masks)

    def command(self, bits):
        return self.write(spec.COMMAND, bits)

    def clear(self, wait=True):
        self.command(spec.CLEAR)
        if wait:
            self.wait(spec.CLEAR_CLOCKS + 4)

    def start_cycle(self, preset=0, masks=spec.CTRL_IRQ_DONE, **fields):
        """Configure while disabled, clear, enable and start."""
        self.configure(preset_lo=preset & 0xFFFFFFFF, preset_hi=preset >> 32, **fields)
        self.clear()
        self.ctrl(True, masks)
        self.command(spec.START)

    def after_done(self, margin=50):
        """Move past the clock by which every ended cycle should be done."""
        self.at(max(self.clock, self.plan().done_estimate() + margin))

    def read_counters(self):
        for name in spec.COUNTERS:
            self.read(spec.COUNTER_OFFSET[name])
            self.read(spec.COUNTER_OFFSET[name] + 4)

    def read_histograms(self):
        for _name, base, bins in spec.HISTOGRAMS:
            for index in range(bins):
                self.read(base + 4 * index)

    # Stream
    def send(self, events, clock=None, spacing=None, origin=None):
        """Beats of events from a clock (the next free one by default); returns the clock after them."""
        if not events:
            return clock
        segment = self.beats[-1]
        first = clock if clock is not None else (segment[-1][0] + 1 if segment else 0)
        beats = gen.beats_for(events, self.rng, first, spacing, origin)
        if segment and beats[0][0] <= segment[-1][0]:
            raise ValueError(f"{self.name}: beats at clock {beats[0][0]} overlap the ones before")
        segment.extend(beats)
        return beats[-1][0] + 1

    def send_beats(self, beats):
        segment = self.beats[-1]
        if segment and beats[0][0] <= segment[-1][0]:
            raise ValueError(f"{self.name}: beats at clock {beats[0][0]} overlap the ones before")
        segment.extend(beats)
        return beats[-1][0] + 1

    def last_beat(self):
        return self.beats[-1][-1][0] if self.beats[-1] else 0

    def reset(self, clocks=RESET_CLOCKS):
        self.cmds.reset(clocks)
        self.beats.append([])

    # Model of the planned case
    def transferred(self, segment):
        """Beats that are transferred before the reset that ends a segment."""
        beats = []
        previous = -1
        limit = self.cmds.resets[segment] if segment < len(self.cmds.resets) else None
        for clock, last, data in self.beats[segment]:
            clock = max(clock, previous + 1)
            if limit is not None and clock >= limit:
                break
            beats.append((clock, last, data))
            previous = clock
        return beats

    def plan(self):
        # Keep the models of segments that a reset has closed, because nothing is added to them
        closed = self.closed_models[:len(self.cmds.resets)]
        self.models = list(closed)
        for segment in range(len(closed), len(self.cmds.planned)):
            accesses = self.cmds.planned[segment]
            for access in accesses:
                access.expect_error = None
            model = SegmentModel(self.transferred(segment), accesses, observed=False,
                                 bin_width=self.bin_width).run()
            self.models.append(model)
        self.closed_models = self.models[:len(self.cmds.resets)]
        return self.models[-1]

    def read_out(self, margin=200):
        """Wait for DONE, then read STATUS, every counter, every bin and STATUS again."""
        model = self.plan()
        self.at(max(self.clock, model.done_estimate() + margin, self.last_beat() + margin))
        self.read(spec.STATUS)
        self.read_counters()
        self.read_histograms()
        self.read(spec.STATUS)

    def finish(self, margin=200):
        self.read_out(margin)
        self.cmds.end()

    def save(self, folder):
        os.makedirs(folder, exist_ok=True)
        model = self.plan()
        self.cmds.save(os.path.join(folder, "cmds.txt"))
        files.write_beats(os.path.join(folder, "beats.txt"), self.beats)
        values, _histograms = model.final_values()
        self.meta["end"] = self.cmds.clock
        self.meta["segments"] = len(self.beats)
        self.meta["final"] = values
        self.meta["counter_lag_max"] = 24
        files.write_case_json(os.path.join(folder, "case.json"), self.meta)
        records = sum(len(self.transferred(index)) for index in range(len(self.beats))) // 2
        log(f"{self.name}: {len(self.cmds.lines)} commands, {records} records, "
            f"END at clock {self.cmds.clock}")
        log(f"{self.name}: " + ", ".join(f"{name} {value}" for name, value in values.items()))


CASES = {}


def case(function):
    CASES[function.__name__] = function
    return function


# Register access
@case
def registers(seed=1):
    test = Case("registers", seed)
    test.meta["checks"] = ["reset values", "clamping", "strobes", "errors"]

    # Reset values and identification
    for address in range(0, spec.PRESET_HI + 4, 4):
        test.read(address)

    # Configuration with clamping and byte strobes
    for name, value in (("predelay", 0), ("gate", 0), ("rossi_shift", 7), ("long_delay", 0xFFFFFFFF),
                        ("channel_mask", 0x1234ABCD), ("class_mask", 0xFF), ("flag_reject_mask", 0xFFFF0400),
                        ("preset_lo", 0xDEADBEEF), ("preset_hi", 0x12345678)):
        test.write(spec.CONFIG_OFFSET[name], value)
        test.read(spec.CONFIG_OFFSET[name])
    test.write(spec.PREDELAY, 0x00000A00, 0x2)
    test.read(spec.PREDELAY)
    test.write(spec.PREDELAY, 0x00000000, 0x2)
    test.read(spec.PREDELAY)
    test.write(spec.GATE, 0xFFFFFF00, 0x0)
    test.read(spec.GATE)
    test.write(spec.CHANNEL_MASK, 0x00005A00, 0x2)
    test.read(spec.CHANNEL_MASK)

    # Errors: unmapped, unaligned, read-only, counters, histograms
    for address in (0x0038, 0x003C, 0x00A8, 0x0FFC, 0x2000, 0xFFFC, 0x0002, 0x0011, 0x1001, 0x0043):
        test.read(address)
        test.write(address, 0xFFFFFFFF)
    for address in (spec.ID, spec.VERSION, spec.COUNTER_OFFSET["RECORDS"], spec.COUNTER_OFFSET["SUM_A"] + 4,
                    spec.HIST_RA, spec.HIST_A + 0x3FC, spec.HIST_ROSSI + 0x7FC):
        test.write(address, 0, 0x0)
        test.write(address, 0x5A5A5A5A)
    test.read(spec.ID)

    # Control, command and status words
    test.write(spec.CTRL, 0xFFFFF8FE)
    test.read(spec.CTRL)
    test.write(spec.CTRL, 0x00000001, 0x2)
    test.read(spec.CTRL)
    test.write(spec.COMMAND, 0)
    test.write(spec.COMMAND, spec.START | spec.STOP)
    test.write(spec.COMMAND, spec.CLEAR | spec.STOP | spec.START)
    test.write(spec.COMMAND, 0xFFFFFFF8)
    test.read(spec.COMMAND)
    test.write(spec.STATUS, 0xFFFFFFFF)
    test.read(spec.STATUS)

    # Configuration refused while enabled
    test.ctrl(True)
    test.write(spec.GATE, 77)
    test.write(spec.ROSSI_SHIFT, 1, 0x1)
    test.write(spec.LONG_DELAY, 1, 0x0)
    test.read(spec.GATE)
    test.ctrl(False)
    test.write(spec.GATE, 77)
    test.read(spec.GATE)
    test.clear()
    test.finish()
    return test


# Ordinary operation
@case
def basic(seed=1):
    test = Case("basic", seed)
    test.meta["checks"] = ["Poisson stream in one preset cycle"]
    config = dict(predelay=8, gate=64, long_delay=512, rossi_shift=2)
    test.start_cycle(preset=40000, **config)
    events = gen.background(test.rng, 8e6, 1_000_000 * UNITS, duration_units=45000 * UNITS)
    test.send(events, clock=test.clock)
    test.finish()
    return test


# Small gates so that the look-back is short: 64 (D + P + G) = 640 units, Rossi 512 units
SHORT = dict(predelay=1, gate=4, long_delay=5, rossi_shift=0)


def pile(test, time, count, clock, spacing=2, channel=0):
    """Equal-time events sent at full rate."""
    return test.send(gen.equal_time_group(time, count, channel), clock, spacing=spacing)


@case
def m1_time_range(seed=1):
    test = Case("m1_time_range", seed)
    test.meta["checks"] = ["time across 2^37 units", "gap of 5 s", "gaps of 2^22 - 1 and 2^22 units",
                           "large TS_EXT"]
    test.start_cycle(predelay=4, gate=32, long_delay=64, rossi_shift=3)
    rng = test.rng

    # Traffic across the 2^37 boundary
    start = (1 << 37) - 1500 * UNITS
    clock = test.send(gen.background(rng, 20e6, start, duration_units=3000 * UNITS), test.clock + 20)

    # Five seconds of silence upstream, then traffic again
    later = start + 3000 * UNITS + int(5.0 * gen.CLOCK_HZ) * UNITS
    clock = test.send(gen.background(rng, 20e6, later, duration_units=2000 * UNITS), clock + 100)

    # Gaps just below and at the break
    last = later + 2000 * UNITS
    for gap in (spec.BREAK_GAP - 1, spec.BREAK_GAP, spec.BREAK_GAP + 1, spec.BREAK_GAP - 64):
        last += gap
        group = [gen.Event(last, 1)] + gen.background(rng, 20e6, last + 1, duration_units=400 * UNITS)
        clock = test.send(group, clock + 50)
        last = group[-1].time

    # Time stamps with a high TS_EXT, then far past 2^37 units again
    high = (0x00A5 << 48) * UNITS + 12345
    clock = test.send(gen.background(rng, 20e6, high, duration_units=1500 * UNITS), clock + 50)
    test.at(max(test.clock, clock + 100))
    test.command(spec.STOP)
    test.finish()
    return test


@case
def m2_equal_times(seed=1):
    test = Case("m2_equal_times", seed)
    test.meta["checks"] = ["runs of 3 to 40 equal-time events", "pairs half a sample apart",
                           "histograms sum to TRIGGERS"]
    test.start_cycle(**SHORT)
    time = 5_000_000 * UNITS
    clock = test.send([gen.Event(time, 0)], test.clock + 20)
    time += 20 * UNITS
    for size in (3, 4, 7, 12, 20, 31, 32, 33, 40, 3):
        clock = pile(test, time, size, clock + 6, channel=size)
        time += 3 * UNITS
    for pair in range(40):
        clock = test.send([gen.Event(time, pair % 16), gen.Event(time + UNITS // 2, (pair + 5) % 16)],
                          clock + 2, spacing=2)
        time += UNITS * (1 + pair % 5)
    test.at(max(test.clock, clock + 50))
    test.command(spec.STOP)
    test.finish()
    return test


def m4_traffic(test, rate_hz, duration_clocks, start_clock, start_time):
    events = gen.background(test.rng, rate_hz, start_time, duration_units=duration_clocks * UNITS)
    return test.send(events, start_clock, origin=start_time // UNITS), events


RATE_CONFIG = dict(predelay=4095, gate=4095, long_delay=32767, rossi_shift=6)


@case
def m4_histogram_reads(seed=1):
    test = Case("m4_histogram_reads", seed)
    test.meta["checks"] = ["ROSSI_SHIFT 7 stored as 6", "every bin read under 16 Mcps with four wait states"]
    test.write(spec.ROSSI_SHIFT, 7)
    test.read(spec.ROSSI_SHIFT)
    test.start_cycle(**RATE_CONFIG)
    begin = test.clock + 10
    lookback = spec.lookback(dict(spec.default_config(), **RATE_CONFIG)) // UNITS
    end, _events = m4_traffic(test, 16e6, lookback + 9000, begin, 123_456_789 * UNITS)

    # Read every bin while counted triggers arrive
    test.at(begin + lookback + 1000)
    test.read(spec.STATUS)
    test.read_histograms()
    test.read(spec.STATUS)
    test.at(max(test.clock, end + 20))
    test.command(spec.STOP)
    test.finish()
    return test


@case
def m5_after_loss(seed=1):
    test = Case("m5_after_loss", seed)
    test.meta["checks"] = ["after-loss on a selected record", "on a gamma", "on a flag-rejected record",
                           "on a masked-out channel", "counted triggers wait for a new look-back"]
    test.start_cycle(masks=spec.CTRL_IRQ_LOST | spec.CTRL_IRQ_DONE, channel_mask=0x7FFF,
                     flag_reject_mask=0x0001, **SHORT)
    rng = test.rng
    time = 7_000_000 * UNITS
    clock = test.clock + 20
    cases = (("selected", dict(channel=2)), ("gamma", dict(channel=3, kind=gen.GAMMA)),
             ("rejected", dict(channel=4, flags=1)), ("masked out", dict(channel=15)))
    for label, fields in cases:
        before = gen.background(rng, 25e6, time, duration_units=60 * UNITS)
        loss = gen.Event(before[-1].time + 3 * UNITS, flags=spec.AFTER_LOSS | fields.pop("flags", 0), **fields)
        after = gen.background(rng, 25e6, loss.time + UNITS, duration_units=60 * UNITS)
        clock = test.send(before + [loss] + after, clock + 40, origin=time // UNITS)
        time = after[-1].time + 200 * UNITS

        # Clear LOST after each loss and see irq fall
        test.at(max(test.clock, clock + 60))
        test.read(spec.STATUS)
        test.write(spec.STATUS, spec.LOST)
        test.read(spec.STATUS)
        clock = test.clock
    test.command(spec.STOP)
    test.finish()
    return test


def draining_burst(test, clock, time, count=120):
    """An anchor and then equal-time events that keep the Rossi engine busy for thousands of clocks."""
    clock = test.send([gen.Event(time, 0)], clock)
    return pile(test, time + 20 * UNITS, count, clock + 4)


@case
def commands(seed=1):
    test = Case("commands", seed)
    test.meta["checks"] = ["START, STOP, CLEAR and ENABLE changes in every state", "refused writes change nothing"]
    each = (spec.START, spec.STOP, spec.CLEAR)

    # Disabled and idle
    for bits in each:
        test.command(bits)
    test.read(spec.STATUS)

    # Clearing, disabled and then enabled
    test.command(spec.CLEAR)
    test.read(spec.STATUS)
    test.command(spec.START)
    test.ctrl(True)
    test.command(spec.START)
    test.command(spec.STOP)
    test.ctrl(False)
    test.configure(**SHORT)
    test.wait(spec.CLEAR_CLOCKS)
    test.read(spec.STATUS)

    # Enabled and idle
    test.ctrl(True)
    test.command(spec.STOP)
    test.write(spec.GATE, 9)
    test.command(spec.START | spec.CLEAR)
    test.command(0)
    test.command(spec.START)

    # Running with no preset
    test.read(spec.STATUS)
    test.command(spec.START)
    test.command(spec.CLEAR)
    test.ctrl(False)
    test.ctrl(True, spec.CTRL_IRQ_DONE)
    test.write(spec.PREDELAY, 3)
    test.command(spec.STOP | spec.START)
    test.command(spec.START, )
    burst_end = draining_burst(test, test.clock + 10, 9_000_000 * UNITS)
    test.at(burst_end + 2)
    test.command(spec.STOP)

    # Draining behind the burst
    test.read(spec.STATUS)
    for bits in each:
        test.command(bits)
    test.ctrl(False)
    test.write(spec.GATE, 9)
    test.read(spec.STATUS)

    # Done, then a preset cycle stopped in its last running clock
    test.after_done(100)
    test.read(spec.STATUS)
    test.command(spec.STOP)
    test.command(spec.CLEAR)
    test.read(spec.STATUS)
    test.wait(spec.CLEAR_CLOCKS)
    test.ctrl(False)
    test.configure(preset_lo=300)
    test.ctrl(True, spec.CTRL_IRQ_DONE)
    start = test.command(spec.START)
    test.at(start.ready + 300 - 3)
    test.command(spec.STOP)
    test.wait(40)
    test.read(spec.STATUS)

    # START in the last running clock, then STOP in the clock after it
    test.after_done()
    start = test.command(spec.START)
    test.at(start.ready + 300 - 3)
    test.command(spec.START)
    test.after_done()
    start = test.command(spec.START)
    test.at(start.ready + 300 + 1 - 3)
    test.command(spec.STOP)
    test.wait(40)
    test.read(spec.STATUS)
    test.after_done()
    test.ctrl(False)
    test.command(spec.START)
    test.finish()
    return test


@case
def preset_drain(seed=1):
    test = Case("preset_drain", seed)
    test.meta["checks"] = ["PRESET ends the cycle while triggers are queued", "STOP while draining",
                           "events stored while draining are not counted"]
    preset = 400
    test.configure(preset_lo=preset, **SHORT)
    test.clear()
    test.ctrl(True, spec.CTRL_IRQ_DONE)
    start = test.command(spec.START)
    end = start.ready + preset
    clock = draining_burst(test, start.ready + 20, 11_000_000 * UNITS, count=200)
    if clock < end:
        raise ValueError("the burst must outlast the preset")

    # Reads around the end
    test.at(end - 2)
    test.read(spec.STATUS)
    test.read(spec.STATUS)
    test.command(spec.STOP)
    test.read(spec.COUNTER_OFFSET["TRIGGERS"])
    test.read(spec.COUNTER_OFFSET["TRIGGERS"] + 4)

    # More events while draining
    time = 11_000_000 * UNITS + 100 * UNITS
    clock = test.send(gen.background(test.rng, 10e6, time, duration_units=400 * UNITS), clock + 50)
    test.at(max(test.clock, clock + 10))
    test.read(spec.STATUS)
    test.finish()
    return test


@case
def clear_readback(seed=1):
    test = Case("clear_readback", seed)
    test.meta["checks"] = ["CLEAR zeroes counters and bins", "CLEARING lasts 256 clocks",
                           "a CLEAR keeps the counts of records from L_COUNT clocks before it"]
    test.start_cycle(preset=20000, **SHORT)
    events = gen.background(test.rng, 10e6, 3_000_000 * UNITS, duration_units=21000 * UNITS)
    clock = test.send(events, test.clock + 10)
    test.at(clock + 100)
    test.after_done(100)
    test.read(spec.STATUS)
    test.read_counters()
    for base in (spec.HIST_RA, spec.HIST_A, spec.HIST_ROSSI):
        for index in range(4):
            test.read(base + 4 * index)

    # Records whose counts reach the counters just before, in and after the clock of each CLEAR
    time = 3_100_000 * UNITS
    for offsets in ((4, 2), (3, 1)):
        clear_ready = test.clock + 20 + 3
        for offset in offsets:
            test.send([gen.Event(time, 6)], clear_ready - spec.L_COUNT - offset - 1 + spec.L_COUNT)
            time += 100 * UNITS
        test.at(clear_ready - 3)
        clear = test.command(spec.CLEAR)
        test.read(spec.STATUS)
        for name in ("RECORDS", "STORED", "SUM_RA"):
            test.read(spec.COUNTER_OFFSET[name])
            test.read(spec.COUNTER_OFFSET[name] + 4)
        test.read(spec.HIST_RA)
        test.read(spec.HIST_ROSSI + 4)
        test.at(clear.ready + spec.CLEAR_CLOCKS - 2)
        test.read(spec.STATUS)
        test.read(spec.STATUS)
        test.read(spec.HIST_RA + 4)
    test.finish()
    return test


@case
def config_between_cycles(seed=1):
    test = Case("config_between_cycles", seed)
    test.meta["checks"] = ["configuration changed between cycles", "histograms add up across cycles"]
    rng = test.rng
    time = 20_000_000 * UNITS
    settings = (dict(predelay=2, gate=40, long_delay=100, rossi_shift=1, channel_mask=0xFFFF, class_mask=0x2),
                dict(predelay=7, gate=13, long_delay=0, rossi_shift=4, channel_mask=0x0F0F, class_mask=0x3,
                     flag_reject_mask=0x0004),
                dict(predelay=1, gate=200, long_delay=700, rossi_shift=6, channel_mask=0xFFFE, class_mask=0xA))
    for index, setting in enumerate(settings):
        test.ctrl(False)
        test.configure(preset_lo=15000, **setting)
        if index == 0:
            test.clear()
        test.ctrl(True, spec.CTRL_IRQ_DONE)
        test.command(spec.START)
        events = gen.background(rng, 12e6, time, duration_units=17000 * UNITS)
        for event in events:
            event.kind = int(rng.choice([0, 1, 1, 2, 3]))
            event.flags = int(rng.choice([0, 0, 0, 4, 1]))
        clock = test.send(events, test.clock + 5)
        time = events[-1].time + 1000 * UNITS
        test.at(max(test.clock, clock + 100))
        test.after_done(100)
        test.read(spec.STATUS)
        for name in ("TRIGGERS", "SUM_RA", "RUN_CLOCKS"):
            test.read(spec.COUNTER_OFFSET[name])
            test.read(spec.COUNTER_OFFSET[name] + 4)
    test.finish()
    return test


@case
def sticky_irq(seed=1):
    test = Case("sticky_irq", seed)
    test.meta["checks"] = ["DONE, LOST and their masks", "write-one-to-clear", "START clears DONE"]
    test.configure(preset_lo=2000, **SHORT)
    test.clear()
    test.ctrl(True, spec.CTRL_IRQ_SATURATED)
    start = test.command(spec.START)
    test.at(start.ready + 2600)
    test.read(spec.STATUS)

    # Mask DONE in, clear it with the wrong byte, then the right one
    test.ctrl(True, spec.CTRL_IRQ_DONE | spec.CTRL_IRQ_SATURATED)
    test.wait(10)
    test.write(spec.STATUS, spec.DONE, 0x1)
    test.read(spec.STATUS)
    test.write(spec.STATUS, spec.DONE | spec.LOST, 0x2)
    test.read(spec.STATUS)

    # DONE again, then START clears it
    test.command(spec.START)
    test.wait(2600)
    test.read(spec.STATUS)
    test.command(spec.START)
    test.read(spec.STATUS)

    # A loss with IRQ_LOST masked out, then in
    time = 30_000_000 * UNITS
    clock = test.send([gen.Event(time, 1), gen.Event(time + 50 * UNITS, 2, flags=spec.AFTER_LOSS)], test.clock + 5)
    test.at(clock + 60)
    test.read(spec.STATUS)
    test.ctrl(True, spec.CTRL_IRQ_LOST)
    test.wait(20)
    test.ctrl(True, 0)
    test.wait(20)
    test.ctrl(True, spec.CTRL_IRQ_LOST | spec.CTRL_IRQ_DONE)
    test.wait(3000)
    test.read(spec.STATUS)
    test.write(spec.STATUS, 0xFFFFFFFF)
    test.read(spec.STATUS)
    test.finish()
    return test


@case
def reset_mid_traffic(seed=1):
    test = Case("reset_mid_traffic", seed)
    test.meta["checks"] = ["reset under traffic", "APB access and beat in clock 0", "bins unknown until CLEAR",
                           "framing restarts after reset"]
    rng = test.rng
    test.start_cycle(**SHORT)
    events = gen.background(rng, 10e6, 40_000_000 * UNITS, duration_units=8000 * UNITS)
    test.send(events, test.clock + 5)
    test.at(test.clock + 3000)
    test.read(spec.STATUS)
    test.reset()

    # Clock 0: a register read and a first beat
    test.read(spec.STATUS)
    test.read(spec.HIST_RA + 8)
    events = gen.background(rng, 10e6, 41_000_000 * UNITS, duration_units=6000 * UNITS)
    clock = test.send(events, 0)
    test.configure(**SHORT)
    test.clear()
    test.ctrl(True, spec.CTRL_IRQ_DONE)
    test.command(spec.START)
    test.at(max(test.clock, clock) + 200)
    test.command(spec.STOP)
    test.after_done(100)
    test.read(spec.STATUS)
    test.read_counters()

    # Reset with half a record sent, then a record in the first clocks
    half = gen.beats_for([gen.Event(42_000_000 * UNITS, 3)], rng, test.clock + 2)[:1]
    test.send_beats(half)
    test.at(half[0][0] + 1)
    test.reset(5)
    test.read(spec.ID)
    test.send([gen.Event(42_000_100 * UNITS, 3)], 0)
    test.ctrl(True)
    test.send([gen.Event(42_000_200 * UNITS, 3)], test.clock + 2)
    test.at(test.clock + 20)
    test.clear()
    test.ctrl(True, spec.CTRL_IRQ_DONE)
    test.configure()
    test.command(spec.START)
    test.command(spec.STOP)
    test.finish()
    return test


def framed(test, events, first_clock, pattern):
    """Beats with tlast forced per beat from a pattern string of 0s and 1s, one record's beats reused."""
    beats = gen.beats_for(events, test.rng, first_clock, spacing=2)
    out = []
    for index, flag in enumerate(pattern):
        clock, _last, data = beats[index % len(beats)]
        out.append((first_clock + index, int(flag), data))
    return out


@case
def enable_edges(seed=1):
    test = Case("enable_edges", seed)
    test.meta["checks"] = ["records and framing errors in the clock of an ENABLE change",
                           "WARM set by the last record before ENABLE is cleared"]
    test.configure(**SHORT)
    test.clear()
    lookback = spec.lookback(dict(spec.default_config(), **SHORT))
    time = 95_000_000 * UNITS
    for round_index in range(2):
        # Records in the clock of the enabling write and just after it
        test.at(test.clock + 20)
        enable = test.ctrl(True, spec.CTRL_IRQ_LOST)
        test.send([gen.Event(time, 1, flags=spec.AFTER_LOSS)], enable.ready - 1)
        test.send([gen.Event(time + 10, 2)], enable.ready + 1)
        test.read(spec.STATUS)

        # A framing error in the clock of a mask-only write, then the anchor and a record that warms up
        mask = test.ctrl(True, 0)
        test.send_beats([(mask.ready, 1, 0)])
        test.send([gen.Event(time + 20, 3)], test.clock + 10)
        test.at(test.clock + 30)

        # The record that sets WARM lands in the clock of the disabling write or the one before
        disable_setup = test.clock
        test.send([gen.Event(time + 10 + lookback, 4)], disable_setup + 3 - 1 - round_index)
        test.ctrl(False)
        for _ in range(3):
            test.read(spec.STATUS)
        test.read(spec.COUNTER_OFFSET["RECORDS"])
        test.read(spec.COUNTER_OFFSET["RECORDS"] + 4)
        test.read(spec.COUNTER_OFFSET["FRAME_ERRORS"])
        test.read(spec.COUNTER_OFFSET["FRAME_ERRORS"] + 4)
        time += 10 * lookback
    test.write(spec.STATUS, spec.LOST)
    test.finish()
    return test


@case
def framing_order(seed=1):
    test = Case("framing_order", seed)
    test.meta["checks"] = ["tlast on a first beat", "second beat without tlast and resync", "errors while disabled",
                           "order errors on the full 70-bit time", "equal times are not order errors"]
    rng = test.rng

    # Framing errors while disabled are not counted
    records = [gen.Event(50_000_000 * UNITS + index * 64, index) for index in range(6)]
    clock = test.send_beats(framed(test, records, 20, "1" + "01" + "00" + "0" + "1" + "01"))
    test.at(clock + 10)
    test.configure(**SHORT)
    test.clear()
    test.ctrl(True, spec.CTRL_IRQ_DONE)
    test.command(spec.START)

    # The same patterns while enabled
    clock = test.send_beats(framed(test, records, test.clock + 5, "01" + "1" + "01" + "00" + "0" + "0" + "1"
                                   + "1" + "01" + "01"))

    # Order errors, equal times, and an earlier unselected record
    base = 50_100_000 * UNITS
    stream = [gen.Event(base, 1), gen.Event(base + 100, 2), gen.Event(base + 100, 3), gen.Event(base + 99, 4),
              gen.Event(base + 99, 5, kind=gen.GAMMA), gen.Event(base + 5000, 6), gen.Event(base // 2, 7),
              gen.Event(base + 5000, 8), gen.Event(base + 6000, 9)]
    clock = test.send(stream, clock + 10, spacing=3)

    # Near the top of the 64-bit time stamp, then a wrap to zero, which is earlier
    top = ((1 << 64) - 1000) * UNITS
    stream = gen.background(rng, 20e6, top, duration_units=900 * UNITS)
    stream += [gen.Event(1000, 2), gen.Event(top + 999 * UNITS + 63, 4)]
    clock = test.send(stream, clock + 10, origin=top // UNITS)
    test.at(max(test.clock, clock + 20))
    test.command(spec.STOP)
    test.finish()
    return test


@case
def gate_edges(seed=1):
    test = Case("gate_edges", seed)
    test.meta["checks"] = ["events on and beside every gate edge", "Rossi bin edges for several shifts"]
    settings = (dict(predelay=1, gate=1, long_delay=0, rossi_shift=0),
                dict(predelay=3, gate=7, long_delay=20, rossi_shift=3),
                dict(predelay=16, gate=100, long_delay=300, rossi_shift=6),
                dict(predelay=4095, gate=4095, long_delay=32767, rossi_shift=5))
    time = 60_000_000 * UNITS
    for index, setting in enumerate(settings):
        config = dict(spec.default_config(), **setting)
        lookback = spec.lookback(config)
        test.ctrl(False)
        test.configure(**setting)
        if index == 0:
            test.clear()
        test.ctrl(True, spec.CTRL_IRQ_DONE)
        test.command(spec.START)
        clock = test.send([gen.Event(time, 0)], test.clock + 5)
        trigger = time + lookback + 64 * 64
        events = gen.gate_edge_events(trigger, config)
        clock = test.send(events, clock + 4, spacing=2)
        later = trigger + 2 * lookback
        events = gen.rossi_edge_events(later, config["rossi_shift"])
        clock = test.send(events, clock + 4, spacing=2)
        time = later + 3 * lookback
        test.at(max(test.clock, clock + 20))
        test.command(spec.STOP)
        test.after_done()
    test.finish()
    return test


@case
def multiplicity_255(seed=1):
    test = Case("multiplicity_255", seed)
    test.meta["checks"] = ["R+A and A multiplicities of 255 and more", "sums beyond bin 255"]
    test.start_cycle(predelay=1, gate=3000, long_delay=3500, rossi_shift=0)
    time = 70_000_000 * UNITS
    events = [gen.Event(time + index * 10 * UNITS + int(test.rng.integers(0, 64)), index % 16)
              for index in range(2000)]
    clock = test.send(events, test.clock + 5)
    test.at(clock + 20)
    test.command(spec.STOP)
    test.finish()
    return test


@case
def rossi_truncation(seed=1):
    test = Case("rossi_truncation", seed)
    test.meta["checks"] = ["more than 32 events in a Rossi window", "a full window whose oldest is outside"]
    test.start_cycle(predelay=1, gate=8, long_delay=0, rossi_shift=6)
    time = 80_000_000 * UNITS
    clock = test.send([gen.Event(time, 0)], test.clock + 5)
    time += 600 * UNITS
    events = [gen.Event(time + index * 150, index % 16) for index in range(50)]
    clock = test.send(events, clock + 4, spacing=2)

    # Oldest of 32 just outside the window, then exactly on its last bin
    time += 2000 * UNITS
    span = spec.ROSSI_BINS << 6
    for offset in (span, span - 1):
        events = [gen.Event(time, 1)] + [gen.Event(time + offset + index, 2) for index in range(32)]
        clock = test.send(events, clock + 4, spacing=2)
        time += 2000 * UNITS
    test.at(clock + 20)
    test.command(spec.STOP)
    test.finish()
    return test


@case
def history_full(seed=1):
    test = Case("history_full", seed, exact=False)
    test.meta["checks"] = ["a stream that outruns the engines drops events", "conservation with drops", "LOST"]
    test.start_cycle(masks=spec.CTRL_IRQ_DONE | spec.CTRL_IRQ_LOST, **RATE_CONFIG)
    time = 90_000_000 * UNITS
    dense = 3000
    events = [gen.Event(time + index * 2 * UNITS, index % 16) for index in range(dense)]
    clock = test.send(events, test.clock + 5, spacing=2)

    # Every one of the dense events lies in the look-back of the last, so the excess is surely dropped
    test.meta["drops_at_least"] = dense - spec.HISTORY_DEPTH

    # A sparse tail long enough for the history to empty and warm up again
    time = events[-1].time + 100 * UNITS
    events = [gen.Event(time + index * 100 * UNITS, index % 16) for index in range(1100)]
    clock = test.send(events, clock + 100, origin=time // UNITS)
    test.at(clock + 20)
    test.command(spec.STOP)
    test.finish(margin=30000)
    return test


@case
def long_stretch(seed=1):
    test = Case("long_stretch", seed)
    test.meta["checks"] = ["more events after the last break than the history holds, without drops",
                           "ENABLE written with the low byte strobe alone"]

    # Enable by the low byte alone, so the interrupt mask keeps its reset value
    test.configure(preset_lo=0, preset_hi=0, **SHORT)
    test.clear()
    test.write(spec.CTRL, spec.CTRL_ENABLE, 0x1)
    test.read(spec.CTRL)
    test.command(spec.START)

    # Space the events well within the break gap and slowly enough for both engines
    time = 95_000_000 * UNITS
    count = spec.HISTORY_DEPTH + 300
    events = [gen.Event(time + index * 16 * UNITS + int(test.rng.integers(0, 12 * UNITS)), index % 16)
              for index in range(count)]
    clock = test.send(events, test.clock + 5)
    test.at(clock + 20)
    test.command(spec.STOP)
    test.finish()
    return test


@case
def release_after_loss(seed=1):
    test = Case("release_after_loss", seed)
    test.meta["checks"] = ["events stored before an upstream loss leave the history once their triggers are done",
                           "no drop although both halves together exceed the history"]
    test.start_cycle(masks=spec.CTRL_IRQ_LOST | spec.CTRL_IRQ_DONE, predelay=1, gate=4, long_delay=32767,
                     rossi_shift=0)

    # Keep every event inside the long delay of every later trigger, so only the release frees the first half
    spacing = 6 * UNITS
    before_count = 1300
    after_count = 900
    time = 60_000_000 * UNITS
    before = [gen.Event(time + index * spacing, index % 16) for index in range(before_count)]
    loss = gen.Event(before[-1].time + spacing, 5, flags=spec.AFTER_LOSS)
    clock = test.send(before + [loss], test.clock + 5)

    # Leave the engines idle long enough to pass the first half, then send the second
    gap = 10_000
    first = loss.time + gap * UNITS
    after = [gen.Event(first + index * spacing, index % 16) for index in range(after_count)]
    clock = test.send(after, clock + gap)
    test.at(clock + 20)
    test.command(spec.STOP)
    test.finish()
    return test


@case
def drain_long_walk(seed=1):
    test = Case("drain_long_walk", seed)
    test.meta["checks"] = ["PRESET ends while the leave taps of the last counted trigger cross the history",
                           "DONE waits for that trigger although the input and the histograms are idle"]
    preset = 400
    test.configure(preset_lo=preset, predelay=1, gate=4095, long_delay=0, rossi_shift=0)
    test.clear()
    test.ctrl(True, spec.CTRL_IRQ_DONE)
    start = test.command(spec.START)
    end = start.ready + preset

    # Send an uncounted burst within one look-back of the anchor, 9 samples apart so that no
    # Rossi pair forms, then one counted trigger whose leave taps must cross the whole burst
    time = 13_000_000 * UNITS
    burst = 170
    events = [gen.Event(time, 0)]
    events += [gen.Event(time + (10 + 9 * index) * UNITS, index % 16) for index in range(burst)]
    events.append(gen.Event(time + 10_000 * UNITS, 7))
    clock = test.send(events, start.ready + 20, spacing=2)
    if not clock + 20 < end < clock + 60:
        raise ValueError("the preset must end just after the last record")
    test.at(clock + 100)
    test.read(spec.STATUS)
    test.finish()
    return test


@case
def gate_reads_backlog(seed=1):
    test = Case("gate_reads_backlog", seed)
    test.meta["checks"] = ["A window reads while a trigger waits for the capture of the one before",
                           "enter taps move in the clock after a capture"]
    test.start_cycle(predelay=1, gate=16, long_delay=0, rossi_shift=0)

    # Clusters of 8 events 2 samples apart, 100 samples from one cluster to the next. The leave
    # taps cross a whole cluster at the first trigger of the next, so the trigger reader has
    # the second trigger ready at that capture, and its enter taps step in the clock after.
    time = 19_000_000 * UNITS
    events = [gen.Event(time, 0)]
    for cluster in range(60):
        first = time + 100 * (cluster + 1) * UNITS
        events += [gen.Event(first + 2 * index * UNITS, (cluster + index) % 16) for index in range(8)]
    begin = test.clock + 10
    clock = test.send(events, begin)

    # Read A bins six and seven clocks apart in turn, so that the reads meet every phase of
    # the engine's steps
    test.at(begin + 20)
    index = 0
    while test.clock < clock + 20:
        test.read(spec.HIST_A + 4 * (index % spec.MULT_BINS))
        test.wait(index % 2)
        index += 1
    test.command(spec.STOP)
    test.finish()
    return test


@case
def saturation(seed=1, bin_width=None):
    if bin_width is None or not 2 <= bin_width < spec.BIN_WIDTH:
        raise ValueError(f"saturation: needs a build with narrow bins, --bin-width 2 to {spec.BIN_WIDTH - 1}")
    test = Case("saturation", seed, bin_width=bin_width)
    test.meta["checks"] = ["a bin of each histogram saturated in a cycle", "SATURATED and its write-one-to-clear",
                           "irq with IRQ_SATURATED", "an increment of a saturated bin sets SATURATED again"]
    full = (1 << bin_width) - 1

    # Events 3 samples apart give every trigger R+A 1, A 2 and Rossi differences of 192 and 384
    spacing = 3 * UNITS
    test.configure(preset_lo=0, preset_hi=0, **SHORT)
    test.clear()
    test.ctrl(True)
    test.command(spec.START)
    test.read(spec.STATUS)
    time = 5_000_000 * UNITS
    events = [gen.Event(time + index * spacing, index % 16) for index in range(full + 12)]
    clock = test.send(events, test.clock + 10)

    # A sparser tail fills bins that stay below the maximum
    tail = [gen.Event(events[-1].time + 40 * UNITS + index * 4 * UNITS, 3) for index in range(4)]
    clock = test.send(tail, clock + 40)
    test.at(clock + 20)
    test.command(spec.STOP)
    test.after_done(100)
    test.read(spec.STATUS)
    for address in (spec.HIST_RA + 4, spec.HIST_A + 8, spec.HIST_ROSSI + 4 * 192, spec.HIST_ROSSI + 4 * 384):
        test.read(address)

    # Mask SATURATED in, out and in again
    test.ctrl(True, spec.CTRL_IRQ_SATURATED)
    test.wait(10)
    test.ctrl(True)
    test.wait(10)
    test.ctrl(True, spec.CTRL_IRQ_SATURATED)
    test.wait(10)

    # Clear it with the wrong byte, then the right one
    test.write(spec.STATUS, spec.SATURATED, 0x1)
    test.read(spec.STATUS)
    test.write(spec.STATUS, spec.SATURATED, 0x2)
    test.read(spec.STATUS)

    # A second cycle adds to the saturated bins and sets SATURATED again
    test.command(spec.START)
    test.read(spec.STATUS)
    more = [gen.Event(tail[-1].time + 40 * UNITS + index * spacing, index % 16) for index in range(6)]
    clock = test.send(more, test.clock + 20)
    test.at(clock + 20)
    test.command(spec.STOP)
    test.after_done(100)
    test.read(spec.STATUS)

    # Clear it once the counters' allowance after DONE has passed, so the rise is surely seen first
    test.wait(40)
    test.write(spec.STATUS, 0xFFFFFFFF)
    test.read(spec.STATUS)
    test.finish()
    return test


# Measurements
@case
def rate(seed=1):
    test = Case("rate", seed, kind="measure")
    test.meta["checks"] = ["16 Mcps Poisson of selected events, at least 100,000 counted, no drop",
                           "512-record burst at one per two clocks continuing the sequence, no drop"]
    test.start_cycle(**RATE_CONFIG)
    lookback = spec.lookback(dict(spec.default_config(), **RATE_CONFIG)) // UNITS
    rate_hz = 16e6
    warm_events = int(lookback * 2e-9 * rate_hz) + 1
    events = gen.background(test.rng, rate_hz, 200_000_000 * UNITS, count=100_000 + warm_events + 400)
    burst = gen.background(test.rng, rate_hz, events[-1].time + 1, count=512)
    tail = gen.background(test.rng, rate_hz, burst[-1].time + 1, duration_units=30_000 * UNITS)
    origin = events[0].time // UNITS
    begin = test.clock + 10
    clock = test.send(events, begin, origin=origin)

    # Count before the burst, in the stall while the readout holds the records back
    stall = begin + burst[-1].time // UNITS - origin
    test.at(clock + 200)
    for name in ("SELECTED", "TRIGGERS", "HISTORY_DROPS"):
        test.read(spec.COUNTER_OFFSET[name])
        test.read(spec.COUNTER_OFFSET[name] + 4)
    test.meta["burst_clock"] = stall
    clock = test.send(burst, max(stall, test.clock + 10), spacing=2)
    clock = test.send(tail, clock + 2, origin=tail[0].time // UNITS)
    test.at(max(test.clock, clock + 20))
    test.command(spec.STOP)
    test.finish()
    return test


# Settings, stream seeds and bursts of the gate engine's rate
GATE_RATE_SETTINGS = (("longest", dict(predelay=4095, gate=4095, long_delay=32767, rossi_shift=0)),
                      ("shortest", dict(predelay=1, gate=1, long_delay=0, rossi_shift=0)))
GATE_RATE_SEEDS = (1, 2, 3, 4)
GATE_RATE_BURSTS = (400, 1600)
GATE_RATE_GAP_UNITS = 8000
GATE_RATE_WARM_SPACING = 16


@case
def gate_rate(seed=1):
    test = Case("gate_rate", seed, kind="measure")
    test.meta["checks"] = ["gate engine clocks per event from DONE behind bursts of 400 and 1,600 records "
                           "at one record per two clocks, at the longest and the shortest gates",
                           "every burst record counted, none dropped"]
    test.meta["bursts"] = []
    rate_hz = gen.CLOCK_HZ * UNITS / GATE_RATE_GAP_UNITS
    longest = max(spec.lookback(dict(spec.default_config(), **gates)) for _label, gates in GATE_RATE_SETTINGS)
    for stream_seed in GATE_RATE_SEEDS:
        # Draw one stream per seed, so the shorter burst is the start of the longer one
        rng = np.random.default_rng(stream_seed)
        warm = gen.background(rng, rate_hz, 20_000_000 * UNITS,
                              duration_units=longest + 100 * GATE_RATE_GAP_UNITS)
        burst = gen.background(rng, rate_hz, warm[-1].time + 1, count=max(GATE_RATE_BURSTS))
        for label, gates in GATE_RATE_SETTINGS:
            for count in GATE_RATE_BURSTS:
                if test.clock:
                    test.reset()
                log(f"gate_rate: {label} gates, stream seed {stream_seed}, {count} records")
                test.configure(**gates)
                test.clear()
                test.ctrl(True, spec.CTRL_IRQ_DONE)

                # Warm up faster than real time but slower than the gate engine, which then idles
                clock = test.send(warm, test.clock + 10, spacing=GATE_RATE_WARM_SPACING)
                test.at(clock + 200)
                test.command(spec.START)

                # Send the burst at one record per two clocks and stop after it
                first = test.clock + 10
                clock = test.send(burst[:count], first, spacing=2)
                test.at(clock + 2)
                stop = test.command(spec.STOP)
                test.read_out()
                counted = sum(test.models[-1].stored_counted)
                if counted != count:
                    raise ValueError(f"gate_rate: {counted} of {count} burst records counted")
                test.meta["bursts"].append({"segment": len(test.beats) - 1, "gates": label,
                                            "stream_seed": stream_seed, "records": count,
                                            "first_clock": first + 1, "stop_clock": stop.ready})
    test.cmds.end()
    return test


PHYSICS_CONFIG = dict(predelay=2, gate=100, long_delay=1000, rossi_shift=3)


@case
def physics_uncorrelated(seed=1):
    test = Case("physics_uncorrelated", seed, kind="measure")
    test.meta["checks"] = ["R+A minus A doubles of a Poisson source within 3 standard deviations of zero"]
    test.start_cycle(**PHYSICS_CONFIG)
    events = gen.background(test.rng, 12e6, 300_000_000 * UNITS, duration_units=500_000 * UNITS)
    clock = test.send(events, test.clock + 10)
    test.at(clock + 20)
    test.command(spec.STOP)
    test.finish()
    return test


@case
def physics_correlated(seed=1):
    test = Case("physics_correlated", seed, kind="measure")
    test.meta["checks"] = ["doubles within 3 standard deviations of the generator's correlated pairs",
                           "Rossi die-away from a fit within 5 % of the generator's"]
    test.start_cycle(**PHYSICS_CONFIG)
    start = 400_000_000 * UNITS
    duration = 1_500_000 * UNITS
    die_away = 20.0
    chains = gen.fission_chains(test.rng, 4e6, start, duration, 0.75, die_away)
    events = gen.merge(chains, gen.background(test.rng, 1e6, start, duration_units=duration))
    clock = test.send(events, test.clock + 10)
    test.meta["chains"] = [event.chain for event in events]
    test.meta["die_away_ns"] = die_away
    test.at(clock + 20)
    test.command(spec.STOP)
    test.finish()
    return test


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the files of one analyzer case.")
    parser.add_argument("name", help="case name, or list")
    parser.add_argument("folder", nargs="?")
    parser.add_argument("--seed", type=int)
    parser.add_argument("--bin-width", type=int, help="bin width of the build under test, for narrow-bin cases")
    args = parser.parse_args(argv)
    if args.name == "list":
        print("\n".join(sorted(CASES) + ["system_correlated"]))
        return 0
    if args.name not in CASES and args.name != "system_correlated" or not args.folder:
        print(f"cases: unknown case '{args.name}' or no folder", file=sys.stderr)
        return 2
    if args.name == "system_correlated":
        from .system import system_correlated
        CASES[args.name] = system_correlated
    builder = CASES[args.name]
    options = {} if args.seed is None else {"seed": args.seed}
    if args.bin_width is not None:
        options["bin_width"] = args.bin_width
    test = builder(**options)
    test.save(args.folder)
    return 0


if __name__ == "__main__":
    sys.exit(main())
