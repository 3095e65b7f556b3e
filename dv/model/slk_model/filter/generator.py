"""Detector-array record streams for the filter."""

import argparse
import dataclasses
import math
import os
import sys

import numpy as np

from .. import spec as record_spec
from ..analyzer.generator import CF252_MULTIPLICITY

UNITS_PER_SAMPLE = 64
UNITS_PER_NS = 32
UNITS_PER_SECOND = 32e9

CHANNELS = 16
ROWS = 4
COLUMNS = 4

NEUTRON = record_spec.CLASS_NEUTRON
GAMMA = record_spec.CLASS_GAMMA
AMBIGUOUS = record_spec.CLASS_AMBIGUOUS
INVALID = record_spec.CLASS_INVALID

# Origins of a record in the side file
INDEPENDENT = 0
SIBLING = 1
CROSSTALK = 2
MUON = 3
BURST = 4
ORIGIN_NAMES = ("independent", "sibling", "crosstalk", "muon", "burst")

# Discriminator settings behind the pile-up flags, in samples (its measurement configuration)
PRE = 8
LONG = 200
HOLDOFF = 16
TAIL_WINDOW = 200

# The pile-up detector spends about 20 samples in TAIL and needs 16 quiet ones to return to
# IDLE, so only a pulse that rises within 36 samples of the one before makes a mark
MARK_REACH = 36

# Amplitudes in LSB above a baseline of 800, so a pulse clips above 15,500
FULL_SCALE = record_spec.SAMPLE_MAX - 800
NEUTRON_MEAN_LSB = 1500.0
GAMMA_MEAN_LSB = 900.0
HIGH_TAIL_SHARE = 0.01
HIGH_TAIL_LSB = (2000.0, 1e6)

# One detector pulse can't saturate an integral of the measurement configuration, so large
# deposits far above full scale stand in at a chosen rate to reach the saturation flags
SATURATED_SHARE = 0.0005
UNSETTLED_SHARE = 0.001

# Share of each kind of pulse that the discriminator calls ambiguous
NEUTRON_AMBIGUOUS_SHARE = 0.03
GAMMA_AMBIGUOUS_SHARE = 0.01

# Muon records in the paddle, a repeating cycle of flag sets so every kind appears in a short run
F = record_spec
MUON_FLAG_CYCLE = (
    0, 0, 0, 0, 0, 0,
    F.FLAG_BAD_SAMPLE, F.FLAG_BAD_SAMPLE, F.FLAG_BAD_SAMPLE, F.FLAG_BAD_SAMPLE,
    F.FLAG_BAD_SAMPLE | F.FLAG_SAT_SHORT | F.FLAG_SAT_TAIL | F.FLAG_SAT_TOTAL,
    F.FLAG_BAD_SAMPLE | F.FLAG_SAT_TAIL | F.FLAG_SAT_TOTAL,
    F.FLAG_SAT_TOTAL | F.FLAG_RATIO_INVALID,
    F.FLAG_PILEUP | F.FLAG_SECOND_TRIGGER,
    F.FLAG_PILEUP | F.FLAG_BAD_SAMPLE,
    F.FLAG_RIDING,
    F.FLAG_BASELINE_UNSETTLED | F.FLAG_BAD_SAMPLE,
    F.FLAG_CHANNEL_FAULT,
    F.FLAG_CHANNEL_FAULT | F.FLAG_BAD_SAMPLE | F.FLAG_SAT_TOTAL,
    F.FLAG_CHANNEL_FAULT | F.FLAG_PILEUP,
)
SATURATED_FLAGS = F.FLAG_SAT_SHORT | F.FLAG_SAT_TAIL | F.FLAG_SAT_TOTAL
SUM_MAX = record_spec.SUM_MAX


def log(text):
    print(f"generator: {text}", flush=True)


def grid_neighbors():
    """NEIGHBORS masks of a 4 x 4 array, each detector listing the ones that share an edge."""
    masks = [0] * CHANNELS
    for channel in range(CHANNELS):
        row, column = divmod(channel, COLUMNS)
        for step_row, step_column in ((-1, 0), (1, 0), (0, -1), (0, 1)):
            other_row, other_column = row + step_row, column + step_column
            if 0 <= other_row < ROWS and 0 <= other_column < COLUMNS:
                masks[channel] |= 1 << (other_row * COLUMNS + other_column)
    return masks


NEIGHBORS = grid_neighbors()


def bits(mask):
    return [index for index in range(CHANNELS) if mask >> index & 1]


