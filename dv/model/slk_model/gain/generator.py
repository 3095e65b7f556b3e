"""Closed-loop record stream for the gain engine: python -m slk_model.gain.generator <case> <folder>."""

import argparse
import math
import os
import random
import sys
from collections import deque

import numpy as np
from scipy.optimize import brentq
from scipy.stats import norm

from . import files
from . import spec
from .model import GainModel

# The analog gain doubles every CODES_PER_DOUBLING codes, and a new code
# reaches the samples ANALOG_DELAY clocks after it shows on gain_code
CODES_PER_DOUBLING = 512
ANALOG_DELAY = 1024

# Reference spectrum in units of the line position
SIGMA = 0.034
BACKGROUND_DECAY = 1.0 / 3.0
BACKGROUND_RATIO = 0.2
HALF_WIDTH_SIGMAS = 2.0

# Share of records rejected by class and by flag, and of records with a flag that passes
OTHER_CLASS_SHARE = 0.05
REJECTED_FLAG_SHARE = 0.05
PASSED_FLAG_SHARE = 0.02
CLASS_MASK = 0x1
REJECTED_FLAGS = (spec.FLAG_PILEUP, spec.FLAG_BAD_SAMPLE, spec.FLAG_BASELINE_UNSETTLED, spec.FLAG_SAT_SHORT,
                  spec.FLAG_SAT_TAIL, spec.FLAG_SAT_TOTAL, spec.FLAG_CHANNEL_FAULT)
PASSED_FLAGS = (spec.FLAG_RATIO_INVALID, spec.FLAG_AFTER_LOSS)
SATURATED_TOTAL = (1 << 23) - 1

PEAK = 40000


def log(text):
    print(f"generator: {text}", flush=True)


def analog_gain(code):
    return 2.0 ** ((code - spec.CODE_RESET) / CODES_PER_DOUBLING)


def half_width(peak):
    return int(round(HALF_WIDTH_SIGMAS * SIGMA * peak))


class Spectrum:
    """Gaussian line at 1 on an exponential background, drawn between low and high."""

    def __init__(self, low, high):
        self.low = low
        self.high = high
        height = 1.0 / (SIGMA * math.sqrt(2.0 * math.pi))
        self.density = BACKGROUND_RATIO * height
        self.background = self.background_cdf(high)
        self.line = norm.cdf((high - 1.0) / SIGMA) - norm.cdf((low - 1.0) / SIGMA)
        self.total = self.background + self.line

    def background_cdf(self, light):
        light = min(max(light, self.low), self.high)
        return self.density * BACKGROUND_DECAY * (math.exp(-(self.low - 1.0) / BACKGROUND_DECAY)
                                                  - math.exp(-(light - 1.0) / BACKGROUND_DECAY))

    def cdf(self, light):
        light = min(max(light, self.low), self.high)
        line = norm.cdf((light - 1.0) / SIGMA) - norm.cdf((self.low - 1.0) / SIGMA)
        return (self.background_cdf(light) + line) / self.total

    def draw(self, rng):
        if rng.random() < self.line / self.total:
            while True:
                light = rng.normal(1.0, SIGMA)
                if self.low <= light < self.high:
                    return light
        span = 1.0 - math.exp(-(self.high - self.low) / BACKGROUND_DECAY)
        return self.low - BACKGROUND_DECAY * math.log(1.0 - rng.random() * span)

    def sides(self, position):
        """Left and right window shares of all drawn records with the line at position times PEAK."""
        width = HALF_WIDTH_SIGMAS * SIGMA
        low, middle, high = (1.0 - width) / position, 1.0 / position, (1.0 + width) / position
        return self.cdf(middle) - self.cdf(low), self.cdf(high) - self.cdf(middle)

    def imbalance(self, position):
        left, right = self.sides(position)
        return (right - left) / (right + left)

    def covers(self, position):
        width = HALF_WIDTH_SIGMAS * SIGMA
        return self.low <= (1.0 - width) / position and (1.0 + width) / position <= self.high

    def lock(self):
        return brentq(self.imbalance, 0.97, 1.03)

    def capture_edge(self):
        """Highest position from which the imbalance still lowers the gain."""
        return brentq(self.imbalance, 1.03, 1.3)


