"""Gain engine figures: python -m slk_model.gain.measure <case> <run folder>... or <case> --worst <kept file>..."""

import argparse
import io
import json
import math
import os
import sys
from contextlib import redirect_stdout

import numpy as np

from . import check
from . import files
from . import generator as gen
from . import spec
from .model import GainModel

TARGETS = {
    "capture_batches": 30,
    "capture_error": 0.01,
    "drift_error": 0.01,
    "drift_rms": 0.005,
    "wait_states": spec.WAIT_STATES,
}

# Loop settings of the closed-loop figures
LOOP = dict(BATCH_LOG2=10, LOOP_GAIN=185, LOOP_SHIFT=5, MAX_STEP=0x1000, SETTLE=2048, RUN_LIMIT=32, DEADBAND=0,
            CLASS_MASK=gen.CLASS_MASK)
CAPTURE_BATCHES = 36
GUARD_BATCHES = 4
INSIDE_MARGIN = 0.008
DRIFT_BATCHES = 100


def log(text):
    print(f"measure: {text}", flush=True)


# Cases
def expected_clocks(spectrum, plan, batches, position=1.0, settings=LOOP):
    """Rough clocks that a number of batches of a channel take near a position."""
    share = sum(spectrum.sides(position)) * (1.0 - gen.OTHER_CLASS_SHARE - gen.REJECTED_FLAG_SHARE)
    return int(batches * ((1 << settings["BATCH_LOG2"]) / share * plan.interval + settings["SETTLE"]))


def streamed(test, start, stop, period):
    for plan in test.plans.values():
        plan.start = max(plan.start, start + 64)
    test.monitor(start + 1000, stop, period)
    test.stream(test.poisson_samples(stop))
    test.finish()
    return test


def loop_case(seed=1):
    """Captures from +10 % and -10 % and from just inside the capture range."""
    spectrum = gen.Spectrum(0.66, 1.25)
    edge = spectrum.capture_edge() - 1.0
    inside = round(edge - INSIDE_MARGIN, 3)
    plans = {0: gen.Plan(offset=0.10, interval=7.0, batch_limit=CAPTURE_BATCHES),
             1: gen.Plan(offset=-0.10, interval=7.0, batch_limit=CAPTURE_BATCHES),
             2: gen.Plan(offset=inside, interval=7.0, batch_limit=CAPTURE_BATCHES)}
    test = gen.ClosedLoop("loop", seed, LOOP, plans, spectrum)
    start = test.setup()
    stop = start + int(1.5 * max(expected_clocks(spectrum, plan, CAPTURE_BATCHES, 1.0 + plan.offset / 2)
                                 for plan in plans.values()))
    log(f"loop: capture edge at {100 * edge:+.2f} %, lock at {100 * (spectrum.lock() - 1):+.3f} %, start "
        f"inside at {100 * inside:+.1f} %")
    test.meta["marks"] = {"capture_edge": edge, "lock": spectrum.lock() - 1.0, "inside": inside}
    test.meta["checks"] = ["captures from +10 % and -10 %", "capture from just inside the capture range"]
    return streamed(test, start, stop, 5000)


def lost_case(seed=1):
    """A start outside the capture range ends in the run guard with the code held."""
    spectrum = gen.Spectrum(0.66, 1.25)
    plans = {3: gen.Plan(offset=0.20, interval=2.5, batch_limit=LOOP["RUN_LIMIT"] + 20, after_guard=GUARD_BATCHES)}
    test = gen.ClosedLoop("lost", seed, LOOP, plans, spectrum)
    start = test.setup()
    stop = start + int(1.5 * expected_clocks(spectrum, plans[3], LOOP["RUN_LIMIT"] + GUARD_BATCHES, 1.25))
    test.meta["marks"] = {"capture_edge": spectrum.capture_edge() - 1.0}
    test.meta["checks"] = ["run guard outside the capture range, code held off its limits"]
    return streamed(test, start, stop, 5000)