@dataclasses.dataclass
class ArrayConfig:
    """Rates and shape of one stream. Segments after the first start lower, as after a sync load."""

    segment_ms: tuple = (1.0,)
    segment_start_samples: tuple = ((1 << 48) - 250_000,)
    neutron_hz: float = 100e3
    gamma_hz: float = 300e3
    fission_hz: float = 40e3
    efficiency: float = 0.3
    die_away_ns: float = 20.0
    crosstalk: bool = True
    crosstalk_probability: float = 0.1
    crosstalk_delay_ns: tuple = (3.0, 20.0)
    veto_channel: int = None
    muon_hz: float = 2e3
    burst_mean: float = 3.0
    burst_span_ns: float = 1000.0

    def detectors(self):
        return [channel for channel in range(CHANNELS) if channel != self.veto_channel]


class Pulses:
    """Columns of the pulses of one segment, grown part by part."""

    COLUMNS = ("offset", "channel", "origin", "reference", "neutron", "amplitude", "extra")

    def __init__(self):
        self.parts = {name: [] for name in self.COLUMNS}
        self.count = 0

    def add(self, offset, channel, origin, reference, neutron, amplitude, extra):
        size = len(offset)
        for name, values in zip(self.COLUMNS, (offset, channel, origin, reference, neutron, amplitude, extra)):
            self.parts[name].append(np.broadcast_to(np.asarray(values), (size,)).copy())
        first = self.count
        self.count += size
        return np.arange(first, self.count)

    def column(self, name):
        return np.concatenate(self.parts[name]) if self.parts[name] else np.zeros(0)


class Stream:
    """Records in arrival order with the origin of each."""

    FIELDS = ("segment", "offset", "channel", "kind", "flags", "origin", "reference",
              "ratio", "bin", "short", "tail", "total")

    def __init__(self, bases, columns):
        self.bases = list(bases)
        for name in self.FIELDS:
            setattr(self, name, np.asarray(columns[name], dtype=np.int64))

    def __len__(self):
        return len(self.offset)

    def time(self, index):
        return self.bases[self.segment[index]] + int(self.offset[index])

    def beats(self, index):
        time = self.time(index)
        record = {
            "ts": time // UNITS_PER_SAMPLE, "frac": time % UNITS_PER_SAMPLE, "channel": int(self.channel[index]),
            "ratio": int(self.ratio[index]), "bin": int(self.bin[index]), "class": int(self.kind[index]),
            "bank": 0, "flags": int(self.flags[index]), "short": int(self.short[index]),
            "tail": int(self.tail[index]), "total": int(self.total[index]),
        }
        return record_spec.pack_record(record)

    def segment_span(self, segment):
        """First and last offset of the records of one segment."""
        offsets = self.offset[self.segment == segment]
        return int(offsets.min()), int(offsets.max())


# Pulse times
def poisson_offsets(rng, rate_hz, span_units):
    mean_gap = UNITS_PER_SECOND / rate_hz
    count = int(span_units / mean_gap * 1.1 + 6 * math.sqrt(span_units / mean_gap) + 16)
    offsets = np.cumsum(rng.exponential(mean_gap, count))
    while offsets[-1] < span_units:
        offsets = np.concatenate((offsets, offsets[-1] + np.cumsum(rng.exponential(mean_gap, count))))
    return np.floor(offsets[offsets < span_units]).astype(np.int64)


def amplitudes(rng, count, mean):
    body = rng.exponential(mean, count) + 30.0
    low, high = HIGH_TAIL_LSB
    tail = np.exp(rng.uniform(math.log(low), math.log(high), count))
    return np.where(rng.random(count) < HIGH_TAIL_SHARE, tail, body)


def extra_flags(rng, count):
    """Flags that come with a pulse itself rather than with its neighbors in time."""
    flags = np.zeros(count, dtype=np.int64)
    flags[rng.random(count) < SATURATED_SHARE] |= F.FLAG_SAT_TAIL | F.FLAG_SAT_TOTAL
    flags[rng.random(count) < UNSETTLED_SHARE] |= F.FLAG_BASELINE_UNSETTLED
    return flags


