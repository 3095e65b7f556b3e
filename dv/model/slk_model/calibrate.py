"""Fraction-correction table for the generator's 2.0 ns rise: python -m slk_model.calibrate [out]."""

import argparse
import os
import sys

import numpy as np

from . import cases
from . import channel as channel_model
from . import generator as gen

DEFAULT_OUT = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases", "fraction_table_2ns.txt")


def trigger_samples(config, amplitudes, phases, kinds, baseline=1000):
    """Raw fraction, reference sample and arrival of noise-free pulses through the trigger."""
    rows = []
    for kind in kinds:
        pulse_shape = gen.shape(kind)
        for amplitude in amplitudes:
            for phase in phases:
                arrival = 40.0 + phase
                offsets = np.arange(0, 120) - arrival
                x = np.rint(baseline + amplitude * pulse_shape.at(offsets)).astype(int).tolist()
                found = unit_trigger(x, config, start=20)
                if found is None:
                    continue
                rows.append((found["raw"], found["reference"], arrival))
    return rows


def unit_trigger(x, config, start):
    """First trigger of a conditioned sample list, with every sample from start armable."""
    arm = None
    for t in range(start, len(x)):
        rise_value = x[t] - x[t - config["rise"]]
        if arm is None and rise_value >= config["threshold"]:
            arm = {"onset": t, "level": x[t - config["rise"]], "config": config, "crossing": None}
        if arm is not None:
            outcome = channel_model.step_arm(arm, t, x, rise_value)
            if outcome == "reject":
                arm = None
            elif outcome is not None:
                crossing, a_value, b_value = outcome
                return {"onset": arm["onset"], "reference": crossing - 1,
                        "raw": channel_model.raw_fraction(a_value, b_value)}
    return None


def table_from(raw, ideal):
    table = []
    for q in range(64):
        chosen = ideal[raw == q]
        table.append(float(np.mean(chosen)) if len(chosen) else None)
    known = [q for q in range(64) if table[q] is not None]
    filled = np.interp(range(64), known, [table[q] for q in known])
    entries = np.clip(np.rint(filled), 0, 63).astype(int)
    return np.maximum.accumulate(entries)


def calibrate(config=None, verbose=True):
    config = config or cases.measurement_config()
    amplitudes = np.exp(np.linspace(np.log(500), np.log(8000), 12))
    phases = (np.arange(256) + 0.5) / 256
    rows = trigger_samples(config, amplitudes, phases, (gen.GAMMA, gen.NEUTRON))
    raw = np.array([row[0] for row in rows])
    reference = np.array([row[1] for row in rows])
    arrival = np.array([row[2] for row in rows])
    linear = reference + raw / 64.0 - arrival
    best = None
    # Pick the constant offset that keeps the ideal fractions inside one sample
    for shift in np.linspace(0.0, 1.0, 65):
        ideal = 64.0 * (arrival - reference + np.median(linear) + shift - 0.5)
        entries = table_from(raw, ideal)
        error = np.std(reference + entries[raw] / 64.0 - arrival)
        if best is None or error < best[0]:
            best = (error, entries)
    entries = best[1]
    if verbose:
        before = (reference + raw / 64.0 - arrival)
        after = (reference + entries[raw] / 64.0 - arrival)
        print(f"calibrate: {len(rows)} noise-free pulses, rms before "
              f"{np.std(before) * 2000:.1f} ps, after {np.std(after) * 2000:.1f} ps", flush=True)
    return [int(value) for value in entries]


def main(argv=None):
    parser = argparse.ArgumentParser(description="Derive the fraction-correction table")
    parser.add_argument("out", nargs="?", default=DEFAULT_OUT)
    args = parser.parse_args(argv)
    table = calibrate()
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w") as handle:
        handle.write("# Fraction-correction table for the 2.0 ns rise, CFD_DELAY 2, CFD_FRACTION 77, "
                     "made by python -m slk_model.calibrate\n")
        for value in table:
            handle.write(f"{value}\n")
    print(f"calibrate: wrote {args.out}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
