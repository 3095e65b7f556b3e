"""Transaction-level model of the cross-talk and veto filter."""

from bisect import bisect_right

from . import spec


class Record:
    """A framed record and the judge's verdict on it."""

    def __init__(self, index, first_clock, arrival, first, second):
        self.index = index
        self.first_clock = first_clock
        self.arrival = arrival
        self.first = first
        self.second = second
        fields = spec.fields_of(first)
        self.key = fields["key"]
        self.channel = fields["channel"]
        self.klass = fields["class"]
        self.flags = fields["flags"]
        self.enable = False
        self.fresh = False
        self.order_error = False
        self.source = False
        self.veto_source = False
        self.crosstalk = False
        self.vetoed = False
        self.crosstalk_holds = False
        self.veto_holds = False
        self.drop = False
        self.edges = set()
        self.actions = (spec.OFF, spec.OFF)
        self.out_clocks = None

    @property
    def out_first(self):
        return spec.tag(self.first, self.crosstalk_holds, self.veto_holds)

    @property
    def released(self):
        """Last clock the record is inside the filter when it is dropped."""
        return self.arrival + spec.L_JUDGE

    def describe(self):
        state = "enabled" if self.enable else "disabled"
        return (f"record {self.index} (arrival clock {self.arrival}, channel {self.channel}, class {self.klass}, "
                f"flags 0x{self.flags:04x}, T 0x{self.key:018x}, {state})")


def frame(beats):
    """Records, framing errors and accepted first beats from the transferred beats.

    Returns (records, errors, units): errors as (clock, kind), kind 'early' for tlast on a first beat and
    'missing' for a second beat without tlast; units as (first beat clock, release clock, record or None),
    where a discarded first beat is released in the clock of the beat that discards it and a first beat
    still held at the end has release None.
    """
    records = []
    errors = []
    units = []
    state = "first"
    held = None
    for clock, last, data in beats:
        if state == "first":
            if last:
                errors.append((clock, "early"))
            else:
                held = (clock, data)
                state = "second"
        elif state == "second":
            if last:
                record = Record(len(records), held[0], clock, held[1], data)
                records.append(record)
                units.append((held[0], record.released, record))
                state = "first"
            else:
                errors.append((clock, "missing"))
                units.append((held[0], clock, None))
                state = "resync"
            held = None
        elif last:
            state = "first"
    if held is not None:
        units.append((held[0], None, None))
    return records, errors, units


class Timeline:
    """Value of a register field as a list of (first clock, value), each write taking effect in the clock after
    its pready."""

    def __init__(self, value):
        self.clocks = [0]
        self.values = [value]

    def set(self, clock, value):
        if clock < self.clocks[-1]:
            raise ValueError(f"register change at clock {clock} before one at {self.clocks[-1]}")
        if clock == self.clocks[-1]:
            self.values[-1] = value
        else:
            self.clocks.append(clock)
            self.values.append(value)

    def at(self, clock):
        return self.values[max(0, bisect_right(self.clocks, clock) - 1)]

    @property
    def last(self):
        return self.values[-1]


class Judge:
    """The rules' state: 16 source deadlines, the veto deadline and the previous enabled key."""

    def __init__(self):
        self.deadlines = [None] * spec.CHANNELS
        self.veto_deadline = None
        self.previous_key = None
        self.last_enabled = None

    def close(self):
        self.deadlines = [None] * spec.CHANNELS
        self.veto_deadline = None

    def judge(self, record, settings, neighbors, fresh):
        """Judge an enabled record against the state the earlier records left, then apply its update."""
        key = record.key
        record.fresh = fresh
        record.order_error = not fresh and key < self.previous_key
        if fresh or record.order_error:
            self.close()

        # Both rules against the state before this record
        veto_channels = settings["VETO_CHANNELS"]
        on_veto_channel = bool(veto_channels >> record.channel & 1)
        if not on_veto_channel:
            if settings["XT_TARGET_CLASS"] >> record.klass & 1:
                mask = neighbors[record.channel]
                for channel in range(spec.CHANNELS):
                    deadline = self.deadlines[channel]
                    if not mask >> channel & 1 or deadline is None:
                        continue
                    if key <= deadline:
                        record.crosstalk = True
                    if key == deadline:
                        record.edges.add("crosstalk_end")
                    elif key == deadline + 1:
                        record.edges.add("crosstalk_beyond")
            if self.veto_deadline is not None:
                record.vetoed = key <= self.veto_deadline
                if key == self.veto_deadline:
                    record.edges.add("veto_end")
                elif key == self.veto_deadline + 1:
                    record.edges.add("veto_beyond")

        # Own update
        record.source = (not on_veto_channel and bool(settings["XT_SOURCE_CLASS"] >> record.klass & 1)
                         and not record.flags & settings["SOURCE_FLAG_REJECT"])
        record.veto_source = on_veto_channel and not record.flags & settings["VETO_FLAG_REJECT"]
        if record.source:
            self.deadlines[record.channel] = key + settings["XT_WINDOW"]
        if record.veto_source:
            self.veto_deadline = key + settings["VETO_WINDOW"]
        self.previous_key = key

        # Actions
        xt_action = settings["XT_ACTION"]
        veto_action = settings["VETO_ACTION"]
        record.actions = (xt_action, veto_action)
        record.crosstalk_holds = record.crosstalk and xt_action != spec.OFF
        record.veto_holds = record.vetoed and veto_action != spec.OFF
        record.drop = (record.crosstalk_holds and xt_action == spec.DROP
                       or record.veto_holds and veto_action == spec.DROP)


