"""Transaction-level model of the multiplicity analyzer."""

import numpy as np

from . import spec

# Clocks within which RUN_CLOCKS may follow its clocks, and LOST a record that sets it
COUNTER_LAG_MAX = 24
MASK32 = 0xFFFFFFFF


class Ambiguous(Exception):
    """A planned access falls where the specification leaves the outcome open."""


class Expect:
    """Expected read data: exact, a range, one value per latency of a named unknown, or anything."""

    def __init__(self, kind, value=0, high=0, mask=MASK32, key=None, choices=None, note=""):
        self.kind = kind
        self.value = value
        self.high = high
        self.mask = mask
        self.key = key
        self.choices = choices
        self.note = note

    @classmethod
    def exact(cls, value, mask=MASK32):
        return cls("exact", value & MASK32, mask=mask)

    @classmethod
    def range(cls, low, high, note=""):
        return cls("range", low, high, note=note)

    @classmethod
    def choice(cls, key, choices, mask=MASK32):
        return cls("choice", key=key, choices={d: v & MASK32 for d, v in choices.items()}, mask=mask)

    @classmethod
    def any(cls, note):
        return cls("any", note=note)

    def describe(self):
        if self.kind == "exact":
            text = f"0x{self.value:08x}"
            return text if self.mask == MASK32 else f"{text} under mask 0x{self.mask:08x}"
        if self.kind == "range":
            return f"{self.value} to {self.high}" + (f" ({self.note})" if self.note else "")
        if self.kind == "choice":
            values = sorted(set(self.choices.values()))
            shown = ", ".join(f"0x{value:08x}" for value in values[:4])
            return f"one of {shown} by {self.key} latency"
        return f"any ({self.note})"

    def matches(self, data, latency=None):
        if self.kind == "exact":
            return (data ^ self.value) & self.mask == 0
        if self.kind == "range":
            return self.value <= data <= self.high
        if self.kind == "choice":
            values = self.choices.values() if latency is None else [self.choices[latency]]
            return any((data ^ value) & self.mask == 0 for value in values)
        return True


class Access:
    def __init__(self, setup, ready, write, address, data, strobe, error=None, line=0):
        self.setup = setup
        self.ready = ready
        self.write = write
        self.address = address
        self.data = data
        self.strobe = strobe
        self.error = error
        self.line = line
        self.expect_error = None
        self.expect = None

    def describe(self):
        kind = "W" if self.write else "R"
        return f"{kind} 0x{self.address:04x} at clock {self.ready}"


class Cycle:
    def __init__(self, start, length):
        self.start = start
        self.end = start + length if length else None
        self.done_low = None
        self.done_high = None
        self.triggers = []

    def running(self, clock):
        return self.start < clock and (self.end is None or clock <= self.end)


def frame(beats):
    """Records (clock, first beat) and framing errors (clock) from the transferred beats."""
    records = []
    errors = []
    state = "first"
    held = 0
    for clock, last, data in beats:
        if state == "first":
            if last:
                errors.append(clock)
            else:
                held = data
                state = "second"
        elif state == "second":
            if last:
                records.append((clock, held))
                state = "first"
            else:
                errors.append(clock)
                state = "resync"
        elif last:
            state = "first"
    return records, errors


