"""Transaction-level model of the gain engine."""

import bisect
import heapq
from collections import deque

from ..analyzer.model import Access
from . import spec

__all__ = ["Access", "GainModel", "Channel", "run"]

# Phases of one clock, in the order they apply
READ = 0
EFFECT = 1
WRITE = 3


class Channel:
    __slots__ = ("tracking", "left", "right", "last_left", "last_right", "batches", "locked", "timed_out",
                 "guard", "run", "run_sign", "ticks", "settle_start", "settle_end", "accumulator", "at_limit",
                 "update")

    def __init__(self):
        self.tracking = False
        self.left = 0
        self.right = 0
        self.last_left = 0
        self.last_right = 0
        self.batches = 0
        self.locked = False
        self.timed_out = False
        self.guard = False
        self.run = 0
        self.run_sign = 0
        self.ticks = 0
        self.settle_start = None
        self.settle_end = None
        self.accumulator = spec.CODE_RESET << spec.FRACTION_BITS
        self.at_limit = False
        self.update = None

    def snapshot(self):
        """The fields that registers show L_COUNT clocks late."""
        return (self.tracking, self.settle_start, self.settle_end, self.locked, self.timed_out, self.guard,
                self.run_sign, self.run, self.ticks, self.left, self.right, self.last_left, self.last_right,
                self.batches)

    def settling(self, clock):
        return self.settle_start is not None and self.settle_start <= clock < self.settle_end


def state_word(view, clock, at_limit):
    """STATE from a snapshot, with SETTLING judged in the snapshot's clock and AT_LIMIT live."""
    (tracking, settle_start, settle_end, locked, timed_out, guard, run_sign, run_count, ticks,
     *_rest) = view
    settling = settle_start is not None and settle_start <= clock < settle_end
    word = (spec.STATE_TRACKING if tracking else 0) | (spec.STATE_SETTLING if settling else 0)
    word |= spec.STATE_LOCKED if locked else 0
    word |= spec.STATE_AT_LIMIT if at_limit else 0
    word |= spec.STATE_NO_PEAK if guard or timed_out else 0
    word |= spec.STATE_GUARD if guard else 0
    word |= spec.STATE_RUN_SIGN if run_sign else 0
    word |= run_count << spec.STATE_RUN_SHIFT | (ticks & spec.TICKS_MASK) << spec.STATE_TICKS_SHIFT
    return word


class Update:
    __slots__ = ("clock", "channel", "imbalance", "settings", "cancelled")

    def __init__(self, clock, channel, imbalance, settings):
        self.clock = clock
        self.channel = channel
        self.imbalance = imbalance
        self.settings = settings
        self.cancelled = False


def loop_step(imbalance, gain, shift, max_step, polarity):
    """Change of the accumulator in 1/256 of a code."""
    magnitude = min(abs(imbalance) * gain >> shift, max_step)
    sign = 1 if imbalance > 0 else -1
    return -sign * magnitude if polarity == 0 else sign * magnitude


def clamp_move(accumulator, change, code_min, code_max):
    """New accumulator and whether the move was clamped."""
    low = min(code_min << spec.FRACTION_BITS, accumulator)
    high = max(code_max << spec.FRACTION_BITS, accumulator)
    moved = accumulator + change
    return min(max(moved, low), high), not low <= moved <= high