# Drifting channels: detector drift and the batch after which it starts
DRIFTS = {0: (0.05, 30), 5: (-0.05, 34), 10: (0.05, 38), 15: (-0.05, 42)}
DRIFT_INTERVAL = 10.0


def drift_case(seed=1):
    """Captures from +10 % on four channels, then 5 % of detector drift over 100 batches, up or down."""
    spectrum = gen.Spectrum(0.82, 1.12)
    plans = {channel: gen.Plan(offset=0.10, interval=DRIFT_INTERVAL, drift=drift, drift_batches=DRIFT_BATCHES,
                               drift_after=after, batch_limit=after + DRIFT_BATCHES + 2)
             for channel, (drift, after) in DRIFTS.items()}
    test = gen.ClosedLoop("drift", seed, LOOP, plans, spectrum)
    start = test.setup()
    stop = start + int(1.12 * max(expected_clocks(spectrum, plan, plan.batch_limit) for plan in plans.values()))
    test.meta["checks"] = ["captures, then 5 % of detector drift up or down over 100 batches on four channels"]
    return streamed(test, start, stop, 20000)


RATE = dict(BATCH_LOG2=4, LOOP_GAIN=255, LOOP_SHIFT=2, MAX_STEP=0x1000, SETTLE=0, RUN_LIMIT=0, DEADBAND=0,
            CLASS_MASK=gen.CLASS_MASK)
RATE_WINDOWED = 16 * 64
RATE_RECORDS = 60000


def rate_case(seed=1):
    """Records back to back on every channel: every batch ends in a record two clocks after another's."""
    spectrum = gen.Spectrum(0.5, 1.6)
    plans = {channel: gen.Plan(offset=0.04 * (channel % 5) - 0.08) for channel in range(spec.CHANNELS)}
    test = gen.ClosedLoop("rate", seed, RATE, plans, spectrum)
    start = test.setup() + spec.L_REL + 64

    # Send windowed records first, each channel once a round, so batch ends fall in 16 consecutive records
    slots = []
    clock = start
    while len(slots) < RATE_WINDOWED:
        for channel in range(spec.CHANNELS):
            slots.append((clock - spec.L_REL, channel, clock, True))
            clock += 2
    slots += test.slot_samples(clock, RATE_RECORDS - RATE_WINDOWED)
    stop = slots[-1][2]
    test.monitor(start, stop, 997)
    test.stream(slots)
    test.finish()
    test.meta["marks"] = {"first": start, "last": stop}
    test.meta["checks"] = ["records two clocks apart on 16 channels", "batch ends in consecutive records",
                           "updates of every batch end"]
    return test


CONSERVATION = dict(BATCH_LOG2=6, LOOP_GAIN=255, LOOP_SHIFT=4, MAX_STEP=0x1000, SETTLE=1500, RUN_LIMIT=24,
                    DEADBAND=2, TIMEOUT=2, CLASS_MASK=gen.CLASS_MASK)
STOP_QUIET = 1600
STOP_READ = 1000


