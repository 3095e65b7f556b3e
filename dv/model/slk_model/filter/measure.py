"""Filter figures: python -m slk_model.filter.measure case <run> <folder> | <figure> <run folder>."""

import argparse
import math
import os
import sys

import numpy as np

from . import cases
from . import files
from . import generator as gen
from . import spec
from .check import check_folder, Report

SIGMA_LIMIT = 3.0
STALL_CLOCKS = 100_000
FIRST_BEAT = 200

# Detector array of the measured runs. The paddle takes the place of detector 15, so 15
# detectors and the paddle fill the 16 channels. The NEIGHBORS masks keep the whole 4 x 4
# array, paddle included, so a paddle record of neutron class would open a window if the
# filter took the veto channel as a source.
VETO_CHANNEL = 15
SETTINGS = dict(xt_window=960, veto_window=38400, xt_source_class=1 << gen.NEUTRON,
                xt_target_class=1 << gen.NEUTRON, source_flag_reject=0x02E9, veto_flag_reject=0x0200,
                veto_channels=1 << VETO_CHANNEL)
IRQ_MASKS = spec.IRQ_ORDER_ERROR | spec.IRQ_FRAME_ERROR

# Stream lengths. About 38,000 independent neutrons at about 0.9 % window coverage give some
# 340 accidental marks, so the 3-sigma band is about 16 % of the prediction. The same 26.5 ms
# hold about 160,000 independent records and 45 muons that open the window, so some 270 records
# fall in veto windows. The segment after the jump back is the last fifth of the run.
LINE_SEGMENTS_MS = (21.0, 5.5)
LINE_SEGMENT_STARTS = ((1 << 48) - 5_000_000, 1 << 36)
SHORT_SEGMENT_START = ((1 << 40) + 12345,)

# Reads and a refused settings write during traffic, for the host-access figure
READ_EVERY = 5000

# Runs: stream, record spacing in clocks, output ready changes as (clock from the first beat,
# percent), rule actions (cross-talk, veto), figures
RUNS = {
    "line": dict(segments=LINE_SEGMENTS_MS, starts=LINE_SEGMENT_STARTS, spacing=2, readies=(),
                 actions=(spec.TAG, spec.TAG), figures=("rate", "crosstalk", "veto", "host")),
    "pace4": dict(segments=(0.5,), starts=SHORT_SEGMENT_START, spacing=4, readies=(),
                  actions=(spec.TAG, spec.TAG), figures=("rate",)),
    "random": dict(segments=(0.5,), starts=SHORT_SEGMENT_START, spacing=2, readies=((0, 50),),
                   actions=(spec.DROP, spec.TAG), figures=("rate",)),
    "stall": dict(segments=(0.25,), starts=SHORT_SEGMENT_START, spacing=2,
                  readies=((1000, 0), (1000 + STALL_CLOCKS, 100)), actions=(spec.DROP, spec.DROP),
                  figures=("rate",)),
}


def log(text):
    print(f"measure: {text}", flush=True)


# Statistics
def merged(starts, window):
    """Disjoint intervals (begins, ends) of the union of [s, s + window], starts sorted."""
    starts = np.asarray(starts, dtype=np.int64)
    if not len(starts):
        return starts, starts
    ends = starts + window
    reach = np.maximum.accumulate(ends)
    fresh = np.concatenate(([True], starts[1:] > reach[:-1]))
    begins = starts[fresh]
    last = np.concatenate((np.flatnonzero(fresh)[1:] - 1, [len(starts) - 1]))
    return begins, reach[last]


def clipped_length(begins, ends, low, high):
    return int(np.sum(np.maximum(0, np.minimum(ends, high) - np.maximum(begins, low))))


def union_length(starts, window, low, high):
    """Length of the union of the windows [s, s + window] inside [low, high], starts sorted."""
    begins, ends = merged(starts, window)
    return clipped_length(begins, ends, low, high)