class Sequence:
    """Records and accesses of one reset segment, taken in clock order.

    record() and access() must be called with nondecreasing clocks (a record's arrival clock, an access's
    pready clock). A write with pready in clock p takes effect from clock p + 1; a record arriving in clock a
    sees ENABLE and the settings of clock a.
    """

    def __init__(self, channel_count_bits=spec.CHANNEL_COUNT_BITS):
        self.channel_count_bits = channel_count_bits
        self.settings = spec.default_settings()
        self.neighbors = [0] * spec.CHANNELS
        self.ctrl = Timeline(0)
        self.clears = []
        self.judge = Judge()
        self.records = []
        self.enabled_arrivals = []
        self.settings_changes = []
        self.clock = 0

    def advance(self, clock):
        if clock < self.clock:
            raise ValueError(f"event at clock {clock} after one at clock {self.clock}")
        self.clock = clock

    def enable_at(self, clock):
        return bool(self.ctrl.at(clock) & spec.CTRL_ENABLE)

    def last_disabled(self, clock):
        """Latest clock up to clock in which ENABLE was 0."""
        index = bisect_right(self.ctrl.clocks, clock) - 1
        if not self.ctrl.values[index] & spec.CTRL_ENABLE:
            return clock
        while index > 0:
            index -= 1
            if not self.ctrl.values[index] & spec.CTRL_ENABLE:
                return self.ctrl.clocks[index + 1] - 1
        return -1

    def locked(self, clock):
        if self.enable_at(clock):
            return True
        position = bisect_right(self.enabled_arrivals, clock - 1)
        return position > 0 and self.enabled_arrivals[position - 1] >= clock - spec.L_JUDGE

    def record(self, record):
        self.advance(record.arrival)
        self.records.append(record)
        record.enable = self.enable_at(record.arrival)
        if not record.enable:
            return record
        last = self.judge.last_enabled
        fresh = last is None or self.last_disabled(record.arrival) > last
        self.judge.judge(record, self.settings, self.neighbors, fresh)
        self.judge.last_enabled = record.arrival
        self.enabled_arrivals.append(record.arrival)
        return record

    def access(self, access):
        """Judge an access in its pready clock; a write's effect shows from the next clock."""
        self.advance(access.ready)
        address = access.address
        access.refusal = None
        if not spec.is_mapped(address):
            access.refusal = "unmapped" if not address & 3 else "unaligned"
        elif access.write and spec.is_read_only(address):
            access.refusal = "read-only"
        elif access.write and spec.is_setting(address):
            judged = spec.merge(self.setting_value(address), access.data,
                                access.strobe if access.strobe else 0xF)
            if self.locked(access.ready - 1):
                access.refusal = "locked"
            elif address in spec.ACTIONS and judged & 0x3 == 3:
                access.refusal = "action 3"
        access.expect_error = access.refusal is not None
        if access.expect_error:
            return access
        if not access.write:
            # Settings change only by writes, which end at least one access earlier
            if spec.is_setting(address):
                access.snapshot = self.setting_value(address)
            return access

        effect = access.ready + 1
        if address == spec.CTRL:
            value = spec.merge(self.ctrl.last, access.data, access.strobe) & spec.CTRL_BITS
            self.ctrl.set(effect, value)
        elif address == spec.STATUS:
            clear = access.data & spec.byte_mask(access.strobe) & spec.STICKY
            if clear:
                self.clears.append((access.ready, clear))
        elif spec.is_setting(address):
            value = spec.merge(self.setting_value(address), access.data, access.strobe)
            self.set_setting(address, value)
            self.settings_changes.append((effect, address))
        return access

    def setting_value(self, address):
        if address in spec.SETTING_BY_OFFSET:
            return self.settings[spec.SETTING_BY_OFFSET[address][0]]
        return self.neighbors[spec.channel_word(address)[1]]

    def set_setting(self, address, value):
        if address in spec.SETTING_BY_OFFSET:
            name, width = spec.SETTING_BY_OFFSET[address]
            self.settings[name] = value & ((1 << width) - 1)
        else:
            self.neighbors[spec.channel_word(address)[1]] = value & ((1 << spec.NEIGHBORS_WIDTH) - 1)