def conservation_case(seed=1):
    """Records of every kind with stops, restarts and a timeout, every partial batch read before it goes."""
    spectrum = gen.Spectrum(0.5, 1.6)
    length = 3 * spec.TICK_PERIOD
    offsets = (0.0, 0.05, -0.05, 0.1, -0.1, 0.15, 0.02, -0.02)
    plans = {channel: gen.Plan(offset=offsets[channel], interval=18.0) for channel in range(8)}
    plans[8] = gen.Plan(offset=0.0, interval=40.0, stop=spec.TICK_PERIOD - 30000)
    plans[9] = gen.Plan(offset=0.0, interval=30.0, track=False)
    test = gen.ClosedLoop("conservation", seed, CONSERVATION, plans, spectrum)
    start = test.setup()
    for plan in plans.values():
        plan.start = start + 64
    stop = start + length

    # Stop single channels while their records pause, each partial batch read first, and read the
    # silent channel's partial batch before it times out two ticks after its last batch end
    rng = np.random.default_rng([seed, 99])
    events = []
    for index, quiet in enumerate(np.linspace(start + 5000, stop - 20000, 12).astype(int)):
        channel = int(index % 8)
        plans[channel].quiet.append((int(quiet), int(quiet) + STOP_QUIET))
        events.append((int(quiet) + STOP_READ + int(rng.integers(0, 40)), channel, True))
    for tick in (2 * spec.TICK_PERIOD - 1, 3 * spec.TICK_PERIOD - 1):
        events.append((tick - 2000, 8, False))
    discards = []
    mask = test.track_mask()
    for clock, channel, stops in sorted(events):
        test.cmds.at(max(clock, test.cmds.clock))
        discards.append(test.read(spec.channel_address(channel, spec.COUNT)).setup)
        if stops:
            test.write(spec.TRACK, mask & ~(1 << channel))
            test.write(spec.TRACK, mask)

    # Read every channel's partial batch, then stop every channel
    for plan in plans.values():
        plan.stop = stop if plan.stop is None else plan.stop
    test.stream(test.poisson_samples(stop))
    test.cmds.at(max(test.cmds.clock, test.last_beat + 200))
    for channel in range(spec.CHANNELS):
        discards.append(test.read(spec.channel_address(channel, spec.COUNT)).setup)
    test.write(spec.TRACK, 0)
    test.finish(margin=200)
    test.meta["marks"] = {"discard_reads": discards}
    test.meta["checks"] = ["conservation of every framed record", "batches and discarded partial counts"]
    return test


HOST_RECORDS = 40000


def host_case(seed=1):
    """Back-to-back APB accesses to every register while records come two clocks apart."""
    spectrum = gen.Spectrum(0.5, 1.6)
    plans = {channel: gen.Plan(offset=0.02 * (channel % 7) - 0.06) for channel in range(spec.CHANNELS)}
    test = gen.ClosedLoop("host", seed, RATE, plans, spectrum)
    start = test.setup() + spec.L_REL + 64
    slots = test.slot_samples(start, HOST_RECORDS)
    stop = slots[-1][2]
    mask = test.track_mask()

    # Access every mapped word, unmapped and misaligned words, and make writes that take and that are refused
    words = list(range(0, spec.TIMEOUT + 4, 4)) + [spec.COUNTER_BASE + 4 * index for index in range(20)]
    words += [spec.channel_address(channel, 4 * index) for channel in range(spec.CHANNELS) for index in range(9)]
    words += [0x0040, 0x00D0, spec.channel_address(3, 0x24), spec.CHANNEL_END, 0xFFFC, 0x0002, 0x0413]
    test.cmds.at(start)
    first = test.cmds.clock
    while test.cmds.clock < stop - 200:
        for address in words:
            test.read(address)
        test.write(spec.STATUS, spec.STICKY)
        test.write(spec.CTRL, spec.CTRL_ENABLE | spec.IRQ_LIMIT)
        test.write(spec.TRACK, mask)
        test.write(spec.LOOP_GAIN, 3)
        test.write(spec.channel_address(5, spec.PEAK), 1)
        test.write(spec.COUNTER_BASE, 0)
    last = test.cmds.clock
    test.stream(slots)
    test.finish()
    test.meta["marks"] = {"traffic_first": first, "traffic_last": min(last, stop)}
    test.meta["checks"] = ["wait states of every access under full traffic"]
    return test


CASES = {"rate": rate_case, "conservation": conservation_case, "host": host_case, "loop": loop_case,
         "lost": lost_case, "drift": drift_case}


