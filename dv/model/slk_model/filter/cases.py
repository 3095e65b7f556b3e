"""Filter directed cases: python -m slk_model.filter.cases <name> <folder> [--loopback <run folder>]."""

import argparse
import os
import sys

import numpy as np

from . import files
from . import spec
from .model import FilterModel, plan_streams

RESET_CLOCKS = 16
# Clock of a write's pready relative to its setup
READY = spec.REGISTER_CLOCKS - 1
# Time key of the first record of most cases, away from 0 and from any carry
KEY_BASE = 0x1234 << 40
ALL_FLAGS = tuple(1 << bit for bit in range(16))
# Replans with other draws that must judge every access alike where the timing is random
REPLANS = 4


def log(text):
    print(f"cases: {text}", flush=True)


class Case:
    """Commands and beats of one case, judged by the model when saved."""

    def __init__(self, name, seed, channel_count_bits=spec.CHANNEL_COUNT_BITS):
        self.name = name
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.cmds = files.CommandWriter()
        self.beats = [[]]
        self.gaps = (0, 0)
        self.channel_count_bits = channel_count_bits
        self.meta = {"name": name, "seed": seed, "kind": "directed", "checks": [], "marks": {},
                     "channel_count_bits": channel_count_bits}

    # Commands
    @property
    def clock(self):
        return self.cmds.clock

    def at(self, clock):
        self.cmds.at(clock)
        return self

    def wait(self, clocks):
        self.cmds.wait(clocks)
        return self

    def write(self, address, data, strobe=0xF, intent=None):
        access = self.cmds.write(address, data, strobe)
        access.intent = intent
        return access

    def read(self, address):
        access = self.cmds.read(address)
        access.intent = None
        return access

    def write_ready_at(self, ready, address, data, strobe=0xF, intent=None):
        """A write whose pready falls in clock ready."""
        self.at(ready - READY)
        return self.write(address, data, strobe, intent)

    def settings(self, intent="ok", **values):
        for name, value in values.items():
            self.write(spec.SETTING_OFFSET[name.upper()], value, intent=intent)

    def neighbors(self, masks, intent="ok"):
        for channel, mask in sorted(masks.items()):
            self.write(spec.neighbors_address(channel), mask, intent=intent)

    def ctrl(self, enable, masks=0):
        return self.write(spec.CTRL, (spec.CTRL_ENABLE if enable else 0) | masks, intent="ok")

    def ready(self, percent):
        self.cmds.ready(percent)

    def read_counters(self, names=spec.COUNTERS):
        for name in names:
            self.read(spec.COUNTER_OFFSET[name])
            self.read(spec.COUNTER_OFFSET[name] + 4)

    def read_channel_counts(self, channels=range(spec.CHANNELS)):
        for channel in channels:
            self.read(spec.crosstalk_address(channel))
            self.read(spec.vetoed_address(channel))

    def read_settings(self):
        for _name, offset, _width, _reset in spec.SETTINGS:
            self.read(offset)

    # Stream
    def free_beat(self):
        segment = self.beats[-1]
        return segment[-1][0] + 1 if segment else 0

    def beat(self, clock, last, data):
        segment = self.beats[-1]
        if segment and clock <= segment[-1][0]:
            raise ValueError(f"{self.name}: beat at clock {clock} overlaps the one before")
        segment.append((clock, last, data & spec.BEAT_MASK))

    def fill(self):
        return int(self.rng.integers(0, 1 << 62)) | int(self.rng.integers(0, 1 << 62)) << 62 \
            | int(self.rng.integers(0, 16)) << 124

    def record(self, arrival, key, channel, klass=spec.NEUTRON, flags=0):
        """One record whose second beat is planned for clock arrival."""
        self.beat(arrival - 1, 0, spec.make_first(key, channel, klass, flags, self.fill()))
        self.beat(arrival, 1, self.fill())
        return arrival

    def records(self, items, start=None, spacing=2):
        """Records (key, channel, class, flags) one every spacing clocks, or with spacing drawn from a list."""
        clock = (self.free_beat() if start is None else start) + 1
        arrivals = []
        for item in items:
            key, channel, *rest = item
            arrivals.append(self.record(clock, key, channel, *rest))
            step = spacing if isinstance(spacing, int) else int(self.rng.choice(spacing))
            clock += max(step, 2)
        return arrivals

    def reset(self, clocks=RESET_CLOCKS):
        self.cmds.reset(clocks)
        self.beats.append([])

    def reset_in_access(self, offset, clocks):
        access = self.cmds.reset_in_access(offset, clocks)
        self.beats.append([])
        return access

    def mark(self, name, value):
        self.meta["marks"][name] = value

    # Model of the planned case
    def segment_ends(self):
        return self.cmds.resets + [self.cmds.clock]

    def random_timing(self):
        if self.gaps[0]:
            return True
        return any(0 < percent < 100 for readies in self.cmds.readies for _clock, percent in readies)

    def plan(self, rng=None, tail=0):
        """Streams and verdicts of every segment, the last one tail clocks longer; each access gets
        expect_error."""
        rng = rng or np.random.default_rng(self.seed + 1000)
        plans = []
        percent = 100
        ends = self.segment_ends()
        for segment, accesses in enumerate(self.cmds.planned):
            for access in accesses:
                access.expect_error = None
            end = ends[segment]
            if segment == len(ends) - 1:
                end = max(end, self.free_beat()) + tail
            beats = [beat for beat in self.beats[segment] if beat[0] < end] if segment < len(self.beats) else []
            readies = self.cmds.readies[segment]
            live = [access for access in accesses if not getattr(access, "abandoned", False)]
            streams = plan_streams(beats, readies, live, end, rng, self.gaps, percent, self.channel_count_bits)
            plans.append((streams, live, end))
            if readies:
                percent = readies[-1][1]
        return plans

    def verdicts(self):
        return [bool(access.expect_error) for accesses in self.cmds.planned for access in accesses
                if not getattr(access, "abandoned", False)]

    def review(self):
        """Say where the model's verdict differs from the intent of a write."""
        disagreements = 0
        for segment, accesses in enumerate(self.cmds.planned):
            for access in accesses:
                if getattr(access, "intent", None) is None:
                    continue
                if bool(access.expect_error) != (access.intent == "refused"):
                    disagreements += 1
                    log(f"{self.name}: NOTE segment {segment} {access.describe()} meant {access.intent}, the model "
                        f"says {'refused (' + str(access.refusal) + ')' if access.expect_error else 'ok'}")
        return disagreements

    def drained(self, plans):
        """Last clock of any planned transfer of the last segment."""
        streams, _live, _end = plans[-1]
        return max([beat[0] for beat in streams[0] + streams[1]] + [0])

    def finish(self, margin=40):
        """Let every record leave, then read the counters and STATUS and end."""
        readies = [percent for segment in self.cmds.readies for _clock, percent in segment]
        if readies and readies[-1] < 100:
            self.ready(100)
        last = self.free_beat()
        if self.random_timing():
            # The drawn timing of a run can lag the plan, so leave room beyond the slowest of several draws
            latest = 0
            for draw in range(REPLANS):
                plans = self.plan(np.random.default_rng(self.seed + 2000 + draw), tail=4 * last + 1000)
                latest = max(latest, self.drained(plans))
            span = max(latest - last, 0)
            margin += span + span // 2 + 200
            last = latest
        self.at(max(self.clock, last + margin))
        self.read(spec.STATUS)
        self.read_counters()
        self.read(spec.STATUS)
        self.cmds.end()

    def save(self, folder):
        os.makedirs(folder, exist_ok=True)
        self.plan()
        disagreements = self.review()
        if self.random_timing():
            verdicts = self.verdicts()
            for draw in range(REPLANS):
                self.plan(np.random.default_rng(self.seed + 3000 + draw))
                if self.verdicts() != verdicts:
                    log(f"{self.name}: ERROR an access is judged differently under another draw of the timing")
                    disagreements += 1
                    break
            self.plan()

        # Write no command file for a case the model judges otherwise, so make cannot take it as built
        if disagreements:
            log(f"{self.name}: ERROR {disagreements} accesses judged otherwise than the case meant")
            return 1
        self.cmds.save(os.path.join(folder, "cmds.txt"))
        files.write_beats(os.path.join(folder, "beats.txt"), self.beats)
        files.write_source(folder, self.gaps[0], max(self.gaps[1], 1))
        self.meta["end"] = self.cmds.clock
        self.meta["segments"] = len(self.beats)
        files.write_case_json(os.path.join(folder, "case.json"), self.meta)
        records = sum(len(segment) for segment in self.beats) // 2
        accesses = sum(len(planned) for planned in self.cmds.planned)
        log(f"{self.name}: {accesses} accesses, {records} records, {len(self.beats)} segments, END at clock "
            f"{self.cmds.clock}")
        return 0

    def loopback(self, folder):
        """Stand-in logs of a run from the plan, to exercise the checker without a simulation."""
        os.makedirs(folder, exist_ok=True)
        plans = self.plan()
        segments = {"in": [], "out": [], "apb": [], "irq": [], "ready": []}
        for number, ((in_beats, out_beats, ready_log), live, end) in enumerate(plans):
            last = number == len(plans) - 1
            if last:
                end = max([beat[0] for beat in in_beats + out_beats] + [access.ready for access in live] + [0]) + 2
                ready_log = [change for change in ready_log if change[0] < end]
                ready_log.append((end - 1,) + ready_log[-1][1:])
            model = FilterModel(self.channel_count_bits).run(in_beats, out_beats, live, end)
            for access in live:
                access.error = access.expect_error
                if not access.write:
                    access.data = access.expect
            apb = list(live)
            for access in self.cmds.planned[number]:
                if getattr(access, "abandoned", False):
                    access.ready = access.reset_clock
                    apb.append(access)
            segments["in"].append(in_beats)
            segments["out"].append(out_beats)
            segments["apb"].append(sorted(apb, key=lambda access: access.setup))
            segments["irq"].append(model.irq_changes())
            segments["ready"].append(ready_log)
        files.write_beats(os.path.join(folder, files.BEATS_LOG), segments["in"])
        files.write_beats(os.path.join(folder, files.OUT_LOG), segments["out"])
        files.write_accesses(os.path.join(folder, files.APB_LOG), segments["apb"])
        files.write_irq(os.path.join(folder, files.IRQ_LOG), segments["irq"])
        files.write_ready(os.path.join(folder, files.READY_LOG), segments["ready"])