def overlap_length(begins, ends, other_begins, other_ends):
    """Length of the intersection of two sets of disjoint sorted intervals."""
    if not len(begins) or not len(other_begins):
        return 0
    lengths = np.concatenate(([0], np.cumsum(other_ends - other_begins)))

    def below(points):
        # Measure the other set below each point
        index = np.searchsorted(other_begins, points, "right")
        inside = np.maximum(0, np.minimum(points, other_ends[np.maximum(index - 1, 0)])
                            - other_begins[np.maximum(index - 1, 0)])
        return lengths[np.maximum(index - 1, 0)] + np.where(index > 0, inside, 0)

    return int(np.sum(below(ends) - below(begins)))


def on_veto_channel(stream, settings):
    return (np.int64(settings["VETO_CHANNELS"]) >> stream.channel & 1).astype(bool)


def sources(stream, settings):
    """Records that open a cross-talk window under the settings."""
    veto = on_veto_channel(stream, settings)
    kind = (settings["XT_SOURCE_CLASS"] >> stream.kind & 1).astype(bool)
    return ~veto & kind & (stream.flags & settings["SOURCE_FLAG_REJECT"] == 0)


def targets(stream, settings):
    veto = on_veto_channel(stream, settings)
    return ~veto & (settings["XT_TARGET_CLASS"] >> stream.kind & 1).astype(bool)


def veto_sources(stream, settings):
    veto = on_veto_channel(stream, settings)
    return veto & (stream.flags & settings["VETO_FLAG_REJECT"] == 0)


def judged(stream):
    """Records that the rules judge, all but the first of each later segment, which is an order error."""
    keep = np.ones(len(stream), dtype=bool)
    starts = np.flatnonzero(np.diff(stream.segment)) + 1
    keep[starts] = False
    return keep


class Tally:
    """An observed count against a prediction with its standard deviation."""

    def __init__(self, observed, expected, variance, records):
        self.observed = int(observed)
        self.expected = float(expected)
        self.sigma = math.sqrt(variance) if variance > 0 else 0.0
        self.records = int(records)

    @property
    def deviation(self):
        return (self.observed - self.expected) / self.sigma if self.sigma else float("inf")

    def within(self, limit=SIGMA_LIMIT):
        return self.sigma > 0 and abs(self.observed - self.expected) <= limit * self.sigma

    def describe(self):
        share = 100.0 * self.observed / self.records if self.records else 0.0
        predicted = 100.0 * self.expected / self.records if self.records else 0.0
        return (f"{self.observed} of {self.records} ({share:.3f} %) against {self.expected:.1f} ({predicted:.3f} %), "
                f"sigma {self.sigma:.1f}, {self.deviation:+.2f} sigma")


def crosstalk_injected(stream, marked, settings):
    """Injected cross-talk records whose source qualifies, and how many of them were marked.

    Returns (expected, missed, others, others_marked): the records that must be marked, those of them that
    were not, and the injected records whose source did not qualify or made no record, with their marks.
    """
    source = sources(stream, settings)
    target = targets(stream, settings) & judged(stream)
    injected = np.flatnonzero(stream.origin == gen.CROSSTALK)
    reference = stream.reference[injected]
    qualifies = (reference >= 0) & target[injected]
    qualifies[qualifies] &= source[reference[qualifies]]
    expected = injected[qualifies]
    others = injected[~qualifies]
    missed = expected[~marked[expected]]
    return expected, missed, others, int(np.sum(marked[others]))


