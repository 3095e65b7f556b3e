"""Filter and analyzer system case: python -m slk_model.filter.system case|check|measure <folder>."""

import argparse
import io
import math
import os
import sys
from contextlib import redirect_stdout

import numpy as np

from ..analyzer import check as analyzer_check
from ..analyzer import files as analyzer_files
from ..analyzer import spec as analyzer_spec
from ..analyzer.cases import Case as AnalyzerCase
from . import cases
from . import files
from . import generator as gen
from . import measure
from . import spec
from .model import Judge, Record

UNITS = gen.UNITS_PER_SAMPLE

# About 5,000 counted neutron triggers: cross-talk adds some 0.1 doubles a trigger against a
# spread of about 0.8 times the root of the count for a difference of two streams, so the
# excess without the filter is near 9 sigma, while the cross-talk left behind by sources that
# carry a reject flag stays near 0.5 sigma
STREAM_MS = 3.0
STREAM_START = 1 << 40

# Records arrive at their time stamps' pace sped up eight times, about 14 Mcps of neutrons,
# below the 16 Mcps that the analyzer sustains, and about one record every ten clocks
SPEEDUP = 8
FIRST_CLOCK = 400
ANALYZER_EVENT_HZ = 16e6
READY_PERCENT = 50

# Analyzer: R+A gate from 2 ns to 66 ns, which holds cross-talk 3 to 20 ns late, and an A gate
# 1 us later, far past any correlation of the stream
ANALYZER_CONFIG = dict(predelay=1, gate=32, long_delay=512, rossi_shift=0, class_mask=1 << gen.NEUTRON,
                       flag_reject_mask=0)
BATCHES = 50
SIGMA_LIMIT = 3.0
EXCESS_LIMIT = 5.0


def log(text):
    print(f"system: {text}", flush=True)


def stream_config(crosstalk):
    return gen.ArrayConfig(segment_ms=(STREAM_MS,), segment_start_samples=(STREAM_START,), crosstalk=crosstalk)


def filter_settings():
    settings = spec.default_settings()
    settings["XT_ACTION"] = spec.DROP
    settings["VETO_ACTION"] = spec.OFF
    return settings


def judged_by_model(stream, settings, neighbors):
    """Which records the filter model passes, every record enabled and in one run."""
    judge = Judge()
    keep = np.ones(len(stream), dtype=bool)
    for index in range(len(stream)):
        first, second = stream.beats(index)
        record = Record(index, 0, 0, first, second)
        judge.judge(record, settings, neighbors, index == 0)
        keep[index] = not record.drop
    return keep


def selected_times(times, kinds, flags, config=ANALYZER_CONFIG):
    """Time keys of the records that the analyzer stores as events."""
    times = np.asarray(times, dtype=object)
    chosen = (config["class_mask"] >> np.asarray(kinds) & 1).astype(bool) \
        & (np.asarray(flags) & config["flag_reject_mask"] == 0)
    return times[chosen]


def doubles(times, config=ANALYZER_CONFIG):
    """R+A minus A of every counted trigger, from the gate definitions over one run of events.

    The first event is the anchor, and a trigger counts once its look-back reaches past it, as
    in a measurement cycle that runs over the whole stream.
    """
    if not len(times):
        return np.zeros(0, dtype=np.int64)
    base = int(times[0])
    keys = np.array([int(time) - base for time in times], dtype=np.int64)
    predelay, gate, delay = (UNITS * config[name] for name in ("predelay", "gate", "long_delay"))
    lookback = max(delay + predelay + gate, 512 << config["rossi_shift"])

    def count(low, high):
        return np.searchsorted(keys, keys - high, "right") - np.searchsorted(keys, keys - low, "right")

    ra = count(predelay + gate, predelay)
    a = count(delay + predelay + gate, delay + predelay)
    counted = keys - lookback >= 0
    return (ra - a)[counted]


def batch_sigma(values):
    """Standard deviation of a sum from the spread of contiguous batch sums."""
    if len(values) < 2 * BATCHES:
        return None
    sums = np.array([chunk.sum() for chunk in np.array_split(np.asarray(values, dtype=float), BATCHES)])
    return float(math.sqrt(BATCHES * sums.var(ddof=1)))


class Doubles:
    def __init__(self, name, values):
        self.name = name
        self.values = values
        self.total = int(values.sum())
        self.sigma = batch_sigma(values)

    def describe(self):
        sigma = f"{self.sigma:.1f}" if self.sigma else "unknown"
        return f"{self.name}: {self.total} over {len(self.values)} triggers (sigma {sigma})"


def stream_doubles(name, stream, keep=None):
    chosen = np.ones(len(stream), dtype=bool) if keep is None else keep
    times = [stream.time(index) for index in np.flatnonzero(chosen)]
    events = selected_times(times, stream.kind[chosen], stream.flags[chosen])
    return Doubles(name, doubles(events))