class Plan:
    """One channel of a closed-loop case."""

    def __init__(self, offset=0.0, interval=16.0, start=0, stop=None, drift=0.0, drift_batches=100,
                 drift_after=30, track=True, quiet=(), batch_limit=None, after_guard=None):
        self.offset = offset
        self.interval = interval
        self.start = start
        self.stop = stop
        self.drift = drift
        self.drift_batches = drift_batches
        self.drift_after = drift_after
        self.track = track
        self.quiet = list(quiet)
        self.batch_limit = batch_limit
        self.after_guard = after_guard
        self.guard_batch = None
        self.stopped = None
        self.drift_start = None
        self.drift_clocks = None
        self.pace = None
        self.batch_ends = []

    def detector_gain(self, clock):
        if self.drift_start is None or clock <= self.drift_start:
            return 1.0
        return 1.0 + self.drift * min((clock - self.drift_start) / self.drift_clocks, 1.0)

    def position(self, clock, code):
        return (1.0 + self.offset) * self.detector_gain(clock) * analog_gain(code)

    def describe(self):
        return {"offset": self.offset, "interval": self.interval, "start": self.start, "stop": self.stop,
                "drift": self.drift, "drift_batches": self.drift_batches, "drift_after": self.drift_after,
                "drift_start": self.drift_start, "drift_clocks": self.drift_clocks, "track": self.track,
                "batch_limit": self.batch_limit, "after_guard": self.after_guard, "guard_batch": self.guard_batch,
                "stopped": self.stopped}

    def done(self, sample, state):
        """Stop the channel's records at its batch limit or some batches after its run guard fired."""
        if self.stopped is not None:
            return True
        if state.guard and self.guard_batch is None:
            self.guard_batch = state.batches
        limit = self.batch_limit
        if self.after_guard is not None and self.guard_batch is not None:
            limit = self.guard_batch + self.after_guard
        if limit is not None and state.batches >= limit:
            self.stopped = sample
            return True
        return False