CASES = {}


def case(function):
    CASES[function.__name__] = function
    return function


def start(test, masks=0, neighbors=None, **values):
    """Settings and neighbor masks while disabled, then enable."""
    test.settings(**values)
    test.neighbors(neighbors or {})
    return test.ctrl(True, masks)


def restart(test, masks=0, neighbors=None, **values):
    """Disable, wait until no enabled record can be in the judge, change settings and enable again."""
    test.ctrl(False, masks)
    test.wait(spec.L_JUDGE)
    return start(test, masks, neighbors, **values)


def quiet(test, margin=12):
    """Move the commands past the last planned beat."""
    return test.at(max(test.clock, test.free_beat() + margin))


# Registers
@case
def registers(seed=1):
    test = Case("registers", seed)
    test.meta["checks"] = ["reset values", "field widths", "byte strobes", "every refused access",
                           "atomic counter reads"]

    # Reset values of every mapped word, the holding register first
    test.read(spec.COUNTER_OFFSET["DROPPED"] + 4)
    for address in (spec.ID, spec.VERSION, spec.CTRL, spec.STATUS):
        test.read(address)
    test.read_settings()
    test.read_counters()
    for channel in range(spec.CHANNELS):
        test.read(spec.neighbors_address(channel))
    test.read_channel_counts()

    # Settings written with every bit, random values and zero, read back
    for _name, offset, _width, _reset in spec.SETTINGS:
        values = (0, int(test.rng.integers(0, 1 << 32)), 0xFFFFFFFF)
        if offset in spec.ACTIONS:
            values = (0, 2, 0xFFFFFFFC, 0x5, 1)
        for value in values:
            test.write(offset, value, intent="ok")
            test.read(offset)
    for channel in (0, 6, 15):
        test.write(spec.neighbors_address(channel), 0xFFFFFFFF, intent="ok")
        test.read(spec.neighbors_address(channel))
        test.write(spec.neighbors_address(channel), int(test.rng.integers(0, 1 << 32)), intent="ok")
        test.read(spec.neighbors_address(channel))
    test.write(spec.CTRL, 0xFFFFFCFE, intent="ok")
    test.read(spec.CTRL)
    test.write(spec.CTRL, 0, intent="ok")
    test.write(spec.STATUS, 0xFFFFFFFF, intent="ok")
    test.read(spec.STATUS)

    # Actions that would store 3, whole and through the byte strobes
    for offset in spec.ACTIONS:
        test.write(offset, 2, intent="ok")
        test.write(offset, 3, intent="refused")
        test.write(offset, 0xFFFFFFFF, intent="refused")
        test.write(offset, 0x00000103, 0x2, intent="ok")
        test.write(offset, 0x00000003, 0x0, intent="refused")
        test.write(offset, 0x00000001, 0x0, intent="ok")
        test.write(offset, 0x00000001, 0x1, intent="ok")
        test.write(offset, 0x00000103, 0x1, intent="refused")
        test.read(offset)

    # Byte strobes, partial and none
    test.write(spec.XT_WINDOW, 0x11223344, intent="ok")
    test.write(spec.XT_WINDOW, 0xAABBCCDD, 0x5, intent="ok")
    test.read(spec.XT_WINDOW)
    test.write(spec.VETO_WINDOW, 0xAABBCCDD, 0xA, intent="ok")
    test.read(spec.VETO_WINDOW)
    test.write(spec.VETO_WINDOW, 0x55555555, 0x0, intent="ok")
    test.read(spec.VETO_WINDOW)
    test.write(spec.SOURCE_FLAG_REJECT, 0x0000A500, 0x2, intent="ok")
    test.read(spec.SOURCE_FLAG_REJECT)
    test.write(spec.XT_SOURCE_CLASS, 0xFFFFFFF5, 0x1, intent="ok")
    test.read(spec.XT_SOURCE_CLASS)
    test.write(spec.neighbors_address(9), 0x00005A00, 0x2, intent="ok")
    test.read(spec.neighbors_address(9))
    test.write(spec.neighbors_address(9), 0x000000FF, 0x0, intent="ok")
    test.read(spec.neighbors_address(9))
    test.write(spec.CTRL, 0x00000301, 0x2, intent="ok")
    test.read(spec.CTRL)
    test.write(spec.CTRL, 0x00000001, 0x0, intent="ok")
    test.read(spec.CTRL)

    # Read-only words, with every byte and with none
    read_only = [spec.ID, spec.VERSION, spec.crosstalk_address(0), spec.crosstalk_address(15),
                 spec.vetoed_address(3), spec.vetoed_address(15)]
    read_only += [offset + high for offset in spec.COUNTER_OFFSET.values() for high in (0, 4)]
    for word in read_only:
        test.write(word, 0x5A5A5A5A, intent="refused")
        test.write(word, 0, 0x0, intent="refused")
    test.read(spec.ID)
    test.read(spec.COUNTER_OFFSET["RECORDS_IN"])

    # Unmapped and misaligned addresses
    for word in (0x0034, 0x0040, 0x007C, spec.COUNTER_END, 0x00FC, 0x0140, 0x01FC, 0x0240, 0x027C, 0x02C0, 0x0300,
                 0x0800, 0x8000, 0xFFFC):
        test.read(word)
        test.write(word, 0xFFFFFFFF, intent="refused")
        test.write(word, 0, 0x0, intent="refused")
    for word in (0x0001, 0x0002, 0x0003, 0x000A, 0x0012, 0x0081, 0x0102, 0x0203, 0x0286):
        test.read(word)
        test.write(word, 0xFFFFFFFF, intent="refused")

    # Settings refused while enabled, with every byte and with none, then taken once disabled
    test.settings(xt_window=960, veto_window=38400, veto_channels=0x8000)
    test.neighbors({1: 0x0001})
    test.ctrl(True)
    for offset in (spec.XT_ACTION, spec.XT_WINDOW, spec.VETO_CHANNELS, spec.neighbors_address(1)):
        test.write(offset, 0, intent="refused")
        test.write(offset, 0, 0x0, intent="refused")
        test.read(offset)
    test.write(spec.STATUS, 0x300, intent="ok")
    test.write(spec.CTRL, spec.CTRL_ENABLE | spec.IRQ_ORDER_ERROR, intent="ok")

    # Counters under traffic: low then high, high alone, and the low of one with the high of another
    keys = KEY_BASE + np.cumsum(test.rng.integers(0, 400, 160))
    items = [(int(key), int(test.rng.choice([0, 1, 15])), spec.NEUTRON) for key in keys]
    arrivals = test.records(items, start=test.clock + 4, spacing=[2, 2, 3, 5])
    test.at(arrivals[20])
    for name in spec.COUNTERS[:5]:
        test.read(spec.COUNTER_OFFSET[name])
        test.read(spec.COUNTER_OFFSET[name] + 4)
    test.read(spec.COUNTER_OFFSET["RECORDS_OUT"] + 4)
    test.read(spec.COUNTER_OFFSET["RECORDS_IN"])
    test.read(spec.COUNTER_OFFSET["CROSSTALK"] + 4)
    test.read(spec.COUNTER_OFFSET["VETOED"] + 4)
    test.read_channel_counts((0, 1, 15))
    test.at(arrivals[-1] + 10)
    test.ctrl(False)
    test.wait(spec.L_JUDGE)
    test.settings(xt_window=0)
    test.read_channel_counts((0, 1, 15))
    test.finish()
    return test