def crosstalk_accidental(stream, marked, settings, neighbors):
    """Marks on independent neutron records against the share of their channel's live time that the
    windows of their neighbors' sources cover, channel by channel and segment by segment.

    A pulse within the hold-off after a trigger of its channel makes no record. The windows of a
    channel's own neutrons' cross-talk and the cross-talk that lands on the channel both sit close
    to such hold-offs, so the share of plain time would overstate the marks by several percent.
    """
    source = sources(stream, settings)
    counted = (stream.origin == gen.INDEPENDENT) & targets(stream, settings) & judged(stream)
    dead = gen.HOLDOFF * gen.UNITS_PER_SAMPLE
    observed = expected = variance = records = 0
    for segment in range(len(stream.bases)):
        inside = stream.segment == segment
        low, high = stream.segment_span(segment)
        for channel in range(gen.CHANNELS):
            mine = inside & counted & (stream.channel == channel)
            count = int(mine.sum())
            if not count:
                continue
            lanes = (np.int64(neighbors[channel]) >> stream.channel & 1).astype(bool)
            begins, ends = merged(np.sort(stream.offset[inside & source & lanes]), settings["XT_WINDOW"])
            begins, ends = np.clip(begins, low, high), np.clip(ends, low, high)
            holdoffs = np.sort(stream.offset[inside & (stream.channel == channel)]) + 1
            live = high - low - clipped_length(holdoffs, holdoffs + dead, low, high)
            covered = int(np.sum(ends - begins)) - overlap_length(begins, ends, holdoffs, holdoffs + dead)
            share = covered / live
            observed += int(marked[mine].sum())
            expected += count * share
            variance += count * share * (1.0 - share)
            records += count
    return Tally(observed, expected, variance, records)


def veto_bursts(stream, vetoed, settings):
    """Burst records whose muon opens the window, and those of them that were not vetoed."""
    opens = veto_sources(stream, settings)
    bursts = np.flatnonzero((stream.origin == gen.BURST) & judged(stream))
    reference = stream.reference[bursts]
    known = reference >= 0
    expected = bursts[known][opens[reference[known]]]
    faulted = bursts[known][~opens[reference[known]]]
    return expected, expected[~vetoed[expected]], faulted, int(np.sum(vetoed[faulted]))


def veto_accidental(stream, vetoed, settings):
    """Vetoed independent records against 1 - exp(-R W), with R the rate of the muons that open the
    window in each segment. Also returns the share that the windows really cover, as a cross-check."""
    opens = veto_sources(stream, settings)
    veto = on_veto_channel(stream, settings)
    counted = (stream.origin == gen.INDEPENDENT) & ~veto & judged(stream)
    observed = expected = variance = records = 0
    covered = 0.0
    for segment in range(len(stream.bases)):
        inside = stream.segment == segment
        low, high = stream.segment_span(segment)
        span = high - low
        muons = np.sort(stream.offset[inside & opens])
        share = 1.0 - math.exp(-len(muons) * settings["VETO_WINDOW"] / span)
        mine = inside & counted
        count = int(mine.sum())
        observed += int(vetoed[mine].sum())
        expected += count * share
        variance += count * share * (1.0 - share)
        covered += count * union_length(muons, settings["VETO_WINDOW"], low, high) / span
        records += count
    return Tally(observed, expected, variance, records), covered


def pair_records(beats):
    """Whole records (first beat clock, second beat clock, first, second) of transferred beats."""
    records = []
    pending = None
    for clock, last, data in beats:
        if pending is None and not last:
            pending = (clock, data)
        elif pending is not None and last:
            records.append((pending[0], clock, pending[1], data))
            pending = None
        else:
            raise ValueError(f"beat in clock {clock} breaks the two-beat framing")
    return records


FILTER_FLAGS = (spec.FLAG_CROSSTALK | spec.FLAG_VETOED) << spec.FLAGS_LSB


def follow(sent, received):
    """Match the records that left to those that arrived, in order, each at most once.

    Returns (position of each output record among the inputs, index of the first output record that
    matches no later input, or None). A record may leave with the filter's two flags added and nothing
    else changed, so a lost, repeated or reordered record shows as an output that matches nothing.
    """
    positions = []
    cursor = 0
    sent = [(first, second) for _first_clock, _second_clock, first, second in sent]
    for index, (_first_clock, _second_clock, first, second) in enumerate(received):
        while cursor < len(sent) and (sent[cursor][1] != second
                                      or sent[cursor][0] & ~FILTER_FLAGS != first & ~FILTER_FLAGS
                                      or sent[cursor][0] & ~first):
            cursor += 1
        if cursor == len(sent):
            return positions, index
        positions.append(cursor)
        cursor += 1
    return positions, None


