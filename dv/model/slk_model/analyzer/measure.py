"""Analyzer figures from a run: python -m slk_model.analyzer.measure <case> <run folder>."""

import argparse
import io
import os
import sys
from contextlib import redirect_stdout

import numpy as np
from scipy.optimize import curve_fit

from . import check
from . import files
from . import generator as gen
from . import spec

UNITS = spec.UNITS_PER_SAMPLE
NS_PER_UNIT = 2.0 / UNITS
BATCHES = 50

TARGETS = {
    "rate_events": 100_000,
    "sigma_limit": 3.0,
    "die_away_tolerance": 0.05,
    "histogram_wait_states": spec.HISTOGRAM_CLOCKS - 2,
    "gate_clocks_per_event": 7,
}


def log(text):
    print(f"measure: {text}", flush=True)


class Figures:
    def __init__(self):
        self.missed = 0
        self.passed = 0

    def target(self, name, value, target, passed):
        if passed:
            self.passed += 1
        else:
            self.missed += 1
        log(f"{'PASS' if passed else 'MISS'} {name}: {value} (target {target})")

    def missing(self, name, why):
        self.missed += 1
        log(f"MISS {name}: no value, {why}")


class Run:
    """The logs of a run, the model that matched them and the values read."""

    def __init__(self, folder):
        self.folder = folder
        self.meta = files.read_case_json(folder) or {}
        report = check.Report(limit=20)
        text = io.StringIO()
        with redirect_stdout(text):
            report, self.models = check.check_folder(folder, report)
        self.check_errors = report.errors
        self.check_lines = [line for line in text.getvalue().splitlines() if "MISMATCH" in line][:5]
        self.accesses = files.read_accesses(os.path.join(folder, "analyzer_apb.txt"))

    def reads(self, segment=-1):
        return [access for access in self.accesses[segment] if not access.write and not access.error]

    def last_value(self, address, before=None, segment=-1):
        value = None
        for access in self.reads(segment):
            if before is not None and access.ready >= before:
                break
            if access.address == address:
                value = access.data
        return value

    def counter(self, name, before=None, segment=-1):
        low = self.last_value(spec.COUNTER_OFFSET[name], before, segment)
        high = self.last_value(spec.COUNTER_OFFSET[name] + 4, before, segment)
        return None if low is None or high is None else high << 32 | low

    def histogram(self, name, segment=-1):
        base, bins = {entry[0]: entry[1:] for entry in spec.HISTOGRAMS}[name]
        final = {access.address: access.data for access in self.reads(segment)}
        values = [final.get(base + 4 * index) for index in range(bins)]
        return None if None in values else np.array(values, dtype=np.int64)


def model_check(run, figures):
    passed = run.check_errors == 0
    figures.target("model match", f"{run.check_errors} mismatches", "0", passed)
    for line in run.check_lines:
        log(f"  {line}")
    return passed


def conservation_rules(run, segment=-1):
    """(rule, values, holds) of each conservation rule of a segment, holds None where a value was not read."""
    selected, stored = run.counter("SELECTED", segment=segment), run.counter("STORED", segment=segment)
    drops, order = run.counter("HISTORY_DROPS", segment=segment), run.counter("ORDER_ERRORS", segment=segment)
    triggers, pairs = run.counter("TRIGGERS", segment=segment), run.counter("ROSSI_PAIRS", segment=segment)
    ra, a, rossi = (run.histogram(name, segment) for name in ("RA", "A", "ROSSI"))
    rules = []
    if None in (selected, stored, drops, order):
        rules.append(("selected = stored + dropped + order errors", "a counter was not read", None))
    else:
        rules.append(("selected = stored + dropped + order errors", f"{selected} = {stored} + {drops} + {order}",
                      selected == stored + drops + order))
    for name, bins in (("R+A", ra), ("A", a)):
        if bins is None or triggers is None:
            rules.append((f"{name} histogram sum = TRIGGERS", "a bin or TRIGGERS was not read", None))
        else:
            rules.append((f"{name} histogram sum = TRIGGERS", f"{int(bins.sum())} and {triggers}",
                          int(bins.sum()) == triggers))
    if rossi is None or pairs is None:
        rules.append(("Rossi histogram sum = ROSSI_PAIRS", "a bin or ROSSI_PAIRS was not read", None))
    else:
        rules.append(("Rossi histogram sum = ROSSI_PAIRS", f"{int(rossi.sum())} and {pairs}",
                      int(rossi.sum()) == pairs))
    return rules


def conservation(run, figures):
    for rule, values, holds in conservation_rules(run):
        if holds is None:
            figures.missing(rule, values)
        else:
            figures.target(rule, values, "equal", holds)


def counted_triggers(model):
    model.update_results()
    return np.flatnonzero(np.array(model.stored_counted, dtype=bool))