@case
def first_clock(seed=1):
    test = Case("first_clock", seed)
    test.meta["checks"] = ["a beat and an APB access in clock 0 after the power-up reset, a commanded reset of 16 "
                           "clocks, one of one clock and one that abandons an access",
                           "windows closed after each reset"]
    neighbors = {2: 0x0002}

    # Clock 0 after power-up: a record's first beat and a read
    test.record(1, KEY_BASE, 1)
    test.read(spec.ID)
    start(test, neighbors=neighbors, xt_window=1000)
    test.records([(KEY_BASE + 10, 1), (KEY_BASE + 20, 2)], start=test.clock + 2)
    quiet(test)
    test.read_counters(("RECORDS_IN", "CROSSTALK"))

    # A source before a reset, and its neighbor in clock 1 after it, which arrives disabled
    test.record(test.clock + 4, KEY_BASE + 100, 1)
    test.at(test.free_beat() + 1)
    test.reset(RESET_CLOCKS)
    test.record(1, KEY_BASE + 101, 2)
    test.write(spec.CTRL, spec.CTRL_ENABLE, intent="ok")
    test.read(spec.CTRL)
    test.read(spec.XT_WINDOW)
    test.read(spec.neighbors_address(2))
    restart(test, neighbors=neighbors, xt_window=1000)
    test.records([(KEY_BASE + 200, 1), (KEY_BASE + 300, 2)], start=test.clock + 2)
    quiet(test)
    test.read_counters(("RECORDS_IN", "RECORDS_OUT", "CROSSTALK"))

    # A one-clock reset, then a write and a beat in clock 0
    test.reset(1)
    test.record(1, KEY_BASE + 400, 1)
    test.write(spec.CTRL, spec.CTRL_ENABLE, intent="ok")
    test.records([(KEY_BASE + 500, 1)], start=6)
    quiet(test)
    test.read(spec.COUNTER_OFFSET["RECORDS_IN"])

    # A reset that abandons a write, then a read in clock 0
    test.write(spec.CTRL, 0, intent="ok")
    test.write(spec.XT_WINDOW, 7)
    test.reset_in_access(2, 3)
    test.record(1, KEY_BASE + 600, 2)
    test.read(spec.XT_WINDOW)
    test.read(spec.STATUS)
    test.read(spec.COUNTER_OFFSET["RECORDS_IN"])
    test.finish()
    return test


