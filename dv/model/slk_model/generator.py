"""Scintillation pulse stimulus for the ADC lanes."""

import numpy as np
from scipy import signal as sp_signal
from scipy.optimize import brentq

from . import spec

SAMPLE_NS = 2.0
FINE = 128
GAMMA = "gamma"
NEUTRON = "neutron"
SLOW_TAIL = "slow_tail"

# Scintillator light, times in ns
LIGHT_RISE_NS = 0.5
FAST_NS = 3.5
SLOW_NS = 60.0
SLOW_FRACTION = {GAMMA: 0.10, NEUTRON: 0.30, SLOW_TAIL: 0.05}
SLOW_DECAY_NS = {SLOW_TAIL: 150.0}
TARGET_RISE_NS = 2.0


def light(times_ns, kind):
    """Light emission with fast and slow components, unit integral per component."""
    slow = SLOW_FRACTION[kind]
    decay = SLOW_DECAY_NS.get(kind, SLOW_NS)
    t = np.maximum(times_ns, 0.0)
    rise = 1.0 - np.exp(-t / LIGHT_RISE_NS)
    value = rise * ((1.0 - slow) / FAST_NS * np.exp(-t / FAST_NS) + slow / decay * np.exp(-t / decay))
    return np.where(times_ns >= 0.0, value, 0.0)


def rise_time(times_ns, shape):
    """10-90 % rise time of a sampled shape on a fine grid."""
    peak_index = int(np.argmax(shape))
    peak = shape[peak_index]
    leading = shape[:peak_index + 1]
    t10 = np.interp(0.1 * peak, leading, times_ns[:peak_index + 1])
    t90 = np.interp(0.9 * peak, leading, times_ns[:peak_index + 1])
    return t90 - t10


class PulseShape:
    """Pulse at the ADC on a fine grid, peak 1, time 0 at the start of the light."""

    def __init__(self, kind, sigma_ns, length_samples=600, undershoot=0.0, undershoot_ns=300.0):
        self.kind = kind
        self.sigma_ns = sigma_ns
        step = SAMPLE_NS / FINE
        self.pre_ns = 6.0 * sigma_ns + 2.0
        times = np.arange(-self.pre_ns, length_samples * SAMPLE_NS, step)
        emitted = light(times, kind)
        kernel_times = np.arange(-6.0 * sigma_ns, 6.0 * sigma_ns + step, step)
        kernel = np.exp(-0.5 * (kernel_times / sigma_ns) ** 2)
        kernel /= kernel.sum()
        shaped = sp_signal.fftconvolve(emitted, kernel, mode="same")
        if undershoot:
            decay = np.exp(-np.arange(0.0, 8 * undershoot_ns, step) / undershoot_ns)
            decay *= undershoot * step / undershoot_ns
            lobe = sp_signal.fftconvolve(shaped, decay, mode="full")[:len(shaped)]
            shaped = shaped - lobe
        shaped /= shaped.max()
        self.times = times
        self.values = shaped
        self.step = step
        self.length_samples = length_samples

    def rise_ns(self):
        return rise_time(self.times, self.values)

    def at(self, offsets_samples):
        """Shape value at offsets from the light start, in samples."""
        return np.interp(offsets_samples * SAMPLE_NS, self.times, self.values, left=0.0, right=0.0)


_SIGMA_CACHE = {}


def front_end_sigma(target_ns=TARGET_RISE_NS):
    """Gaussian front-end width that gives the target 10-90 % rise for a gamma pulse."""
    if target_ns not in _SIGMA_CACHE:
        def error(sigma):
            return PulseShape(GAMMA, sigma, length_samples=40).rise_ns() - target_ns
        _SIGMA_CACHE[target_ns] = brentq(error, 0.05, 3.0, xtol=1e-4)
    return _SIGMA_CACHE[target_ns]


_SHAPE_CACHE = {}


def shape(kind, undershoot=0.0, rise_ns=TARGET_RISE_NS):
    key = (kind, undershoot, rise_ns)
    if key not in _SHAPE_CACHE:
        length = 1500 if undershoot or kind == SLOW_TAIL else 600
        _SHAPE_CACHE[key] = PulseShape(kind, front_end_sigma(rise_ns), length_samples=length,
                                       undershoot=undershoot)
    return _SHAPE_CACHE[key]


