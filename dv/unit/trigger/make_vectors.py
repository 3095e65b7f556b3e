#!/usr/bin/env python3
"""Trigger unit vectors: python3 make_vectors.py <outdir>."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from slk_model import channel as channel_model  # noqa: E402
from slk_model import generator as gen  # noqa: E402
from slk_model import spec  # noqa: E402

ARMABLE_FROM = 600
BASELINE = 1000


def trigger_decisions(x, config, changes=()):
    """Decisions of the trigger with every sample from ARMABLE_FROM armable outside hold-off.

    A change (t, marked, settings) puts new settings on the ports from sample t. Only a marked
    change is taken, and it governs sample t onwards; an unmarked one leaves the old settings.
    """
    decisions = []
    arm = None
    holdoff_end = -1
    taken = {t: settings for t, marked, settings in changes if marked}
    for t in range(len(x)):
        if t in taken:
            config = taken[t]
        rise = config["rise"]
        rise_value = x[t] - (x[t - rise] if t >= rise else 0)
        if arm is None and t >= ARMABLE_FROM and t > holdoff_end and rise_value >= config["threshold"]:
            arm = {"onset": t, "level": x[t - rise], "config": config, "crossing": None}
        if arm is None:
            continue
        outcome = channel_model.step_arm(arm, t, x, rise_value)
        if outcome == "reject":
            decisions.append(("R", arm["onset"], t))
            arm = None
        elif outcome is not None:
            crossing, a_value, b_value = outcome
            raw = channel_model.raw_fraction(a_value, b_value)
            reference = crossing - 1
            decisions.append(("T", arm["onset"], reference, reference, raw))
            holdoff_end = t + config["holdoff"]
            arm = None
    return decisions


class Trace:
    def __init__(self, length, seed, noise=2.0):
        self.rng = np.random.default_rng(seed)
        self.analog = np.zeros(length)
        self.noise = noise
        self.length = length

    def pulse(self, arrival, amplitude, kind=gen.GAMMA, undershoot=0.0):
        pulse_shape = gen.shape(kind, undershoot)
        self.analog += amplitude * pulse_shape.at(np.arange(self.length) - arrival)

    def samples(self):
        level = BASELINE + self.analog + self.rng.normal(0.0, self.noise, self.length)
        return np.clip(np.rint(level), 0, spec.SAMPLE_MAX).astype(int).tolist()


def case_amplitudes(seed):
    trace = Trace(4000, seed)
    rng = np.random.default_rng(seed)
    time = 700.0
    for amplitude in (60, 100, 300, 1000, 3000, 8000, 15000):
        for _ in range(3):
            trace.pulse(time + rng.uniform(), amplitude, gen.GAMMA if rng.uniform() < 0.5 else gen.NEUTRON)
            time += 150
    return spec.default_config(), trace.samples()


def case_phases(seed):
    trace = Trace(5000, seed)
    for index in range(32):
        trace.pulse(700 + 130 * index + index / 32.0, 2000)
    return spec.default_config(), trace.samples()


def case_on_tail(seed):
    trace = Trace(3000, seed)
    for index, delay in enumerate((34, 40, 60, 90, 140)):
        start = 700 + 450 * index
        trace.pulse(start + 0.3, 12000, gen.NEUTRON)
        trace.pulse(start + delay + 0.6, 400)
    return spec.default_config(), trace.samples()


def case_undershoot(seed):
    trace = Trace(4000, seed)
    for index, delay in enumerate((60, 120, 250, 400)):
        start = 700 + 800 * index
        trace.pulse(start + 0.1, 14000, gen.GAMMA, undershoot=1.0)
        trace.pulse(start + delay + 0.45, 300, gen.GAMMA, undershoot=1.0)
    return spec.default_config(), trace.samples()


def case_no_crossing(seed):
    config = spec.default_config()
    config["cfd_delay"] = 15
    config["cfd_fraction"] = 255
    x = [BASELINE] * 1200
    for t in range(700, 760):
        x[t] = BASELINE + 30 * (t - 699)
    for t in range(760, 1200):
        x[t] = x[759]
    return config, x


def case_width_failure(seed):
    config = spec.default_config()
    config["min_width"] = 3
    x = [BASELINE] * 1400
    # One-sample spike, then a two-sample step that fails at the third sample
    x[700] = BASELINE + 200
    for t in (900, 901):
        x[t] = BASELINE + 100 * (t - 899)
    for t in range(902, 1000):
        x[t] = BASELINE + 200
    for t, rise in ((1100, 100), (1101, 200), (1102, 120)):
        x[t] = BASELINE + rise
    for t in range(1103, 1200):
        x[t] = BASELINE + 120
    return config, x


def case_holdoff(seed):
    config = spec.default_config()
    trace = Trace(4000, seed, noise=1.0)
    time = 700.0
    for gap in (30, 31, 32, 33, 34, 35, 36):
        trace.pulse(time + 0.2, 3000)
        trace.pulse(time + gap + 0.2, 3000)
        time += 400
    return config, trace.samples()


def case_settings(seed):
    """Trigger settings changed on the ports with and without the applied marker."""
    trace = Trace(5600, seed)
    for index in range(32):
        trace.pulse(700 + 150 * index + 0.25, 2000 if index % 2 else 200)
    first = spec.default_config()
    second = dict(first)
    second.update(threshold=400, rise=3, cfd_delay=4, cfd_fraction=128, min_width=3, holdoff=40, pre=12,
                  short=30, long=120)
    # Changes fall midway between pulses, where no arm or hold-off is running
    changes = [(1525, False, second), (2575, True, second), (3475, False, first), (4525, True, first)]
    return first, trace.samples(), changes


CASES = {
    "amplitudes": case_amplitudes, "phases": case_phases, "on_tail": case_on_tail,
    "undershoot": case_undershoot, "no_crossing": case_no_crossing,
    "width_failure": case_width_failure, "holdoff": case_holdoff, "settings": case_settings,
}


def main():
    if len(sys.argv) != 2:
        print("usage: make_vectors.py <outdir>")
        return 2
    outdir = sys.argv[1]
    for index, (name, builder) in enumerate(CASES.items()):
        built = builder(index + 1)
        config, x = built[:2]
        changes = built[2] if len(built) > 2 else []
        decisions = trigger_decisions(x, config, changes)
        folder = os.path.join(outdir, name)
        os.makedirs(folder, exist_ok=True)
        fields = ("threshold", "rise", "cfd_delay", "cfd_fraction", "min_width", "holdoff", "pre", "short", "long")
        with open(os.path.join(folder, "stim.txt"), "w") as handle:
            handle.write("cfg " + " ".join(str(config[field]) for field in fields) + "\n")
            for value in x:
                handle.write(f"{value}\n")

        # Settings changes: sample, applied marker, then the settings as on the cfg line
        if changes:
            with open(os.path.join(folder, "settings.txt"), "w") as handle:
                for t, marked, settings in changes:
                    handle.write(f"{t} {int(marked)} " + " ".join(str(settings[field]) for field in fields) + "\n")
        with open(os.path.join(folder, "expected.txt"), "w") as handle:
            for decision in decisions:
                handle.write(" ".join(str(item) for item in decision) + "\n")
        triggers = sum(1 for decision in decisions if decision[0] == "T")
        print(f"trigger vectors: {name}: {len(x)} samples, {triggers} triggers, "
              f"{len(decisions) - triggers} rejected arms", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