# Windows
def pair_keys(start, span, count):
    """Keys of isolated pairs, each far enough from the one before that no window reaches it."""
    return [start + index * span for index in range(count)]


@case
def window_ends(seed=1):
    test = Case("window_ends", seed)
    test.meta["checks"] = ["T - T_source equal to the window and one above it, for both rules",
                           "windows of 0xFFFFFFFF near the largest key, and deadlines across the 35-bit split",
                           "records two and four clocks apart"]
    veto = 15
    neighbors = {5: 1 << 4, 6: 1 << 4}
    items = []

    def pairs(window, veto_window, base, span):
        keys = pair_keys(base, span, 16)
        for index, offset in enumerate((0, 1, 0, 1)):
            key = keys[2 * index]
            items.append((key, 4))
            items.append((key + window + offset, 5 + index % 2))
        for index, offset in enumerate((0, 1, 0, 1)):
            key = keys[2 * index + 9]
            items.append((key, veto))
            items.append((key + veto_window + offset, 7))

    # Default windows, then wide ones, then windows whose deadlines carry out of the low 35 bits
    for window, veto_window, base in ((960, 38400, KEY_BASE), (0x7FFFFFFF, 0xFFFFFFFF, KEY_BASE + (1 << 36)),
                                      (977, 40000, (0x5A << 35) + (1 << 35) - 970)):
        start(test, neighbors=neighbors, xt_window=window, veto_window=veto_window, veto_channels=1 << veto)
        items.clear()
        span = 2 * max(window, veto_window) + 5
        pairs(window, veto_window, base, span)
        test.records(items, start=test.clock + 2, spacing=[2, 4])
        quiet(test)
        test.ctrl(False)
        test.wait(spec.L_JUDGE)

    # Both windows at 0xFFFFFFFF just below the largest key, so the deadlines need the 71st bit
    top = (1 << spec.KEY_BITS) - 1
    start(test, neighbors=neighbors, xt_window=0xFFFFFFFF, veto_window=0xFFFFFFFF, veto_channels=1 << veto)
    test.records([(top - (1 << 33), 4), (top - (1 << 33) + 5, veto), (top - 3, 5), (top - 2, 7), (top, 6),
                  (top, 7)], start=test.clock + 2)
    quiet(test)
    test.read_counters(("CROSSTALK", "VETOED"))
    test.read_channel_counts((5, 6, 7))
    test.finish()
    return test


@case
def window_zero(seed=1):
    test = Case("window_zero", seed)
    test.meta["checks"] = ["XT_WINDOW = 0 and VETO_WINDOW = 0: only records with the source's own key are marked"]
    neighbors = {5: 1 << 4}
    start(test, neighbors=neighbors, xt_window=0, veto_window=0, veto_channels=1 << 14)
    key = KEY_BASE
    items = [(key, 4), (key, 5), (key + 1, 5), (key + 10, 4), (key + 11, 5), (key + 20, 14), (key + 20, 6),
             (key + 20, 5), (key + 21, 6), (key + 30, 4), (key + 30, 14), (key + 30, 5), (key + 30, 5)]
    test.records(items, start=test.clock + 2)
    quiet(test)
    test.read_counters(("CROSSTALK", "VETOED"))
    test.finish()
    return test


@case
def key_split(seed=1):
    test = Case("key_split", seed)
    test.meta["checks"] = ["order and window compares where the low 35 bits and the high bits of the key disagree",
                           "keys that differ only in TIMESTAMP_EXT", "records two clocks apart"]
    neighbors = {5: 1 << 4, 6: 1 << 4 | 1 << 5}
    low = 1 << 35
    ext = 1 << 54
    start(test, neighbors=neighbors, xt_window=100, veto_window=100, veto_channels=1 << 15)
    items = [
        # High part up, low part down: in order, and outside a window that the low part alone would hit
        (3 * low + low - 5, 4), (4 * low + 1, 5), (4 * low + 90, 6),
        # High part down, low part up: order errors
        (5 * low + 10, 4), (4 * low + low - 1, 5), (6 * low, 4), (5 * low + 20, 6),
        # Deadlines carried into the high part, hit and missed across the boundary
        (7 * low - 50, 4), (7 * low + 50, 5), (7 * low + 51, 6), (8 * low - 30, 15), (8 * low + 70, 6),
        (8 * low + 71, 5),
        # Keys apart only in TIMESTAMP_EXT
        (ext + 7, 4), (2 * ext + 7, 5), (2 * ext + 7, 6), (2 * ext + 6, 4), (3 * ext, 15), (3 * ext + 100, 6),
        (3 * ext + 101, 6), ((1 << spec.KEY_BITS) - 1 - ext, 5),
    ]
    test.records(items, start=test.clock + 2)
    quiet(test)
    test.read_counters(("CROSSTALK", "VETOED", "ORDER_ERRORS"))
    test.finish()
    return test


@case
def equal_keys(seed=1):
    test = Case("equal_keys", seed)
    test.meta["checks"] = ["equal keys in both channel orders: only the later record is cross-talk",
                           "three records with one key", "an equal key is in order"]
    neighbors = {3: 0x0030, 4: 0x0028, 5: 0x0018}
    start(test, neighbors=neighbors, xt_window=500)
    key = KEY_BASE
    items = [(key, 4), (key, 5), (key + 1000, 5), (key + 1000, 4), (key + 2000, 3), (key + 2000, 4),
             (key + 2000, 5), (key + 3000, 5, spec.GAMMA), (key + 3000, 4), (key + 4000, 4), (key + 4000, 4)]
    test.records(items, start=test.clock + 2, spacing=[2, 3])
    quiet(test)
    test.read_counters(("CROSSTALK", "ORDER_ERRORS"))
    test.read_channel_counts((3, 4, 5))
    test.finish()
    return test


@case
def self_neighbor(seed=1):
    test = Case("self_neighbor", seed)
    test.meta["checks"] = ["a channel in its own mask is judged against earlier sources of its channel, never its "
                           "own update"]
    start(test, neighbors={3: 1 << 3, 8: 1 << 8 | 1 << 2}, xt_window=300, xt_action=spec.DROP)
    key = KEY_BASE
    items = [(key, 3), (key + 300, 3), (key + 600, 3), (key + 901, 3), (key + 2000, 8), (key + 2000, 8),
             (key + 2301, 8), (key + 2400, 2), (key + 2700, 8), (key + 2701, 8)]
    test.records(items, start=test.clock + 2)
    quiet(test)
    test.read_counters(("CROSSTALK", "DROPPED"))
    test.read_channel_counts((3, 8))
    test.finish()
    return test