# Figures
class Figures:
    """Figures printed as they are found, those of the seeded cases kept for the worst over the seeds."""

    def __init__(self):
        self.missed = 0
        self.passed = 0
        self.run = ""
        self.kept = {}

    def show(self, name, value, target, passed, run=None):
        if passed:
            self.passed += 1
        else:
            self.missed += 1
        run = self.run if run is None else run
        prefix = f"{run} " if run else ""
        print(f"measure: {prefix}{name} {value} (target {target}) {'PASS' if passed else 'MISS'}", flush=True)

    def target(self, name, value, target, passed, score=None, short=None):
        """Print one figure, and keep it with its score (larger is worse) and a short value for the worst."""
        self.show(name, value, target, passed)
        if score is not None:
            self.kept.setdefault(name, []).append([score, short or value, value, self.run, target, passed])

    def missing(self, name, why):
        self.show(name, f"no value, {why}", "none missing", False)
        self.kept.setdefault(name, []).append([None, "no value", f"no value, {why}", self.run, "none missing", False])

    def save(self, path, seeds):
        with open(path, "w", encoding="utf-8") as out:
            json.dump({"seeds": seeds, "passed": self.passed, "missed": self.missed, "kept": self.kept}, out, indent=1)

    def load(self, path):
        """Take the kept figures of one seed's run and print them again."""
        with open(path, encoding="utf-8") as source:
            data = json.load(source)
        for name, items in data["kept"].items():
            for item in items:
                self.show(name, item[2], item[4], item[5], run=item[3])
                self.kept.setdefault(name, []).append(item)
        if data["missed"]:
            log(f"{path}: {data['missed']} figures missed in the run")
            self.missed += 1
        return data["seeds"]

    def worst(self, seeds):
        """Print every kept figure once more at its worst, with the value of each seed and channel."""
        self.run = ""
        for name, items in self.kept.items():
            _score, short, _value, run, target, _passed = max(
                items, key=lambda item: math.inf if item[0] is None else item[0])
            values = "; ".join(f"{item[3]} {item[1]}" for item in items)
            self.show(name, f"{short} at worst ({run}) of {len(items)} from {seeds} seeds: {values}", target,
                      all(item[5] for item in items))


class Recorder(GainModel):
    """The model with every batch end kept: clock, imbalance and NO_PEAK after it, per channel."""

    def __init__(self):
        super().__init__()
        self.ends = [[] for _ in range(spec.CHANNELS)]
        self.no_peak_clocks = [[] for _ in range(spec.CHANNELS)]

    def batch_end(self, clock, index, channel):
        imbalance = channel.right - channel.left
        super().batch_end(clock, index, channel)
        self.ends[index].append((clock, imbalance, channel.guard or channel.timed_out))
        if channel.guard:
            self.no_peak_clocks[index].append(clock)

    def tick(self, clock):
        super().tick(clock)
        for index, channel in enumerate(self.channels):
            if channel.timed_out:
                self.no_peak_clocks[index].append(clock)


