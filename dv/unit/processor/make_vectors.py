#!/usr/bin/env python3
"""Event processor unit vectors: python3 make_vectors.py <outdir>."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from slk_model import processor  # noqa: E402
from slk_model import spec  # noqa: E402


def random_tables(rng):
    tables = []
    for _ in range(32 * spec.NUM_CHANNELS):
        low = int(rng.integers(0, 1 << 16))
        high = int(rng.integers(low, 1 << 16))
        tables.append((low, high))
    return tables


def case_every_index(rng):
    events = []
    for index in range(1024):
        for shift in (-3, 0, 5, 12):
            total = (1024 + index) << shift if shift >= 0 else (1024 + index) >> -shift
            tail = int(rng.integers(0, total))
            events.append((int(rng.integers(16)), int(rng.integers(-100, total)), tail, total, 0))
    return 8, events


def case_tail_below_total(rng):
    events = []
    for index in range(1024):
        for shift in (0, 6, 13):
            total = (1024 + index) << shift
            total = min(total, spec.SUM_MAX)
            events.append((index % 16, total, total - 1, total, 0))
            events.append((index % 16, total, total, total, 0))

    # Totals at the top of their interval, where the midpoint reciprocal is too large
    for index in range(1024):
        for shift in (6, 10):
            total = min(((1024 + index) << shift) + (1 << shift) - 1, spec.SUM_MAX)
            events.append((index % 16, total, total - 1, total, 0))
    events.append((0, (1 << 20) + 1023, (1 << 20) + 1022, (1 << 20) + 1023, 0))
    return 0, events


def case_zero_negative(rng):
    events = []
    for total in (0, -1, -2, -1000, spec.SUM_MIN, 1, 2, 3, 4, 5, 7):
        for tail in (-5, -1, 0, 1, 3, 1000):
            events.append((int(rng.integers(16)), tail, tail, total, 0))
    return 22, events


def case_saturated(rng):
    events = []
    for flags in (spec.FLAG_SAT_SHORT, spec.FLAG_SAT_TAIL, spec.FLAG_SAT_TOTAL, spec.SAT_FLAGS):
        for total in (spec.SUM_MAX, spec.SUM_MIN, 123456):
            for tail in (spec.SUM_MAX, spec.SUM_MIN, 1000):
                events.append((int(rng.integers(16)), spec.SUM_MAX, tail, total, flags))
    events.append((3, spec.SUM_MAX, spec.SUM_MAX - 1, spec.SUM_MAX, 0))
    return 4, events


def case_random(rng):
    events = []
    for _ in range(5000):
        total = int(np.exp(rng.uniform(0, np.log(spec.SUM_MAX))))
        tail = int(rng.integers(-total // 8 - 1, total + total // 8 + 2))
        short = int(rng.integers(spec.SUM_MIN, spec.SUM_MAX))
        flags = int(rng.integers(0, 1 << 11)) & ~spec.FLAG_RATIO_INVALID
        events.append((int(rng.integers(16)), short, min(tail, spec.SUM_MAX), total, flags))
    return int(rng.integers(0, spec.BIN_BASE_MAX + 1)), events


CASES = {
    "every_index": case_every_index, "tail_below_total": case_tail_below_total,
    "zero_negative": case_zero_negative, "saturated": case_saturated, "random": case_random,
}


def main():
    if len(sys.argv) != 2:
        print("usage: make_vectors.py <outdir>")
        return 2
    outdir = sys.argv[1]
    for index, (name, builder) in enumerate(CASES.items()):
        rng = np.random.default_rng(index + 11)
        bin_base, events = builder(rng)
        tables = random_tables(rng)
        folder = os.path.join(outdir, name)
        os.makedirs(folder, exist_ok=True)
        with open(os.path.join(folder, "tables.txt"), "w") as handle:
            handle.write(f"{bin_base}\n")
            for low, high in tables:
                handle.write(f"{low} {high}\n")
        with open(os.path.join(folder, "events.txt"), "w") as handle, \
                open(os.path.join(folder, "expected.txt"), "w") as expected:
            for channel, short, tail, total, flags in events:
                handle.write(f"{channel} {short} {tail} {total} {flags}\n")
                result = processor.process(channel, short, tail, total, flags, bin_base,
                                           lambda word: tables[word], True)
                expected.write(f"{result['ratio']} {result['bin']} {result['class']} {result['flags']}\n")
        print(f"processor vectors: {name}: {len(events)} events, bin base {bin_base}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