def references(seed):
    """Doubles of the stream without the filter and of the stream without cross-talk, filtered alike."""
    settings = filter_settings()
    crosstalk = gen.generate(stream_config(True), seed)
    clean = gen.generate(stream_config(False), seed)
    unfiltered = stream_doubles("with cross-talk, not filtered", crosstalk)
    reference = stream_doubles("without cross-talk, filtered", clean, judged_by_model(clean, settings, gen.NEIGHBORS))
    return crosstalk, unfiltered, reference


# Case
class SystemCase:
    """Filter commands and stream, with the analyzer's own commands beside them."""

    def __init__(self, seed):
        self.seed = seed
        self.filter = cases.Case("system_filter", seed)
        self.analyzer = AnalyzerCase("system_filter", seed, kind="system")
        self.stream = None

    def build(self):
        stream = self.stream = gen.generate(stream_config(True), self.seed)
        test = self.filter

        # Set the whole array as neighbors, drop cross-talk and keep the readout ready half the time
        settings = filter_settings()
        test.ready(READY_PERCENT)
        cases.start(test, masks=measure.IRQ_MASKS, neighbors=dict(enumerate(gen.NEIGHBORS)),
                    xt_action=settings["XT_ACTION"], veto_action=settings["VETO_ACTION"])

        # Pace the records by their time stamps sped up, never closer than two clocks
        base = stream.time(0)
        arrival = FIRST_CLOCK - 2
        arrivals = []
        for index in range(len(stream)):
            arrival = max(arrival + 2, FIRST_CLOCK + (stream.time(index) - base) // (UNITS * SPEEDUP))
            first, second = stream.beats(index)
            test.beat(arrival - 1, 0, first)
            test.beat(arrival, 1, second)
            arrivals.append(arrival)
        neutrons = int(np.sum(stream.kind == gen.NEUTRON))
        rate = neutrons / ((arrivals[-1] - arrivals[0]) * 2e-9)
        log(f"{len(stream)} records, {neutrons} neutrons from clock {arrivals[0]} to {arrivals[-1]}, "
            f"{rate / 1e6:.1f} Mcps of neutrons")
        if rate > ANALYZER_EVENT_HZ:
            raise ValueError(f"neutrons arrive at {rate / 1e6:.1f} Mcps, above the analyzer's 16 Mcps")
        test.meta.update(kind="system", run="system", records=len(stream), neutron_mcps=round(rate / 1e6, 2),
                         speedup=SPEEDUP, actions=[settings["XT_ACTION"], settings["VETO_ACTION"]],
                         exact=True, bin_width=analyzer_spec.BIN_WIDTH)

        # Let the readout drain, then read the filter's counters
        test.at(arrivals[-1] + 2000)
        test.ready(100)
        test.at(arrivals[-1] + 3000)
        test.read(spec.STATUS)
        test.read_counters()
        test.read(spec.STATUS)
        test.cmds.end()

        # Run one analyzer cycle from before the first record to after the last, then read every count
        analyzer = self.analyzer
        analyzer.at(8)
        config = {name: value for name, value in ANALYZER_CONFIG.items()}
        analyzer.start_cycle(preset=0, **config)
        if analyzer.clock >= FIRST_CLOCK:
            raise ValueError(f"the analyzer's cycle starts in clock {analyzer.clock}, after the first record")
        analyzer.at(arrivals[-1] + 3000)
        analyzer.command(analyzer_spec.STOP)
        analyzer.wait(2000)
        analyzer.read(analyzer_spec.STATUS)
        analyzer.read_counters()
        analyzer.read_histograms()
        analyzer.read(analyzer_spec.STATUS)
        analyzer.cmds.end()
        return self

    def save(self, folder):
        os.makedirs(folder, exist_ok=True)
        status = self.filter.save(folder)
        if status:
            return status
        self.analyzer.plan()
        self.analyzer.cmds.save(os.path.join(folder, "analyzer_cmds.txt"))
        meta = dict(self.filter.meta)
        meta["analyzer_end"] = self.analyzer.cmds.clock
        files.write_case_json(os.path.join(folder, "case.json"), meta)
        gen.write_origins(os.path.join(folder, measure.ORIGINS), self.stream)
        for line in gen.summary(self.stream):
            log(line)
        return 0


# Analyzer check on the run
ANALYZER_FOLDER = "analyzer"
ANALYZER_LINKS = (("beats_log.txt", "analyzer_beats.txt"), ("irq.txt", "analyzer_irq.txt"),
                  ("analyzer_apb.txt", "analyzer_apb.txt"), ("analyzer_cmds.txt", "analyzer_cmds.txt"),
                  ("case.json", "case.json"))


def analyzer_folder(folder):
    """A folder with the analyzer's logs under the names that its check reads."""
    target = os.path.join(folder, ANALYZER_FOLDER)
    os.makedirs(target, exist_ok=True)
    for name, source in ANALYZER_LINKS:
        path = os.path.join(target, name)
        if os.path.lexists(path):
            os.remove(path)
        os.symlink(os.path.realpath(os.path.join(folder, source)), path)
    return target


def check_analyzer(folder, quiet=False):
    report = analyzer_check.Report(limit=0 if quiet else 50)
    text = io.StringIO()
    if quiet:
        with redirect_stdout(text):
            report, models = analyzer_check.check_folder(analyzer_folder(folder), report)
    else:
        report, models = analyzer_check.check_folder(analyzer_folder(folder), report)
    return report, models


# Figures
def last_counters(accesses, names, offsets):
    values = {}
    for access in accesses:
        if access.write or access.error:
            continue
        for name in names:
            if access.address == offsets[name]:
                values[name] = [access.data, None]
            elif access.address == offsets[name] + 4 and name in values:
                values[name][1] = access.data
    return {name: high << 32 | low for name, (low, high) in values.items() if high is not None}


def measure_system(folder, figures):
    run = measure.Run(folder)
    measure.conservation(run, figures)

    # Compare the analyzer's beats with the readout's
    taken = analyzer_files.read_beats(os.path.join(folder, "analyzer_beats.txt"))
    figures.target("analyzer beats against readout beats", f"{sum(len(part) for part in taken)} and "
                   f"{len(run.out_beats)}", "the same beats in the same clocks", taken == [run.out_beats])

    report, models = check_analyzer(folder, quiet=True)
    figures.target("analyzer against its model on the filter's output", f"{report.errors} mismatches", "0",
                   report.errors == 0 and bool(models))

    # Take the doubles the analyzer counted, and count them again from the gates over what it took
    accesses = analyzer_files.read_accesses(os.path.join(folder, "analyzer_apb.txt"))[-1]
    sums = last_counters(accesses, ("SUM_RA", "SUM_A", "TRIGGERS"), analyzer_spec.COUNTER_OFFSET)
    if len(sums) < 3:
        figures.missing("doubles", "SUM_RA, SUM_A and TRIGGERS were not all read")
        return
    records = run.received
    times = [spec.key_of(first) for _clock, _second_clock, first, _data in records]
    kinds = [spec.fields_of(first)["class"] for _clock, _second_clock, first, _data in records]
    flags = [spec.fields_of(first)["flags"] for _clock, _second_clock, first, _data in records]
    filtered = Doubles("with cross-talk, filtered", doubles(selected_times(times, kinds, flags)))
    counted = sums["SUM_RA"] - sums["SUM_A"]
    figures.target("analyzer doubles against the gates over the records it took",
                   f"SUM_RA - SUM_A = {counted} over {sums['TRIGGERS']} triggers, {filtered.total} over "
                   f"{len(filtered.values)}", "equal", counted == filtered.total
                   and sums["TRIGGERS"] == len(filtered.values))

    seed = int(run.meta["seed"])
    crosstalk, unfiltered, reference = references(seed)
    injected = int(np.sum(crosstalk.origin == gen.CROSSTALK))
    read = run.last_reads()
    log(f"cross-talk records injected {injected}, DROPPED {read.get('DROPPED')}, neutrons at "
        f"{run.meta.get('neutron_mcps')} Mcps into the analyzer")
    for entry in (filtered, reference, unfiltered):
        log(entry.describe())
    if not (filtered.sigma and reference.sigma and unfiltered.sigma):
        figures.missing("doubles", "too few counted triggers for a spread")
        return
    sigma = math.hypot(filtered.sigma, reference.sigma)
    offset = (filtered.total - reference.total) / sigma
    figures.target("filtered doubles against the source without cross-talk",
                   f"{filtered.total} against {reference.total} (sigma {sigma:.1f}, {offset:+.2f} sigma)",
                   f"within {SIGMA_LIMIT:g} sigma", abs(offset) <= SIGMA_LIMIT)
    sigma = math.hypot(unfiltered.sigma, reference.sigma)
    excess = (unfiltered.total - reference.total) / sigma
    figures.target("unfiltered doubles above the source without cross-talk",
                   f"{unfiltered.total} against {reference.total} (sigma {sigma:.1f}, {excess:+.2f} sigma)",
                   f"more than {EXCESS_LIMIT:g} sigma", excess > EXCESS_LIMIT)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the filter system case, check its analyzer, or print its "
                                                 "figures.")
    parser.add_argument("action", choices=("case", "check", "measure"))
    parser.add_argument("folder")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)
    try:
        if args.action == "case":
            return SystemCase(args.seed).build().save(args.folder)
        if args.action == "check":
            report, models = check_analyzer(args.folder)
            if report.errors or not models:
                print(f"FAIL analyzer check on the filter's output: {report.errors} mismatches", flush=True)
                return 1
            print("PASS analyzer check on the filter's output", flush=True)
            return 0
        figures = measure.Figures()
        measure_system(args.folder, figures)
    except (OSError, ValueError, KeyError) as fault:
        print(f"system: ERROR {fault}", flush=True)
        print(f"FAIL filter system {args.action}: the files could not be read or written", flush=True)
        return 1
    if figures.missed or not figures.passed:
        print(f"FAIL filter system: {figures.missed} missed", flush=True)
        return 1
    print(f"PASS filter system: {figures.passed} figures", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