@case
def two_clocks(seed=1):
    test = Case("two_clocks", seed)
    test.meta["checks"] = ["records of neighbors two clocks apart see each other's update",
                           "a deadline replaced, closed by an order error and opened again two clocks apart"]
    neighbors = {1: 1 << 2, 2: 1 << 1, 3: 1 << 2 | 1 << 1}
    start(test, neighbors=neighbors, xt_window=100, veto_window=50, veto_channels=1 << 12)
    key = KEY_BASE
    items = [(key, 1), (key + 10, 2), (key + 110, 1), (key + 111, 3), (key + 200, 12), (key + 210, 2),
             (key + 251, 1), (key + 300, 2), (key + 250, 3, spec.GAMMA), (key + 260, 1), (key + 265, 3),
             (key + 400, 2), (key + 350, 1), (key + 360, 3), (key + 500, 12), (key + 490, 3), (key + 510, 3)]
    for spacing in (2, 3, 4):
        test.records([(k + spacing * 1000, c, *rest) for k, c, *rest in items], start=test.clock + 2,
                      spacing=spacing)
        quiet(test)
        test.ctrl(False)
        test.wait(spec.L_JUDGE)
        test.ctrl(True)
    test.read_counters(("CROSSTALK", "VETOED", "ORDER_ERRORS"))
    test.finish()
    return test


@case
def chain_three(seed=1):
    test = Case("chain_three", seed)
    test.meta["checks"] = ["a neutron scattering through three detectors marks the second and the third, with tag "
                           "and with drop", "a record that is not a source breaks the chain"]
    neighbors = {1: 1 << 0, 2: 1 << 1}
    key = KEY_BASE
    items = [(key, 0), (key + 500, 1), (key + 1300, 2), (key + 10000, 0), (key + 10500, 1, spec.GAMMA),
             (key + 11300, 2), (key + 20000, 0), (key + 20500, 1, spec.NEUTRON, spec.FLAG_PILEUP), (key + 21300, 2),
             (key + 30000, 0), (key + 30961, 1), (key + 31000, 2)]
    for action in (spec.TAG, spec.DROP):
        start(test, neighbors=neighbors, xt_window=960, xt_action=action)
        test.records(items, start=test.clock + 2, spacing=[2, 4])
        quiet(test)
        test.ctrl(False)
        test.wait(spec.L_JUDGE)
    test.read_counters(("CROSSTALK", "DROPPED"))
    test.read_channel_counts((1, 2))
    test.finish()
    return test


@case
def both_rules(seed=1):
    test = Case("both_rules", seed)
    test.meta["checks"] = ["both rules on one record with every pair of actions", "one rule alone with each action"]
    veto = 15
    neighbors = {5: 1 << 4}
    key = KEY_BASE
    for xt_action in (spec.OFF, spec.TAG, spec.DROP):
        for veto_action in (spec.OFF, spec.TAG, spec.DROP):
            start(test, neighbors=neighbors, xt_window=960, veto_window=2000, veto_channels=1 << veto,
                  xt_action=xt_action, veto_action=veto_action)
            items = [(key, veto), (key + 1, 4), (key + 2, 5), (key + 3, 6), (key + 3000, 4), (key + 3001, 5),
                     (key + 3002, 4, spec.GAMMA)]
            test.records(items, start=test.clock + 2, spacing=[2, 3])
            key += 10000
            quiet(test)
            test.read_counters(("DROPPED", "CROSSTALK", "VETOED"))
            test.ctrl(False)
            test.wait(spec.L_JUDGE)
    test.read_channel_counts((4, 5, 6))
    test.finish()
    return test


@case
def veto_flags(seed=1):
    test = Case("veto_flags", seed)
    test.meta["checks"] = ["a paddle record with each flag opens the veto window unless VETO_FLAG_REJECT has it "
                           "(channel fault by default)", "a changed VETO_FLAG_REJECT",
                           "the target's flags play no part"]
    veto = 13
    key = KEY_BASE
    for mask in (0x0200, 0x00E9, 0x0000, 0xFFFF):
        start(test, veto_window=400, veto_channels=1 << veto, veto_flag_reject=mask, veto_action=spec.TAG)
        items = []
        for flag in (0,) + ALL_FLAGS:
            items += [(key, veto, spec.NEUTRON, flag), (key + 400, 6, spec.GAMMA, flag), (key + 401, 6)]
            key += 1000
        test.records(items, start=test.clock + 2, spacing=[2, 3, 4])
        quiet(test)
        test.read_counters(("VETOED",))
        test.ctrl(False)
        test.wait(spec.L_JUDGE)
    test.finish()
    return test


@case
def veto_forward(seed=1):
    test = Case("veto_forward", seed)
    test.meta["checks"] = ["the veto looks forward only", "records of veto channels pass unchanged and are never "
                           "sources or targets", "a second veto channel replaces the deadline"]
    neighbors = {6: 1 << 14 | 1 << 5, 14: 1 << 5, 15: 1 << 6}
    start(test, neighbors=neighbors, xt_window=960, veto_window=1000, veto_channels=1 << 14 | 1 << 15,
          veto_action=spec.DROP)
    key = KEY_BASE
    items = [(key - 5, 6), (key, 15), (key + 5, 6), (key + 5, 5), (key + 6, 14), (key + 7, 15), (key + 8, 6),
             (key + 10, 5), (key + 900, 15, spec.NEUTRON, spec.FLAG_CHANNEL_FAULT), (key + 1006, 6),
             (key + 1007, 6), (key + 1007, 14, spec.GAMMA), (key + 1500, 7), (key + 5000, 5), (key + 5001, 6),
             (key + 5002, 14), (key + 5003, 15)]
    test.records(items, start=test.clock + 2)
    quiet(test)
    test.read_counters(("CROSSTALK", "VETOED", "DROPPED"))
    test.read_channel_counts((5, 6, 14, 15))
    test.finish()
    return test