def batch_sigma(values):
    """Standard deviation of a sum from the spread of contiguous batch sums."""
    if len(values) < 2 * BATCHES:
        return None
    sums = np.array([chunk.sum() for chunk in np.array_split(np.asarray(values, dtype=float), BATCHES)])
    return float(np.sqrt(BATCHES * sums.var(ddof=1)))


def measure_rate(run, figures):
    model = run.models[-1]
    burst = run.meta.get("burst_clock")
    if burst is None:
        figures.missing("rate", "case.json gives no burst clock")
        return
    selected = run.counter("SELECTED", before=burst)
    drops = run.counter("HISTORY_DROPS", before=burst)
    final_drops = run.counter("HISTORY_DROPS")
    times = [time for time, clock in zip(model.stored_times, model.stored_clock) if clock < burst]
    if selected is None or drops is None or final_drops is None or len(times) < 2:
        figures.missing("rate", "the counters before or after the burst were not read")
        return
    mcps = (len(times) - 1) / ((times[-1] - times[0]) * NS_PER_UNIT * 1e-9) / 1e6
    figures.target("selected events before the burst", selected, f">= {TARGETS['rate_events']}",
                   selected >= TARGETS["rate_events"])
    log(f"stimulus: {mcps:.2f} Mcps of selected events before the burst")
    figures.target("history drops at 16 Mcps", drops, "0", drops == 0)
    figures.target("history drops after the 512-record burst", final_drops, "0", final_drops == 0)


def measure_uncorrelated(run, figures):
    model = run.models[-1]
    sum_ra, sum_a = run.counter("SUM_RA"), run.counter("SUM_A")
    triggers = counted_triggers(model)
    sigma = batch_sigma(model.ra[triggers] - model.a[triggers])
    if sum_ra is None or sum_a is None or not sigma:
        figures.missing("uncorrelated doubles", "sums not read or too few counted triggers")
        return
    doubles = sum_ra - sum_a
    figures.target("uncorrelated R+A minus A doubles", f"{doubles} (sigma {sigma:.1f}, {doubles / sigma:+.2f} sigma)",
                   "0 within 3 sigma", abs(doubles) <= TARGETS["sigma_limit"] * sigma)


def correlated_pairs(model, chains, config):
    """The generator's count of correlated pairs in the R+A gate of every stored event."""
    events = [gen.Event(time, chain=chains[record]) for time, record in zip(model.stored_times, model.stored_record)]
    pairs = np.zeros(len(events), dtype=np.int64)
    first = 0
    for index in range(len(events) + 1):
        if index == len(events) or model.stored_breaks[index] and index > first:
            pairs[first:index] = gen.correlated_pairs(events[first:index], UNITS * config["predelay"],
                                                      UNITS * (config["predelay"] + config["gate"]))
            first = index
    return pairs


def fit_die_away(bins, shift):
    times = (np.arange(len(bins)) + 0.5) * (1 << shift) * NS_PER_UNIT

    def shape(t, flat, peak, die_away):
        return flat + peak * np.exp(-t / die_away)

    start = (float(np.mean(bins[-64:])), float(bins[0]), 10.0)
    values, covariance = curve_fit(shape, times, bins, p0=start, sigma=np.sqrt(np.maximum(bins, 1)))
    return float(values[2]), float(np.sqrt(covariance[2, 2]))


def measure_correlated(run, figures):
    model = run.models[-1]
    chains = run.meta.get("chains")
    generated = run.meta.get("die_away_ns")
    if chains is None or generated is None or len(chains) != len(model.records):
        figures.missing("correlated doubles", "case.json gives no chain of every record")
        return
    config = model.sessions[-1]
    pairs = correlated_pairs(model, chains, config)
    triggers = counted_triggers(model)
    sum_ra, sum_a = run.counter("SUM_RA"), run.counter("SUM_A")
    sigma = batch_sigma(model.ra[triggers] - model.a[triggers] - pairs[triggers])
    if sum_ra is None or sum_a is None or not sigma:
        figures.missing("correlated doubles", "sums not read or too few counted triggers")
    else:
        doubles = sum_ra - sum_a
        expected = int(pairs[triggers].sum())
        figures.target("correlated doubles against the generator's pairs in the gate",
                       f"{doubles} against {expected} (sigma {sigma:.1f}, {(doubles - expected) / sigma:+.2f} sigma)",
                       "within 3 sigma", abs(doubles - expected) <= TARGETS["sigma_limit"] * sigma)
    rossi = run.histogram("ROSSI")
    if rossi is None:
        figures.missing("Rossi die-away", "the Rossi bins were not read")
        return
    try:
        die_away, error = fit_die_away(rossi.astype(float), config["rossi_shift"])
    except RuntimeError as fault:
        figures.missing("Rossi die-away", f"the fit failed: {fault}")
        return
    offset = die_away / generated - 1.0
    figures.target("Rossi die-away from a fit", f"{die_away:.2f} ns +- {error:.2f} against {generated:.2f} ns "
                   f"({100 * offset:+.1f} %)", "within 5 %", abs(offset) <= TARGETS["die_away_tolerance"])