def flags_by_record(sent, received):
    """Marks of every arrived record when every record leaves: (crosstalk, vetoed) arrays."""
    positions, broken = follow(sent, received)
    if broken is not None or len(positions) != len(sent):
        return None
    crosstalk = np.array([first >> spec.FLAGS_LSB & spec.FLAG_CROSSTALK != 0 for _, _, first, _ in received])
    vetoed = np.array([first >> spec.FLAGS_LSB & spec.FLAG_VETOED != 0 for _, _, first, _ in received])
    return crosstalk, vetoed


# Cases
def build_case(name, seed=1):
    """Commands, beats and origins of one measured run."""
    run = RUNS[name]
    config = gen.ArrayConfig(segment_ms=run["segments"], segment_start_samples=run["starts"],
                             veto_channel=VETO_CHANNEL)
    stream = gen.generate(config, seed)
    test = cases.Case(f"measure_{name}", seed)
    test.meta.update(kind="measure", run=name, spacing=run["spacing"], readies=list(run["readies"]),
                     actions=list(run["actions"]), records=len(stream))

    # Write the settings while disabled, then enable with both interrupts
    test.ready(100)
    xt_action, veto_action = run["actions"]
    cases.start(test, masks=IRQ_MASKS, neighbors=dict(enumerate(gen.NEIGHBORS)), xt_action=xt_action,
                veto_action=veto_action, **SETTINGS)

    # Send one record every spacing clocks
    first = max(test.clock + 8, FIRST_BEAT)
    for index in range(len(stream)):
        beat, second = stream.beats(index)
        clock = first + run["spacing"] * index
        test.beat(clock, 0, beat)
        test.beat(clock + 1, 1, second)
    last = first + run["spacing"] * len(stream)

    # Change the output ready, with reads and a refused write in between
    events = sorted((first + offset, percent) for offset, percent in run["readies"])
    reads = list(range(first + READ_EVERY // 2, last, READ_EVERY))
    plan = sorted([(clock, "ready", percent) for clock, percent in events]
                  + [(clock, "read", index) for index, clock in enumerate(reads)])
    for clock, kind, value in plan:
        test.at(clock)
        if kind == "ready":
            test.ready(value)
            continue
        name_of = spec.COUNTERS[value % len(spec.COUNTERS)]
        test.read(spec.COUNTER_OFFSET[name_of])
        test.read(spec.COUNTER_OFFSET[name_of] + 4)
        test.read(spec.crosstalk_address(value % spec.CHANNELS))
        test.read(spec.vetoed_address(value % spec.CHANNELS))
        test.read(spec.neighbors_address(value % spec.CHANNELS))
        test.read(spec.STATUS)
        test.write(spec.XT_WINDOW, SETTINGS["xt_window"], intent="refused")

    # Read the counters once a stalled output has let every record through
    stalled_until = max([first + offset for offset, _percent in run["readies"]] + [first])
    test.at(max(test.clock, stalled_until + run["spacing"] * len(stream) + 1000))
    test.finish()
    return test, stream


def write_case(name, folder, seed=1):
    test, stream = build_case(name, seed)
    status = test.save(folder)
    if status == 0:
        gen.write_origins(os.path.join(folder, ORIGINS), stream)
        for line in gen.summary(stream):
            log(line)
    return status


ORIGINS = "origins.txt"


# Runs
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
    """The logs of a run of one reset segment, its plan and its case."""

    def __init__(self, folder):
        self.folder = folder
        self.meta = files.read_case_json(folder)
        if not self.meta or self.meta.get("kind") not in ("measure", "system"):
            raise ValueError(f"{folder}: case.json does not describe a measured run")
        self.name = self.meta["run"]

        def one(path, reader):
            segments = reader(os.path.join(folder, path))
            if len(segments) != 1:
                raise ValueError(f"{path} has {len(segments)} reset segments, a measured run has one")
            return segments[0]

        self.planned = one("beats.txt", files.read_beats)
        self.in_beats = one(files.BEATS_LOG, files.read_beats)
        self.out_beats = one(files.OUT_LOG, files.read_beats)
        self.ready = one(files.READY_LOG, files.read_ready)
        self.accesses = one(files.APB_LOG, files.read_accesses)
        self.sent = pair_records(self.in_beats)
        self.received = pair_records(self.out_beats)

    def stream(self):
        return gen.read_origins(os.path.join(self.folder, ORIGINS))

    def last_reads(self):
        """The last value of each counter read after the stream went quiet."""
        quiet = max([beat[0] for beat in self.in_beats + self.out_beats] + [0]) + spec.L_COUNT + 1
        values = {}
        for access in self.accesses:
            if access.write or access.error or access.ready <= quiet:
                continue
            found = spec.counter_of(access.address)
            if found and not found[1]:
                values[found[0]] = [access, None]
            elif found and found[0] in values:
                values[found[0]][1] = access
        return {name: high.data << 32 | low.data for name, (low, high) in values.items() if high is not None}


def conservation(run, figures):
    read = run.last_reads()
    if any(name not in read for name in ("RECORDS_IN", "RECORDS_OUT", "DROPPED")):
        figures.missing("conservation", "RECORDS_IN, RECORDS_OUT and DROPPED were not all read after the stream")
        return
    records = len(run.sent)
    held = read["RECORDS_IN"] == read["RECORDS_OUT"] + read["DROPPED"] and read["RECORDS_IN"] == records \
        and read["RECORDS_OUT"] == len(run.received)
    figures.target("conservation", f"RECORDS_IN {read['RECORDS_IN']} = RECORDS_OUT {read['RECORDS_OUT']} + DROPPED "
                   f"{read['DROPPED']}, with {records} records sent and {len(run.received)} received",
                   "equal, and equal to the records sent and received", held)


def ready_levels(run, column):
    """Clock ranges (first, last) in which one ready column was low, from the ready log."""
    lows = []
    start = None
    for clock, *levels in run.ready:
        level = levels[column]
        if not level and start is None:
            start = clock
        elif level and start is not None:
            lows.append((start, clock - 1))
            start = None
    if start is not None:
        lows.append((start, run.ready[-1][0]))
    return lows


def rate_on_time(run, figures):
    """At line rate or the discriminator's pace with the output ready: no stall and a fixed latency."""
    spacing = run.meta["spacing"]
    arrivals = [second for _first_clock, second, _first, _data in run.sent]
    planned = [clock for clock, last, _data in run.planned if last]
    first_arrival = planned[0] if planned else 0
    lows = [span for span in ready_levels(run, 0) if span[1] >= first_arrival - 1 and span[0] <= arrivals[-1]]
    figures.target(f"s_axis_tready with one record every {spacing} clocks",
                   f"low in {sum(high - low + 1 for low, high in lows)} clocks over {len(arrivals)} records "
                   f"from clock {first_arrival - 1} to {arrivals[-1] if arrivals else 0}", "never low", not lows)
    late = sum(1 for seen, wanted in zip(arrivals, planned) if seen != wanted)
    figures.target("records arriving in their planned clock", f"{len(arrivals) - late} of {len(planned)}",
                   "all", late == 0 and len(arrivals) == len(planned))
    positions, broken = follow(run.sent, run.received)
    if broken is not None or len(positions) != len(run.sent):
        figures.missing(f"latency at one record every {spacing} clocks", "the output is not every record in order")
        return
    latency = np.array([run.received[index][0] - run.sent[position][1] for index, position in enumerate(positions)])
    figures.target(f"latency at one record every {spacing} clocks",
                   f"{latency.min()} to {latency.max()} clocks over {len(latency)} records",
                   f"exactly L_FILTER = {spec.L_FILTER}", bool(np.all(latency == spec.L_FILTER)))


def rate_in_order(run, figures):
    """Under back-pressure: every record that no rule drops leaves once, in order."""
    report = Report(limit=None)
    report, models = check_folder(run.folder, report)
    model = models[0] if models else None
    if model is None:
        figures.missing("records lost, duplicated or reordered", "the model could not follow the run")
        return
    kept = [index for index, record in enumerate(model.records) if not record.drop]
    positions, broken = follow(run.sent, run.received)
    lost = len(set(kept) - set(positions))
    wrong = (len(run.received) - len(positions)) if broken is not None else 0
    extra = len(set(positions) - set(kept))
    figures.target("records lost, duplicated or reordered",
                   f"{len(run.sent)} in, {len(run.received)} out, {len(run.sent) - len(kept)} removed by a rule, "
                   f"{lost} lost, {wrong} out of order or repeated, {extra} out that a rule removes",
                   "0 lost, 0 out of order, 0 repeated", lost == 0 and wrong == 0 and extra == 0)
    output_lows = ready_levels(run, 1)
    input_lows = ready_levels(run, 0)
    longest = max([high - low + 1 for low, high in output_lows] + [0])
    stalled = sum(high - low + 1 for low, high in input_lows if low > 1)
    log(f"m_axis_tready low in {sum(high - low + 1 for low, high in output_lows)} clocks, longest {longest}; "
        f"s_axis_tready low in {stalled} clocks")
    percents = [percent for _offset, percent in run.meta["readies"]]
    if 0 in percents:
        figures.target("longest output stall", f"{longest} clocks", f"at least {STALL_CLOCKS}", longest >= STALL_CLOCKS)


def measure_rate(run, figures):
    percents = [percent for _offset, percent in run.meta["readies"]]
    if percents:
        rate_in_order(run, figures)
    else:
        rate_on_time(run, figures)


def marks(run, figures, name):
    """Marks of every record, from the output of a run in which every record leaves."""
    found = flags_by_record(run.sent, run.received)
    if found is None:
        figures.missing(name, "some record did not leave, or left out of order")
        return None, None
    stream = run.stream()
    if len(stream) != len(run.sent):
        figures.missing(name, f"origins.txt has {len(stream)} records, the run sent {len(run.sent)}")
        return None, None
    for index in range(len(stream)):
        fields = spec.fields_of(run.sent[index][2])
        if (fields["key"], fields["channel"], fields["class"], fields["flags"]) != (
                stream.time(index), stream.channel[index], stream.kind[index], stream.flags[index]):
            figures.missing(name, f"record {index} sent is not record {index} of origins.txt")
            return None, None
    return stream, found


def run_settings(run):
    settings = spec.default_settings()
    settings.update({key.upper(): value for key, value in SETTINGS.items()})
    settings["XT_ACTION"], settings["VETO_ACTION"] = run.meta["actions"]
    return settings


def measure_crosstalk(run, figures):
    stream, found = marks(run, figures, "cross-talk")
    if stream is None:
        return
    marked = found[0]
    settings = run_settings(run)
    expected, missed, others, others_marked = crosstalk_injected(stream, marked, settings)
    figures.target("injected cross-talk with a qualifying source marked",
                   f"{len(expected) - len(missed)} of {len(expected)}", "all", len(missed) == 0 and len(expected) > 0)
    for index in missed[:5]:
        log(f"  unmarked: record {index} on channel {stream.channel[index]}, source record "
            f"{stream.reference[index]} on channel {stream.channel[stream.reference[index]]}")
    log(f"injected cross-talk whose source carries a reject flag, is not a neutron or made no record: "
        f"{len(others)}, of which {others_marked} marked by another source")
    tally = crosstalk_accidental(stream, marked, settings, gen.NEIGHBORS)
    figures.target("marked share of independent neutron records", tally.describe(),
                   f"within {SIGMA_LIMIT:g} sigma of the live time covered by neighbors' source windows",
                   tally.within())
    siblings = (stream.origin == gen.SIBLING)
    log(f"fission-chain records marked: {int(marked[siblings].sum())} of {int(siblings.sum())}, checked against "
        f"the model only")


def measure_veto(run, figures):
    stream, found = marks(run, figures, "veto")
    if stream is None:
        return
    vetoed = found[1]
    settings = run_settings(run)
    expected, missed, faulted, faulted_vetoed = veto_bursts(stream, vetoed, settings)
    muons = stream.origin == gen.MUON
    faulted_muons = muons & (stream.flags & spec.FLAG_CHANNEL_FAULT != 0)
    flagged = int(np.sum(muons & ~faulted_muons & (stream.flags != 0)))
    log(f"muons: {int(muons.sum())}, {flagged} of them clipped, saturated or piled up without channel fault, "
        f"{int(faulted_muons.sum())} with channel fault")
    figures.target("burst records vetoed where the muon has no channel fault",
                   f"{len(expected) - len(missed)} of {len(expected)}", "all", len(missed) == 0 and len(expected) > 0)
    for index in missed[:5]:
        log(f"  not vetoed: record {index} on channel {stream.channel[index]}, muon record {stream.reference[index]}")
    log(f"burst records of muons with channel fault: {len(faulted)}, of which {faulted_vetoed} vetoed by another muon")
    tally, covered = veto_accidental(stream, vetoed, settings)
    figures.target("vetoed share of independent records", tally.describe(),
                   f"within {SIGMA_LIMIT:g} sigma of 1 - exp(-R W)", tally.within())
    log(f"share that the windows cover in the stream: {covered:.1f} records expected")


def measure_host(run, figures):
    arrivals = [second for _first_clock, second, _first, _data in run.sent]
    if not arrivals:
        figures.missing("APB wait states under traffic", "no record was sent")
        return
    busy = [access for access in run.accesses if arrivals[0] <= access.setup and access.ready <= arrivals[-1]]
    if not busy:
        figures.missing("APB wait states under traffic", "no access during the stream")
        return
    waits = [access.ready - access.setup - 1 for access in busy]
    errors = sum(1 for access in busy if access.error)
    figures.target("APB wait states under full traffic",
                   f"{min(waits)} to {max(waits)} over {len(busy)} accesses ({errors} with pslverr)",
                   f"at most {spec.WAIT_STATES}", max(waits) <= spec.WAIT_STATES)


MEASURES = {"rate": measure_rate, "crosstalk": measure_crosstalk, "veto": measure_veto, "host": measure_host}


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write a measured run's case, or print a figure of a run.")
    parser.add_argument("figure", choices=["case"] + sorted(MEASURES))
    parser.add_argument("names", nargs="+", help="case: run name and folder; else the run folder")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)
    if args.figure == "case":
        if len(args.names) != 2 or args.names[0] not in RUNS:
            parser.error(f"case takes a run name out of {', '.join(sorted(RUNS))} and a folder")
        return write_case(args.names[0], args.names[1], args.seed)
    figures = Figures()
    for folder in args.names:
        try:
            run = Run(folder)
        except (OSError, ValueError, KeyError) as fault:
            log(f"ERROR {fault}")
            print(f"FAIL filter {args.figure}: the run could not be read", flush=True)
            return 1
        log(f"{args.figure} of run {run.name} in {folder}, {len(run.sent)} records")
        if args.figure not in RUNS[run.name]["figures"]:
            figures.missing(args.figure, f"run {run.name} does not measure it")
            continue
        conservation(run, figures)
        MEASURES[args.figure](run, figures)
    if figures.missed or not figures.passed:
        print(f"FAIL filter {args.figure}: {figures.missed} missed", flush=True)
        return 1
    print(f"PASS filter {args.figure}: {figures.passed} figures", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