def run_sequence(sequence, records, accesses):
    """Feed records and accesses in clock order; a record and a pready in one clock are independent."""
    events = [(record.arrival, 0, index, record) for index, record in enumerate(records)]
    events += [(access.ready, 1, index, access) for index, access in enumerate(accesses)]
    events.sort(key=lambda event: event[:3])
    for _clock, kind, _index, item in events:
        if kind == 0:
            sequence.record(item)
        else:
            sequence.access(item)
    return sequence


class Intervals:
    """Union of inclusive clock intervals, for STATUS.IDLE."""

    def __init__(self, spans):
        merged = []
        for low, high in sorted(span for span in spans if span[0] <= span[1]):
            if merged and low <= merged[-1][1] + 1:
                merged[-1][1] = max(merged[-1][1], high)
            else:
                merged.append([low, high])
        self.lows = [span[0] for span in merged]
        self.highs = [span[1] for span in merged]

    def contains(self, clock):
        position = bisect_right(self.lows, clock) - 1
        return position >= 0 and clock <= self.highs[position]


class Events:
    """Clocks of the events of one count, sorted."""

    def __init__(self, clocks=()):
        self.clocks = sorted(clocks)

    def shown(self, clock):
        """Events that show in the registers in clock."""
        return bisect_right(self.clocks, clock - spec.L_COUNT)