def measure_host_access(run, figures):
    model = run.models[-1]
    waits = [access.ready - access.setup - 1 for access in run.accesses[-1]
             if not access.write and spec.is_histogram_window(access.address) and access.address & 3 == 0
             and model.running(access.setup)]
    if not waits:
        figures.missing("histogram read wait states under traffic", "no histogram read while running")
        return
    bound = TARGETS["histogram_wait_states"]
    figures.target("histogram read wait states under traffic",
                   f"{min(waits)} to {max(waits)} over {len(waits)} reads", f"exactly {bound}",
                   min(waits) == max(waits) == bound)


def drain_end(changes, after):
    """Clock of DONE, the clock before irq first rises after a clock."""
    for clock, level in changes:
        if level and clock > after:
            return clock - 1
    return None


def measure_gate_rate(run, figures):
    bursts = run.meta.get("bursts")
    if not bursts:
        figures.missing("gate engine rate", "case.json lists no bursts")
        return
    changes = files.read_irq(os.path.join(run.folder, "irq.txt"))
    limit = TARGETS["gate_clocks_per_event"]
    log(f"gate engine target: at most {limit:.2f} clocks per event at two decimals, so {limit + 0.004:.3f} "
        f"meets it and {limit + 0.005:.3f} misses")

    # Check the counts and find DONE behind every burst
    ends = {}
    for burst in bursts:
        segment = burst["segment"]
        records = burst["records"]
        name = f"segment {segment}, {burst['gates']} gates, stream seed {burst['stream_seed']}, {records} records"
        triggers = run.counter("TRIGGERS", segment=segment)
        drops = run.counter("HISTORY_DROPS", segment=segment)
        rules = conservation_rules(run, segment)
        done = drain_end(changes[segment], burst["stop_clock"]) if segment < len(changes) else None
        passed = triggers == records and drops == 0 and done is not None and all(rule[2] for rule in rules)
        drained = "never" if done is None else f"{done - burst['first_clock']} clocks after the first record"
        broken = [rule for rule, _values, holds in rules if not holds]
        figures.target(name, f"TRIGGERS {triggers}, HISTORY_DROPS {drops}, "
                       f"conservation {'broken in ' + ', '.join(broken) if broken else 'holds'}, DONE {drained}",
                       f"TRIGGERS {records}, no drop, conservation", passed)
        if done is not None:
            ends[burst["gates"], burst["stream_seed"], records] = done - burst["first_clock"]

    # Judge the clocks per event from the two bursts of each seed and setting
    settings = {}
    for burst in bursts:
        settings.setdefault((burst["gates"], burst["stream_seed"]), set()).add(burst["records"])
    values = {}
    for (gates, seed), lengths in settings.items():
        name = f"gate engine, {gates} gates, stream seed {seed}"
        short, long = min(lengths), max(lengths)
        if (gates, seed, short) not in ends or (gates, seed, long) not in ends:
            figures.missing(name, "DONE was not seen after one of the bursts")
            continue
        difference = ends[gates, seed, long] - ends[gates, seed, short]
        extra = long - short
        value = difference / extra
        values.setdefault(gates, []).append(value)
        figures.target(name, f"{value:.3f} clocks per event ({difference} clocks over {extra} events)",
                       f"{limit:.2f} or less", 200 * difference < (200 * limit + 1) * extra)
    for gates, found in values.items():
        log(f"{gates} gates: {min(found):.3f} to {max(found):.3f} clocks per event over {len(found)} seeds")


MEASURES = {
    "rate": (measure_rate,),
    "gate_rate": (measure_gate_rate,),
    "physics_uncorrelated": (measure_uncorrelated,),
    "physics_correlated": (measure_correlated,),
    "m4_histogram_reads": (measure_host_access,),
    "history_full": (),
}


def main(argv=None):
    parser = argparse.ArgumentParser(description="Print the analyzer's figures from a run.")
    parser.add_argument("case", choices=sorted(MEASURES))
    parser.add_argument("folder")
    args = parser.parse_args(argv)
    figures = Figures()
    try:
        run = Run(args.folder)
    except (OSError, ValueError) as fault:
        log(f"ERROR {fault}")
        print("FAIL analyzer measurements: the run could not be read", flush=True)
        return 1
    log(f"case {args.case}, run {args.folder}")
    model_check(run, figures)
    conservation(run, figures)
    for function in MEASURES[args.case]:
        function(run, figures)
    if figures.missed or not figures.passed:
        print(f"FAIL analyzer measurements: {figures.missed} missed", flush=True)
        return 1
    print(f"PASS analyzer measurements: {figures.passed} figures", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