# Direct counts over stored events
def engine_results(times, breaks, config):
    """R+A and A multiplicities, Rossi hits and truncation of every stored event as a trigger.

    Counts run over the earlier events of the same break segment by the gate and window
    definitions; only the bound on how far back to look uses the time order.
    """
    count = len(times)
    predelay = spec.UNITS_PER_SAMPLE * config["predelay"]
    gate = spec.UNITS_PER_SAMPLE * config["gate"]
    delay = spec.UNITS_PER_SAMPLE * config["long_delay"]
    shift = config["rossi_shift"]
    rossi_span = spec.ROSSI_BINS << shift
    ra = np.zeros(count, dtype=np.int64)
    a = np.zeros(count, dtype=np.int64)
    hits = np.zeros(count, dtype=np.int64)
    truncated = np.zeros(count, dtype=bool)
    rossi_bins = [None] * count
    if count == 0:
        return ra, a, hits, truncated, rossi_bins

    # Segment starts and times relative to them, which fit in 64 bits
    segment_start = np.zeros(count, dtype=np.int64)
    relative = np.zeros(count, dtype=np.int64)
    start = 0
    for index in range(count):
        if breaks[index]:
            start = index
        segment_start[index] = start
        relative[index] = times[index] - times[start]
    positions = np.arange(count, dtype=np.int64)
    same = segment_start[1:] == segment_start[:-1]
    if np.any(relative[1:][same] < relative[:-1][same]):
        raise ValueError("stored times are not in order within a break segment")

    # Deepest look-back over all triggers, to size the direct count
    oldest_gate = relative - (delay + predelay + gate)
    first_needed = np.searchsorted(relative, oldest_gate, side="right")
    first_needed = np.maximum(first_needed, segment_start)
    depth = int(np.max(positions - first_needed)) if count else 0
    depth = max(depth, spec.ROSSI_WINDOW)

    ra_low, ra_high = predelay + gate, predelay
    a_low, a_high = delay + predelay + gate, delay + predelay
    window_size = np.zeros(count, dtype=np.int64)
    oldest_hit = np.zeros(count, dtype=bool)
    bin_rows = []
    for lag in range(1, depth + 1):
        earlier = positions - lag
        valid = earlier >= segment_start
        if not np.any(valid):
            break
        difference = relative - relative[np.maximum(earlier, 0)]
        ra += valid & (difference < ra_low) & (difference >= ra_high)
        a += valid & (difference < a_low) & (difference >= a_high)
        if lag <= spec.ROSSI_WINDOW:
            hit = valid & (difference < rossi_span)
            hits += hit
            window_size += valid
            if lag == spec.ROSSI_WINDOW:
                oldest_hit = hit
            bin_rows.append(np.where(hit, difference >> shift, -1))
    truncated = (window_size == spec.ROSSI_WINDOW) & oldest_hit
    if bin_rows:
        matrix = np.stack(bin_rows, axis=1)
        for index in range(count):
            row = matrix[index]
            rossi_bins[index] = row[row >= 0]
    else:
        rossi_bins = [np.zeros(0, dtype=np.int64)] * count
    return ra, a, hits, truncated, rossi_bins


class Tally:
    """Contributions of one cycle's counted triggers, in store order."""

    def __init__(self, model, cycle):
        indices = np.array(cycle.triggers, dtype=np.int64)
        self.clocks = np.array([model.stored_clock[index] for index in cycle.triggers], dtype=np.int64)
        ra, a, hits, truncated, rossi_bins = (model.ra, model.a, model.hits, model.truncated, model.rossi_bins)
        self.cumulative = {}
        for name, values in (("SUM_RA", ra), ("SUM_A", a), ("ROSSI_PAIRS", hits),
                             ("ROSSI_TRUNCATED", truncated.astype(np.int64))):
            picked = values[indices] if len(indices) else np.zeros(0, dtype=np.int64)
            self.cumulative[name] = np.concatenate(([0], np.cumsum(picked)))
        self.ordinals = {}
        ordinal = np.arange(len(indices), dtype=np.int64)
        if len(indices):
            self.ordinals["RA"] = self.split(np.minimum(ra[indices], spec.MULT_BINS - 1), ordinal)
            self.ordinals["A"] = self.split(np.minimum(a[indices], spec.MULT_BINS - 1), ordinal)
            lengths = np.array([len(rossi_bins[index]) for index in indices], dtype=np.int64)
            flat = np.concatenate([rossi_bins[index] for index in indices]).astype(np.int64)
            self.ordinals["ROSSI"] = self.split(flat, np.repeat(ordinal, lengths))
        else:
            for name in ("RA", "A", "ROSSI"):
                self.ordinals[name] = {}

    @staticmethod
    def split(bins, ordinals):
        order = np.argsort(bins, kind="stable")
        bins = bins[order]
        ordinals = ordinals[order]
        table = {}
        edges = np.flatnonzero(np.diff(bins)) + 1
        for chunk_bins, chunk in zip(np.split(bins, edges), np.split(ordinals, edges)):
            if len(chunk_bins):
                table[int(chunk_bins[0])] = chunk
        return table

    def included(self, clock):
        """Triggers whose record clock is at or before a clock."""
        return int(np.searchsorted(self.clocks, clock, side="right"))

    def counter(self, name, count):
        return int(self.cumulative[name][count])

    def bin(self, name, index, count):
        ordinals = self.ordinals[name].get(index)
        if ordinals is None:
            return 0
        return int(np.searchsorted(ordinals, count, side="left"))

    def total(self, name, index):
        ordinals = self.ordinals[name].get(index)
        return 0 if ordinals is None else len(ordinals)


