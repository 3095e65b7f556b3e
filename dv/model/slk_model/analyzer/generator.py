"""Record streams for the analyzer."""

import numpy as np

from .. import spec as record_spec
from . import spec

UNITS = spec.UNITS_PER_SAMPLE
NS_PER_SAMPLE = 2.0
CLOCK_HZ = 500e6
NEUTRON = record_spec.CLASS_NEUTRON
GAMMA = record_spec.CLASS_GAMMA

# Spontaneous-fission multiplicity of Cf-252, probabilities of 0 to 8 neutrons
CF252_MULTIPLICITY = (0.002, 0.026, 0.127, 0.273, 0.304, 0.185, 0.066, 0.015, 0.002)


class Event:
    """One record as the analyzer sees it, with the generator's own labels."""

    __slots__ = ("time", "channel", "kind", "flags", "chain")

    def __init__(self, time, channel=0, kind=NEUTRON, flags=0, chain=-1):
        self.time = int(time)
        self.channel = int(channel)
        self.kind = int(kind)
        self.flags = int(flags)
        self.chain = int(chain)


def pack(event, rng):
    """The two beats of a record, with random contents in the fields the analyzer ignores."""
    record = {
        "ts": event.time // UNITS, "frac": event.time % UNITS, "channel": event.channel,
        "ratio": int(rng.integers(0, 1 << 16)), "bin": int(rng.integers(0, 32)), "class": event.kind,
        "bank": int(rng.integers(0, 2)), "flags": event.flags,
        "short": int(rng.integers(-1 << 20, 1 << 20)), "tail": int(rng.integers(-1 << 20, 1 << 20)),
        "total": int(rng.integers(-1 << 20, 1 << 20)),
    }
    first, second = record_spec.pack_record(record)
    if event.time >> spec.TIME_BITS:
        raise ValueError("event time beyond 70 bits")
    return first, second | int(rng.integers(0, 1 << 32)) << 96


def beats_for(events, rng, first_clock, spacing=None, origin=None):
    """Beats of a list of events, each record's first beat at its arrival clock.

    A record arrives one clock per sample after the first event (the time stamps and
    the clock share 500 MHz), or every spacing clocks when spacing is given, and never
    sooner than two clocks after the one before.
    """
    beats = []
    clock = first_clock
    origin = events[0].time // UNITS if origin is None and events else origin
    for index, event in enumerate(events):
        if spacing is None:
            wanted = first_clock + event.time // UNITS - origin
        else:
            wanted = first_clock + index * spacing
        clock = max(clock, wanted)
        first, second = pack(event, rng)
        beats.append((clock, 0, first))
        beats.append((clock + 1, 1, second))
        clock += 2
    return beats


# Time sequences, in units of 1/64 sample
def poisson_times(rng, rate_hz, start, count=None, duration_units=None):
    """Sorted Poisson arrival times at a rate, by count or over a duration."""
    mean_gap = CLOCK_HZ / rate_hz * UNITS
    if count is None:
        count = int(duration_units / mean_gap * 1.2) + 16
    offsets = np.floor(np.cumsum(rng.exponential(mean_gap, count))).astype(np.int64)
    if duration_units is not None:
        offsets = offsets[offsets < duration_units]
    return [start + int(offset) for offset in offsets]


def background(rng, rate_hz, start, count=None, duration_units=None, channels=16):
    times = poisson_times(rng, rate_hz, start, count, duration_units)
    lanes = rng.integers(0, channels, len(times))
    return [Event(time, channel) for time, channel in zip(times, lanes)]


def fission_chains(rng, chain_rate_hz, start, duration_units, efficiency, die_away_ns,
                   multiplicity=CF252_MULTIPLICITY, first_chain=0):
    """Detected neutrons of fission chains: Poisson chain starts, a multiplicity drawn from
    the distribution, each neutron detected with the efficiency after an exponential delay,
    on a random one of the 16 channels."""
    starts = poisson_times(rng, chain_rate_hz, start, duration_units=duration_units)
    sizes = rng.choice(len(multiplicity), size=len(starts), p=np.array(multiplicity) / sum(multiplicity))
    detected = rng.binomial(sizes, efficiency)
    events = []
    scale = die_away_ns / NS_PER_SAMPLE * UNITS
    for index, (origin, count) in enumerate(zip(starts, detected)):
        delays = np.floor(rng.exponential(scale, count)).astype(np.int64)
        lanes = rng.integers(0, 16, count)
        for delay, lane in zip(delays, lanes):
            events.append(Event(origin + int(delay), lane, chain=first_chain + index))
    return events


def merge(*groups):
    """All events in time order, as the discriminator's merger sends them."""
    events = [event for group in groups for event in group]
    events.sort(key=lambda event: event.time)
    return events


def correlated_pairs(events, low, high):
    """The generator's own count of correlated pairs for each event as the later of the pair.

    A pair is two events of one chain with low <= Tj - Ti < high, which for the gate
    bounds 64 P and 64 (P + G) is the R+A gate of trigger j.
    """
    counts = np.zeros(len(events), dtype=np.int64)
    chains = {}
    for index, event in enumerate(events):
        if event.chain < 0:
            continue
        earlier = chains.setdefault(event.chain, [])
        counts[index] = sum(1 for other in earlier if low <= event.time - events[other].time < high)
        earlier.append(index)
    return counts


# Placed patterns
def equal_time_group(time, size, first_channel=0):
    return [Event(time, (first_channel + index) % 16) for index in range(size)]


def gate_edge_events(trigger, config):
    """Events exactly on and one unit beside every gate edge of a trigger, and the trigger."""
    predelay = UNITS * config["predelay"]
    gate = UNITS * config["gate"]
    delay = UNITS * config["long_delay"]
    offsets = []
    for edge in (predelay, predelay + gate, delay + predelay, delay + predelay + gate):
        offsets += [edge - 1, edge, edge + 1]
    times = sorted({trigger - offset for offset in offsets if offset > 0})
    return [Event(time, index % 16) for index, time in enumerate(times)] + [Event(trigger, 5)]


def rossi_edge_events(trigger, shift):
    """Differences on and one unit below bin edges across the Rossi window, then the trigger."""
    width = 1 << shift
    span = spec.ROSSI_BINS * width
    offsets = {span, span - 1, width, width - 1 if width > 1 else 0, 2 * width, 255 * width,
               256 * width, 256 * width - 1, span - width}
    times = sorted({trigger - offset for offset in offsets})
    return [Event(time, index % 16) for index, time in enumerate(times)] + [Event(trigger, 9)]