class Run:
    """The logs of a run, checked against the recording model, and the values the engine returned."""

    def __init__(self, folder):
        self.folder = folder
        self.meta = files.read_case_json(folder) or {}
        report = check.Report(limit=20)
        text = io.StringIO()
        check.GainModel = Recorder
        with redirect_stdout(text):
            report, self.models = check.check_folder(folder, report)
        self.check_errors = report.errors
        self.check_lines = [line for line in text.getvalue().splitlines() if "MISMATCH" in line][:5]
        if not self.models or self.models[-1] is None:
            raise ValueError("the model check could not run")
        self.model = self.models[-1]
        self.accesses = files.read_accesses(os.path.join(folder, files.APB_LOG))[-1]
        self.beats = None
        self.strobes = files.read_codes(os.path.join(folder, files.CODES_LOG))[-1]
        self.code_clocks = [[] for _ in range(spec.CHANNELS)]
        self.code_values = [[] for _ in range(spec.CHANNELS)]
        for clock, mask, codes in self.strobes:
            for channel in range(spec.CHANNELS):
                if mask >> channel & 1:
                    self.code_clocks[channel].append(clock)
                    self.code_values[channel].append(codes[channel])

    def engine_code(self, channel, clock):
        """The code on the engine's gain_code in a clock, from its strobe log."""
        position = np.searchsorted(self.code_clocks[channel], clock, side="right") - 1
        return self.code_values[channel][position] if position >= 0 else spec.CODE_RESET

    def reads(self):
        return [access for access in self.accesses if not access.write and not access.error]

    def last_value(self, address):
        value = None
        for access in self.reads():
            if access.address == address:
                value = access.data
        return value

    def counter(self, name):
        low = self.last_value(spec.COUNTER_OFFSET[name])
        high = self.last_value(spec.COUNTER_OFFSET[name] + 4)
        return None if low is None or high is None else high << 32 | low

    def counters(self):
        return {name: self.counter(name) for name in spec.COUNTERS}

    def plan(self, channel):
        item = self.meta["plans"][str(channel)]
        plan = gen.Plan(offset=item["offset"], drift=item["drift"])
        plan.drift_start = item["drift_start"]
        plan.drift_clocks = item["drift_clocks"]
        return plan

    def errors_at_batch_ends(self, channel):
        """Peak position error at each batch end, from the engine's code the analog stage applied."""
        plan = self.plan(channel)
        delay = self.meta["curve"]["analog_delay"]
        return [plan.position(clock, self.engine_code(channel, clock - delay)) - 1.0
                for clock, _imbalance, _no_peak in self.model.ends[channel]]

    def records(self):
        """Framed records of the beat log as (clock, first, second)."""
        if self.beats is None:
            self.beats = files.read_beats(os.path.join(self.folder, files.BEATS_LOG))[-1]
        found = []
        state = 0
        held = 0
        for clock, last, data in self.beats:
            if state == 0:
                if not last:
                    held, state = data, 1
            elif state == 1:
                if last:
                    found.append((clock, held, data))
                    state = 0
                else:
                    state = 2
            elif last:
                state = 0
        return found


def model_check(run, figures):
    figures.target("model_match", f"{run.check_errors} mismatches", "0", run.check_errors == 0,
                   score=run.check_errors)
    for line in run.check_lines:
        log(f"  {line}")


def counters_match(run, figures, name):
    engine = run.counters()
    model = run.model.counters()
    unread = [key for key, value in engine.items() if value is None]
    if unread:
        figures.missing(name, f"counters {unread} were not read")
        return engine
    differ = [key for key in spec.COUNTERS if engine[key] != model[key]]
    figures.target(name, f"{len(spec.COUNTERS) - len(differ)} of {len(spec.COUNTERS)} counters equal to the model"
                   + (f", differ: {differ}" if differ else ""), "all", not differ)
    return engine


def measure_rate(run, figures):
    records = run.records()
    engine = counters_match(run, figures, "rate_counters")
    if engine["RECORDS"] is not None:
        figures.target("rate_records", f"{engine['RECORDS']} counted of {len(records)} framed", "all",
                       engine["RECORDS"] == len(records))
    marks = run.meta["marks"]
    busy = [clock for clock, _first, _second in records if marks["first"] <= clock <= marks["last"]]
    gaps = np.diff(busy)
    log(f"stream: {len(busy)} records from clock {busy[0]} to {busy[-1]}, {int(np.sum(gaps == 2))} of "
        f"{len(gaps)} gaps two clocks")
    figures.target("rate_spacing", f"largest gap {int(gaps.max())} clocks", "2", int(gaps.max()) == 2)
    ends = sorted(clock for channel in range(spec.CHANNELS) for clock, _e, _n in run.model.ends[channel])
    consecutive = int(np.sum(np.diff(ends) == 2))
    figures.target("rate_consecutive_batch_ends", f"{consecutive} batch ends two clocks after another's",
                   "at least 15", consecutive >= 15)
    acting = sum(1 for channel in range(spec.CHANNELS) for _c, imbalance, _n in run.model.ends[channel]
                 if abs(imbalance) > run.model.settings["DEADBAND"])
    changes = sum(bin(mask).count("1") for clock, mask, _codes in run.strobes if clock > 0)
    model_changes = sum(bin(mask).count("1") for clock, mask, _codes in run.model.strobes if clock > 0)
    figures.target("rate_updates", f"{changes} code changes logged, {model_changes} in the model, UPDATES "
                   f"{engine['UPDATES']}, {acting} acting batches", "equal", changes == model_changes
                   == engine["UPDATES"] and engine["UPDATES"] is not None)