class FilterModel:
    """One reset segment from its logs: the expected outputs, registers, irq and input ready."""

    def __init__(self, channel_count_bits=spec.CHANNEL_COUNT_BITS):
        self.channel_count_bits = channel_count_bits
        self.channel_max = (1 << channel_count_bits) - 1

    def run(self, in_beats, out_beats, accesses, end):
        """Model clocks 0 to end - 1 of a segment.

        in_beats and out_beats are the transferred beats as (clock, last, data); out_beats decide when each
        expected record left, after match_outputs() has compared them. accesses are the completed ones.
        """
        self.end = end
        self.records, self.frame_errors, self.units = frame(in_beats)
        self.sequence = run_sequence(Sequence(self.channel_count_bits), self.records, accesses)
        self.accesses = accesses
        self.expected = [record for record in self.records if not record.drop]
        self.match_outputs(out_beats)
        self.count_events()
        self.read_all()
        return self

    # Output
    def match_outputs(self, out_beats):
        """Pair the output beats into records and hand them to the expected records in order."""
        self.output_problems = []
        self.out_records = []
        pending = None
        for clock, last, data in out_beats:
            if pending is None:
                if last:
                    self.output_problems.append(f"output beat in clock {clock} has tlast on a first beat")
                    continue
                pending = (clock, data)
            else:
                if not last:
                    self.output_problems.append(f"output beat in clock {clock} has no tlast on a second beat")
                self.out_records.append((pending[0], clock, pending[1], data))
                pending = None
        self.out_partial = pending
        for record, seen in zip(self.expected, self.out_records):
            record.out_clocks = (seen[0], seen[1])

    # Counts
    def count_events(self):
        enabled = [record for record in self.records if record.enable]
        self.counts = {
            "RECORDS_IN": Events(record.arrival for record in self.records),
            "RECORDS_OUT": Events(record.out_clocks[1] for record in self.expected if record.out_clocks),
            "DROPPED": Events(record.arrival for record in enabled if record.drop),
            "CROSSTALK": Events(record.arrival for record in enabled if record.crosstalk_holds),
            "VETOED": Events(record.arrival for record in enabled if record.veto_holds),
            "ORDER_ERRORS": Events(record.arrival for record in enabled if record.order_error),
            "FRAME_ERRORS": Events(clock for clock, _kind in self.frame_errors),
        }
        self.channel_counts = {
            spec.CHANNEL_CROSSTALK: [Events(record.arrival for record in enabled
                                            if record.crosstalk_holds and record.channel == channel)
                                     for channel in range(spec.CHANNELS)],
            spec.CHANNEL_VETOED: [Events(record.arrival for record in enabled
                                         if record.veto_holds and record.channel == channel)
                                  for channel in range(spec.CHANNELS)],
        }
        self.sticky_events = {
            spec.ORDER_ERROR: self.counts["ORDER_ERRORS"].clocks,
            spec.FRAME_ERROR: self.counts["FRAME_ERRORS"].clocks,
        }
        self.sticky = {bit: self.sticky_timeline(bit) for bit in self.sticky_events}

        # Inside the filter: from the clock after the first beat to the second output beat, or to the arrival
        # clock + L_JUDGE for a dropped record, or to the discarding beat
        spans = []
        for first_clock, release, record in self.units:
            if record is None:
                high = self.end if release is None else release
            elif record.drop:
                high = record.released
            elif record.out_clocks:
                high = record.out_clocks[1]
            else:
                high = self.end
            spans.append((first_clock + 1, high))
        self.inside = Intervals(spans)

    def sticky_timeline(self, bit):
        """Clocks in which a sticky bit changes, as (clock, value): set from event + L_COUNT, cleared from the
        clock after a write of one, unless an event shows in that same clock."""
        sets = {clock + spec.L_COUNT for clock in self.sticky_events[bit]}
        clears = {ready + 1 for ready, mask in self.sequence.clears if mask & bit}
        changes = []
        value = 0
        for clock in sorted(sets | clears):
            new = 1 if clock in sets else (0 if clock in clears else value)
            if new != value:
                changes.append((clock, new))
                value = new
        return changes

    def sticky_at(self, bit, clock):
        value = 0
        for change, new in self.sticky[bit]:
            if change > clock:
                break
            value = new
        return value

    def counter(self, name, clock):
        return self.counts[name].shown(clock) & spec.COUNTER_MASK

    def idle(self, clock):
        """STATUS.IDLE in clock, which shows the filter as it stood in the clock before."""
        return 0 if self.inside.contains(clock - 1) else 1

    # Reads
    def read_all(self):
        holding = 0
        for access in self.accesses:
            access.expect = 0
            if access.write or access.expect_error:
                continue
            seen = access.ready - 1
            address = access.address
            found = spec.counter_of(address)
            if found:
                name, high = found
                if high:
                    access.expect = holding
                else:
                    value = self.counter(name, seen)
                    access.expect = value & 0xFFFFFFFF
                    holding = value >> 32
            else:
                access.expect = self.register(access, seen)

    def register(self, access, clock):
        sequence = self.sequence
        address = access.address
        if address == spec.ID:
            return spec.ID_VALUE
        if address == spec.VERSION:
            return spec.VERSION_VALUE
        if address == spec.CTRL:
            return sequence.ctrl.at(clock)
        if address == spec.STATUS:
            value = self.idle(clock)
            for bit in self.sticky:
                if self.sticky_at(bit, clock):
                    value |= bit
            return value
        if spec.is_setting(address):
            return access.snapshot
        base, channel = spec.channel_word(address)
        return min(self.channel_counts[base][channel].shown(clock), self.channel_max)

    # irq and input ready
    def irq_changes(self):
        """irq changes (clock, value): high in every clock after one with a sticky bit and its mask bit set."""
        clocks = set()
        for bit in self.sticky:
            clocks.update(change + 1 for change, _value in self.sticky[bit])
        clocks.update(clock + 1 for clock in self.sequence.ctrl.clocks)
        changes = []
        level = 0
        for clock in sorted(clocks):
            if clock >= self.end:
                break
            mask = self.sequence.ctrl.at(clock - 1)
            value = 0
            if mask & spec.IRQ_ORDER_ERROR and self.sticky_at(spec.ORDER_ERROR, clock - 1):
                value = 1
            if mask & spec.IRQ_FRAME_ERROR and self.sticky_at(spec.FRAME_ERROR, clock - 1):
                value = 1
            if value != level:
                changes.append((clock, value))
                level = value
        return changes

    def input_ready(self):
        """Expected s_axis_tready of clocks 0 to end - 1: high in t + 1 exactly when the free entries at the end
        of t cover the accepted records not yet stored or dropped, a held first beat counting one, plus one."""
        size = self.end + 1
        pending = [0] * (size + 1)
        stored = [0] * (size + 1)

        def add(array, low, high):
            low = max(low, 0)
            high = min(high, size)
            if low < high:
                array[low] += 1
                array[high] -= 1

        for first_clock, release, record in self.units:
            add(pending, first_clock, self.end if release is None else release)
        for record in self.expected:
            stored_from = record.arrival + spec.L_JUDGE
            add(stored, stored_from, record.out_clocks[1] if record.out_clocks else self.end)
        ready = [0] * self.end
        accepted = 0
        used = 0
        for clock in range(self.end - 1):
            accepted += pending[clock]
            used += stored[clock]
            ready[clock + 1] = 1 if spec.FIFO_DEPTH - used >= accepted + 1 else 0
        return ready

    # Totals
    def totals(self):
        return {name: len(self.counts[name].clocks) for name in spec.COUNTERS}

    def inside_arrived(self):
        """Records that have arrived and are still inside at the end of the segment."""
        return sum(1 for record in self.expected if not record.out_clocks)