class SegmentModel:
    """One reset segment: framed records, APB accesses and the state they leave.

    With observed accesses (error and data filled in) the model narrows what the
    specification leaves open, the clock at which draining ends, from what was
    seen. Without them an access whose outcome is open raises Ambiguous.
    """

    def __init__(self, beats, accesses, observed, histograms_known=False, exact=True, bin_width=spec.BIN_WIDTH):
        self.beats = beats
        self.accesses = accesses
        self.observed = observed
        self.exact = exact
        self.bin_max = (1 << bin_width) - 1
        self.mismatches = []
        self.saturations = None

        # Registers
        self.ctrl = 0
        self.config = spec.default_config()
        self.enable_timeline = [(0, False)]
        self.mask_timeline = [(0, 0)]
        self.sessions = []

        # Input state
        self.last_stored = None
        self.anchor_pending = True
        self.anchor = None
        self.warm = False
        self.warm_timeline = [(0, False)]

        # Stored events
        self.stored_times = []
        self.stored_breaks = []
        self.stored_clock = []
        self.stored_counted = []
        self.stored_session = []
        self.stored_record = []
        self.results_done = 0
        self.ra = self.a = self.hits = self.truncated = None
        self.rossi_bins = []

        # Cycles, clears, sticky events, counter increments
        self.cycles = []
        self.clears = []
        self.w1c = []
        self.losses = []
        self.histograms_known = histograms_known
        self.counter_events = {name: [] for name in spec.INPUT_COUNTERS}
        self.records = []
        self.frame_errors = []
        self.tallies = {}

    # Control state
    def enabled(self, clock):
        value = False
        for start, state in self.enable_timeline:
            if start <= clock:
                value = state
        return value

    def latest_cycle(self, clock):
        for cycle in reversed(self.cycles):
            if cycle.start < clock:
                return cycle
        return None

    def running(self, clock):
        cycle = self.latest_cycle(clock)
        return cycle is not None and cycle.running(clock)

    def clearing(self, clock):
        return any(start < clock <= start + spec.CLEAR_CLOCKS for start in self.clears)

    def done_bounds(self, cycle):
        """Earliest and latest clock of DONE for an ended cycle; the latest may be None.

        A planned case assumes the engines finish by a generous estimate, so that its
        commands after that clock have one outcome.
        """
        if cycle.done_low is None:
            cycle.done_low = max(cycle.end + 1, self.engine_finish(cycle))
            if not self.observed:
                cycle.done_high = max(cycle.done_low, self.cycle_estimate(cycle))
        return cycle.done_low, cycle.done_high

    def cycle_estimate(self, cycle):
        """Clock by which a cycle should be done, with ten clocks of the gate engine per stored
        event and two spare clocks per trigger in the Rossi engine."""
        estimate = cycle.end + 1
        if cycle.triggers:
            self.update_results()
            gate_free = rossi_free = 0
            for index in range(cycle.triggers[-1] + 1):
                clock = self.stored_clock[index]
                gate_free = max(gate_free, clock + 8) + 10
                rossi_free = max(rossi_free, clock + 8) + max(1, int(self.hits[index])) + 2
            estimate = max(estimate, gate_free, rossi_free)
        return estimate + 64

    def draining(self, clock):
        """True, False, or None where the clock lies in the open window."""
        cycle = self.latest_cycle(clock)
        if cycle is None or cycle.end is None or clock <= cycle.end:
            return False
        low, high = self.done_bounds(cycle)
        if clock < low:
            return True
        if high is not None and clock >= high:
            return False
        return None

    def narrow(self, cycle, draining_at, clock, reason):
        low, high = self.done_bounds(cycle)
        if draining_at:
            low = max(low, clock + 1)
        else:
            high = clock if high is None else min(high, clock)
        if high is not None and low > high:
            self.mismatches.append(f"{reason} at clock {clock}: draining "
                                   f"{'still' if draining_at else 'no longer'} seen, against the earlier "
                                   f"observations or the engines' least time (DONE not before clock {cycle.done_low})")
            return
        cycle.done_low, cycle.done_high = low, high

    # Engine results of every stored event
    def update_results(self):
        if self.results_done == len(self.stored_times) and self.ra is not None:
            return
        count = len(self.stored_times)
        self.ra = np.zeros(count, dtype=np.int64)
        self.a = np.zeros(count, dtype=np.int64)
        self.hits = np.zeros(count, dtype=np.int64)
        self.truncated = np.zeros(count, dtype=bool)
        self.rossi_bins = [None] * count
        sessions = np.array(self.stored_session, dtype=np.int64)
        for session, config in enumerate(self.sessions):
            members = np.flatnonzero(sessions == session)
            if len(members) == 0:
                continue
            times = [self.stored_times[index] for index in members]
            breaks = [self.stored_breaks[index] for index in members]
            ra, a, hits, truncated, bins = engine_results(times, breaks, config)
            self.ra[members] = ra
            self.a[members] = a
            self.hits[members] = hits
            self.truncated[members] = truncated
            for position, index in enumerate(members):
                self.rossi_bins[index] = bins[position]
        self.results_done = count

    def engine_finish(self, cycle):
        """Earliest clock by which a cycle's counted triggers can all have reached the histograms.

        The Rossi engine takes at least max(1, hits) clocks a trigger, one at a time, from
        the clock after the record.
        """
        if not cycle.triggers or not self.exact:
            return 0
        self.update_results()
        finish = 0
        for index in cycle.triggers:
            begin = max(self.stored_clock[index] + 1, finish)
            finish = begin + max(1, int(self.hits[index]))
        return finish

    # Records
    def handle_record(self, clock, beat, ordinal=-1):
        self.ordinal = ordinal
        if not self.enabled(clock):
            return
        config = self.config
        fields = spec.record_fields(beat)
        self.counter_events["RECORDS"].append(clock)
        channel_in = config["channel_mask"] >> fields["channel"] & 1
        warm_before = self.warm

        # Upstream loss
        if channel_in and fields["flags"] & spec.AFTER_LOSS:
            self.counter_events["UPSTREAM_LOSS"].append(clock)
            self.losses.append(clock)
            self.anchor_pending = True
            self.warm = False

        # Selection, order, store
        selected = (channel_in and config["class_mask"] >> fields["class"] & 1
                    and fields["flags"] & config["flag_reject_mask"] == 0)
        if selected:
            self.counter_events["SELECTED"].append(clock)
            time = fields["time"]
            if self.last_stored is not None and time < self.last_stored:
                self.counter_events["ORDER_ERRORS"].append(clock)
            else:
                self.store(clock, time)
        if self.warm != warm_before:
            self.warm_timeline.append((clock + spec.L_WARM, self.warm))

    def store(self, clock, time):
        first = self.last_stored is None
        self.stored_breaks.append(first or time - self.last_stored >= spec.BREAK_GAP)
        self.last_stored = time
        if self.anchor_pending:
            self.anchor = time
            self.anchor_pending = False
        if not self.warm and time - spec.lookback(self.config) >= self.anchor:
            self.warm = True
        counted = self.warm and self.running(clock)
        index = len(self.stored_times)
        self.stored_times.append(time)
        self.stored_clock.append(clock)
        self.stored_counted.append(counted)
        self.stored_session.append(len(self.sessions) - 1)
        self.stored_record.append(self.ordinal)
        self.counter_events["STORED"].append(clock)
        if counted:
            self.counter_events["TRIGGERS"].append(clock)
            self.latest_cycle(clock).triggers.append(index)

    def handle_frame_error(self, clock):
        if self.enabled(clock):
            self.counter_events["FRAME_ERRORS"].append(clock)

    # Writes
    def decide(self, access, accepted):
        """Resolve an outcome that hangs on the open DONE window."""
        if accepted is not None:
            return accepted
        if not self.observed or access.error is None:
            raise Ambiguous(f"{access.describe()}: outcome depends on when draining ends")
        accepted = not access.error
        self.narrow(self.latest_cycle(access.ready), not accepted, access.ready,
                    f"outcome of {access.describe()}")
        return accepted

    def not_draining(self, clock):
        draining = self.draining(clock)
        return None if draining is None else not draining

    def handle_write(self, access):
        clock = access.ready
        address = access.address
        data = access.data
        strobe = access.strobe

        if not self.mapped(address) or address in (spec.ID, spec.VERSION):
            return False
        if address >= spec.COUNTER_BASE:
            return False
        if address == spec.CTRL:
            value = spec.merge(self.ctrl, data, strobe) & spec.CTRL_BITS
            if (value ^ self.ctrl) & spec.CTRL_ENABLE:
                if self.running(clock) or not self.decide(access, self.not_draining(clock)):
                    return False
                self.set_enable(clock, bool(value & spec.CTRL_ENABLE))
            self.ctrl = value
            self.mask_timeline.append((clock + 1, value & spec.STICKY))
            return True
        if address == spec.COMMAND:
            bits = data & spec.byte_mask(strobe) & (spec.START | spec.STOP | spec.CLEAR)
            if bits == 0:
                return True
            if bits & (bits - 1):
                return False
            if bits == spec.STOP:
                if not self.running(clock):
                    return False
                self.latest_cycle(clock).end = clock
                return True
            if bits == spec.START and (not self.enabled(clock) or self.clearing(clock)):
                return False
            if self.running(clock) or not self.decide(access, self.not_draining(clock)):
                return False
            if bits == spec.START:
                self.cycles.append(Cycle(clock, spec.preset(self.config)))
            else:
                self.clears.append(clock)
                self.histograms_known = True
            return True
        if address == spec.STATUS:
            bits = data & spec.byte_mask(strobe) & spec.STICKY
            if bits:
                self.w1c.append((clock, bits))
            return True
        if self.enabled(clock):
            return False
        name, *_ = spec.CONFIG_BY_OFFSET[address]
        self.config[name] = spec.clamp_field(name, spec.merge(self.config[name], data, strobe))
        return True

    def set_enable(self, clock, value):
        self.enable_timeline.append((clock + 1, value))
        self.last_stored = None
        self.anchor_pending = True
        self.warm = False
        if value:
            self.sessions.append(dict(self.config))
        else:
            self.warm_timeline = [entry for entry in self.warm_timeline if entry[0] <= clock + 1]
            self.warm_timeline.append((clock + 1, False))

    @staticmethod
    def mapped(address):
        if address & 3:
            return False
        if address <= spec.PRESET_HI or spec.COUNTER_BASE <= address < spec.COUNTER_END:
            return True
        return spec.is_histogram_window(address)

    # STATUS as it stands in a clock
    def warm_visible(self, clock):
        value = False
        for start, state in self.warm_timeline:
            if start <= clock:
                value = state
        return value

    def observe_status(self, access):
        """Narrow the DONE window from the DRAINING bit of a STATUS read."""
        clock = access.ready - 1
        if self.observed and access.data is not None and not access.error:
            if self.draining(clock) is None:
                self.narrow(self.latest_cycle(clock), bool(access.data & spec.DRAINING), clock,
                            "DRAINING read")

    def status_expect(self, clock):
        value = 0
        mask = MASK32
        if self.enabled(clock):
            value |= spec.ENABLED
        if self.warm_visible(clock):
            value |= spec.WARM
        if self.running(clock):
            value |= spec.RUNNING
        if self.clearing(clock):
            value |= spec.CLEARING
        draining = self.draining(clock)
        if draining is None:
            mask &= ~spec.DRAINING
        elif draining:
            value |= spec.DRAINING
        done = self.done_visible(clock)
        if done is None:
            mask &= ~spec.DONE
        elif done:
            value |= spec.DONE
        if self.last_clear(clock) < 0 and not self.histograms_known_from_start:
            mask &= ~spec.SATURATED
        else:
            saturated = self.saturated_visible(clock)
            if saturated is None:
                mask &= ~spec.SATURATED
            elif saturated:
                value |= spec.SATURATED
        choices = {lag: value | (spec.LOST if self.lost_visible(clock, lag) else 0)
                   for lag in range(COUNTER_LAG_MAX + 1)}
        return Expect.choice("LOST", choices, mask)

    def done_windows(self):
        return [(cycle,) + self.done_bounds(cycle) for cycle in self.cycles if cycle.end is not None]

    def done_visible(self, clock, chosen=None):
        """DONE in a clock, or None where the open DONE window leaves it undecided."""
        windows = self.done_windows()
        options = []
        for cycle, low, high in windows:
            if chosen is not None and cycle in chosen:
                options.append([chosen[cycle]])
                continue
            top = clock + 1 if high is None else min(high, clock + 1)
            points = {low, top, clock, clock + 1}
            for write_clock, _bits in self.w1c:
                points.update({write_clock, write_clock + 1})
            for other in self.cycles:
                points.update({other.start, other.start + 1})
            options.append(sorted(point for point in points if low <= point <= max(low, top)))
        combos = [[]]
        for choices in options:
            combos = [combo + [choice] for combo in combos for choice in choices]
            if len(combos) > 256:
                return None
        outcomes = {self.done_with(clock, done_clocks) for done_clocks in combos}
        return outcomes.pop() if len(outcomes) == 1 else None

    def done_with(self, clock, done_clocks):
        events = [(done, 1) for done in done_clocks]
        events += [(write_clock + 1, 0) for write_clock, bits in self.w1c if bits & spec.DONE]
        events += [(cycle.start + 1, 0) for cycle in self.cycles]
        state = False
        for start, kind in sorted(events):
            if start > clock:
                break
            state = kind == 1
        return state

    def lost_visible(self, clock, lag):
        last_clear = -1
        for write_clock, bits in self.w1c:
            if bits & spec.LOST and write_clock < clock:
                last_clear = write_clock
        return any(last_clear < loss + lag + 1 <= clock for loss in self.losses)

    def mask_at(self, clock):
        value = 0
        for start, mask in self.mask_timeline:
            if start <= clock:
                value = mask
        return value

    def irq_changes(self, lag, chosen, last_clock, rises=None):
        """irq changes (clock, value) up to a clock for one LOST latency, chosen DONE clocks and
        chosen clocks at which SATURATED rises in each of its epochs (the earliest sure ones
        by default)."""
        if rises is None:
            rises = [choices[0] for choices in self.rise_choices()]
        epochs = self.saturation_epochs()
        points = {0}
        points.update(epochs)
        points.update(rise for rise in rises if rise is not None)
        for start, _mask in self.mask_timeline:
            points.add(start)
        for write_clock, _bits in self.w1c:
            points.add(write_clock + 1)
        for cycle in self.cycles:
            points.add(cycle.start + 1)
        points.update(chosen.values())
        points.update(loss + lag + 1 for loss in self.losses)
        changes = []
        level = False
        for point in sorted(points):
            if point > last_clock:
                break
            sticky = 0
            if self.done_visible(point, chosen):
                sticky |= spec.DONE
            if self.lost_visible(point, lag):
                sticky |= spec.LOST
            epoch = sum(1 for start in epochs if start <= point) - 1
            if rises[epoch] is not None and rises[epoch] <= point:
                sticky |= spec.SATURATED
            new = bool(sticky & self.mask_at(point))
            if new != level:
                changes.append((point + 1, int(new)))
                level = new
        return changes

    # Saturation
    def saturation_windows(self):
        """First and last clock (None while the cycle runs on) in which each increment that finds
        its bin saturated can set SATURATED.

        The specification leaves that clock open between the trigger's record and the end of
        its cycle, so the last clock is the cycle's latest DONE with the counters' allowance.
        Cycles before the first CLEAR are left out, because their bins are unknown.
        """
        if self.saturations is not None:
            return self.saturations
        windows = set()
        totals = {}
        for cycle in self.cycles:
            first = self.last_clear(cycle.start)
            if first < 0 and not self.histograms_known_from_start:
                continue
            counts = totals.setdefault(first, {})
            tally = self.tally(cycle)
            last = None
            if cycle.end is not None:
                low, high = self.done_bounds(cycle)
                last = (high if high is not None else max(low, self.cycle_estimate(cycle))) + COUNTER_LAG_MAX
            for name, table in tally.ordinals.items():
                for index, ordinals in table.items():
                    before = counts.get((name, index), 0)
                    for ordinal in ordinals[max(0, self.bin_max - before):]:
                        windows.add((int(tally.clocks[ordinal]) + 1, last))
                    counts[(name, index)] = before + len(ordinals)
        self.saturations = sorted(windows, key=lambda window: (window[0], window[1] is None, window[1] or 0))
        return self.saturations

    def saturation_epochs(self):
        """Clocks from which SATURATED starts anew: reset, then each write of one to it."""
        return [0] + sorted({write_clock + 1 for write_clock, bits in self.w1c if bits & spec.SATURATED})

    def saturated_visible(self, clock):
        """SATURATED in a clock, or None where the open windows leave it undecided."""
        cleared = max(start for start in self.saturation_epochs() if start <= clock)
        undecided = False
        for low, high in self.saturation_windows():
            if low > clock:
                continue
            if high is not None and min(high, clock) < cleared:
                continue
            if low >= cleared and high is not None and high <= clock:
                return True
            undecided = True
        return None if undecided else False

    def rise_choices(self, observed=()):
        """Clocks at which SATURATED can first be set in each epoch, None where it may stay clear.

        The choices are the earliest clock and every observed clock inside the possible range.
        """
        epochs = self.saturation_epochs()
        choices = []
        for number, start in enumerate(epochs):
            end = epochs[number + 1] if number + 1 < len(epochs) else None
            reach = [(low, high) for low, high in self.saturation_windows()
                     if (end is None or low < end) and (high is None or high >= start)]
            sure = [high for low, high in reach
                    if low >= start and high is not None and (end is None or high < end)]
            if not reach:
                choices.append([None])
                continue
            first = max(start, min(low for low, _high in reach))
            last = min(sure) if sure else None
            if last is None:
                tops = [high for _low, high in reach]
                last = None if None in tops or end is None else min(end - 1, max(tops))
                if last is None and end is not None:
                    last = end - 1
            options = [] if sure else [None]
            options.append(first)
            options += [clock for clock in observed if first < clock and (last is None or clock <= last)]
            choices.append(options)
        return choices

    # Counters
    def counter_arrays(self):
        if not hasattr(self, "_counter_arrays"):
            self._counter_arrays = {name: np.array(clocks, dtype=np.int64)
                                    for name, clocks in self.counter_events.items()}
        return self._counter_arrays

    def last_clear(self, clock):
        return max((clear for clear in self.clears if clear <= clock), default=-1)

    def counter_value(self, name, clock, lag):
        """Counter as it stands in a clock, with increments taking effect lag clocks after their event."""
        first = self.last_clear(clock - 1)
        if name == "RUN_CLOCKS":
            return self.run_clocks(first - lag, clock - 1 - lag)
        clocks = self.counter_arrays()[name] + lag
        return int(np.count_nonzero((clocks >= first) & (clocks <= clock - 1)))

    def run_clocks(self, first, last):
        """Clocks from first to last inclusive with RUNNING and WARM set."""
        total = 0
        for cycle in self.cycles:
            begin = max(cycle.start + 1, first, 0)
            end = last if cycle.end is None else min(cycle.end, last)
            if end < begin:
                continue
            state = self.warm_visible(begin)
            clock = begin
            for start, value in self.warm_timeline:
                if begin < start <= end:
                    if state:
                        total += start - clock
                    clock = start
                    state = value
            if state:
                total += end + 1 - clock
        return total

    def tally(self, cycle):
        key = id(cycle)
        if key not in self.tallies:
            self.update_results()
            self.tallies[key] = Tally(self, cycle)
        return self.tallies[key]

    def cycles_since_clear(self, clock):
        first = self.last_clear(clock)
        return [cycle for cycle in self.cycles if cycle.start > first and cycle.start < clock]

    def final(self, cycle, clock):
        """Whether a cycle's histograms and engine counters are surely final in a clock."""
        if cycle.end is None:
            return False
        _low, high = self.done_bounds(cycle)
        return high is not None and high <= clock

    def engine_bounds(self, clock, name, index=None):
        """Lowest and highest engine counter or bin value possible in a clock."""
        low = high = 0
        for cycle in self.cycles_since_clear(clock):
            tally = self.tally(cycle)
            count = tally.included(clock)
            if index is None:
                value = tally.counter(name, count)
                full = tally.counter(name, len(cycle.triggers))
            else:
                value = tally.bin(name, index, count)
                full = tally.total(name, index)
            high += value
            if self.final(cycle, clock):
                low += full
        return low, high

    # Reads, once all control is known
    def read_expect(self, access, holding):
        address = access.address
        clock = access.ready - 1
        if address == spec.ID:
            return Expect.exact(spec.ID_VALUE), holding
        if address == spec.VERSION:
            return Expect.exact(spec.VERSION_VALUE), holding
        if address == spec.CTRL:
            return Expect.exact(self.ctrl_at(clock)), holding
        if address == spec.COMMAND:
            return Expect.exact(0), holding
        if address == spec.STATUS:
            return self.status_expect(clock), holding
        if address in spec.CONFIG_BY_OFFSET:
            return Expect.exact(self.config_at(address, clock)), holding
        if address < spec.COUNTER_END:
            name = spec.COUNTERS[(address - spec.COUNTER_BASE) >> 3]
            if address & 4:
                return holding, holding
            if name in spec.ENGINE_COUNTERS:
                low, high = self.engine_bounds(clock, name)
                if low == high:
                    return Expect.exact(low), Expect.exact(low >> 32)
                if low >> 32 != high >> 32:
                    return Expect.any("engine counter crossing a word"), Expect.any("engine counter crossing a word")
                return (Expect.range(low & MASK32, high & MASK32, "engine counter in a cycle"),
                        Expect.exact(low >> 32))
            if name in spec.INPUT_COUNTERS:
                value = self.counter_value(name, clock, spec.L_COUNT)
                return Expect.exact(value), Expect.exact(value >> 32)
            values = {lag: self.counter_value(name, clock, lag) for lag in range(COUNTER_LAG_MAX + 1)}
            return (Expect.choice(name, values),
                    Expect.choice(name, {lag: value >> 32 for lag, value in values.items()}))
        name, index = spec.histogram_of(address)
        last = self.last_clear(access.ready)
        if last >= 0 and access.setup > last and access.ready <= last + spec.CLEAR_CLOCKS + 1:
            return Expect.exact(0), holding
        if last < 0 and not self.histograms_known_from_start:
            return Expect.any("histogram not cleared since reset"), holding
        low, high = self.engine_bounds(access.ready, name, index)
        low, high = min(low, self.bin_max), min(high, self.bin_max)
        if low == high:
            return Expect.exact(low), holding
        return Expect.range(low, high, "live read"), holding

    def ctrl_at(self, clock):
        return self.register_history[spec.CTRL].value_at(clock)

    def config_at(self, address, clock):
        return self.register_history[address].value_at(clock)

    # Whole segment
    def run(self):
        records, frame_errors = frame(self.beats)
        self.records = records
        self.frame_errors = frame_errors
        self.histograms_known_from_start = self.histograms_known
        self.register_history = {address: History(0) for address in [spec.CTRL] + list(spec.CONFIG_BY_OFFSET)}
        for name, offset, *_rest, reset in spec.CONFIG:
            self.register_history[offset] = History(reset)
        items = []
        for ordinal, (clock, beat) in enumerate(records):
            items.append((clock, 0, len(items), "record", (beat, ordinal)))
        for clock in frame_errors:
            items.append((clock, 0, len(items), "frame", None))
        for access in self.accesses:
            items.append((access.ready, 1, len(items), "access", access))
        items.sort(key=lambda item: item[:3])
        for clock, _order, _index, kind, payload in items:
            if kind == "record":
                self.handle_record(clock, *payload)
            elif kind == "frame":
                self.handle_frame_error(clock)
            elif payload.write:
                payload.expect_error = not self.handle_write(payload)
                if not payload.expect_error:
                    self.register_history[spec.CTRL].set(clock + 1, self.ctrl)
                    for name, offset, *_rest in spec.CONFIG:
                        self.register_history[offset].set(clock + 1, self.config[name])
            else:
                payload.expect_error = not self.mapped(payload.address)
                if payload.address == spec.STATUS:
                    self.observe_status(payload)
        self.update_results()

        # Data reads
        holding = Expect.exact(0)
        for access in self.accesses:
            if access.write:
                continue
            if access.expect_error:
                access.expect = Expect.exact(0)
                continue
            access.expect, holding = self.read_expect(access, holding)
        return self

    # Summaries for the case builder, the checker and the measurements
    def final_values(self):
        """Every counter and histogram bin after the last cycle is done and traffic has settled."""
        clock = 1 << 62
        values = {}
        for name in spec.INPUT_COUNTERS:
            values[name] = self.counter_value(name, clock, spec.L_COUNT)
        values["RUN_CLOCKS"] = self.counter_value("RUN_CLOCKS", clock, 0)
        for name in spec.ENGINE_COUNTERS:
            values[name] = self.engine_bounds(clock, name)[1]
        histograms = {}
        for name, _base, bins in spec.HISTOGRAMS:
            histograms[name] = [min(self.engine_bounds(clock, name, index)[1], self.bin_max)
                                for index in range(bins)]
        return values, histograms

    def done_estimate(self):
        """Clock by which every ended cycle should be done, for scheduling reads."""
        estimate = 0
        for cycle, low, high in self.done_windows():
            estimate = max(estimate, low, high if high is not None else self.cycle_estimate(cycle))
        return estimate


class History:
    """Value of a register from the clock after each accepted write."""

    def __init__(self, reset):
        self.changes = [(0, reset)]

    def set(self, clock, value):
        if self.changes[-1][1] != value:
            self.changes.append((clock, value))

    def value_at(self, clock):
        value = self.changes[0][1]
        for start, state in self.changes:
            if start <= clock:
                value = state
        return value