@case
def order_errors(seed=1):
    test = Case("order_errors", seed)
    test.meta["checks"] = ["an order error on a source, on a plain record and on a paddle record",
                           "the first record after ENABLE is never an order error", "ORDER_ERROR, its irq and "
                           "its clear in the clock its event shows and in the clock after"]
    veto = 15
    neighbors = {5: 1 << 4 | 1 << 6}
    start(test, masks=spec.IRQ_ORDER_ERROR, neighbors=neighbors, xt_window=960, veto_window=500,
          veto_channels=1 << veto)
    key = KEY_BASE
    items = [(key, 4), (key - 50, 7, spec.GAMMA), (key + 10, 5), (key + 20, 4), (key + 20, 5),
             (key - 100, 6), (key - 50, 5), (key - 40, 7), (key - 200, veto), (key - 190, 7), (key - 180, 5)]
    arrivals = test.records(items, start=test.clock + 2, spacing=[2, 3])
    quiet(test)
    test.read(spec.STATUS)
    test.read_counters(("ORDER_ERRORS", "CROSSTALK", "VETOED"))
    test.write(spec.STATUS, spec.ORDER_ERROR, 0x1, intent="ok")
    test.read(spec.STATUS)
    test.write(spec.CTRL, spec.CTRL_ENABLE, intent="ok")
    test.write(spec.CTRL, spec.CTRL_ENABLE | spec.IRQ_ORDER_ERROR, intent="ok")
    test.write(spec.STATUS, spec.ORDER_ERROR, 0x2, intent="ok")
    test.read(spec.STATUS)

    # Disabled records out of order count nothing; the first enabled one finds no previous key
    test.ctrl(False, spec.IRQ_ORDER_ERROR)
    test.records([(key - 1000, 4), (key - 2000, 5)], start=test.clock + 2)
    quiet(test)
    test.ctrl(True, spec.IRQ_ORDER_ERROR)
    test.records([(key - 3000, 4), (key - 2990, 5)], start=test.clock + 2)
    quiet(test)
    test.read(spec.STATUS)

    # Clear the sticky bit in the clock its event shows, and in the clock after
    for offset in (spec.L_COUNT - 1, spec.L_COUNT):
        base = key - 3000 + offset * 100000
        arrival = test.records([(base, 4), (base - 1, 4)], start=test.clock + 4)[-1]
        test.write_ready_at(arrival + offset, spec.STATUS, spec.ORDER_ERROR, intent="ok")
        test.read(spec.STATUS)
        test.write(spec.STATUS, spec.ORDER_ERROR, intent="ok")
        test.read(spec.STATUS)
    test.ctrl(True, 0)
    test.read_counters(("ORDER_ERRORS",))
    test.mark("arrivals", arrivals)
    test.finish()
    return test


@case
def framing(seed=1):
    test = Case("framing", seed)
    test.meta["checks"] = ["tlast on a first beat, a second beat without tlast with resync, a stray tlast between "
                           "records, enabled and disabled", "FRAME_ERROR, its irq and its clear",
                           "IDLE with a first beat held"]
    neighbors = {5: 1 << 4}
    key = KEY_BASE

    def damaged(clock, key):
        # A stray tlast, a record, a broken record, beats in resync, records, a stray tlast between records
        test.beat(clock, 1, test.fill())
        test.record(clock + 2, key, 4)
        test.beat(clock + 3, 0, spec.make_first(key + 1, 5, spec.NEUTRON, 0, test.fill()))
        test.beat(clock + 4, 0, test.fill())
        test.beat(clock + 5, 0, test.fill())
        test.beat(clock + 7, 1, test.fill())
        test.record(clock + 9, key + 2, 5)
        test.beat(clock + 10, 1, test.fill())
        test.record(clock + 12, key + 3, 5)
        test.beat(clock + 14, 0, test.fill())
        test.beat(clock + 15, 1, test.fill())
        test.beat(clock + 16, 1, test.fill())
        return clock + 17

    clock = damaged(10, key)
    test.at(clock + 10)
    test.read(spec.COUNTER_OFFSET["FRAME_ERRORS"])
    test.read(spec.STATUS)
    start(test, masks=spec.IRQ_FRAME_ERROR, neighbors=neighbors, xt_window=960)
    clock = damaged(test.clock + 4, key + 100)
    test.at(clock + 10)
    test.read_counters(("FRAME_ERRORS", "RECORDS_IN", "CROSSTALK"))
    test.read(spec.STATUS)
    test.write(spec.STATUS, spec.FRAME_ERROR, intent="ok")
    test.read(spec.STATUS)

    # A first beat held for a while: IDLE falls
    held = test.clock + 2
    test.beat(held, 0, spec.make_first(key + 200, 4, spec.NEUTRON, 0, test.fill()))
    test.at(held + 2)
    test.read(spec.STATUS)
    test.beat(test.clock + 6, 1, test.fill())
    quiet(test)
    test.read(spec.STATUS)

    # Clear the sticky bit in the clock a new framing error shows, then in the clock after
    for offset in (spec.L_COUNT - 1, spec.L_COUNT):
        error = test.clock + 6
        test.beat(error, 1, test.fill())
        test.write_ready_at(error + offset, spec.STATUS, spec.FRAME_ERROR, intent="ok")
        test.read(spec.STATUS)
    test.write(spec.STATUS, spec.FRAME_ERROR, intent="ok")
    test.read(spec.STATUS)
    test.ctrl(True, 0)
    test.finish()
    return test


# Enable and write rules
@case
def enable_offsets(seed=1):
    test = Case("enable_offsets", seed)
    test.meta["checks"] = ["ENABLE cleared and set at every clock offset from a cross-talk record's arrival, with "
                           "tag and with drop", "conservation after every trial"]
    neighbors = {5: 1 << 4}
    start(test, neighbors=neighbors, xt_window=960)
    key = KEY_BASE
    trials = []
    for action in (spec.TAG, spec.DROP):
        restart(test, neighbors=neighbors, xt_window=960, xt_action=action)
        for offset in range(-3, spec.L_JUDGE + 2):
            # Clear: the source and target arrive enabled unless the write comes first
            arrival = test.clock + 8
            test.records([(key, 4), (key + 100, 5)], start=arrival - 3)
            test.write_ready_at(arrival + offset, spec.CTRL, 0, intent="ok")
            test.records([(key + 200, 5)], start=arrival + 6)
            trials.append(("clear", action, offset, arrival))
            key += 10000
            quiet(test, 4)
            test.ctrl(True)
            test.wait(2)
        for offset in range(-3, spec.L_JUDGE + 2):
            # Set: the source arrives disabled, the target with ENABLE as the write leaves it
            test.ctrl(False)
            arrival = test.clock + 8
            test.records([(key, 4), (key + 100, 5)], start=arrival - 3)
            test.write_ready_at(arrival + offset, spec.CTRL, spec.CTRL_ENABLE, intent="ok")
            test.records([(key + 200, 5), (key + 300, 4), (key + 400, 5)], start=arrival + 6)
            trials.append(("set", action, offset, arrival))
            key += 10000
            quiet(test, 4)
        test.read_counters(("RECORDS_IN", "RECORDS_OUT", "DROPPED", "CROSSTALK"))
    test.mark("trials", trials)
    test.finish()
    return test