class Lane:
    """One ADC lane built up in floating point and quantized at the end."""

    def __init__(self, length, baseline=1000.0, noise=4.0, rng=None):
        self.length = length
        self.baseline = baseline
        self.noise = noise
        self.rng = rng if rng is not None else np.random.default_rng(0)
        self.analog = np.zeros(length)
        self.valid = np.ones(length, dtype=bool)
        self.over_flag = np.zeros(length, dtype=bool)
        self.stuck = None
        self.negative = False
        self.constant = None
        self.truth = []

    def add_pulse(self, arrival, amplitude, kind, undershoot=0.0, pair=None):
        """Add a pulse whose light starts at the given time in samples."""
        pulse_shape = shape(kind, undershoot)
        first = max(0, int(np.floor(arrival - pulse_shape.pre_ns / SAMPLE_NS)))
        last = min(self.length, int(np.ceil(arrival)) + pulse_shape.length_samples)
        if first >= last:
            return
        indices = np.arange(first, last)
        self.analog[first:last] += amplitude * pulse_shape.at(indices - arrival)
        self.truth.append({"arrival": float(arrival), "amplitude": float(amplitude), "kind": kind,
                           "pair": pair, "undershoot": undershoot})

    def add_drift(self, amplitude, period):
        phase = self.rng.uniform(0.0, 2 * np.pi)
        self.analog += amplitude * np.sin(2 * np.pi * np.arange(self.length) / period + phase)

    def add_step(self, start, height):
        self.analog[start:] += height

    def set_missing(self, start, count):
        self.valid[start:start + count] = False

    def set_over_range(self, start, count):
        self.over_flag[start:start + count] = True

    def quantize(self):
        """Lane words (data, valid, over_range) as integer arrays."""
        if self.constant is not None:
            data = np.full(self.length, self.constant, dtype=np.int64)
            over = np.zeros(self.length, dtype=bool)
        else:
            level = self.baseline + self.analog + self.rng.normal(0.0, self.noise, self.length)
            over = level > spec.SAMPLE_MAX + 0.5
            data = np.clip(np.rint(level), 0, spec.SAMPLE_MAX).astype(np.int64)
            if self.negative:
                data = spec.SAMPLE_MAX - data
        if self.stuck is not None:
            bit, value = self.stuck
            data = (data & ~(1 << bit)) | (value << bit)
        data = np.where(self.valid, data, 0)
        return data, self.valid.copy(), over | self.over_flag


class Stimulus:
    """All lanes of one case plus the truth of every pulse."""

    def __init__(self, length, seed, baseline=1000.0, noise=4.0, channels=spec.NUM_CHANNELS):
        self.length = length
        self.rng = np.random.default_rng(seed)
        self.lanes = [Lane(length, baseline + 20.0 * channel, noise,
                           np.random.default_rng([seed, channel])) for channel in range(channels)]
        self.pair_count = 0

    def pulse(self, channel, arrival, amplitude, kind, undershoot=0.0, pair=None):
        self.lanes[channel].add_pulse(arrival, amplitude, kind, undershoot, pair)

    def pair(self, channel, arrival, first_amplitude, second_amplitude, separation_ns,
             kinds=(GAMMA, GAMMA)):
        pair_id = self.pair_count
        self.pair_count += 1
        self.pulse(channel, arrival, first_amplitude, kinds[0], pair=pair_id)
        self.pulse(channel, arrival + separation_ns / SAMPLE_NS, second_amplitude, kinds[1], pair=pair_id)
        return pair_id

    def poisson(self, channel, start, stop, rate_per_sample, amplitude_range, kinds=(GAMMA, NEUTRON),
                neutron_share=0.5, keep=None):
        """Poisson train with log-uniform amplitudes; keep(t) may veto an arrival."""
        rng = self.lanes[channel].rng
        time = start + rng.exponential(1.0 / rate_per_sample)
        low, high = np.log(amplitude_range[0]), np.log(amplitude_range[1])
        while time < stop:
            amplitude = float(np.exp(rng.uniform(low, high)))
            kind = kinds[1] if rng.uniform() < neutron_share else kinds[0]
            if keep is None or keep(time):
                self.pulse(channel, time, amplitude, kind)
            time += rng.exponential(1.0 / rate_per_sample)

    def lanes_words(self):
        data = []
        valid = []
        over = []
        for lane in self.lanes:
            lane_data, lane_valid, lane_over = lane.quantize()
            data.append(lane_data)
            valid.append(lane_valid)
            over.append(lane_over)
        return np.array(data), np.array(valid), np.array(over)

    def truth(self):
        rows = []
        for channel, lane in enumerate(self.lanes):
            for item in lane.truth:
                row = dict(item)
                row["channel"] = channel
                rows.append(row)
        rows.sort(key=lambda row: (row["arrival"], row["channel"]))
        return rows
