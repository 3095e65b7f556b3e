"""Transaction-level model of the whole block, driven by stim.hex and cmds.txt."""

import bisect
import concurrent.futures
import multiprocessing
import os

import numpy as np

from . import channel as channel_model
from . import processor
from . import spec

# Clocks between an input sample and the counter or status stage that reflects it
STATUS_LAG = 24
STOP_FLIGHT = 5
DRAIN_CLOCKS = 3000
PROCESSOR_SPREAD = channel_model.RELEASE_SPREAD + 24


def model_jobs():
    """Worker processes for the channel models, SLK_MODEL_JOBS or the processor count."""
    wanted = os.environ.get("SLK_MODEL_JOBS")
    if wanted:
        return max(1, int(wanted))
    return min(8, os.cpu_count() or 1)


def run_channel(job):
    """Channel model and its closed events for one lane of a segment."""
    channel, data, valid, over, inputs = job
    model = channel_model.ChannelModel(channel, data.tolist(), valid.tolist(), over.tolist(), inputs).run()
    model.events = channel_model.build_events(model)
    return model


class Schedule:
    """Commands with their start clocks, split into reset segments."""

    def __init__(self, commands):
        self.segments = [[]]
        self.reset_lengths = []
        self.end_clock = None
        clock = 0
        for wanted, op, args, line in commands:
            start = max(wanted, clock)

            # The power-up reset comes before clock 0 and leaves the schedule as it is
            if op == "POWERUP":
                continue
            if op == "RESET":
                self.segments[-1].append((start, op, args, line))
                self.reset_lengths.append(args[0] if args else 1)
                self.segments.append([])
                clock = 0
                continue
            self.segments[-1].append((start, op, args, line))
            if op in ("W", "WE", "R", "RE", "RL"):
                clock = start + 4
            elif op == "SYNC":
                clock = start + (1 if args else 8)
            elif op == "READY":
                clock = start + 1
            elif op == "END":
                clock = start
                self.end_clock = start
            else:
                raise ValueError(f"cmds.txt:{line}: unknown op {op}")
        if self.end_clock is None:
            raise ValueError("cmds.txt has no END")