class GainModel:
    """One reset segment of the engine; clock 0 is the first clock after reset.

    Inputs are queued and applied when the model advances past their clock, so an
    input at clock t can be given at any time before advance(t). An access is
    judged at its pready clock: expect_error and, for a read, expect are filled
    once the model has advanced to acc.ready.
    """

    def __init__(self):
        self.done = -1
        self.now = 0
        self.channels = [Channel() for _ in range(spec.CHANNELS)]

        # Registers
        self.ctrl = 0
        self.track = 0
        self.sticky = 0
        self.settings = spec.default_globals()
        self.channel_settings = [{name: reset for name, _offset, _width, reset in spec.CHANNEL_SETTINGS}
                                 for _ in range(spec.CHANNELS)]
        self.holding = 0

        # Counters as events leave them and as registers show them
        self.counts = [0] * len(spec.COUNTERS)
        self.visible = [0] * len(spec.COUNTERS)
        self.views = [channel.snapshot() for channel in self.channels]

        # Input framing
        self.frame_state = 0
        self.held_beat = 0

        # Queues: beats and visible changes arrive in clock order, the rest through the heap
        self.beats = deque()
        self.updates = deque()
        self.pending = deque()
        self.heap = []
        self.sequence = 0
        self.entry = None
        self.strobe_mask = 0
        self.batch_ends = 0

        # Outputs
        reset_codes = (spec.CODE_RESET,) * spec.CHANNELS
        self.strobes = [(0, (1 << spec.CHANNELS) - 1, reset_codes)]
        self.irq_changes = [(0, 0)]
        self.irq = 0
        self.code_history = [[(0, spec.CODE_RESET)] for _ in range(spec.CHANNELS)]
        self.code_clocks = [[0] for _ in range(spec.CHANNELS)]

        # Bookkeeping for the conservation rules
        self.records = 0
        self.frame_errors = 0
        self.discarded = 0
        self.discard_clock = -1
        self.batched = 0
        self.batch_log2_changed = False
        self.accesses = []

    # Inputs
    def deliver(self, clock, last, data):
        if clock <= self.done:
            raise ValueError(f"beat at clock {clock} given after the model advanced to {self.done}")
        if self.beats and clock < self.beats[-1][0]:
            raise ValueError(f"beat at clock {clock} given after one at clock {self.beats[-1][0]}")
        self.beats.append((clock, last, data))

    def access(self, acc):
        if acc.ready <= self.done:
            raise ValueError(f"{acc.describe()} given after the model advanced to {self.done}")
        self.accesses.append(acc)
        phase = WRITE if acc.write else READ
        self.push(acc.ready, phase, acc)

    def push(self, clock, phase, payload):
        self.sequence += 1
        heapq.heappush(self.heap, (clock, phase, self.sequence, payload))

    # Time
    def advance(self, clock):
        while True:
            following = self.next_clock()
            if following is None or following > clock:
                break
            self.step(following)
        self.done = max(self.done, clock)

    def next_clock(self):
        candidates = []
        if self.heap:
            candidates.append(self.heap[0][0])
        if self.beats:
            candidates.append(self.beats[0][0])
        if self.updates:
            candidates.append(self.updates[0].clock + spec.L_UPDATE)
        if self.pending:
            candidates.append(self.pending[0][0])
        if self.track and self.ctrl & spec.CTRL_ENABLE:
            start = self.done + 1
            candidates.append(start | (spec.TICK_PERIOD - 1))
        return min(candidates) if candidates else None

    def step(self, clock):
        """Every event of one clock in the order the specification gives."""
        heap = self.heap
        self.now = clock
        self.strobe_mask = 0
        self.batch_ends = 0

        # Reads see the clock before pready
        while heap and heap[0][0] == clock and heap[0][1] == READ:
            self.judge_read(heapq.heappop(heap)[3], clock)

        # Writes of the clock before, then starts and stops of tracking
        tracking_before = self.tracking_mask()
        while heap and heap[0][0] == clock and heap[0][1] == EFFECT:
            heapq.heappop(heap)[3]()
        tracking = self.tracking_mask()
        if tracking != tracking_before:
            self.change_tracking(clock, tracking_before, tracking)

        # Loop writes
        while self.updates and self.updates[0].clock + spec.L_UPDATE == clock:
            self.apply_update(self.updates.popleft(), clock)

        # Effects of records, ticks and tracking changes L_COUNT clocks back
        while self.pending and self.pending[0][0] == clock:
            self.show(self.pending.popleft())

        # Writes at pready, which start a settle before the record of the clock
        while heap and heap[0][0] == clock and heap[0][1] == WRITE:
            acc = heapq.heappop(heap)[3]
            acc.expect_error = not self.judge_write(acc, clock)
            acc.expect = None

        # Beats and the tick
        beats = self.beats
        while beats and beats[0][0] == clock:
            _clock, last, data = beats.popleft()
            self.frame(clock, last, data)
        if clock & (spec.TICK_PERIOD - 1) == spec.TICK_PERIOD - 1 and tracking:
            self.tick(clock)

        self.finish(clock)
        self.done = clock

    def finish(self, clock):
        if self.strobe_mask:
            codes = tuple(channel.accumulator >> spec.FRACTION_BITS for channel in self.channels)
            self.strobes.append((clock, self.strobe_mask, codes))
        level = int(bool(self.sticky & self.ctrl & spec.STICKY))
        if level != self.irq:
            self.irq = level
            self.irq_changes.append((clock + 1, level))
        entry = self.entry
        if entry is not None:
            self.entry = None
            shown = {index: self.channels[index].snapshot() for index in entry[1]}
            self.pending.append((clock + spec.L_COUNT, entry[0], shown, entry[2]))

    # Changes that show L_COUNT clocks late
    def late(self):
        if self.entry is None:
            self.entry = [[0] * len(spec.COUNTERS), set(), 0]
        return self.entry

    def count(self, index, amount=1):
        self.counts[index] = (self.counts[index] + amount) & spec.COUNTER_MASK
        self.late()[0][index] += amount

    def touch(self, channel):
        self.late()[1].add(channel)

    def set_sticky(self, bits):
        self.late()[2] |= bits

    def show(self, item):
        _clock, deltas, shown, sticky = item
        visible = self.visible
        for index, amount in enumerate(deltas):
            if amount:
                visible[index] = (visible[index] + amount) & spec.COUNTER_MASK
        for index, view in shown.items():
            self.views[index] = view
        self.sticky |= sticky

    # Control
    def tracking_mask(self):
        return self.track if self.ctrl & spec.CTRL_ENABLE else 0

    def change_tracking(self, clock, before, after):
        for index in range(spec.CHANNELS):
            bit = 1 << index
            if (before ^ after) & bit == 0:
                continue
            channel = self.channels[index]
            self.touch(index)
            if after & bit:
                channel.tracking = True
                channel.left = channel.right = 0
                channel.run = 0
                channel.ticks = 0
                channel.locked = channel.timed_out = channel.guard = False
            else:
                channel.tracking = False
                self.discard(clock, channel)
                channel.ticks = 0
                update = channel.update
                if update is not None and update.clock < clock < update.clock + spec.L_UPDATE:
                    update.cancelled = True

    def discard(self, clock, channel):
        if channel.left or channel.right:
            self.discarded += channel.left + channel.right
            self.discard_clock = clock
        channel.left = channel.right = 0

    # Records
    def frame(self, clock, last, data):
        state = self.frame_state
        if state == 0:
            if last:
                self.frame_error(clock)
            else:
                self.held_beat = data
                self.frame_state = 1
        elif state == 1:
            if last:
                self.frame_state = 0
                self.record(clock, self.held_beat, data)
            else:
                self.frame_error(clock)
                self.frame_state = 2
        elif last:
            self.frame_state = 0

    def frame_error(self, clock):
        if self.ctrl & spec.CTRL_ENABLE:
            self.frame_errors += 1
            self.count(9)
            self.set_sticky(spec.FRAME_ERROR)

    def record(self, clock, first, second):
        if not self.ctrl & spec.CTRL_ENABLE:
            return
        self.records += 1
        self.count(0)
        index = first >> 56 & 0xF
        channel = self.channels[index]
        settings = self.settings
        if not channel.tracking or not settings["CLASS_MASK"] >> (first >> 85 & 3) & 1 \
                or first >> 88 & settings["FLAG_REJECT_MASK"]:
            return
        self.count(1)
        if channel.settle_start is not None and channel.settle_start < clock < channel.settle_end:
            self.count(2)
            return
        energy = second >> 64 & 0xFFFFFFFF
        if energy & 0x80000000:
            energy -= 1 << 32
        limits = self.channel_settings[index]
        peak = limits["PEAK"]
        if peak & 0x80000000:
            peak -= 1 << 32
        half = limits["HALF_WIDTH"]
        if peak - half <= energy < peak:
            channel.left += 1
        elif peak <= energy < peak + half:
            channel.right += 1
        else:
            self.count(3)
            return
        self.count(4)
        self.touch(index)
        if channel.left + channel.right >= 1 << settings["BATCH_LOG2"]:
            self.batch_end(clock, index, channel)

    def batch_end(self, clock, index, channel):
        settings = self.settings
        left, right = channel.left, channel.right
        channel.last_left, channel.last_right = left, right
        channel.batches = (channel.batches + 1) & spec.BATCHES_MASK
        self.count(5)
        self.batched += left + right
        channel.left = channel.right = 0
        channel.ticks = 0
        channel.timed_out = False
        self.batch_ends |= 1 << index
        imbalance = right - left
        if channel.guard:
            return
        if abs(imbalance) <= settings["DEADBAND"]:
            channel.locked = True
            channel.run = 0
            return
        channel.locked = False
        sign = 1 if imbalance > 0 else 0
        if channel.run == 0 or sign != channel.run_sign:
            channel.run = 1
            channel.run_sign = sign
        else:
            channel.run = min(channel.run + 1, spec.RUN_MAX)
        if settings["RUN_LIMIT"] and channel.run >= settings["RUN_LIMIT"]:
            channel.guard = True
            self.count(7)
            self.set_sticky(spec.LOST)
            return
        limits = self.channel_settings[index]
        frozen = (settings["LOOP_GAIN"], settings["LOOP_SHIFT"], settings["MAX_STEP"], settings["POLARITY"],
                  limits["CODE_MIN"], limits["CODE_MAX"])
        update = Update(clock, index, imbalance, frozen)
        channel.update = update
        self.updates.append(update)
        channel.settle_start = clock
        channel.settle_end = clock + settings["SETTLE"]

    def tick(self, clock):
        timeout = self.settings["TIMEOUT"]
        for index, channel in enumerate(self.channels):
            if not channel.tracking or self.batch_ends >> index & 1:
                continue
            channel.ticks = (channel.ticks + 1) & spec.TICKS_MASK
            self.touch(index)
            if timeout and channel.ticks >= timeout:
                self.discard(clock, channel)
                channel.run = 0
                channel.locked = False
                channel.timed_out = True
                channel.ticks = 0
                self.count(8)
                self.set_sticky(spec.TIMEOUT_BIT)

    # Loop
    def apply_update(self, update, clock):
        index = update.channel
        channel = self.channels[index]
        if channel.update is update:
            channel.update = None
        if update.cancelled:
            return
        gain, shift, max_step, polarity, code_min, code_max = update.settings
        change = loop_step(update.imbalance, gain, shift, max_step, polarity)
        old = channel.accumulator
        new, clamped = clamp_move(old, change, code_min, code_max)
        channel.accumulator = new
        channel.at_limit = clamped
        if clamped:
            self.sticky |= spec.LIMIT
        if new >> spec.FRACTION_BITS != old >> spec.FRACTION_BITS:
            index_updates = spec.COUNTER_INDEX["UPDATES"]
            self.counts[index_updates] = (self.counts[index_updates] + 1) & spec.COUNTER_MASK
            self.visible[index_updates] = (self.visible[index_updates] + 1) & spec.COUNTER_MASK
            self.code_changed(index, clock)

    def code_changed(self, index, clock):
        self.strobe_mask |= 1 << index
        code = self.channels[index].accumulator >> spec.FRACTION_BITS
        history = self.code_history[index]
        if history[-1][0] == clock:
            history[-1] = (clock, code)
        else:
            history.append((clock, code))
            self.code_clocks[index].append(clock)

    # Registers
    def judge_write(self, acc, clock):
        """Apply a write at pready; False when it is refused."""
        address = acc.address
        strobe = acc.strobe
        judged = strobe if strobe else 0xF
        if not spec.is_mapped(address):
            return False
        if address in (spec.ID, spec.VERSION) or spec.COUNTER_BASE <= address < spec.COUNTER_END:
            return False
        if address == spec.CTRL:
            value = spec.merge(self.ctrl, acc.data, strobe) & spec.CTRL_BITS
            self.later(clock, self.set_ctrl, value)
            return True
        if address == spec.TRACK:
            value = spec.merge(self.track, acc.data, strobe) & spec.TRACK_BITS
            self.later(clock, self.set_track, value)
            return True
        if address == spec.STATUS:
            bits = acc.data & spec.byte_mask(strobe) & spec.STICKY
            if bits:
                self.later(clock, self.clear_sticky, bits)
            return True
        if address in spec.GLOBAL_BY_OFFSET:
            if self.ctrl & spec.CTRL_ENABLE:
                return False
            name = spec.GLOBAL_BY_OFFSET[address][0]
            value = spec.clamp_global(name, spec.merge(self.settings[name], acc.data, strobe))
            self.later(clock, self.set_global, (name, value))
            return True
        index, offset = spec.channel_of(address)
        if offset in (spec.LAST, spec.COUNT, spec.STATE, spec.BATCHES):
            return False
        if self.track >> index & 1:
            return False
        limits = self.channel_settings[index]
        channel = self.channels[index]
        if offset == spec.CODE:
            code = spec.merge(channel.accumulator >> spec.FRACTION_BITS, acc.data, judged) & spec.CODE_MASK
            if not limits["CODE_MIN"] <= code <= limits["CODE_MAX"]:
                return False
            if strobe:
                channel.settle_start = clock
                channel.settle_end = clock + self.settings["SETTLE"]
                self.touch(index)
                self.later(clock, self.load_code, (index, code))
            return True
        name, width = spec.CHANNEL_SETTING_BY_OFFSET[offset]
        value = spec.merge(limits[name], acc.data, judged) & ((1 << width) - 1)
        if offset == spec.CODE_MIN and value > limits["CODE_MAX"]:
            return False
        if offset == spec.CODE_MAX and limits["CODE_MIN"] > value:
            return False
        if strobe:
            self.later(clock, self.set_channel_setting, (index, name, value))
        return True

    def later(self, clock, action, argument):
        """Run an action at the start of the clock after pready, when the write takes effect."""
        self.push(clock + 1, EFFECT, lambda: action(argument))

    def set_ctrl(self, value):
        self.ctrl = value

    def set_track(self, value):
        self.track = value

    def clear_sticky(self, bits):
        self.sticky &= ~bits

    def set_global(self, item):
        name, value = item
        if name == "BATCH_LOG2" and value != self.settings[name] and self.counts[spec.COUNTER_INDEX["WINDOWED"]]:
            self.batch_log2_changed = True
        self.settings[name] = value

    def set_channel_setting(self, item):
        index, name, value = item
        self.channel_settings[index][name] = value

    def load_code(self, item):
        index, code = item
        channel = self.channels[index]
        channel.accumulator = code << spec.FRACTION_BITS
        channel.at_limit = False
        self.code_changed(index, self.now)

    def judge_read(self, acc, clock):
        if not spec.is_mapped(acc.address):
            acc.expect_error = True
            acc.expect = 0
            return
        acc.expect_error = False
        acc.expect = self.read_value(acc.address, clock - 1)

    def read_value(self, address, clock):
        """Read data of an address from the register contents of a clock (pready one later).

        Counters and the late channel words are those the model holds now, so this is
        right only while the model stands at that clock.
        """
        if address == spec.ID:
            return spec.ID_VALUE
        if address == spec.VERSION:
            return spec.VERSION_VALUE
        if address == spec.CTRL:
            return self.ctrl
        if address == spec.STATUS:
            return self.sticky | (spec.ENABLED if self.ctrl & spec.CTRL_ENABLE else 0)
        if address == spec.TRACK:
            return self.track
        if address in spec.GLOBAL_BY_OFFSET:
            return self.settings[spec.GLOBAL_BY_OFFSET[address][0]]
        counter = spec.counter_of(address)
        if counter is not None:
            if counter[1]:
                return self.holding
            value = self.visible[spec.COUNTER_INDEX[counter[0]]]
            self.holding = value >> 32
            return value & 0xFFFFFFFF
        index, offset = spec.channel_of(address)
        channel = self.channels[index]
        if offset in spec.CHANNEL_SETTING_BY_OFFSET:
            return self.channel_settings[index][spec.CHANNEL_SETTING_BY_OFFSET[offset][0]]
        if offset == spec.CODE:
            accumulator = channel.accumulator
            return accumulator >> spec.FRACTION_BITS | (accumulator & 0xFF) << 16
        view = self.views[index]
        if offset == spec.LAST:
            return view[11] | view[12] << 16
        if offset == spec.COUNT:
            return view[9] | view[10] << 16
        if offset == spec.BATCHES:
            return view[13]
        return state_word(view, clock - spec.L_COUNT, channel.at_limit)

    # Results
    def code(self, channel):
        return self.channels[channel].accumulator >> spec.FRACTION_BITS

    def accumulator(self, channel):
        return self.channels[channel].accumulator

    def code_at(self, channel, clock):
        """Code on gain_code in a clock the model has reached."""
        if clock > self.done:
            raise ValueError(f"code at clock {clock} asked before the model advanced there ({self.done})")
        position = bisect.bisect_right(self.code_clocks[channel], clock) - 1
        return self.code_history[channel][max(position, 0)][1]

    def counters(self):
        """Every counter after all events so far, as it shows L_COUNT clocks later."""
        return dict(zip(spec.COUNTERS, self.counts))

    def channel_state(self, index):
        channel = self.channels[index]
        return {
            "tracking": channel.tracking,
            "settling": channel.settling(self.done),
            "locked": channel.locked,
            "at_limit": channel.at_limit,
            "no_peak": channel.guard or channel.timed_out,
            "guard": channel.guard,
            "timed_out": channel.timed_out,
            "run_sign": channel.run_sign,
            "run": channel.run,
            "ticks": channel.ticks,
            "left": channel.left,
            "right": channel.right,
            "last_left": channel.last_left,
            "last_right": channel.last_right,
            "batches": channel.batches,
            "code": channel.accumulator >> spec.FRACTION_BITS,
            "fraction": channel.accumulator & 0xFF,
            "accumulator": channel.accumulator,
            "settle_start": channel.settle_start,
            "settle_end": channel.settle_end,
            "state": state_word(channel.snapshot(), self.done, channel.at_limit),
        }

    def under_way(self):
        return sum(channel.left + channel.right for channel in self.channels)

    def run(self, beats, accesses, end_clock):
        """Feed a whole segment in clock order and advance through end_clock or the last input.

        An access that reset abandoned (abandoned set) has no effect, so it is left out and stays unjudged.
        """
        for clock, last, data in beats:
            self.deliver(clock, last, data)
        accesses = [acc for acc in accesses if not getattr(acc, "abandoned", False)]
        for acc in sorted(accesses, key=lambda item: item.ready):
            self.access(acc)
        last_input = max([beats[-1][0] if beats else -1] + [acc.ready for acc in accesses])
        self.advance(max(end_clock, last_input))
        return self


def run(beats, accesses, end_clock):
    """Model of a whole segment: beats as (clock, last, data), accesses as Access, run through end_clock."""
    return GainModel().run(beats, accesses, end_clock)
