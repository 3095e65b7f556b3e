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

    def __init__(self, name, seed, exact=True, kind="directed"):
        self.name = name
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.cmds = files.CommandWriter()
        self.beats = [[]]
        self.meta = {"name": name, "seed": seed, "kind": kind, "exact": exact,
                     "checks": [], "notes": []}
        self.models = None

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
        self.write(spec.CTRL, (spec.CTRL_ENABLE if enable else 0) | masks)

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
        self.models = []
        for segment, accesses in enumerate(self.cmds.planned):
            for access in accesses:
                access.expect_error = None
            model = SegmentModel(self.transferred(segment), accesses, observed=False).run()
            self.models.append(model)
        return self.models[-1]

    def finish(self, margin=200):
        """Wait for DONE, then read STATUS, every counter, every bin and STATUS again."""
        model = self.plan()
        self.at(max(self.clock, model.done_estimate() + margin, self.last_beat() + margin))
        self.read(spec.STATUS)
        self.read_counters()
        self.read_histograms()
        self.read(spec.STATUS)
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


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the files of one analyzer case.")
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
    test.save(args.folder)
    return 0


if __name__ == "__main__":
    sys.exit(main())