def plan_streams(planned_beats, readies, accesses, end, rng, gaps=(0, 0), ready_start=100,
                 channel_count_bits=spec.CHANNEL_COUNT_BITS):
    """Transfers of a planned segment, for the case builder.

    The source offers each beat from its planned clock on, after a random gap when gaps = (percent, longest),
    and honours s_axis_tready by the credit rule. The output sends each stored record's first beat from its
    arrival + L_FILTER, or the clock after the previous record's second beat, and its second beat in the
    clock after the first; readies are (clock, percent) changes of the output ready, drawn from rng between 0
    and 100. The specification fixes only part of the output timing, so a case must not depend on it where the
    ready is random. Returns (in_beats, out_beats, ready changes).
    """
    sequence = Sequence(channel_count_bits)
    accesses = sorted(accesses, key=lambda access: access.ready)
    readies = sorted(readies)
    next_access = 0
    next_beat = 0
    ready_index = 0
    earliest = 0
    percent = ready_start
    state = "first"
    held = None
    record_index = 0

    # Accepted first beats as [first clock, release clock], records to store, the FIFO and its head
    pending = []
    judged = []
    fifo = []
    sending = None
    input_ready = 0
    in_beats = []
    out_beats = []
    ready_log = []
    for clock in range(end):
        while ready_index < len(readies) and readies[ready_index][0] <= clock:
            percent = readies[ready_index][1]
            ready_index += 1
        output_ready = 1 if percent >= 100 else 0 if percent <= 0 else int(rng.random() * 100 < percent)
        if not ready_log or ready_log[-1][1:] != (input_ready, output_ready):
            ready_log.append((clock, input_ready, output_ready))

        # Input handshake and framing
        if input_ready and next_beat < len(planned_beats) and planned_beats[next_beat][0] <= clock \
                and clock >= earliest:
            _planned, last, data = planned_beats[next_beat]
            next_beat += 1
            in_beats.append((clock, last, data))
            earliest = clock + 1
            if gaps[0] and rng.random() * 100 < gaps[0]:
                earliest += int(rng.integers(1, gaps[1] + 1))
            if state == "first":
                if not last:
                    held = (clock, data)
                    pending.append([clock, None])
                    state = "second"
            elif state == "second":
                if last:
                    while next_access < len(accesses) and accesses[next_access].ready < clock:
                        sequence.access(accesses[next_access])
                        next_access += 1
                    record = sequence.record(Record(record_index, held[0], clock, held[1], data))
                    record_index += 1
                    pending[-1][1] = record.released
                    if not record.drop:
                        judged.append(record)
                    state = "first"
                else:
                    pending[-1][1] = clock
                    state = "resync"
            elif last:
                state = "first"

        # Output handshake
        if sending is None and fifo and fifo[0][1] <= clock:
            sending = [fifo.pop(0)[0], None]
        if sending is not None and output_ready:
            record, first_clock = sending
            if first_clock is None:
                out_beats.append((clock, 0, record.out_first))
                sending[1] = clock
            else:
                out_beats.append((clock, 1, record.second))
                record.out_clocks = (first_clock, clock)
                sending = None
                if fifo:
                    fifo[0][1] = max(fifo[0][1], clock + 1)

        # Stores and releases at the end of the clock, and the credit of the next
        for record in [record for record in judged if record.released == clock]:
            fifo.append([record, record.arrival + spec.L_FILTER])
        judged = [record for record in judged if record.released > clock]
        pending = [unit for unit in pending if unit[1] is None or unit[1] > clock]
        used = len(fifo) + (1 if sending is not None else 0)
        input_ready = 1 if spec.FIFO_DEPTH - used >= len(pending) + 1 else 0

        while next_access < len(accesses) and accesses[next_access].ready <= clock:
            sequence.access(accesses[next_access])
            next_access += 1
    return in_beats, out_beats, ready_log