@case
def refused_settings(seed=1):
    test = Case("refused_settings", seed)
    test.meta["checks"] = ["settings writes refused while ENABLE is 1 and while an enabled record is in the judge",
                           "taken once the judge is free, and while only disabled records are in it",
                           "a refused write changes nothing"]
    neighbors = {5: 1 << 4}
    start(test, neighbors=neighbors, xt_window=960)
    key = KEY_BASE

    # Every setting while enabled, at any time
    words = [offset for _name, offset, _width, _reset in spec.SETTINGS]
    words += [spec.neighbors_address(channel) for channel in range(spec.CHANNELS)]
    for offset in words:
        test.write(offset, 0 if offset in spec.ACTIONS else 0x5A5A5A5A, intent="refused")
    test.read_settings()
    test.read(spec.neighbors_address(5))
    test.write(spec.STATUS, spec.STICKY, intent="ok")
    test.write(spec.CTRL, spec.CTRL_ENABLE | spec.IRQ_FRAME_ERROR, intent="ok")

    # ENABLE cleared just after an enabled record, then a settings write at each clock after it
    for delay in range(0, 4):
        arrival = test.clock + 6
        test.records([(key, 4)], start=arrival - 1)
        test.write_ready_at(arrival, spec.CTRL, 0, intent="ok")
        test.wait(delay)
        ready = test.clock + READY
        free = ready - 1 > arrival + spec.L_JUDGE
        test.write(spec.XT_WINDOW, 900 + delay, intent="ok" if free else "refused")
        test.write(spec.neighbors_address(5), 1 << 4 | 1 << delay, intent="ok")
        test.read(spec.XT_WINDOW)
        key += 5000
        test.ctrl(True)

    # A second enabled record extends the lock
    arrival = test.clock + 6
    test.records([(key, 4), (key + 10, 5)], start=arrival - 1)
    test.write_ready_at(arrival + 2, spec.CTRL, 0, intent="ok")
    test.write(spec.XT_WINDOW, 800, intent="refused")
    test.write(spec.XT_WINDOW, 801, intent="ok")
    key += 5000

    # Disabled records in the judge do not lock it
    arrival = test.clock + 3
    test.records([(key, 4), (key + 10, 5), (key + 20, 4)], start=arrival - 1)
    test.write_ready_at(arrival + 2, spec.XT_WINDOW, 700, intent="ok")
    test.write(spec.VETO_WINDOW, 701, intent="ok")
    test.write(spec.XT_ACTION, spec.DROP, intent="ok")
    test.read_settings()
    key += 5000
    test.ctrl(True)
    test.records([(key, 4), (key + 10, 5)], start=test.clock + 2)
    quiet(test)
    test.read_counters(("CROSSTALK", "DROPPED"))
    test.finish()
    return test


@case
def count_timing(seed=1):
    test = Case("count_timing", seed)
    test.meta["checks"] = ["reads with pready from 4 to 11 clocks after an event: a count shows from the event + "
                           "L_COUNT and a read holds the clock before pready", "IDLE around a record's way through",
                           "a sticky bit and irq from the event + L_COUNT"]
    start(test, masks=spec.IRQ_ORDER_ERROR | spec.IRQ_FRAME_ERROR, neighbors={5: 1 << 4}, xt_window=100,
          xt_action=spec.DROP)
    key = KEY_BASE
    reads = (spec.COUNTER_OFFSET["RECORDS_IN"], spec.COUNTER_OFFSET["DROPPED"], spec.COUNTER_OFFSET["RECORDS_OUT"],
             spec.crosstalk_address(5), spec.COUNTER_OFFSET["ORDER_ERRORS"], spec.STATUS,
             spec.COUNTER_OFFSET["FRAME_ERRORS"])
    for address in reads:
        for offset in range(2, 14):
            # A source, then its neighbor or an order error or a stray tlast, and a read at the offset
            arrival = test.clock + 8
            test.records([(key, 4)], start=arrival - 3)
            if address == spec.COUNTER_OFFSET["ORDER_ERRORS"]:
                test.records([(key - 1, 6)], start=arrival - 1)
            elif address == spec.COUNTER_OFFSET["FRAME_ERRORS"]:
                test.beat(arrival, 1, test.fill())
            else:
                test.records([(key + 50, 5 if address != spec.COUNTER_OFFSET["RECORDS_OUT"] else 6)],
                             start=arrival - 1)
            test.at(arrival + offset - READY)
            test.read(address)
            key += 1000
            test.at(test.clock + 12)
            if address == spec.STATUS:
                test.write(spec.STATUS, spec.STICKY, intent="ok")
    test.finish()
    return test


# Flow control and reset
@case
def output_hold(seed=1):
    test = Case("output_hold", seed)
    test.meta["checks"] = ["m_axis_tready held low for 100,000 clocks with records back to back: the input stalls, "
                           "nothing is lost, duplicated or reordered", "IDLE and the counters while held"]
    neighbors = {channel: 0xFFFF for channel in range(spec.CHANNELS)}
    start(test, neighbors=neighbors, xt_window=300, veto_window=100, veto_channels=1 << 15)
    test.ready(0)
    keys = KEY_BASE + np.cumsum(test.rng.integers(0, 200, 48))
    items = [(int(key), int(test.rng.integers(0, 16))) for key in keys]
    first = test.records(items, start=test.clock + 2)[0]
    test.at(first + 200)
    test.read(spec.STATUS)
    test.read_counters(("RECORDS_IN", "RECORDS_OUT"))
    test.at(first + 100000)
    test.read(spec.STATUS)
    test.read(spec.COUNTER_OFFSET["RECORDS_IN"])
    test.ready(100)
    test.at(test.clock + 40)
    test.read(spec.COUNTER_OFFSET["RECORDS_IN"])
    test.read(spec.COUNTER_OFFSET["RECORDS_OUT"])

    # Random back-pressure with records back to back
    test.ready(50)
    test.records([(int(keys[-1]) + 1000 + index * 37, index % 16) for index in range(200)], start=test.clock + 2)
    test.finish()
    return test


@case
def reset_mid_traffic(seed=1):
    test = Case("reset_mid_traffic", seed)
    test.meta["checks"] = ["a reset with records in the FIFO, in the judge and a first beat held, after 16 clocks "
                           "and after one", "counters at 0 and windows closed after it"]
    neighbors = {channel: 1 << ((channel + 1) % 16) | 1 << ((channel + 15) % 16) for channel in range(16)}
    key = KEY_BASE
    for length in (RESET_CLOCKS, 1):
        start(test, neighbors=neighbors, xt_window=2000, veto_window=500, veto_channels=1 << 15)
        test.ready(0)
        keys = key + np.cumsum(test.rng.integers(0, 300, 12))
        arrivals = test.records([(int(k), int(test.rng.integers(0, 16))) for k in keys], start=test.clock + 2)
        test.at(arrivals[-1] + 20)
        test.read(spec.COUNTER_OFFSET["RECORDS_IN"])
        test.ready(100)
        test.record(test.clock + 2, int(keys[-1]) + 10, 3)
        test.beat(test.clock + 3, 0, spec.make_first(int(keys[-1]) + 20, 4, spec.NEUTRON, 0, test.fill()))
        test.at(test.clock + 3)
        test.reset(length)
        test.record(1, int(keys[-1]) + 30, 4)
        test.read(spec.STATUS)
        test.read_counters(("RECORDS_IN", "RECORDS_OUT", "CROSSTALK"))
        key = int(keys[-1]) + 100

    # A first beat held when the reset falls, then a lone tlast beat in clock 0
    test.ready(100)
    held = test.clock + 4
    test.beat(held, 0, spec.make_first(key, 4, spec.NEUTRON, 0, test.fill()))
    test.at(held + 3)
    test.reset(2)
    test.beat(0, 1, test.fill())
    test.record(3, key + 10, 4)
    test.read(spec.STATUS)
    test.read(spec.COUNTER_OFFSET["FRAME_ERRORS"])
    test.finish()
    return test