class ClosedLoop:
    """Records drawn at the gain the model's own codes give, in clock order, with their commands."""

    def __init__(self, name, seed, settings, plans, spectrum, peak=PEAK, code_min=0x7C00, code_max=0x8400):
        self.name = name
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.bits = random.Random(seed)
        self.settings = dict(settings)
        self.plans = plans
        self.spectrum = spectrum
        self.peak = peak
        self.half_width = half_width(peak)
        self.code_min = code_min
        self.code_max = code_max
        self.cmds = files.CommandWriter()
        self.model = GainModel()
        self.beats = []
        self.pending = deque()
        self.last_beat = -1
        self.records = 0
        self.uncovered = 0
        self.kinds = {"spectrum": 0, "other_class": 0, "rejected_flag": 0, "passed_flag": 0}
        self.meta = {"name": name, "seed": seed, "kind": "closed_loop", "checks": [], "marks": {}}

    # Give every access to the model as it is planned
    def write(self, address, data, strobe=0xF):
        access = self.cmds.write(address, data, strobe)
        self.model.access(access)
        return access

    def read(self, address):
        access = self.cmds.read(address)
        self.model.access(access)
        return access

    def setup(self, at=4):
        """Settings while disabled, then enable and track."""
        self.cmds.at(at)
        for name, value in self.settings.items():
            self.write(spec.GLOBAL_OFFSET[name], value)
        for channel in range(spec.CHANNELS):
            self.write(spec.channel_address(channel, spec.CODE_MIN), self.code_min)
            self.write(spec.channel_address(channel, spec.CODE_MAX), self.code_max)
            self.write(spec.channel_address(channel, spec.PEAK), self.peak)
            self.write(spec.channel_address(channel, spec.HALF_WIDTH), self.half_width)
        self.write(spec.CTRL, spec.CTRL_ENABLE | spec.IRQ_LOST | spec.IRQ_LIMIT)
        self.write(spec.TRACK, self.track_mask())
        return self.cmds.clock

    def track_mask(self):
        return sum(1 << channel for channel, plan in self.plans.items() if plan.track)

    def monitor(self, start, stop, period, channels=None):
        """Read the counters and the channel words at a steady pace while records flow."""
        channels = sorted(self.plans) if channels is None else channels
        words = [spec.STATUS]
        for name in spec.COUNTERS:
            words += [spec.COUNTER_OFFSET[name], spec.COUNTER_OFFSET[name] + 4]
        for channel in channels:
            words += [spec.channel_address(channel, offset) for offset in (spec.CODE, spec.STATE, spec.COUNT,
                                                                           spec.LAST, spec.BATCHES)]
        clock = start
        index = 0
        while clock < stop:
            self.cmds.at(max(clock, self.cmds.clock))
            self.read(words[index % len(words)])
            index += 1
            clock += period

    def finish(self, margin=4096):
        """Read every register once the stream and the loop are quiet, then end."""
        self.cmds.at(max(self.cmds.clock, self.last_beat + margin))
        self.read(spec.STATUS)
        for offset in range(0, spec.TIMEOUT + 4, 4):
            self.read(offset)
        for name in spec.COUNTERS:
            self.read(spec.COUNTER_OFFSET[name])
            self.read(spec.COUNTER_OFFSET[name] + 4)
        for channel in range(spec.CHANNELS):
            for index in range(len(spec.CHANNEL_WORDS)):
                self.read(spec.channel_address(channel, 4 * index))
        self.read(spec.STATUS)
        self.cmds.end()

    # Records
    def poisson_samples(self, stop):
        """Sample clocks of every channel's Poisson train, merged in clock order."""
        samples = []
        for channel, plan in sorted(self.plans.items()):
            rng = np.random.default_rng([self.seed, channel])
            end = stop if plan.stop is None else min(plan.stop, stop)
            count = int((end - plan.start) / plan.interval * 1.2) + 100
            clocks = plan.start + np.floor(np.cumsum(rng.exponential(plan.interval, count))).astype(np.int64)
            while clocks[-1] < end:
                more = clocks[-1] + np.floor(np.cumsum(rng.exponential(plan.interval, count))).astype(np.int64)
                clocks = np.concatenate([clocks, more])
            clocks = clocks[clocks < end]
            for first, last in plan.quiet:
                clocks = clocks[(clocks < first) | (clocks >= last)]
            samples.append(np.stack([clocks, np.full(len(clocks), channel)], axis=1))
        merged = np.concatenate(samples)
        order = np.lexsort((merged[:, 1], merged[:, 0]))
        return [(int(clock), int(channel)) for clock, channel in merged[order]]

    def slot_samples(self, start, count, channels=None, windowed=False):
        """One record every two clocks from start, the channels in a fresh random order every round."""
        channels = sorted(self.plans) if channels is None else channels
        samples = []
        clock = start
        while len(samples) < count:
            for channel in self.rng.permutation(channels):
                samples.append((clock - spec.L_REL, int(channel), clock, windowed))
                clock += 2
        return samples[:count]

    def deliver_until(self, clock):
        while self.pending and self.pending[0][0] - 1 <= clock:
            arrival, first, second = self.pending.popleft()
            self.model.deliver(arrival - 1, 0, first)
            self.model.deliver(arrival, 1, second)
            self.beats.append((arrival - 1, 0, first))
            self.beats.append((arrival, 1, second))

    def live_code(self, channel, sample):
        """Code the analog stage applies to a sample, with the model advanced to that clock."""
        look = sample - ANALOG_DELAY
        if look < 0:
            return spec.CODE_RESET
        self.deliver_until(look)
        if look > self.model.done:
            self.model.advance(look)
        return self.model.code_at(channel, look)

    def follow_drift(self, channel, plan, sample):
        """Start a channel's drift at its batch count, paced by its last ten batches."""
        if not plan.drift or plan.drift_start is not None:
            return
        batches = self.model.channels[channel].batches
        if plan.pace is None and batches >= plan.drift_after - 10:
            plan.pace = (sample, batches)
        if batches < plan.drift_after:
            return
        plan.drift_start = sample
        plan.drift_clocks = int((sample - plan.pace[0]) / (batches - plan.pace[1]) * plan.drift_batches)
        log(f"channel {channel}: drift of {100 * plan.drift:+.1f} % from clock {sample} over "
            f"{plan.drift_clocks} clocks")

    def fields(self, light, energy):
        """Class, flags and energy of one record, some of them to be rejected."""
        draw = self.rng.random()
        if draw < OTHER_CLASS_SHARE:
            self.kinds["other_class"] += 1
            return int(self.rng.integers(1, 4)), 0, energy
        draw -= OTHER_CLASS_SHARE
        if draw < REJECTED_FLAG_SHARE:
            self.kinds["rejected_flag"] += 1
            flag = int(self.rng.choice(REJECTED_FLAGS))
            if flag == spec.FLAG_PILEUP:
                energy += int(energy * self.rng.random())
            elif flag in (spec.FLAG_SAT_SHORT, spec.FLAG_SAT_TAIL, spec.FLAG_SAT_TOTAL):
                energy = SATURATED_TOTAL
            return 0, flag, energy
        draw -= REJECTED_FLAG_SHARE
        if draw < PASSED_FLAG_SHARE:
            self.kinds["passed_flag"] += 1
            return 0, int(self.rng.choice(PASSED_FLAGS)), energy
        self.kinds["spectrum"] += 1
        return 0, 0, energy

    # Draw the unused record bits from their own stream, which is several times faster than the NumPy one
    def filler(self):
        return self.bits.getrandbits(124)

    def add(self, sample, channel, arrival=None, windowed=False):
        plan = self.plans[channel]
        if plan.stopped is not None:
            return
        code = self.live_code(channel, sample)
        if plan.done(sample, self.model.channels[channel]):
            return
        self.follow_drift(channel, plan, sample)
        position = plan.position(sample, code)
        if not self.spectrum.covers(position):
            self.uncovered += 1
        if windowed:
            light = self.rng.uniform(1.0 - HALF_WIDTH_SIGMAS * SIGMA, 1.0 + HALF_WIDTH_SIGMAS * SIGMA)
            klass, flags, energy = 0, 0, int(round(self.peak * light))
            self.kinds["spectrum"] += 1
        else:
            light = self.spectrum.draw(self.rng)
            klass, flags, energy = self.fields(light, int(round(self.peak * light * position)))
        if arrival is None:
            arrival = max(sample + spec.L_REL, self.last_beat + 2)
        elif arrival < self.last_beat + 2:
            raise ValueError(f"record at clock {arrival} overlaps the beat at {self.last_beat}")
        self.last_beat = arrival
        first, second = spec.make_record(channel, energy, klass, flags, stamp=sample)
        first |= self.filler() & ~(0xF << 56 | 0x3 << 85 | 0xFFFF << 88 | (1 << 48) - 1) & ((1 << 128) - 1)
        second |= self.filler() & ~(0xFFFFFFFF << 64) & ((1 << 128) - 1)
        self.pending.append((arrival, first, second))
        self.records += 1

    def stream(self, samples, progress=50000):
        for index, item in enumerate(samples):
            if all(plan.stopped is not None for plan in self.plans.values()):
                break
            if len(item) == 2:
                self.add(item[0], item[1])
            else:
                self.add(item[0], item[1], item[2], item[3])
            if progress and index and index % progress == 0:
                log(f"{self.name}: {index} of {len(samples)} records, clock {item[0]}")
        self.deliver_until(1 << 62)

    # Results
    def save(self, folder):
        os.makedirs(folder, exist_ok=True)
        end = self.cmds.clock
        self.model.advance(end)
        self.cmds.save(os.path.join(folder, "cmds.txt"))
        files.write_beats(os.path.join(folder, "beats.txt"), [self.beats])
        self.meta.update({
            "end": end,
            "segments": 1,
            "settings": self.settings,
            "peak": self.peak,
            "half_width": self.half_width,
            "code_min": self.code_min,
            "code_max": self.code_max,
            "class_mask": self.settings.get("CLASS_MASK", spec.default_globals()["CLASS_MASK"]),
            "flag_reject_mask": self.settings.get("FLAG_REJECT_MASK",
                                                  spec.default_globals()["FLAG_REJECT_MASK"]),
            "curve": {"codes_per_doubling": CODES_PER_DOUBLING, "analog_delay": ANALOG_DELAY},
            "spectrum": {"sigma": SIGMA, "decay": BACKGROUND_DECAY, "ratio": BACKGROUND_RATIO,
                         "low": self.spectrum.low, "high": self.spectrum.high},
            "plans": {str(channel): plan.describe() for channel, plan in self.plans.items()},
            "records": self.records,
            "kinds": self.kinds,
            "uncovered": self.uncovered,
        })
        files.write_case_json(os.path.join(folder, "case.json"), self.meta)
        totals = self.model.counters()
        log(f"{self.name}: {self.records} records, {len(self.cmds.planned[0])} accesses, END at clock {end}")
        log(f"{self.name}: model {totals['WINDOWED']} windowed, {totals['BATCHES']} batches, "
            f"{totals['UPDATES']} updates, {totals['SETTLE_SKIPS']} settle skips, {totals['LOST_PEAKS']} lost")
        for channel in sorted(self.plans):
            state = self.model.channel_state(channel)
            position = self.plans[channel].position(end, state["code"])
            log(f"{self.name}: channel {channel} code 0x{state['code']:04x}, {state['batches']} batches, "
                f"peak at {100 * (position - 1):+.2f} % of PEAK, no_peak {int(state['no_peak'])}")
        if self.uncovered:
            log(f"{self.name}: ERROR {self.uncovered} records drawn with a window outside the spectrum's range")
            return 1
        return 0


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the files of a closed-loop gain case.")
    parser.add_argument("name", help="case name, or list")
    parser.add_argument("folder", nargs="?")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)
    from .measure import CASES as cases
    if args.name == "list":
        print("\n".join(sorted(cases)))
        return 0
    if args.name not in cases or not args.folder:
        print(f"generator: unknown case '{args.name}' or no folder", file=sys.stderr)
        return 2
    log(f"case {args.name}, seed {args.seed}")
    test = cases[args.name](args.seed)
    return test.save(args.folder)


if __name__ == "__main__":
    sys.exit(main())