def decode(address):
    """Register kind of an address, or None when it is not mapped."""
    if address & 3:
        return None
    if address < 0x30:
        return ("global", address)
    if spec.REG_FRACTION_TABLE <= address < spec.REG_FRACTION_TABLE + 4 * 64:
        return ("fraction", (address - spec.REG_FRACTION_TABLE) // 4)
    if spec.REG_THRESHOLD <= address < spec.REG_THRESHOLD + 4 * 32 * spec.NUM_CHANNELS:
        return ("threshold", (address - spec.REG_THRESHOLD) // 4)
    if spec.CHANNEL_BASE <= address < spec.CHANNEL_BASE + spec.CHANNEL_STRIDE * spec.NUM_CHANNELS:
        channel = (address - spec.CHANNEL_BASE) // spec.CHANNEL_STRIDE
        offset = (address - spec.CHANNEL_BASE) % spec.CHANNEL_STRIDE
        if offset in spec.CHANNEL_FIELDS:
            return ("shadow", channel, offset)
        if offset - spec.ACTIVE_OFFSET in spec.CHANNEL_FIELDS:
            return ("active", channel, offset - spec.ACTIVE_OFFSET)
        if offset in (spec.CH_BASELINE_STATUS, spec.CH_NOISE_STATUS, spec.CH_STUCK, spec.CH_CHANNEL_STATUS):
            return ("status", channel, offset)
        if offset in spec.COUNTER_OFFSETS.values():
            return ("counter", channel, offset)
    return None


READ_ONLY_GLOBALS = (spec.REG_ID, spec.REG_VERSION, spec.REG_SNAP_NOW_LO, spec.REG_SNAP_NOW_HI)


def write_is_error(kind, strobe):
    if kind is None:
        return True
    if kind[0] == "global" and kind[1] in READ_ONLY_GLOBALS:
        return True
    if kind[0] in ("active", "counter"):
        return True
    if kind[0] == "status" and kind[2] != spec.CH_STUCK:
        return True
    if kind[0] == "threshold" and strobe != 0xF:
        return True
    return False


def byte_mask(strobe):
    mask = 0
    for byte in range(4):
        if strobe >> byte & 1:
            mask |= 0xFF << (8 * byte)
    return mask


class Expectation:
    """What a logged read may return."""

    def __init__(self, kind, value=None, mask=0xFFFFFFFF, values=None, low=None, high=None, note=""):
        self.kind = kind
        self.value = value
        self.mask = mask
        self.values = values
        self.low = low
        self.high = high
        self.note = note

    def accepts(self, data):
        if self.kind == "exact":
            return (data & self.mask) == (self.value & self.mask)
        if self.kind == "set":
            return any((data & self.mask) == (value & self.mask) for value in self.values)
        if self.kind == "range":
            return self.low <= data <= self.high
        return True

    def describe(self):
        if self.kind == "exact":
            return f"0x{self.value & self.mask:08x} (mask 0x{self.mask:08x})"
        if self.kind == "set":
            shown = sorted({value & self.mask for value in self.values})
            text = ", ".join(f"0x{value:08x}" for value in shown[:6])
            return f"one of {text}{' ...' if len(shown) > 6 else ''} (mask 0x{self.mask:08x})"
        if self.kind == "range":
            return f"{self.low} to {self.high}"
        return "any"


class Segment:
    """One reset segment: register timelines, channel models and expected output."""

    def __init__(self, index, actions, data, valid, over, length):
        self.index = index
        self.actions = actions
        self.length = length
        self.data = data
        self.valid = valid
        self.over = over
        self.notes = []


class BlockModel:
    """Runs every segment of a case and collects records, reads and counter bounds."""

    def __init__(self, data, valid, over, commands, channels=spec.NUM_CHANNELS, verbose=True):
        self.schedule = Schedule(commands)
        self.stim = (data, valid, over)
        self.channels = channels
        self.verbose = verbose
        self.segments = []

    def log(self, text):
        if self.verbose:
            print(f"model: {text}", flush=True)

    def lane_window(self, length):
        data, valid, over = self.stim
        lines = data.shape[1]
        if length <= lines:
            return data[:, :length], valid[:, :length], over[:, :length]
        pad = length - lines
        data = np.concatenate([data, np.repeat(data[:, -1:], pad, axis=1)], axis=1)
        valid = np.concatenate([valid, np.ones((valid.shape[0], pad), dtype=bool)], axis=1)
        over = np.concatenate([over, np.repeat(over[:, -1:], pad, axis=1)], axis=1)
        return data, valid, over

    def run(self):
        count = len(self.schedule.segments)
        for index, actions in enumerate(self.schedule.segments):
            last = index == count - 1
            if last:
                length = self.schedule.end_clock + DRAIN_CLOCKS
            else:
                length = actions[-1][0]
            self.log(f"segment {index}: {length} clocks, {len(actions)} commands")
            data, valid, over = self.lane_window(length)
            segment = Segment(index, actions, data, valid, over, length)
            segment.final = last
            self.run_segment(segment)
            self.segments.append(segment)
        return self

    # Register writes into timelines
    def build_timelines(self, segment):
        length = segment.length
        channels = self.channels
        inputs = [channel_model.ChannelInputs(length) for _ in range(channels)]
        shadow_words = [{offset: spec.pack_channel_register(offset, spec.default_config())
                         for offset in spec.CHANNEL_FIELDS} for _ in range(channels)]
        run_changes = [(0, 0)]
        enable_changes = [(0, 0)]
        fraction = list(range(64))
        banks = [[[] for _ in range(32 * spec.NUM_CHANNELS)] for _ in range(2)]
        swaps = []
        bin_base = [(0, spec.BIN_BASE_RESET)]
        sync_value = 0
        sync_values = [(0, 0)]
        sync_arms = []
        status_clears = []
        snapshots = []
        syncs = []
        reads = []
        readies = []
        active_bank = 0
        end = None
        for start, op, args, line in segment.actions:
            if op in ("W", "WE"):
                address, value = args[0], args[1]
                strobe = args[2] if len(args) > 2 else 0xF
                effect = start + 4
                kind = decode(address)
                error = write_is_error(kind, strobe)
                if error != (op == "WE"):
                    segment.notes.append(f"cmds.txt:{line}: {op} 0x{address:04x} is "
                                         f"{'an error' if error else 'legal'} by the specification")
                if error:
                    continue
                mask = byte_mask(strobe)
                if kind[0] == "global":
                    register = kind[1]
                    if register == spec.REG_CONTROL and strobe & 1:
                        run_changes.append((effect, value & 1))
                    elif register == spec.REG_ENABLE:
                        old = enable_changes[-1][1]
                        new = (old & ~mask) | (value & mask)
                        enable_changes.append((effect, new & ((1 << channels) - 1)))
                    elif register == spec.REG_APPLY:
                        for ch in range(channels):
                            if (value & mask) >> ch & 1:
                                inputs[ch].apply_requests.append(effect)
                    elif register == spec.REG_COMMAND and strobe & 1:
                        if value & (spec.COMMAND_SNAPSHOT | spec.COMMAND_SNAPSHOT_CLEAR):
                            snapshots.append((effect - 1, bool(value & spec.COMMAND_SNAPSHOT_CLEAR)))
                        if value & spec.COMMAND_SWAP:
                            active_bank ^= 1
                            swaps.append((effect, active_bank))
                        if value & spec.COMMAND_SYNC_ARM:
                            sync_arms.append(effect)
                    elif register == spec.REG_STATUS and strobe & 1:
                        status_clears.append((effect, value & (spec.STATUS_SYNC_MISSED | spec.STATUS_SYNC_LOADED)))
                    elif register == spec.REG_BIN_BASE and strobe & 1:
                        bin_base.append((effect, min(value & 0x1F, spec.BIN_BASE_MAX)))
                    elif register == spec.REG_SYNC_VALUE_LO:
                        sync_value = (sync_value & ~mask) | (value & mask)
                        sync_values.append((effect, sync_value))
                    elif register == spec.REG_SYNC_VALUE_HI:
                        high = (sync_value >> 32) & 0xFFFF
                        high = ((high & ~mask) | (value & mask)) & 0xFFFF
                        sync_value = (sync_value & 0xFFFFFFFF) | (high << 32)
                        sync_values.append((effect, sync_value))
                elif kind[0] == "fraction":
                    if strobe & 1:
                        fraction = list(fraction)
                        fraction[kind[1]] = value & 0x3F
                        for ch in range(channels):
                            inputs[ch].fraction_tables.append((effect, fraction))
                elif kind[0] == "threshold":
                    banks[active_bank ^ 1][kind[1]].append((effect, value & 0xFFFFFFFF))
                elif kind[0] == "shadow":
                    ch, offset = kind[1], kind[2]
                    if ch >= channels:
                        continue
                    word = (shadow_words[ch][offset] & ~mask) | (value & mask)
                    config = inputs[ch].shadow[-1][1]
                    config = dict(config)
                    spec.unpack_channel_register(offset, word, config)
                    shadow_words[ch][offset] = spec.pack_channel_register(offset, config)
                    inputs[ch].shadow.append((effect, config))
                elif kind[0] == "status":
                    ch = kind[1]
                    if ch < channels:
                        inputs[ch].stuck_clears.append((effect, value & mask & 0x3FFF,
                                                        ((value & mask) >> 16) & 0x3FFF))
            elif op in ("R", "RE", "RL"):
                reads.append((start, op, args, line))
            elif op == "SYNC":
                syncs.append(start + (args[0] if args else 0))
            elif op == "READY":
                readies.append((start, args[0]))
            elif op == "END":
                end = start

        run = np.zeros(length, dtype=bool)
        enable = np.zeros((channels, length), dtype=np.int64)
        for effect, value in run_changes:
            run[min(effect, length):] = bool(value)
        for effect, value in enable_changes:
            for ch in range(channels):
                enable[ch, min(effect, length):] = value >> ch & 1
        for ch in range(channels):
            inputs[ch].run = run.tolist()
            inputs[ch].enable = [bool(value) for value in enable[ch]]
        segment.inputs = inputs
        segment.run_changes = run_changes
        segment.enable_changes = enable_changes
        segment.run = run
        segment.enable = enable
        segment.banks = banks
        segment.swaps = swaps
        segment.bin_base = bin_base
        segment.sync_values = sync_values
        segment.sync_arms = sync_arms
        segment.status_clears = status_clears
        segment.snapshots = snapshots
        segment.syncs = syncs
        segment.reads = reads
        segment.readies = readies
        segment.end = end
        segment.fraction_tables = inputs[0].fraction_tables if channels else []

    def run_segment(self, segment):
        self.build_timelines(segment)
        jobs = [(ch, segment.data[ch], segment.valid[ch], segment.over[ch], segment.inputs[ch])
                for ch in range(self.channels)]
        workers = min(model_jobs(), len(jobs))
        if workers > 1:
            with concurrent.futures.ProcessPoolExecutor(workers, mp_context=multiprocessing.get_context("fork")) as pool:
                segment.models = list(pool.map(run_channel, jobs))
        else:
            segment.models = [run_channel(job) for job in jobs]
        for ch, model in enumerate(segment.models):
            lost = sum(1 for event in model.events if event["lost"])
            self.log(f"segment {segment.index} channel {ch}: {len(model.triggers)} triggers, "
                     f"{len(model.rejects)} rejected, {lost} lost, {len(model.marks)} pile-up marks")
        self.resolve_sync(segment)
        self.build_records(segment)

    # Time base
    def resolve_sync(self, segment):
        in_flight = []
        for model in segment.models:
            for reject in model.rejects:
                in_flight.append((reject["onset"], reject["end"]))
            for trigger in model.triggers:
                if trigger["lost"]:
                    in_flight.append((trigger["onset"], trigger["end"] + spec.L_DEC))
                else:
                    in_flight.append((trigger["onset"], trigger["reference"] + spec.L_REL + 64))

        # A running channel counts as in flight, as every sample may start an arm, and so does
        # its last armable sample in the STOP_FLIGHT clocks after RUN or ENABLE clears, while it
        # passes the conditioner's input register and the arming step. The first STOP_FLIGHT
        # clocks with RUN = 0 are in flight whatever ENABLE is. An ENABLE bit that clears while
        # RUN is 0 adds nothing, as the channel had no armable sample.
        last = segment.length - 1
        running = segment.run & (segment.enable != 0).any(axis=0)
        edges = np.flatnonzero(np.diff(np.concatenate(([0], running.astype(np.int8), [0]))))
        for low, high in zip(edges[0::2], edges[1::2] - 1):
            in_flight.append((int(low), min(int(high) + STOP_FLIGHT, last)))
        for fall in np.flatnonzero(segment.run[:-1] & ~segment.run[1:]) + 1:
            in_flight.append((int(fall), min(int(fall) + STOP_FLIGHT - 1, last)))
        in_flight.sort()
        segment.in_flight = in_flight
        loads = []
        segment.sync_events = []
        arms = sorted(segment.sync_arms)
        armed_until_used = []
        armed = False
        arm_index = 0
        for edge in sorted(segment.syncs):
            decision = edge + 2
            while arm_index < len(arms) and arms[arm_index] <= decision:
                armed = True
                armed_until_used.append(arms[arm_index])
                arm_index += 1
            if not armed:
                continue
            armed = False
            run_bit = bool(segment.run[decision]) if decision < segment.length else False
            busy = any(low <= decision <= high for low, high in in_flight)
            near = any(low - 64 <= decision <= high + 64 for low, high in in_flight)
            value = value_at(segment.sync_values, decision)
            if not run_bit and not busy:
                loads.append((edge, value))
                segment.sync_events.append((decision, "loaded", near))
            else:
                segment.sync_events.append((decision, "missed", near and not run_bit))
        segment.loads = loads

    def now(self, segment, clock):
        value = clock
        for edge, load in segment.loads:
            if clock >= edge + 3:
                value = load + (clock - edge)
        return value & spec.TIME_MASK

    def sync_epoch(self, segment, clock):
        return sum(1 for edge, _load in segment.loads if clock >= edge + 3)

    # Processor and merger
    def bank_state(self, segment, clock):
        active = 0
        valid = False
        for effect, bank in segment.swaps:
            if effect <= clock:
                active = bank
                valid = True
        return active, valid

    def threshold_word(self, segment, bank, index, clock):
        word = None
        for effect, value in segment.banks[bank][index]:
            if effect <= clock:
                word = value
        return word

    def process_at(self, segment, event, clock, fraction):
        trigger = event["trigger"]
        bank, valid = self.bank_state(segment, clock)
        base = value_at(segment.bin_base, clock)
        unknown = []

        def table(index):
            word = self.threshold_word(segment, bank, index, clock)
            if word is None:
                unknown.append(index)
                return 0, 0
            return word & 0xFFFF, word >> 16

        fields = processor.process(event["channel"], event["short"], event["tail"], event["total"],
                                   event["flags"], base, table, valid)
        ts_clock = trigger["reference"]
        record = {
            "ts": self.now(segment, ts_clock), "frac": fraction, "channel": event["channel"],
            "bank": bank, "epoch": self.sync_epoch(segment, ts_clock), "ts_clock": ts_clock,
            "onset": trigger["onset"], "event": event,
        }
        record.update(fields)
        if unknown:
            record["class_unknown"] = True
        return record

    def build_records(self, segment):
        records = []
        for model in segment.models:
            uncertain = model.uncertain
            for event in model.events:
                if event["lost"]:
                    continue
                trigger = event["trigger"]
                early = trigger["last_gate"] + spec.L_LOOK
                late = early + PROCESSOR_SPREAD
                variants = []
                for fraction in {trigger["fraction"], trigger["fraction_late"]}:
                    for clock in (early, late):
                        variants.append(self.process_at(segment, event, clock, fraction))
                primary = self.process_at(segment, event, early + 8, trigger["fraction"])
                alternatives = [variant for variant in variants
                                if any(variant[name] != primary[name] for name in spec.RECORD_FIELDS)]
                primary["alternatives"] = alternatives
                primary["optional"] = any(low <= trigger["onset"] <= high for low, high, _ in uncertain)
                primary["lost_uncertain"] = trigger["lost_uncertain"]
                records.append(primary)
            for event in model.events:
                if event["lost"] and event["trigger"]["lost_uncertain"]:
                    segment.notes.append(f"channel {model.channel}: loss of trigger at onset "
                                         f"{event['trigger']['onset']} depends on queue timing")
        records.sort(key=lambda record: (record["epoch"], record["ts"], record["frac"], record["channel"]))
        segment.records = records


def value_at(changes, clock):
    value = changes[0][1]
    for effect, new in changes:
        if effect <= clock:
            value = new
    return value


def count_between(times, low, high):
    """Number of sorted times in [low, high]."""
    return bisect.bisect_right(times, high) - bisect.bisect_left(times, low)