def measure_conservation(run, figures):
    engine = counters_match(run, figures, "conservation_counters")
    if None in engine.values():
        return
    settings = run.model.settings
    records = run.records()
    track_changes = [(access.ready + 1, access.data & spec.TRACK_BITS) for access in run.accesses
                     if access.write and not access.error and access.address == spec.TRACK]
    unselected = 0
    times = [clock for clock, _mask in track_changes]
    for clock, first, second in records:
        fields = spec.record_fields(first, second)
        position = int(np.searchsorted(times, clock, side="right")) - 1
        track = track_changes[position][1] if position >= 0 else 0
        if not track >> fields["channel"] & 1 or not run.meta["class_mask"] >> fields["class"] & 1 \
                or fields["flags"] & run.meta["flag_reject_mask"]:
            unselected += 1
    parts = unselected + engine["SETTLE_SKIPS"] + engine["OUT_OF_WINDOW"] + engine["WINDOWED"]
    figures.target("conservation_records",
                   f"{len(records)} framed, RECORDS {engine['RECORDS']} = {unselected} unselected + "
                   f"{engine['SETTLE_SKIPS']} settle skips + {engine['OUT_OF_WINDOW']} out of window + "
                   f"{engine['WINDOWED']} windowed = {parts}", "equal",
                   len(records) == engine["RECORDS"] == parts
                   and engine["SELECTED"] == parts - unselected)
    reads = {access.setup: access for access in run.accesses if not access.write}
    discard_reads = run.meta["marks"]["discard_reads"]
    missing = [clock for clock in discard_reads if clock not in reads]
    if missing:
        figures.missing("conservation_batches", f"COUNT reads at {missing[:3]} are not in the log")
        return
    discarded = sum((reads[clock].data & 0xFFFF) + (reads[clock].data >> 16) for clock in discard_reads)
    batch = 1 << settings["BATCH_LOG2"]
    wanted = batch * engine["BATCHES"] + discarded
    log(f"model: {run.model.discarded} discarded, {run.model.under_way()} under way at the end")
    figures.target("conservation_batches", f"WINDOWED {engine['WINDOWED']} = {batch} x {engine['BATCHES']} batches + "
                   f"{discarded} discarded = {wanted}", "equal",
                   engine["WINDOWED"] == wanted and engine["TIMEOUTS"] > 0)


def measure_host(run, figures):
    marks = run.meta["marks"]
    busy = [access for access in run.accesses
            if marks["traffic_first"] <= access.setup and access.ready <= marks["traffic_last"]]
    if not busy:
        figures.missing("host_wait_states", "no access under traffic")
        return
    waits = [access.ready - access.setup - 1 for access in busy]
    records = [clock for clock, _first, _second in run.records()
               if marks["traffic_first"] <= clock <= marks["traffic_last"]]
    log(f"traffic: {len(records)} records and {len(busy)} accesses ({sum(a.write for a in busy)} writes, "
        f"{sum(a.error for a in busy)} refused) from clock {marks['traffic_first']} to {marks['traffic_last']}")
    figures.target("host_wait_states", f"{min(waits)} to {max(waits)} over {len(busy)} accesses",
                   f"{TARGETS['wait_states']}", min(waits) == max(waits) == TARGETS["wait_states"])