def segment_pulses(config, span, seed, segment):
    """Every pulse of one segment: independent neutrons and gammas, chains, muons with their
    bursts and the cross-talk of every neutron. Each part draws from its own generator, so a
    stream without cross-talk keeps every other pulse of the stream with it."""
    def generator(part):
        return np.random.default_rng([seed, segment, part])

    pulses = Pulses()
    detectors = config.detectors()

    # Draw independent neutrons and gammas
    for part, (rate, neutron, mean) in enumerate(((config.neutron_hz, True, NEUTRON_MEAN_LSB),
                                                  (config.gamma_hz, False, GAMMA_MEAN_LSB))):
        rng = generator(part)
        for channel in detectors:
            offsets = poisson_offsets(rng, rate, span)
            pulses.add(offsets, channel, INDEPENDENT, -1, neutron, amplitudes(rng, len(offsets), mean),
                       extra_flags(rng, len(offsets)))

    # Draw fission chains, each detected neutron in a random detector after an exponential delay
    rng = generator(2)
    starts = poisson_offsets(rng, config.fission_hz, span)
    sizes = rng.choice(len(CF252_MULTIPLICITY), size=len(starts), p=np.array(CF252_MULTIPLICITY) / sum(CF252_MULTIPLICITY))
    detected = rng.binomial(sizes, config.efficiency)
    chain = np.repeat(np.arange(len(starts)), detected)
    count = len(chain)
    delays = np.floor(rng.exponential(config.die_away_ns * UNITS_PER_NS, count)).astype(np.int64)
    pulses.add(starts[chain] + delays, np.array(detectors)[rng.integers(0, len(detectors), count)], SIBLING, chain,
               True, amplitudes(rng, count, NEUTRON_MEAN_LSB), extra_flags(rng, count))

    # Add muons in the paddle and their bursts of neutrons in the detectors
    if config.veto_channel is not None:
        rng = generator(3)
        times = poisson_offsets(rng, config.muon_hz, span)
        cycle = np.array(MUON_FLAG_CYCLE)
        flags = np.concatenate([rng.permutation(cycle) for _ in range(len(times) // len(cycle) + 1)])[:len(times)]
        muons = pulses.add(times, config.veto_channel, MUON, -1, False, 1e6, flags)
        sizes = rng.poisson(config.burst_mean, len(times))
        owner = np.repeat(np.arange(len(times)), sizes)
        count = len(owner)
        delays = rng.integers(UNITS_PER_SAMPLE, int(config.burst_span_ns * UNITS_PER_NS) + 1, count)
        pulses.add(times[owner] + delays, np.array(detectors)[rng.integers(0, len(detectors), count)], BURST,
                   muons[owner], True, amplitudes(rng, count, NEUTRON_MEAN_LSB), extra_flags(rng, count))

    # Add the cross-talk of every neutron, its own cross-talk included
    if config.crosstalk:
        rng = generator(4)
        low, high = (int(round(ns * UNITS_PER_NS)) for ns in config.crosstalk_delay_ns)
        choices = [[other for other in bits(NEIGHBORS[channel]) if other in detectors] for channel in range(CHANNELS)]
        neutron = pulses.column("neutron").astype(bool)
        sources = np.flatnonzero(neutron)
        offset, channel = pulses.column("offset"), pulses.column("channel")
        while len(sources):
            sources = sources[rng.random(len(sources)) < config.crosstalk_probability]
            if not len(sources):
                break
            targets = np.array([choices[lane][rng.integers(0, len(choices[lane]))] for lane in channel[sources]])
            times = offset[sources] + rng.integers(low, high + 1, len(sources))
            sources = pulses.add(times, targets, CROSSTALK, sources, True,
                                 amplitudes(rng, len(sources), NEUTRON_MEAN_LSB), extra_flags(rng, len(sources)))
            offset, channel = pulses.column("offset"), pulses.column("channel")
    return pulses


# Discriminator behaviour per channel
def channel_flags(offsets, amplitude):
    """Which pulses of one channel, in time order, trigger, and the pile-up and clipping flags of
    each trigger under the measurement configuration."""
    count = len(offsets)
    trigger = np.zeros(count, dtype=bool)
    last = None
    for index, offset in enumerate(offsets.tolist()):
        if last is None or offset - last > HOLDOFF * UNITS_PER_SAMPLE:
            trigger[index] = True
            last = offset
    marked = np.zeros(count, dtype=bool)
    marked[1:] = np.diff(offsets) < MARK_REACH * UNITS_PER_SAMPLE
    clipped = amplitude > FULL_SCALE

    # Count marks, other triggers and clipped pulses inside each gate
    starts = offsets - PRE * UNITS_PER_SAMPLE
    ends = offsets + (LONG - PRE) * UNITS_PER_SAMPLE
    first, last_index = np.searchsorted(offsets, starts, "left"), np.searchsorted(offsets, ends, "left")

    def inside(mask):
        totals = np.concatenate(([0], np.cumsum(mask)))
        return totals[last_index] - totals[first]

    flags = np.zeros(count, dtype=np.int64)
    flags[inside(marked) > 0] |= F.FLAG_PILEUP
    flags[inside(trigger) - trigger > 0] |= F.FLAG_SECOND_TRIGGER
    flags[inside(clipped) > 0] |= F.FLAG_BAD_SAMPLE
    trigger_offsets = offsets[trigger]
    previous = np.full(count, np.iinfo(np.int64).min // 2, dtype=np.int64)
    position = np.searchsorted(trigger_offsets, offsets, "left")
    has_previous = position > 0
    previous[has_previous] = trigger_offsets[position[has_previous] - 1]
    flags[offsets - previous <= TAIL_WINDOW * UNITS_PER_SAMPLE] |= F.FLAG_RIDING
    return trigger, flags


def integrals(rng, amplitude, neutron, flags):
    """SHORT, TAIL and TOTAL in Q2, RATIO and BIN, from the amplitude with the ADC clipped."""
    slow = np.where(neutron, 0.2, 0.05)
    height = np.minimum(amplitude, FULL_SCALE)
    total = height * (1.75 * (1.0 - slow) + 30.0 * slow) * 4.0
    tail = height * 30.0 * slow * math.exp(-12.0 / 30.0) * 4.0
    total = total * rng.normal(1.0, 0.02, len(total))
    short = total - tail
    total = np.minimum(total, SUM_MAX).astype(np.int64)
    tail = np.minimum(tail, SUM_MAX).astype(np.int64)
    short = np.minimum(short, SUM_MAX).astype(np.int64)
    saturated = flags & SATURATED_FLAGS != 0
    total[flags & F.FLAG_SAT_TOTAL != 0] = SUM_MAX
    tail[flags & F.FLAG_SAT_TAIL != 0] = SUM_MAX
    short[flags & F.FLAG_SAT_SHORT != 0] = SUM_MAX
    ratio = np.where(total > 0, np.minimum(tail * 65536 // np.maximum(total, 1), 65535), 0)
    ratio[saturated] = 0
    energy = np.clip(np.log2(np.maximum(total, 1) / 256.0) * 3.0, 0, 31).astype(np.int64)
    return ratio, energy, short, tail, total


def classify(rng, neutron, origin, muon_flags):
    kind = np.where(neutron, NEUTRON, GAMMA)
    share = np.where(neutron, NEUTRON_AMBIGUOUS_SHARE, GAMMA_AMBIGUOUS_SHARE)
    kind[rng.random(len(kind)) < share] = AMBIGUOUS

    # Paddle records are called gamma, neutron or invalid, so a neutron class on the veto
    # channel shows that the filter never takes the paddle as a source
    muon = origin == MUON
    kind[muon] = np.where(muon_flags[muon] & F.FLAG_RATIO_INVALID != 0, INVALID,
                          np.where(rng.random(int(muon.sum())) < 0.3, NEUTRON, GAMMA))
    return kind


def build_segment(config, span, seed, segment):
    pulses = segment_pulses(config, span, seed, segment)
    offset, channel = pulses.column("offset").astype(np.int64), pulses.column("channel").astype(np.int64)
    origin, reference = pulses.column("origin").astype(np.int64), pulses.column("reference").astype(np.int64)
    neutron, amplitude = pulses.column("neutron").astype(bool), pulses.column("amplitude")
    extra = pulses.column("extra").astype(np.int64)

    # Find triggers and flags channel by channel, keeping the paddle's drawn flags
    record = np.zeros(len(offset), dtype=bool)
    flags = np.zeros(len(offset), dtype=np.int64)
    for lane in range(CHANNELS):
        members = np.flatnonzero(channel == lane)
        if not len(members):
            continue
        members = members[np.argsort(offset[members], kind="stable")]
        if lane == config.veto_channel:
            record[members] = True
            flags[members] = extra[members]
            continue
        trigger, lane_flags = channel_flags(offset[members], amplitude[members])
        record[members] = trigger
        flags[members] = lane_flags | extra[members]
    flags[(extra & SATURATED_FLAGS != 0) & (origin != MUON)] |= F.FLAG_BAD_SAMPLE

    # Fill the fields, then put the records in time order with equal keys lower channel first
    rng = np.random.default_rng([seed, segment, 5])
    kind = classify(rng, neutron, origin, flags)
    ratio, energy, short, tail, total = integrals(rng, amplitude, neutron, flags)
    order = np.lexsort((channel, offset))
    order = order[record[order]]
    position = np.full(len(offset) + 1, -1, dtype=np.int64)
    position[order] = np.arange(len(order))
    linked = np.isin(origin, (CROSSTALK, BURST))
    reference = np.where(linked, position[reference], reference)
    columns = {"segment": np.full(len(order), segment), "offset": offset[order], "channel": channel[order],
               "kind": kind[order], "flags": flags[order], "origin": origin[order], "reference": reference[order],
               "ratio": ratio[order], "bin": energy[order], "short": short[order], "tail": tail[order],
               "total": total[order]}
    return columns


def generate(config, seed):
    """A stream of one or more segments, each later one starting at a lower time."""
    bases = []
    parts = []
    for segment, (length_ms, start) in enumerate(zip(config.segment_ms, config.segment_start_samples)):
        span = int(length_ms * 1e-3 * UNITS_PER_SECOND)
        columns = build_segment(config, span, seed, segment)
        if parts:
            columns["reference"] = np.where(np.isin(columns["origin"], (CROSSTALK, BURST)) & (columns["reference"] >= 0),
                                            columns["reference"] + sum(len(part["offset"]) for part in parts),
                                            columns["reference"])
        parts.append(columns)
        bases.append(int(start) * UNITS_PER_SAMPLE)
    for later, earlier in zip(bases[1:], bases[:-1]):
        if later >= earlier:
            raise ValueError("every segment after the first must start lower, as after a sync load")
    merged = {name: np.concatenate([part[name] for part in parts]) for name in Stream.FIELDS}
    return Stream(bases, merged)


# Side file of origins
ORIGIN_HEADER = "# index segment time channel class flags origin reference"


def write_origins(path, stream):
    with open(path, "w") as handle:
        handle.write(ORIGIN_HEADER + "\n")
        for base_index, base in enumerate(stream.bases):
            handle.write(f"# segment {base_index} base {base}\n")
        for index in range(len(stream)):
            handle.write(f"{index} {stream.segment[index]} {stream.time(index)} {stream.channel[index]} "
                         f"{stream.kind[index]} 0x{stream.flags[index]:04x} {ORIGIN_NAMES[stream.origin[index]]} "
                         f"{stream.reference[index]}\n")


def read_origins(path):
    """The stream of a side file, without the integrals, which the file does not keep."""
    bases = []
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "#":
                if len(fields) == 5 and fields[1] == "segment" and fields[3] == "base":
                    bases.append(int(fields[4]))
                continue
            if len(fields) != 8 or fields[6] not in ORIGIN_NAMES:
                raise ValueError(f"{path}:{number}: unparsed origin line")
            rows.append(fields)
    if not bases:
        raise ValueError(f"{path}: no segment base line")
    columns = {name: np.zeros(len(rows), dtype=np.int64) for name in Stream.FIELDS}
    for row_index, fields in enumerate(rows):
        if int(fields[0]) != row_index:
            raise ValueError(f"{path}: record {fields[0]} out of order")
        segment = int(fields[1])
        columns["segment"][row_index] = segment
        columns["offset"][row_index] = int(fields[2]) - bases[segment]
        columns["channel"][row_index] = int(fields[3])
        columns["kind"][row_index] = int(fields[4])
        columns["flags"][row_index] = int(fields[5], 16)
        columns["origin"][row_index] = ORIGIN_NAMES.index(fields[6])
        columns["reference"][row_index] = int(fields[7])
    return Stream(bases, columns)


def summary(stream):
    """Counts of what was injected, one line each."""
    lines = [f"{len(stream)} records in {len(stream.bases)} segment(s)"]
    for code, name in enumerate(ORIGIN_NAMES):
        lines.append(f"{name}: {int(np.sum(stream.origin == code))}")
    detector = stream.origin != MUON
    for bit, name in enumerate(record_spec.FLAG_NAMES):
        share = float(np.mean(stream.flags[detector] >> bit & 1)) if detector.any() else 0.0
        if share:
            lines.append(f"detector records with {name}: {100 * share:.2f} %")
    return lines


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write a detector-array stream and its origins.")
    parser.add_argument("folder")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--ms", type=float, nargs="+", default=[1.0])
    parser.add_argument("--veto-channel", type=int)
    parser.add_argument("--no-crosstalk", action="store_true")
    args = parser.parse_args(argv)
    starts = [(1 << 48) - 250_000] + [(1 << 40) >> index for index in range(1, len(args.ms))]
    config = ArrayConfig(segment_ms=tuple(args.ms), segment_start_samples=tuple(starts),
                         veto_channel=args.veto_channel, crosstalk=not args.no_crosstalk)
    stream = generate(config, args.seed)
    os.makedirs(args.folder, exist_ok=True)
    write_origins(os.path.join(args.folder, "origins.txt"), stream)
    with open(os.path.join(args.folder, "records.hex"), "w") as handle:
        for index in range(len(stream)):
            first, second = stream.beats(index)
            handle.write(f"{first:032x} {second:032x}\n")
    for line in summary(stream):
        log(line)
    return 0


if __name__ == "__main__":
    sys.exit(main())