@case
def all_masks(seed=1):
    test = Case("all_masks", seed)
    test.meta["checks"] = ["every channel's NEIGHBORS mask against sources on every channel"]
    masks = {channel: int(test.rng.integers(0, 1 << 16)) | 1 << ((channel + 3) % 16) for channel in range(16)}
    masks[0] = 0xFFFF
    masks[7] = 0
    start(test, neighbors=masks, xt_window=100)
    items = []
    key = KEY_BASE
    for source in range(16):
        for target in range(16):
            items += [(key, source), (key + 50, target)]
            key += 1000
    test.records(items, start=test.clock + 2, spacing=[2, 2, 3])
    quiet(test)
    for channel in range(16):
        test.read(spec.neighbors_address(channel))
    test.read_channel_counts()
    test.finish()
    return test


@case
def saturation(seed=1, channel_count_bits=4):
    test = Case("saturation", seed, channel_count_bits)
    test.meta["checks"] = [f"per-channel counts of {channel_count_bits} bits stop at their largest value while the "
                           "global counts go on"]
    start(test, neighbors={2: 1 << 1}, xt_window=100, veto_window=100, veto_channels=1 << 9)
    key = KEY_BASE
    items = []
    limit = (1 << channel_count_bits) + 3
    for index in range(limit):
        items += [(key, 1), (key + 10, 2), (key + 20, 9), (key + 30, 3)]
        key += 1000
    arrivals = test.records(items, start=test.clock + 2)
    test.at(arrivals[len(arrivals) // 2])
    test.read_channel_counts((2, 3))
    quiet(test)
    test.read_channel_counts((1, 2, 3))
    test.read_counters(("CROSSTALK", "VETOED"))
    test.finish()
    return test


# Random regression
@case
def random(seed=1):
    test = Case("random", seed)
    test.meta["checks"] = ["random settings, records, order and framing errors, ENABLE changes, with source gaps "
                           "and output back-pressure"]
    test.gaps = (30, 6)
    rng = test.rng
    key = KEY_BASE
    test.ready(60)
    for phase in range(6):
        veto_channels = int(rng.integers(0, 1 << 16)) & int(rng.integers(0, 1 << 16)) & int(rng.integers(0, 1 << 16))
        neighbors = {channel: int(rng.integers(0, 1 << 16)) for channel in range(16)}
        settings = dict(xt_action=int(rng.integers(0, 3)), veto_action=int(rng.integers(0, 3)),
                        xt_window=int(rng.choice([0, 30, 200, 960, int(rng.integers(0, 1 << 32))])),
                        veto_window=int(rng.choice([0, 100, 2000, 38400])),
                        xt_source_class=int(rng.integers(0, 16)), xt_target_class=int(rng.integers(0, 16)),
                        source_flag_reject=int(rng.choice([0x02E9, 0, int(rng.integers(0, 1 << 16))])),
                        veto_flag_reject=int(rng.choice([0x0200, 0, int(rng.integers(0, 1 << 16))])),
                        veto_channels=veto_channels)
        if phase:
            test.ctrl(False)
            test.wait(spec.L_JUDGE + 2)
        start(test, masks=int(rng.integers(0, 4)) << 8, neighbors=neighbors, **settings)
        test.write(spec.XT_WINDOW, 1, intent="refused")
        items = []
        for _ in range(300):
            key += int(rng.choice([0, 0, 1, 5, 20, 100, 400, 1500]))
            if rng.random() < 0.01:
                key -= int(rng.integers(1, 3000))
            flags = int(rng.choice(ALL_FLAGS)) if rng.random() < 0.2 else 0
            items.append((key, int(rng.integers(0, 16)), int(rng.choice([0, 1, 1, 1, 2, 3])), flags))
        test.ready((60, 20, 100, 50, 90, 35)[phase])
        arrivals = test.records(items, start=test.clock + 2, spacing=[2, 2, 2, 3, 4, 7])
        if phase == 3:
            # Hold the output a while with the input and framing errors still coming
            test.at(arrivals[40])
            test.ready(0)
            test.at(arrivals[40] + 300)
            test.ready(50)
        if phase % 2:
            beat = test.free_beat() + 3
            test.beat(beat, 1, test.fill())
            test.beat(beat + 2, 0, test.fill())
            test.beat(beat + 3, 0, test.fill())
            test.beat(beat + 4, 1, test.fill())
        test.at(arrivals[150])
        test.read_counters(("RECORDS_IN", "DROPPED", "CROSSTALK"))
        test.read(spec.STATUS)
        test.write(spec.STATUS, spec.STICKY, intent="ok")
        test.ctrl(True, int(rng.integers(0, 4)) << 8)
        test.at(test.free_beat() + 1)
    test.finish()
    return test


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the files of one filter case.")
    parser.add_argument("name", help="case name, or list")
    parser.add_argument("folder", nargs="?")
    parser.add_argument("--seed", type=int)
    parser.add_argument("--channel-count-bits", type=int)
    parser.add_argument("--loopback", help="also write stand-in logs of a run into this folder")
    args = parser.parse_args(argv)
    if args.name == "list":
        print("\n".join(sorted(CASES)))
        return 0
    if args.name not in CASES or not args.folder:
        print(f"cases: unknown case '{args.name}' or no folder", file=sys.stderr)
        return 2
    options = {}
    if args.seed is not None:
        options["seed"] = args.seed
    if args.channel_count_bits is not None:
        options["channel_count_bits"] = args.channel_count_bits
    test = CASES[args.name](**options)
    status = test.save(args.folder)
    if status == 0 and args.loopback:
        test.loopback(args.loopback)
        for name in ("cmds.txt", "beats.txt", "case.json"):
            source = os.path.join(os.path.abspath(args.folder), name)
            target = os.path.join(args.loopback, name)
            if os.path.lexists(target):
                os.remove(target)
            os.symlink(source, target)
    return status


if __name__ == "__main__":
    sys.exit(main())