def capture_figure(run, figures, channel, label):
    errors = run.errors_at_batch_ends(channel)
    outside = [index for index, error in enumerate(errors) if abs(error) > TARGETS["capture_error"]]
    batches = outside[-1] + 1 if outside else 0
    log(f"channel {channel}: start {100 * errors[0]:+.2f} %, after batches 10, 20, 30: "
        + ", ".join(f"{100 * errors[index]:+.2f} %" for index in (9, 19, 29) if index < len(errors))
        + f", final {100 * errors[-1]:+.2f} % after {len(errors)} batches")
    passed = bool(outside) and len(errors) > batches and batches <= TARGETS["capture_batches"]
    figures.target(f"capture_{label}", f"within 1 % after {batches} batches, {len(errors)} run",
                   f"at most {TARGETS['capture_batches']}", passed, score=batches, short=f"{batches} batches")
    return errors


def no_peak_figure(run, figures, channel, name):
    no_peak = run.model.no_peak_clocks[channel]
    figures.target(name, f"{len(no_peak)} batches with NO_PEAK", "0", not no_peak, score=len(no_peak),
                   short=f"{len(no_peak)} batches")


def measure_loop(run, figures):
    marks = run.meta["marks"]
    log(f"capture edge {100 * marks['capture_edge']:+.2f} %, lock {100 * marks['lock']:+.3f} %, settings "
        + ", ".join(f"{name} {value}" for name, value in run.meta["settings"].items()))
    for channel, label in ((0, "plus_10"), (1, "minus_10"), (2, f"inside_{100 * marks['inside']:+.1f}")):
        capture_figure(run, figures, channel, label.replace("+", "plus_").replace("__", "_"))
        no_peak_figure(run, figures, channel, f"no_peak_{channel}")


def measure_lost(run, figures):
    channel = 3
    errors = run.errors_at_batch_ends(channel)
    ends = run.model.ends[channel]
    guard = next((index for index, item in enumerate(ends) if item[2]), None)
    state = run.last_value(spec.channel_address(channel, spec.STATE))
    status = run.last_value(spec.STATUS)
    code = run.last_value(spec.channel_address(channel, spec.CODE))
    if guard is None or state is None or status is None or code is None:
        figures.missing("lost_plus_20", "the guard never fired or the final words were not read")
        return
    code &= spec.CODE_MASK
    held = run.engine_code(channel, ends[guard][0] + spec.L_UPDATE + 1)
    log(f"channel 3: start {100 * errors[0]:+.2f} %, guard at batch {guard + 1} with the peak at "
        f"{100 * errors[guard]:+.2f} %, {len(ends)} batches run, capture edge "
        f"{100 * run.meta['marks']['capture_edge']:+.2f} %")
    flags = state & (spec.STATE_NO_PEAK | spec.STATE_GUARD) == spec.STATE_NO_PEAK | spec.STATE_GUARD
    at_limit = bool(state & spec.STATE_AT_LIMIT) or code in (run.meta["code_min"], run.meta["code_max"])
    passed = flags and bool(status & spec.LOST) and code == held and not at_limit and len(ends) > guard + 1
    figures.target("lost_plus_20", f"NO_PEAK {int(bool(state & spec.STATE_NO_PEAK))}, GUARD "
                   f"{int(bool(state & spec.STATE_GUARD))}, LOST {int(bool(status & spec.LOST))}, code 0x{code:04x} "
                   f"held since batch {guard + 1} (0x{held:04x}), at a limit {int(at_limit)}",
                   "NO_PEAK, LOST, code held off its limits", passed, score=0 if passed else 1,
                   short=f"guard at batch {guard + 1} with the line at {100 * errors[guard]:+.1f} %, code 0x{code:04x} "
                   + ("held" if passed else "not held or at a limit"))


def measure_drift(run, figures):
    seed = figures.run
    for channel in sorted(int(item) for item, plan in run.meta["plans"].items() if plan["drift"]):
        figures.run = f"{seed} channel {channel}".strip()
        drift_channel(run, figures, channel)
    figures.run = seed


def drift_channel(run, figures, channel):
    plan = run.plan(channel)
    errors = capture_figure(run, figures, channel, "plus_10")
    ends = run.model.ends[channel]
    if plan.drift_start is None:
        for name in ("drift_peak", "drift_rms"):
            figures.missing(name, "the drift never started")
        return
    first = next(index for index, item in enumerate(ends) if item[0] > plan.drift_start)
    window = errors[first:first + DRIFT_BATCHES]
    span = ends[min(first + DRIFT_BATCHES, len(ends)) - 1][0]
    drifted = plan.detector_gain(span) - 1.0
    if len(window) < DRIFT_BATCHES:
        for name in ("drift_peak", "drift_rms"):
            figures.missing(name, f"only {len(window)} batches after the drift started")
        return
    worst = max(abs(error) for error in window)
    rms = math.sqrt(sum(error * error for error in window) / len(window))
    log(f"channel {channel}: detector gain {100 * drifted:+.2f} % over batches {first + 1} to "
        f"{first + DRIFT_BATCHES}, mean error {100 * float(np.mean(window)):+.3f} %")
    figures.target("drift_peak", f"worst {100 * worst:.2f} % over {len(window)} batches", "at most 1 %",
                   worst <= TARGETS["drift_error"], score=worst, short=f"{100 * worst:.2f} %")
    figures.target("drift_rms", f"{100 * rms:.3f} %", "at most 0.5 %", rms <= TARGETS["drift_rms"], score=rms,
                   short=f"{100 * rms:.3f} %")
    no_peak_figure(run, figures, channel, "drift_no_peak")


MEASURES = {
    "rate": measure_rate,
    "conservation": measure_conservation,
    "host": measure_host,
    "loop": measure_loop,
    "lost": measure_lost,
    "drift": measure_drift,
}


def measure_runs(case, folders, figures, keep):
    seeds = []
    for folder in folders:
        try:
            run = Run(folder)
        except (OSError, ValueError, KeyError) as fault:
            log(f"ERROR {fault} in {folder}")
            return None
        seed = run.meta.get("seed")
        seeds.append(seed)
        figures.run = f"seed {seed}" if keep or len(folders) > 1 else ""
        log(f"case {case}, seed {seed}, run {folder}")
        model_check(run, figures)
        MEASURES[case](run, figures)
    return seeds


def kept_runs(paths, figures):
    seeds = []
    for path in paths:
        try:
            seeds += figures.load(path)
        except (OSError, ValueError, KeyError, IndexError) as fault:
            log(f"ERROR {fault} in {path}")
            return None
    return seeds


def main(argv=None):
    parser = argparse.ArgumentParser(description="Print the gain engine's figures of runs, or the worst over "
                                                 "the figures kept from the runs of several seeds.")
    parser.add_argument("case", choices=sorted(MEASURES))
    parser.add_argument("paths", nargs="+", metavar="path", help="run folders, or kept figures with --worst")
    parser.add_argument("--keep", metavar="FILE", help="write the figures of the seeded cases to FILE")
    parser.add_argument("--worst", action="store_true", help="read kept figures, one file a seed")
    args = parser.parse_args(argv)
    figures = Figures()
    if args.worst:
        seeds = kept_runs(args.paths, figures)
    else:
        seeds = measure_runs(args.case, args.paths, figures, args.keep)
    if seeds is None:
        print("FAIL gain measurements: a run could not be read", flush=True)
        return 1
    if args.keep:
        figures.save(args.keep, seeds)
    if len(set(seeds)) != len(seeds):
        log(f"ERROR seeds {seeds} repeat")
        figures.missed += 1
    if len(args.paths) > 1:
        log(f"worst over {len(seeds)} seeds")
        figures.worst(len(seeds))
    if figures.missed or not figures.passed:
        print(f"FAIL gain measurements: {figures.missed} missed", flush=True)
        return 1
    print(f"PASS gain measurements: {figures.passed} figures", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
