"""Top-level test cases: python -m slk_model.cases <name> <outdir>."""

import argparse
import json
import os
import sys

import numpy as np

from . import channel as channel_model
from . import files
from . import generator as gen
from . import spec

RATE_PER_SAMPLE = 1e6 * gen.SAMPLE_NS * 1e-9
FRACTION_TABLE_FILE = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases",
                                   "fraction_table_2ns.txt")
ALL_CHANNELS = (1 << spec.NUM_CHANNELS) - 1


def log(text):
    print(f"cases: {text}", flush=True)


def load_fraction_table(path=FRACTION_TABLE_FILE):
    values = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                values.append(int(line, 0))
    if len(values) != 64:
        raise ValueError(f"{path}: expected 64 entries")
    return values


def class_thresholds(bin_value, variant=0):
    """LOW and HIGH of one bin; the ambiguous band narrows with energy."""
    gamma_ratio, neutron_ratio = 0.05, 0.19
    middle = (gamma_ratio + neutron_ratio) / 2 + 0.004 * variant
    half = max(0.004, 0.05 - 0.002 * bin_value)
    low = int(round((middle - half) * 65536))
    high = int(round((middle + half) * 65536))
    return low, high


class Case:
    """Stimulus, commands and metadata of one case."""

    def __init__(self, name, length, seed, channels=spec.NUM_CHANNELS, noise=4.0):
        self.name = name
        self.stim = gen.Stimulus(length, seed, noise=noise)
        self.cmds = files.CommandWriter()
        self.meta = {"name": name, "seed": seed, "length": length}
        self.length = length
        self.words = None

    def lane_words(self):
        """Quantized lanes, drawn once because every draw adds fresh noise."""
        if self.words is None:
            self.words = self.stim.lanes_words()
        return self.words

    # Setup steps
    def configure(self, channel, config):
        for offset, word in spec.config_words(config):
            self.cmds.write(spec.channel_address(channel, offset), word)

    def apply(self, mask):
        self.cmds.write(spec.REG_APPLY, mask)

    def load_thresholds(self, channels, variant=0):
        for ch in channels:
            for bin_value in range(32):
                low, high = class_thresholds(bin_value, variant)
                self.cmds.write(spec.REG_THRESHOLD + 4 * (32 * ch + bin_value), low | high << 16)

    def swap(self):
        self.cmds.write(spec.REG_COMMAND, spec.COMMAND_SWAP)

    def load_fraction_table(self, table):
        for index, value in enumerate(table):
            self.cmds.write(spec.REG_FRACTION_TABLE + 4 * index, value)

    def configure_all(self, channels, config):
        """Load one configuration into the shadow of every channel and apply it."""
        for ch in channels:
            self.configure(ch, config)
        self.apply(sum(1 << ch for ch in channels))

    def start(self, channels, thresholds=True, run=True):
        mask = sum(1 << ch for ch in channels)
        self.cmds.at(4).write(spec.REG_ENABLE, mask)
        if thresholds:
            self.load_thresholds(channels)
            self.swap()
        if run:
            self.cmds.write(spec.REG_CONTROL, 1)

    def snapshot_reads(self, channels, clear=False):
        self.cmds.write(spec.REG_COMMAND, spec.COMMAND_SNAPSHOT_CLEAR if clear else spec.COMMAND_SNAPSHOT)
        self.cmds.read_log(spec.REG_SNAP_NOW_LO)
        self.cmds.read_log(spec.REG_SNAP_NOW_HI)
        for ch in channels:
            for offset in sorted(spec.COUNTER_OFFSETS.values()):
                self.cmds.read_log(spec.channel_address(ch, offset))

    def finish(self, channels, at):
        self.cmds.at(at)
        self.cmds.write(spec.REG_CONTROL, 0)
        self.cmds.wait(1200)
        self.cmds.read_log(spec.REG_STATUS)
        self.snapshot_reads(channels)
        self.cmds.end()

    def save(self, outdir):
        os.makedirs(outdir, exist_ok=True)
        data, valid, over = self.lane_words()
        files.write_stim(os.path.join(outdir, "stim.hex"), data, valid, over)
        self.cmds.save(os.path.join(outdir, "cmds.txt"))
        files.write_truth(os.path.join(outdir, "truth.json"), self.stim.truth())
        self.meta["end"] = self.cmds.clock
        with open(os.path.join(outdir, "case.json"), "w") as handle:
            json.dump(self.meta, handle, indent=1)
        log(f"{self.name}: {self.length} stimulus lines, {len(self.cmds.lines)} commands, "
            f"{len(self.stim.truth())} pulses, END at clock {self.cmds.clock}")


def measurement_config():
    """Channel settings of the figure-of-merit cases, chosen from the pulse shape and the noise.

    The lanes carry 4 LSB rms of white noise, pulses rise in 2 ns (one sample) and decay with
    3.5 ns prompt and 60 ns slow light.
    """
    config = spec.default_config()

    # Threshold at 7 sigma of the two-sample rise difference (4 LSB times the root of 2), so
    # noise never arms, and the smallest pulses of interest (100 LSB) lie 2.5 times above it
    config["threshold"] = 40

    # Smoothing over two samples spans the one-sample edge, and the noise of p is then 2 sigma
    config["pu_smooth"] = 2

    # Hysteresis at 8 times the noise estimate, 4 sigma of p: a single pulse spends some 20
    # samples in TAIL, so a noise mark stays near 0.1 %, and second edges from about 70 LSB
    # on still cross it
    config["pu_k"] = 0x80

    # Gate starts 16 ns before the CFD point, ahead of the leading edge
    config["pre"] = 8

    # Short gate of 40 ns holds the prompt light, more than ten decay times
    config["short"] = 20

    # Tail gate from 24 ns after the CFD point, where the prompt light is below 0.1 %
    config["tail"] = 20

    # Total gate of 400 ns, close to seven slow decay times
    config["long"] = 200

    # Shortest hold-off: the prompt light is gone after 32 ns and a falling pulse cannot arm,
    # so a second pulse from 32 ns on gets its own trigger and flags the first event
    config["holdoff"] = 16

    # Flag an event that follows another within one total gate, which rides on its tail
    config["tail_window"] = 200
    return config


def log_uniform(rng, low, high):
    return float(np.exp(rng.uniform(np.log(low), np.log(high))))


def isolated_train(case, channels, start, stop, spacing, amplitude_range, rng, kinds=(gen.GAMMA, gen.NEUTRON)):
    for ch in channels:
        time = start + rng.uniform(0, spacing)
        while time < stop:
            kind = kinds[int(rng.integers(len(kinds)))]
            case.stim.pulse(ch, time, log_uniform(rng, *amplitude_range), kind)
            time += spacing * rng.uniform(0.8, 1.2)


# Cases
def case_basic(seed):
    case = Case("basic", 24000, seed)
    channels = (0, 1, 2, 5)
    rng = np.random.default_rng(seed)
    case.cmds.at(4).write(spec.REG_ENABLE, sum(1 << ch for ch in channels))
    case.cmds.write(spec.REG_CONTROL, 1)
    case.cmds.ready(50)
    isolated_train(case, channels, 3000, 21000, 1500, (200, 8000), rng)
    # Classes stay invalid until the table is loaded and swapped
    case.cmds.at(9000)
    case.load_thresholds(channels)
    case.swap()
    case.cmds.read_log(spec.REG_STATUS)
    case.finish(channels, 22500)
    return case


def rate_case(name, seed, stall=False):
    length = 70000
    case = Case(name, length, seed)
    channels = range(spec.NUM_CHANNELS)
    case.start(channels)
    case.cmds.ready(50 if not stall else 100)
    for ch in channels:
        case.stim.poisson(ch, 3500, length - 2500, RATE_PER_SAMPLE, (100, 8000))
    if stall:
        case.cmds.at(20000).ready(0)
        case.cmds.at(45000).ready(100)
    case.finish(channels, length - 1500)
    return case


def case_rate(seed):
    return rate_case("rate", seed)


def case_stall(seed):
    return rate_case("stall", seed, stall=True)


def case_pileup_pairs(seed):
    length = 100000
    case = Case("pileup_pairs", length, seed)
    channels = range(spec.NUM_CHANNELS)
    rng = np.random.default_rng(seed)
    case.configure_all(channels, measurement_config())
    case.start(channels)
    for ch in channels:
        time = 3500 + rng.uniform(0, 500)
        while time < length - 3000:
            larger = log_uniform(rng, 500, 8000)
            ratio = log_uniform(rng, 1, 10)
            first, second = (larger, larger / ratio) if rng.uniform() < 0.5 else (larger / ratio, larger)
            separation = rng.uniform(20.0, 200 * gen.SAMPLE_NS)
            kinds = (gen.GAMMA if rng.uniform() < 0.5 else gen.NEUTRON,
                     gen.GAMMA if rng.uniform() < 0.5 else gen.NEUTRON)
            case.stim.pair(ch, time, first, second, separation, kinds)
            time += 1500 + rng.uniform(0, 300)
    case.finish(channels, length - 1500)
    return case


def case_pileup_single(seed):
    length = 100000
    case = Case("pileup_single", length, seed)
    channels = range(spec.NUM_CHANNELS)
    rng = np.random.default_rng(seed)
    case.configure_all(channels, measurement_config())
    case.start(channels)
    isolated_train(case, channels, 3500, length - 3000, 1400, (100, 8000), rng)
    case.finish(channels, length - 1500)
    return case


def case_timing(seed):
    half = 60000
    length = 2 * half
    case = Case("timing", length, seed)
    channels = range(spec.NUM_CHANNELS)
    rng = np.random.default_rng(seed)
    table = load_fraction_table()
    case.load_fraction_table(table)
    case.configure_all(channels, measurement_config())
    case.start(channels)
    for ch in channels:
        time = 3500 + rng.uniform(0, 400)
        while time < half - 2500:
            amplitude = log_uniform(rng, 500, 8000)
            kind = gen.GAMMA if rng.uniform() < 0.5 else gen.NEUTRON
            phase = rng.uniform()
            case.stim.pulse(ch, np.floor(time) + phase, amplitude, kind)
            case.stim.pulse(ch, np.floor(time) + half + phase, amplitude, kind)
            time += 800 + rng.uniform(0, 200)
    # Second half with the identity table
    case.cmds.at(half - 1800).write(spec.REG_CONTROL, 0)
    case.cmds.wait(900)
    case.load_fraction_table(range(64))
    case.cmds.write(spec.REG_CONTROL, 1)
    case.meta["identity_from"] = half - 1000
    case.finish(channels, length - 1500)
    return case


def case_class_agreement(seed):
    length = 120000
    case = Case("class_agreement", length, seed)
    channels = range(spec.NUM_CHANNELS)
    rng = np.random.default_rng(seed)
    case.configure_all(channels, measurement_config())
    case.start(channels)
    isolated_train(case, channels, 3500, length - 3000, 1000, (100, 8000), rng)
    case.finish(channels, length - 1500)
    return case


def first_onset(lane_data, config, start, enable_at=4):
    """Onset and gate start of the first trigger at or after start, from the channel model."""
    length = len(lane_data)
    inputs = channel_model.ChannelInputs(length)
    inputs.shadow = [(0, config)]
    inputs.apply_requests = [0]
    inputs.enable = [t >= enable_at for t in range(length)]
    inputs.run = [True] * length
    model = channel_model.ChannelModel(0, lane_data, [True] * length, [False] * length, inputs).run()
    for trigger in model.triggers:
        if trigger["onset"] >= start:
            return trigger
    return None


def case_gate_edges(seed):
    length = 40000
    case = Case("gate_edges", length, seed, noise=2.0)
    rng = np.random.default_rng(seed)
    late = spec.default_config()
    late["holdoff"] = 16
    late["pre"] = 32
    channels = (0, 1, 2, 3)
    # Channels 0 and 1 keep the default gates, channels 2 and 3 reach back with PRE 32
    for ch in (2, 3):
        case.configure(ch, late)
    case.apply(0xC)
    case.start(channels)
    for ch in channels:
        config = late if ch >= 2 else spec.default_config()
        lane = case.stim.lanes[ch]
        time = 3500.0
        offsets = (-1, 0, 1)
        edges = ("end", "start")
        for edge in edges:
            for offset in offsets:
                amplitude = log_uniform(rng, 1000, 6000)
                lane.add_pulse(time + rng.uniform(), amplitude, gen.GAMMA)
                data, _valid, _over = lane.quantize()
                first = first_onset(data.tolist(), config, int(time) - 5)
                if edge == "end":
                    target = first["gate_start"] + config["long"] - 1 + offset
                    second_arrival = float(target) - 1.0
                else:
                    # Earlier pulse onset at the later event's gate start
                    second_arrival = first["onset"] + config["pre"] + 0.5
                    target = None
                for _attempt in range(6):
                    trial = gen.Lane(length, lane.baseline, lane.noise, np.random.default_rng([seed, ch]))
                    trial.analog = lane.analog.copy()
                    trial.add_pulse(second_arrival, amplitude * 0.5, gen.GAMMA)
                    data, _valid, _over = trial.quantize()
                    second = first_onset(data.tolist(), config, first["end"] + 1)
                    if second is None:
                        second_arrival += 1.0
                        continue
                    if edge == "end":
                        error = second["onset"] - target
                    else:
                        error = (second["gate_start"]) - (first["onset"] - offset)
                    if error == 0:
                        break
                    second_arrival -= error
                lane.add_pulse(second_arrival, amplitude * 0.5, gen.GAMMA)
                time += 1500
    case.meta["review"] = "gate_edges"
    case.finish(channels, length - 1500)
    return case


def case_overrange_stuck(seed):
    length = 80000
    case = Case("overrange_stuck", length, seed)
    channels = (0, 1, 2, 3)
    rng = np.random.default_rng(seed)
    case.start(channels)
    isolated_train(case, channels, 3500, length - 3000, 1200, (300, 20000), rng)
    case.stim.lanes[1].stuck = (2, 1)
    case.stim.lanes[2].stuck = (4, 0)
    for start in range(5000, length - 5000, 4000):
        case.stim.lanes[0].set_over_range(start + int(rng.integers(0, 2000)), int(rng.integers(1, 40)))
        case.stim.lanes[3].set_missing(start + int(rng.integers(0, 2000)), int(rng.integers(1, 30)))
    case.cmds.at(66000)
    for ch in channels:
        case.cmds.read_log(spec.channel_address(ch, spec.CH_STUCK))
    case.cmds.write(spec.channel_address(1, spec.CH_STUCK), 0x3FFF3FFF)
    case.cmds.write(spec.channel_address(2, spec.CH_STUCK), 0x00000010, 0x1)
    case.cmds.read_log(spec.channel_address(1, spec.CH_STUCK))
    case.cmds.read_log(spec.channel_address(2, spec.CH_STUCK))
    case.finish(channels, length - 1500)
    return case


def case_undershoot(seed):
    length = 40000
    case = Case("undershoot", length, seed)
    channels = (0, 1, 2, 3)
    rng = np.random.default_rng(seed)
    config = spec.default_config()
    config["tail_window"] = 300
    for ch in channels:
        case.configure(ch, config)
    case.apply(0xF)
    case.start(channels)
    for ch in channels:
        time = 3500.0
        while time < length - 4000:
            big = log_uniform(rng, 4000, 12000)
            case.stim.pulse(ch, time + rng.uniform(), big, gen.GAMMA, undershoot=1.0)
            delay = rng.uniform(40, 600)
            case.stim.pulse(ch, time + delay, log_uniform(rng, 200, 3000),
                            gen.NEUTRON if rng.uniform() < 0.5 else gen.GAMMA, undershoot=1.0)
            time += 2500
    case.finish(channels, length - 1500)
    return case


def case_tables_under_traffic(seed):
    length = 60000
    case = Case("tables_under_traffic", length, seed)
    channels = range(spec.NUM_CHANNELS)
    case.start(channels)
    for ch in channels:
        case.stim.poisson(ch, 3500, length - 2500, RATE_PER_SAMPLE, (100, 8000))

    # Vary the back-pressure, slow enough to stall but fast enough that no queue fills
    case.cmds.ready(30)
    case.cmds.at(5000)
    case.load_thresholds(channels, variant=3)
    case.swap()
    case.cmds.wait(2000)
    case.load_thresholds(channels, variant=-3)
    case.swap()
    case.swap()
    case.swap()
    case.cmds.at(36000).ready(70)
    case.finish(channels, length - 1500)
    return case


def case_same_clock(seed):
    length = 20000
    case = Case("same_clock", length, seed)
    channels = range(spec.NUM_CHANNELS)
    rng = np.random.default_rng(seed)
    case.start(channels)
    for round_index in range(8):
        arrival = 4000 + 1500 * round_index + 0.37
        for ch in channels:
            case.stim.pulse(ch, arrival, log_uniform(rng, 2000, 6000),
                            gen.GAMMA if (ch + round_index) % 2 else gen.NEUTRON)
    case.finish(channels, length - 1500)
    return case


def case_reset_mid_traffic(seed):
    length = 30000
    case = Case("reset_mid_traffic", length, seed)
    channels = (0, 1, 2, 3)
    riding = spec.default_config()
    riding["tail_window"] = 300
    case.configure_all(channels, riding)
    case.start(channels + (4,))
    case.cmds.ready(100)
    for ch in channels:
        case.stim.poisson(ch, 3500, length - 2500, RATE_PER_SAMPLE, (200, 8000))

    # Channel 4: a pile-up pair, then a lone pulse 100 samples later whose gate starts after
    # the pair's mark, so that only marks inside the gate may flag it
    for index in range(8):
        time = 3500.0 + 1400 * index + 0.3 * index
        case.stim.pair(4, time, 6000, 1500, 20.0)
        case.stim.pulse(4, time + 100.0, 2000, gen.GAMMA)
    # Hold the output off so that records wait and tvalid is high when the reset comes
    case.cmds.at(14000).ready(0)
    case.cmds.at(15000).reset(10)
    # First clock after reset: an access and sample 0 at once
    case.cmds.read(spec.REG_ID, spec.ID_VALUE)
    case.cmds.read(spec.REG_CONTROL, 0)
    case.cmds.ready(100)
    case.start(channels + (4,))
    case.meta["reset_while_waiting"] = True
    case.finish(channels, length - 1500)
    return case


def case_sync(seed):
    length = 60000
    case = Case("sync", length, seed)
    channels = (0, 1, 2, 3)
    case.start(channels, run=False)
    case.cmds.read(spec.REG_STATUS, spec.STATUS_BANK_VALID | spec.STATUS_ACTIVE_BANK | spec.STATUS_IDLE,
                   0x3F)
    # Load while stopped and idle
    case.cmds.write(spec.REG_SYNC_VALUE_LO, 0x12345678)
    case.cmds.write(spec.REG_SYNC_VALUE_HI, 0x9ABC)
    case.cmds.write(spec.REG_COMMAND, spec.COMMAND_SYNC_ARM)
    case.cmds.read(spec.REG_STATUS, spec.STATUS_SYNC_ARMED, spec.STATUS_SYNC_ARMED)
    case.cmds.at(3000).sync()
    case.cmds.read_log(spec.REG_STATUS)
    case.cmds.write(spec.REG_COMMAND, spec.COMMAND_SNAPSHOT)
    case.cmds.read_log(spec.REG_SNAP_NOW_LO)
    case.cmds.read_log(spec.REG_SNAP_NOW_HI)
    case.cmds.write(spec.REG_STATUS, spec.STATUS_SYNC_LOADED)
    case.cmds.read_log(spec.REG_STATUS)
    # Sync while running is missed
    case.cmds.write(spec.REG_CONTROL, 1)
    for ch in channels:
        case.stim.poisson(ch, 3600, 20000, RATE_PER_SAMPLE, (200, 8000))
    case.cmds.at(10000).write(spec.REG_COMMAND, spec.COMMAND_SYNC_ARM)
    case.cmds.sync()
    case.cmds.read_log(spec.REG_STATUS)
    case.cmds.write(spec.REG_STATUS, spec.STATUS_SYNC_MISSED)
    # Load just below the 48-bit wrap and run across it
    case.cmds.at(21000).write(spec.REG_CONTROL, 0)
    near_wrap = (1 << 48) - 15000
    case.cmds.at(23000).write(spec.REG_SYNC_VALUE_LO, near_wrap & 0xFFFFFFFF)
    case.cmds.write(spec.REG_SYNC_VALUE_HI, near_wrap >> 32)
    case.cmds.write(spec.REG_COMMAND, spec.COMMAND_SYNC_ARM)
    case.cmds.sync()
    case.cmds.read_log(spec.REG_STATUS)
    case.cmds.write(spec.REG_CONTROL, 1)
    for ch in channels:
        case.stim.poisson(ch, 24000, length - 2500, RATE_PER_SAMPLE, (200, 8000))
    case.finish(channels, length - 1500)
    return case


def case_apply_under_traffic(seed):
    length = 50000
    case = Case("apply_under_traffic", length, seed)
    channels = (0, 1, 2, 3)
    case.start(channels)
    applies = [(8000, 0x1), (16000, 0x2), (24000, 0xC), (32000, 0xF)]
    quiet = []
    for when, _mask in applies:
        quiet.append((when, when + 500))
    for ch in channels:
        case.stim.poisson(ch, 3500, length - 2500, RATE_PER_SAMPLE * 2, (200, 8000),
                          keep=lambda t: not any(low <= t <= high for low, high in quiet))
        case.stim.pulse(ch, 7900 - 7 * ch + 0.5, 3000, gen.GAMMA)
    variants = []
    for index in range(4):
        config = spec.default_config()
        config["short"] = 12 + 4 * index
        config["long"] = 150 + 30 * index
        config["pre"] = 4 + 2 * index
        config["threshold"] = 40 + 10 * index
        config["tail"] = 16 + index
        variants.append(config)
    for index, (when, mask) in enumerate(applies):
        case.cmds.at(when - 40 * bin(mask).count("1") * 9)
        for ch in channels:
            if mask >> ch & 1:
                case.configure(ch, variants[index])
        case.cmds.at(when - 4).write(spec.REG_APPLY, mask)
        case.cmds.read_log(spec.REG_APPLY)
        case.cmds.wait(300)
        case.cmds.read_log(spec.REG_APPLY)
        for ch in channels:
            if mask >> ch & 1:
                case.cmds.read_log(spec.channel_address(ch, spec.ACTIVE_OFFSET + 0x0C))
    case.finish(channels, length - 1500)
    return case


def case_apply_edge(seed):
    length = 8000
    case = Case("apply_edge", length, seed, noise=0.0)
    channels = (0, 1, 2, 3)
    blocked = spec.default_config()
    blocked["threshold"] = spec.SAMPLE_MAX
    case.configure_all(channels, blocked)
    case.start(channels, thresholds=False)
    case.cmds.at(2000)
    for ch in channels:
        case.configure(ch, spec.default_config())

    # Steps around the copy in clock w + 8, where w is the clock that completes the APPLY write:
    # channel c steps up in sample w + 8 + c, so channel 0 arms one sample late and fails the
    # width test, while channel 1 steps in the first sample that the copy governs and triggers
    written = case.cmds.clock + 3
    case.apply(0xF)
    case.cmds.read_log(spec.REG_APPLY)
    case.cmds.read_log(spec.REG_APPLY)
    case.meta["apply_written"] = written
    for ch in channels:
        lane = case.stim.lanes[ch]
        lane.add_step(written + spec.APPLY_WAIT + ch, 2000.0)
        lane.add_step(written + 60 + ch, -2000.0)
    case.cmds.read_log(spec.REG_APPLY)
    case.finish(channels, 4000)
    return case


def case_loss_burst(seed):
    length = 16000
    case = Case("loss_burst", length, seed)
    channels = (0, 1, 2, 3)
    rng = np.random.default_rng(seed)
    config = spec.default_config()
    config["holdoff"] = 16
    case.configure_all(channels, config)
    case.start(channels)

    # Ten pulses 20 samples apart fill the eight event slots, so the last two are lost, and a
    # pulse long after the burst opens the next event, which carries AFTER_LOSS
    for ch in channels:
        for burst in range(3):
            start = 3500 + 4000 * burst + 37 * ch + rng.uniform()
            for index in range(10):
                case.stim.pulse(ch, start + 20 * index, log_uniform(rng, 1500, 4000), gen.GAMMA)
            case.stim.pulse(ch, start + 1500, 2000, gen.NEUTRON)
    case.finish(channels, length - 1500)
    return case


def case_snapshot_clear(seed):
    length = 60000
    case = Case("snapshot_clear", length, seed)
    channels = range(spec.NUM_CHANNELS)
    case.start(channels)
    for ch in channels:
        case.stim.poisson(ch, 3500, length - 2500, RATE_PER_SAMPLE, (100, 8000))
    for when in (10000, 25000, 40000):
        case.cmds.at(when)
        case.snapshot_reads(channels, clear=True)
    case.finish(channels, length - 1500)
    return case


def case_registers(seed):
    length = 8000
    case = Case("registers", length, seed)
    cmds = case.cmds
    rng = np.random.default_rng(seed)
    cmds.at(0).read(spec.REG_ID, spec.ID_VALUE)
    cmds.read(spec.REG_VERSION, spec.VERSION_VALUE)
    cmds.read(spec.REG_CONTROL, 0)
    cmds.read(spec.REG_ENABLE, 0)
    cmds.read(spec.REG_APPLY, 0)
    cmds.read(spec.REG_COMMAND, 0)
    cmds.read(spec.REG_STATUS, spec.STATUS_IDLE, 0x3F)
    cmds.read(spec.REG_BIN_BASE, spec.BIN_BASE_RESET)
    for address in (spec.REG_SYNC_VALUE_LO, spec.REG_SYNC_VALUE_HI, spec.REG_SNAP_NOW_LO, spec.REG_SNAP_NOW_HI):
        cmds.read(address, 0)
    for index in range(64):
        cmds.read(spec.REG_FRACTION_TABLE + 4 * index, index)
    for ch in range(spec.NUM_CHANNELS):
        for offset in sorted(spec.CHANNEL_FIELDS):
            word = spec.pack_channel_register(offset, spec.default_config())
            cmds.read(spec.channel_address(ch, offset), word)
            cmds.read(spec.channel_address(ch, spec.ACTIVE_OFFSET + offset), word)
        cmds.read(spec.channel_address(ch, spec.CH_STUCK), 0)
        for offset in sorted(spec.COUNTER_OFFSETS.values()):
            cmds.read(spec.channel_address(ch, offset), 0)
        cmds.read_log(spec.channel_address(ch, spec.CH_CHANNEL_STATUS))
    # Errors: unmapped, misaligned, read-only and threshold strobes
    for address in (0x0030, 0x00FC, 0x0200, 0x07FC, 0x1024, 0x1064, 0x1090, 0x10DC, 0x10FC, 0x2000, 0xFFFC):
        cmds.read_error(address)
        cmds.write_error(address, 0xFFFFFFFF)
    for address in (0x0001, 0x0002, 0x0003, 0x1005, 0x0806):
        cmds.read_error(address)
        cmds.write_error(address, 0x1)
    for address in (spec.REG_ID, spec.REG_VERSION, spec.REG_SNAP_NOW_LO, spec.REG_SNAP_NOW_HI,
                    spec.channel_address(3, 0x44), spec.channel_address(3, spec.CH_BASELINE_STATUS),
                    spec.channel_address(3, spec.CH_NOISE_STATUS), spec.channel_address(3, spec.CH_CHANNEL_STATUS),
                    spec.channel_address(3, 0xA0), spec.channel_address(15, 0xD8)):
        cmds.write_error(address, 0x5A5A5A5A)
    cmds.read(spec.REG_ID, spec.ID_VALUE)
    for strobe in (0x1, 0x3, 0x7, 0x8, 0x0):
        cmds.write_error(spec.REG_THRESHOLD + 4 * 17, 0x12345678, strobe)
    # Field clamps and strobes
    cmds.write(spec.REG_BIN_BASE, 31)
    cmds.read(spec.REG_BIN_BASE, spec.BIN_BASE_MAX)
    cmds.write(spec.REG_BIN_BASE, 5, 0x0)
    cmds.read(spec.REG_BIN_BASE, spec.BIN_BASE_MAX)
    cmds.write(spec.REG_BIN_BASE, 0xFFFFFF03, 0x1)
    cmds.read(spec.REG_BIN_BASE, 3)
    address = spec.channel_address(4, 0x04)
    cmds.write(address, 0x00000000)
    cmds.read(address, 0x00110001)
    cmds.write(address, 0xFFFFFFFF, 0x2)
    cmds.read(address, 0x00113F01)
    cmds.write(address, 0xAB000000, 0x8)
    cmds.read(address, 0xAB113F01)
    cmds.write(spec.channel_address(4, 0x08), 0xFFFFFFFF)
    cmds.read(spec.channel_address(4, 0x08), 0x03FF000F)
    cmds.write(spec.channel_address(4, 0x08), 0x00000000)
    cmds.read(spec.channel_address(4, 0x08), 0x00100001)
    cmds.write(spec.channel_address(4, 0x0C), 0xFFFFFFFF)
    cmds.read(spec.channel_address(4, 0x0C), 0x01000020)
    cmds.write(spec.channel_address(4, 0x10), 0xFFFFFFFF)
    cmds.read(spec.channel_address(4, 0x10), 0x010000FF)
    cmds.write(spec.channel_address(4, 0x10), 0x0)
    cmds.read(spec.channel_address(4, 0x10), 0x00010000)
    cmds.write(spec.channel_address(4, 0x14), 0xFFFFFFFF)
    cmds.read(spec.channel_address(4, 0x14), 0x3FFF000F)
    cmds.write(spec.channel_address(4, 0x1C), 0x0)
    cmds.read(spec.channel_address(4, 0x1C), 0x00000001)
    cmds.write(spec.channel_address(4, 0x1C), 0xFFFFFFFF)
    cmds.read(spec.channel_address(4, 0x1C), 0x0000FF08)
    cmds.write(spec.channel_address(4, 0x20), 0xFFFFFFFF)
    cmds.read(spec.channel_address(4, 0x20), 0x00000FFF)
    cmds.write(spec.channel_address(4, 0x00), 0xFFFFFFFF)
    cmds.read(spec.channel_address(4, 0x00), 0x1)
    # Active copy only after APPLY, pending up to the copy 8 clocks after the write completes
    cmds.read(spec.channel_address(4, 0x44), spec.pack_channel_register(0x04, spec.default_config()))
    cmds.write(spec.REG_APPLY, 0x10)
    cmds.read(spec.REG_APPLY, 0x10)
    cmds.read_log(spec.REG_APPLY)
    cmds.read(spec.channel_address(4, 0x44), 0xAB113F01)
    cmds.read(spec.channel_address(4, 0x40), 0x1)
    cmds.read(spec.REG_APPLY, 0)

    # Read one clock later to pin the copy clock
    cmds.write(spec.REG_APPLY, 0x10)
    cmds.wait(1)
    cmds.read(spec.REG_APPLY, 0x10)
    cmds.read_log(spec.REG_APPLY)
    # ENABLE, RUN and the fraction table
    cmds.write(spec.REG_ENABLE, 0xFFFFFFFF)
    cmds.read(spec.REG_ENABLE, ALL_CHANNELS)
    cmds.write(spec.REG_ENABLE, 0x0000A5A5, 0x1)
    cmds.read(spec.REG_ENABLE, 0xFFA5)
    cmds.write(spec.REG_CONTROL, 0xFFFFFFFF)
    cmds.read(spec.REG_CONTROL, 1)
    cmds.write(spec.REG_CONTROL, 0)
    cmds.write(spec.REG_FRACTION_TABLE + 4 * 9, 0xFFFFFFC5)
    cmds.read(spec.REG_FRACTION_TABLE + 4 * 9, 0x05)
    cmds.write(spec.REG_FRACTION_TABLE + 4 * 9, 9)
    cmds.write(spec.REG_SYNC_VALUE_HI, 0xFFFFFFFF)
    cmds.read(spec.REG_SYNC_VALUE_HI, 0xFFFF)
    cmds.write(spec.REG_SYNC_VALUE_LO, 0xDEADBEEF, 0x5)
    cmds.read(spec.REG_SYNC_VALUE_LO, 0x00AD00EF)
    # Threshold window reaches the inactive bank, SWAP and STATUS
    words = [int(rng.integers(0, 1 << 32)) for _ in range(4)]
    for index, word in enumerate(words):
        cmds.write(spec.REG_THRESHOLD + 4 * (100 + index), word)
    for index, word in enumerate(words):
        cmds.read(spec.REG_THRESHOLD + 4 * (100 + index), word)
    cmds.read(spec.REG_STATUS, spec.STATUS_IDLE, 0x3F)
    cmds.write(spec.REG_COMMAND, spec.COMMAND_SWAP)
    cmds.read(spec.REG_STATUS, spec.STATUS_IDLE | spec.STATUS_BANK_VALID | spec.STATUS_ACTIVE_BANK, 0x3F)
    cmds.write(spec.REG_THRESHOLD + 4 * 100, 0x11112222)
    cmds.read(spec.REG_THRESHOLD + 4 * 100, 0x11112222)
    cmds.write(spec.REG_COMMAND, spec.COMMAND_SWAP)
    cmds.read(spec.REG_STATUS, spec.STATUS_IDLE | spec.STATUS_BANK_VALID, 0x3F)
    cmds.read(spec.REG_THRESHOLD + 4 * 101, words[1])
    cmds.write(spec.REG_STATUS, 0x3F)
    cmds.write(spec.REG_STATUS, 0x3F, 0x0)
    cmds.read(spec.REG_STATUS, spec.STATUS_IDLE | spec.STATUS_BANK_VALID, 0x3F)
    cmds.write(spec.REG_COMMAND, spec.COMMAND_SYNC_ARM)
    cmds.read(spec.REG_STATUS, spec.STATUS_IDLE | spec.STATUS_BANK_VALID | spec.STATUS_SYNC_ARMED, 0x3F)
    cmds.read(spec.REG_COMMAND, 0)
    cmds.write(spec.REG_COMMAND, spec.COMMAND_SNAPSHOT)
    cmds.read_log(spec.REG_SNAP_NOW_LO)
    cmds.read(spec.REG_SNAP_NOW_HI, 0)
    # Unused channels read clamped active values after ENABLE with polarity
    cmds.read_log(spec.channel_address(4, spec.CH_CHANNEL_STATUS))
    cmds.read_log(spec.channel_address(4, spec.CH_BASELINE_STATUS))
    cmds.read_log(spec.channel_address(4, spec.CH_NOISE_STATUS))
    cmds.write(spec.REG_ENABLE, 0)
    cmds.end()
    return case


# Design review cases
def enabled_clocks(changes, channel, length):
    """Clocks with RUN and the channel's ENABLE bit both set, from (effect, run, enable) steps."""
    total = 0
    for (start, run, enable), (stop, _run, _enable) in zip(changes, changes[1:] + [(length, 0, 0)]):
        if run and enable >> channel & 1:
            total += stop - start
    return total


def case_local_level(seed):
    length = 24000
    case = Case("local_level", length, seed)
    rng = np.random.default_rng(seed)
    ramp = spec.default_config()
    ramp["cfd_delay"] = 1
    ramp["cfd_fraction"] = 255
    case.configure(2, ramp)
    case.apply(0x4)
    case.start((0, 1, 2))
    case.stim.lanes[2].noise = 0.3
    probes = []
    for index in range(8):
        time = 3500.0 + 2400 * index + rng.uniform()

        # Channel 0: a small pulse 40 samples into the tail of a large one, and a lone one
        case.stim.pulse(0, time, 8000, gen.GAMMA)
        case.stim.pulse(0, time + 40 + rng.uniform(), 1000, gen.GAMMA)
        case.stim.pulse(0, time + 1200 + rng.uniform(), 1000, gen.GAMMA)

        # Channel 1: the same in the undershoot of a large pulse
        case.stim.pulse(1, time, 8000, gen.GAMMA, undershoot=1.0)
        case.stim.pulse(1, time + 150 + rng.uniform(), 1000, gen.GAMMA, undershoot=1.0)
        case.stim.pulse(1, time + 1200 + rng.uniform(), 1000, gen.GAMMA, undershoot=1.0)

    # Channel 2: ramps of 30 LSB per sample over 35 samples. With a CFD delay of 1 and a
    # fraction of 255 the CFD stays negative while the ramp rises, so each ramp gives two
    # arms of 16 samples without a crossing and ends before a third can arm
    lane = case.stim.lanes[2]
    for index in range(6):
        start = 4000 + 3000 * index
        lane.analog[start:start + 35] += 30.0 * np.arange(1, 36)
        lane.analog[start + 35:start + 400] += 1050.0
        probes.append(start)
    case.meta["review"] = "local_level"
    case.meta["ramps"] = probes
    case.meta["rejected_per_ramp"] = 2
    case.cmds.at(length - 1500).write(spec.REG_CONTROL, 0)
    case.cmds.wait(1200)
    case.cmds.write(spec.REG_COMMAND, spec.COMMAND_SNAPSHOT)
    case.cmds.read(spec.channel_address(2, spec.COUNTER_OFFSETS["REJECTED"]), 2 * len(probes))
    case.cmds.read(spec.channel_address(2, spec.COUNTER_OFFSETS["TRIGGERS"]), 0)
    case.snapshot_reads((0, 1, 2))
    case.cmds.end()
    return case


def case_sync_mid_run(seed):
    length = 40000
    case = Case("sync_mid_run", length, seed)
    channels = (0, 1, 2, 3)
    cmds = case.cmds
    case.start(channels, run=False)

    # Armed while stopped, then RUN set: the edge arrives mid-run and must not load
    cmds.write(spec.REG_SYNC_VALUE_LO, 0x00100000)
    cmds.write(spec.REG_SYNC_VALUE_HI, 0)
    cmds.write(spec.REG_COMMAND, spec.COMMAND_SYNC_ARM)
    cmds.at(3000).write(spec.REG_CONTROL, 1)
    for ch in channels:
        case.stim.poisson(ch, 3500, 17000, RATE_PER_SAMPLE, (200, 8000))
    cmds.at(9000).sync()
    status_mask = spec.STATUS_SYNC_ARMED | spec.STATUS_SYNC_MISSED | spec.STATUS_SYNC_LOADED
    cmds.read(spec.REG_STATUS, spec.STATUS_SYNC_MISSED, status_mask)

    # now was never loaded, so the snapshot holds the clock that completes the write
    snapshot = cmds.clock
    cmds.write(spec.REG_COMMAND, spec.COMMAND_SNAPSHOT)
    cmds.read(spec.REG_SNAP_NOW_LO, snapshot + 3)
    cmds.read(spec.REG_SNAP_NOW_HI, 0)
    cmds.write(spec.REG_STATUS, spec.STATUS_SYNC_MISSED)

    # Stopped and drained: the edge loads, and the first records count from the load
    cmds.at(18000).write(spec.REG_CONTROL, 0)
    cmds.at(20000).write(spec.REG_COMMAND, spec.COMMAND_SYNC_ARM)
    edge = cmds.clock
    cmds.sync()
    cmds.read(spec.REG_STATUS, spec.STATUS_SYNC_LOADED, status_mask)
    snapshot = cmds.clock
    cmds.write(spec.REG_COMMAND, spec.COMMAND_SNAPSHOT)
    # The edge clock is t0, so now reads SYNC_VALUE + (t - t0) from t0 + 3 on
    case.meta["review"] = "sync_mid_run"
    case.meta["load_value"] = 0x00100000
    case.meta["load_edge"] = edge
    cmds.read(spec.REG_SNAP_NOW_LO, 0x00100000 + (snapshot + 3) - edge)
    cmds.read(spec.REG_SNAP_NOW_HI, 0)
    cmds.write(spec.REG_CONTROL, 1)
    for ch in channels:
        case.stim.poisson(ch, 21000, length - 2500, RATE_PER_SAMPLE, (200, 8000))
    case.finish(channels, length - 1500)
    return case


def case_sync_run_fall(seed):
    length = 42000
    case = Case("sync_run_fall", length, seed)
    channels = (0, 1, 2, 3)
    probe = 1
    quiet_channel = 2
    cmds = case.cmds
    threshold = spec.default_config()["threshold"]
    case.start(channels, run=False)
    status_mask = spec.STATUS_SYNC_ARMED | spec.STATUS_SYNC_MISSED | spec.STATUS_SYNC_LOADED

    # now as the specification gives it, from the loads made so far
    loads = []

    def now_at(clock):
        value = clock
        for edge, load in loads:
            if clock >= edge + 3:
                value = load + clock - edge
        return value & spec.TIME_MASK

    # Decision step clocks after the last clock with RUN = 1, with quiet samples, with an arm on
    # the last sample with RUN = 1, or with one channel's ENABLE bit cleared 4 clocks before RUN
    rounds = [(0, "quiet"), (1, "quiet"), (2, "quiet"), (5, "quiet"), (6, "quiet"),
              (0, "arm"), (1, "arm"), (2, "arm"), (6, "arm"), (6, "enable")]
    outcomes = []
    period = 3600
    all_enabled = sum(1 << ch for ch in channels)
    for index, (step, kind) in enumerate(rounds):
        begin = 1000 + period * index
        value = 0xAB0000000000 + 0x10000 * (index + 1) + 0x55
        cmds.at(begin).write(spec.REG_SYNC_VALUE_LO, value & 0xFFFFFFFF)
        cmds.write(spec.REG_SYNC_VALUE_HI, value >> 32)
        cmds.write(spec.REG_COMMAND, spec.COMMAND_SYNC_ARM)
        cmds.write(spec.REG_CONTROL, 1)
        cmds.read(spec.REG_STATUS, spec.STATUS_SYNC_ARMED, status_mask)

        # Pulses early in the run, drained before RUN falls
        for ch in channels:
            case.stim.poisson(ch, begin + 100, begin + 1200, RATE_PER_SAMPLE * 4, (200, 8000))

        # The write issued in clock s clears RUN from s + 4. The sync pulse is issued ahead of
        # it and rises in t0, and the decision comes in t0 + 2. Writes take 4 clocks each, so
        # the ENABLE bit clears 4 clocks before RUN at the closest.
        stop = begin + 2497
        last_run = stop + 3
        decision = last_run + step
        edge = decision - 2
        if kind == "enable":
            cmds.at(stop - 5).sync(edge - (stop - 5))
            cmds.write(spec.REG_ENABLE, all_enabled & ~(1 << quiet_channel))
        else:
            cmds.at(stop - 1).sync(edge - (stop - 1))
        cmds.write(spec.REG_CONTROL, 0)
        if cmds.clock != stop + 4:
            raise SystemExit(f"sync_run_fall: RUN write of round {index} ends in {cmds.clock}, wanted {stop + 4}")

        # An arm from the last sample with RUN = 1, which passes the input register and the arming
        # step in the first five clocks with RUN = 0. A 3000 LSB pulse at 0.4 of a sample puts 2 LSB
        # in the sample before and about 450 in this one.
        if kind == "arm":
            case.stim.pulse(probe, last_run + 0.4, 3000, gen.GAMMA)

        # Loaded from the sixth clock with RUN = 0 on, if nothing arms
        loaded = step >= 6 and kind != "arm"
        outcomes.append({"step": step, "kind": kind, "edge": edge, "decision": decision,
                         "last_run": last_run, "loaded": loaded, "value": value})
        if loaded:
            loads.append((edge, value))
        cmds.at(last_run + 800)
        expected = spec.STATUS_SYNC_LOADED if loaded else spec.STATUS_SYNC_MISSED
        cmds.read(spec.REG_STATUS, expected, status_mask)
        snapshot = cmds.clock
        cmds.write(spec.REG_COMMAND, spec.COMMAND_SNAPSHOT)
        cmds.read(spec.REG_SNAP_NOW_LO, now_at(snapshot + 3) & 0xFFFFFFFF)
        cmds.read(spec.REG_SNAP_NOW_HI, now_at(snapshot + 3) >> 32)
        cmds.write(spec.REG_STATUS, spec.STATUS_SYNC_MISSED | spec.STATUS_SYNC_LOADED)
        cmds.read(spec.REG_STATUS, 0, status_mask)
        if kind == "enable":
            cmds.write(spec.REG_ENABLE, all_enabled)

    # A last run, whose records count on from the load
    begin = 1000 + period * len(rounds)
    cmds.at(begin).write(spec.REG_CONTROL, 1)
    for ch in channels:
        case.stim.poisson(ch, begin + 100, length - 2500, RATE_PER_SAMPLE * 4, (200, 8000))
    case.finish(channels, length - 1500)

    # Check the premise of each round on the lanes as they are written
    data, _valid, _over = case.lane_words()
    rise = spec.default_config()["rise"]
    for outcome in outcomes:
        last_run = outcome["last_run"]
        for ch in channels:
            lane = data[ch]
            steps = lane[last_run - 1000:last_run + 1] - lane[last_run - 1000 - rise:last_run + 1 - rise]
            armed = (np.flatnonzero(steps >= threshold) + last_run - 1000).tolist()
            wanted = [last_run] if outcome["kind"] == "arm" and ch == probe else []
            if armed != wanted:
                raise SystemExit(f"sync_run_fall: channel {ch} arms at {armed} up to clock {last_run}, "
                                 f"wanted {wanted}")
        log(f"sync_run_fall: RUN last 1 in {last_run}, edge t0 {outcome['edge']}, decision "
            f"{outcome['decision']} (step {outcome['step']}, {outcome['kind']}), "
            f"{'SYNC_LOADED' if outcome['loaded'] else 'SYNC_MISSED'}")
    case.meta["rounds"] = outcomes
    return case


def case_pileup_shapes(seed):
    length = 30000
    case = Case("pileup_shapes", length, seed)
    rng = np.random.default_rng(seed)
    high_threshold = spec.default_config()
    high_threshold["threshold"] = 150
    case.configure(2, high_threshold)
    case.apply(0x4)
    case.start((0, 1, 2))
    separations = (9, 12, 15)
    for index in range(10):
        time = 3500.0 + 2500 * index
        kind = gen.GAMMA if index % 2 else gen.NEUTRON

        # Channel 0: a lone 8,000 LSB pulse. Channel 1: 800 LSB on it 20 ns later
        case.stim.pulse(0, time + rng.uniform(), 8000, kind)
        pair = case.stim.pair(1, time + rng.uniform(), 8000, 800, 20.0, (kind, gen.GAMMA))

        # Channel 2: 60 LSB below the arming threshold, then 600 LSB some samples later
        separation = separations[index % len(separations)]
        small = time + rng.uniform()
        case.stim.pulse(2, small, 60, gen.GAMMA, pair=1000 + index)
        case.stim.pulse(2, small + separation, 600, gen.GAMMA, pair=1000 + index)
    case.meta["review"] = "pileup_shapes"
    case.finish((0, 1, 2), length - 1500)
    return case


def case_polarity_live(seed):
    length = 30000
    case = Case("polarity_live", length, seed)
    cmds = case.cmds
    for ch in (0, 1, 2):
        case.stim.poisson(ch, 3000, length - 2500, RATE_PER_SAMPLE, (200, 8000))
    steps = []
    cmds.at(4).write(spec.REG_ENABLE, 0x5)
    steps.append((cmds.clock, 0, 0x5))
    case.load_thresholds((0, 1, 2))
    case.swap()
    cmds.write(spec.REG_CONTROL, 1)
    steps.append((cmds.clock, 1, 0x5))

    # Channel 1 enabled under traffic, which starts its warm-up
    cmds.at(8000).write(spec.REG_ENABLE, 0x7)
    steps.append((cmds.clock, 1, 0x7))

    # Channel 0 inverted under traffic, later back; channel 2 keeps running as reference
    inverted = spec.default_config()
    inverted["polarity"] = 1
    cmds.at(10000)
    case.configure(0, inverted)
    cmds.write(spec.REG_APPLY, 0x1)
    cmds.wait(600)
    for _ in range(4):
        cmds.read_log(spec.channel_address(0, spec.CH_BASELINE_STATUS))
        cmds.wait(400)
    cmds.at(16000)
    case.configure(0, spec.default_config())
    cmds.write(spec.REG_APPLY, 0x1)
    cmds.wait(600)
    for _ in range(4):
        cmds.read_log(spec.channel_address(0, spec.CH_BASELINE_STATUS))
        cmds.wait(400)
    cmds.at(length - 1500).write(spec.REG_CONTROL, 0)
    steps.append((cmds.clock, 0, 0x7))
    cmds.wait(1200)
    cmds.read_log(spec.REG_STATUS)
    case.snapshot_reads((0, 1, 2))
    cmds.end()
    case.meta["review"] = "polarity_live"
    case.meta["enabled_clocks"] = {str(ch): enabled_clocks(steps, ch, cmds.clock) for ch in (0, 1, 2)}
    case.meta["levels"] = {str(ch): case.stim.lanes[ch].baseline for ch in (0, 1, 2)}
    return case


def case_slow_tail_rate(seed):
    length = 40000
    case = Case("slow_tail_rate", length, seed)
    channels = (0, 1, 2, 3)
    case.start(channels)
    for ch in channels:
        case.stim.poisson(ch, 3000, length - 2500, RATE_PER_SAMPLE, (200, 8000), kinds=(gen.SLOW_TAIL, gen.SLOW_TAIL))
    case.cmds.at(8000)
    while case.cmds.clock < length - 3000:
        for ch in channels:
            case.cmds.read_log(spec.channel_address(ch, spec.CH_BASELINE_STATUS))
        case.cmds.wait(1500)
    case.meta["review"] = "baseline_truth"
    case.meta["levels"] = {str(ch): case.stim.lanes[ch].baseline for ch in channels}
    case.finish(channels, length - 1500)
    return case


def case_dc_step(seed):
    length = 40000
    case = Case("dc_step", length, seed)
    channels = (0, 1)
    config = spec.default_config()
    config["exc_time"] = 64
    case.configure_all(channels, config)
    case.start(channels)
    step_at = 14000
    for ch in channels:
        case.stim.poisson(ch, 3000, length - 2500, RATE_PER_SAMPLE, (200, 8000))
    # Channel 0 steps up by 40 LSB, channel 1 stays as a reference
    case.stim.lanes[0].add_step(step_at, 40.0)
    case.cmds.at(8000)
    while case.cmds.clock < length - 3000:
        for ch in channels:
            case.cmds.read_log(spec.channel_address(ch, spec.CH_BASELINE_STATUS))
        case.cmds.wait(300)
    case.meta["review"] = "baseline_truth"
    case.meta["levels"] = {str(ch): case.stim.lanes[ch].baseline for ch in channels}
    case.meta["step"] = {"channel": 0, "at": step_at, "height": 40.0}
    case.finish(channels, length - 1500)
    return case


def case_apply_busy(seed):
    length = 12000
    case = Case("apply_busy", length, seed, noise=0.0)
    channels = (0, 1, 2, 3)
    case.start(channels)
    changed = spec.default_config()
    changed["pre"] = 20
    changed["cfd_delay"] = 4
    changed["threshold"] = 80
    case.cmds.at(3000)
    for ch in channels:
        case.configure(ch, changed)

    # The APPLY write completes in clock w. Channel c has a pulse whose arm starts at
    # w - offset: in progress at the write, deciding at it, or a trigger on its way.
    # Channel 3 stays idle and copies exactly 8 clocks after the write
    written = case.cmds.clock + 3
    offsets = {0: 1, 1: 3, 2: 12}
    for ch, offset in offsets.items():
        target = written - offset
        arrival = float(target) - 1.0
        for _attempt in range(6):
            trial = gen.Lane(length, case.stim.lanes[ch].baseline, 0.0)
            trial.analog = case.stim.lanes[ch].analog.copy()
            trial.add_pulse(arrival, 3000, gen.GAMMA)
            data, _valid, _over = trial.quantize()
            found = first_onset(data.tolist(), spec.default_config(), target - 30)
            if found is None:
                arrival += 1.0
                continue
            if found["onset"] == target:
                break
            arrival -= found["onset"] - target
        case.stim.pulse(ch, arrival, 3000, gen.GAMMA)
        # A later pulse under the new settings
        case.stim.pulse(ch, arrival + 2000.3, 3000, gen.GAMMA)
    case.stim.pulse(3, written + 2000.3, 3000, gen.GAMMA)
    case.apply(0xF)
    # Reads return clocks w + 3, w + 7 and w + 11, around the idle channel's copy in w + 8
    case.cmds.read(spec.REG_APPLY, 0xF)
    case.cmds.read(spec.REG_APPLY, 0xF)
    case.cmds.read(spec.REG_APPLY, 0x7)
    case.cmds.at(written + 400)
    case.cmds.read(spec.REG_APPLY, 0x0)
    for ch in channels:
        case.cmds.read(spec.channel_address(ch, spec.ACTIVE_OFFSET + 0x0C),
                       spec.pack_channel_register(0x0C, changed))
    case.meta["review"] = "apply_busy"
    case.meta["apply_written"] = written
    case.meta["arm_onsets"] = {str(ch): written - offset for ch, offset in offsets.items()}
    case.finish(channels, length - 1500)
    return case


def case_short_gate_marks(seed):
    length = 30000
    case = Case("short_gate_marks", length, seed)
    rng = np.random.default_rng(seed)
    # PRE beyond LONG puts the gate wholly before the trigger, so the mark of the
    # trigger's own pulse arrives before the event opens yet lies after the gate end
    short_gate = spec.default_config()
    short_gate["threshold"] = 150
    short_gate["pre"] = 32
    short_gate["short"] = 8
    short_gate["tail"] = 4
    short_gate["long"] = 16
    channels = (0, 1, 2, 3)
    for ch in channels:
        case.configure(ch, short_gate)
    case.apply(0xF)
    case.start(channels)
    separations = (9, 12, 15, 20)
    for index in range(10):
        time = 3500.0 + 2500 * index
        for ch in channels:
            separation = separations[(index + ch) % len(separations)]
            small = time + 40 * ch + rng.uniform()
            case.stim.pulse(ch, small, 60, gen.GAMMA, pair=2000 + 10 * index + ch)
            case.stim.pulse(ch, small + separation, log_uniform(rng, 600, 4000), gen.GAMMA,
                            pair=2000 + 10 * index + ch)
    case.finish(channels, length - 1500)
    return case


def case_disabled_channel(seed):
    length = 82000
    case = Case("disabled_channel", length, seed)
    cmds = case.cmds
    channels = (0, 1, 2, 3, 4)
    quiet_windows = {2: [(19700, 20400)], 3: [(29600, 31100), (39700, 41500)]}

    def keep(ch):
        return lambda time: not any(low <= time <= high for low, high in quiet_windows.get(ch, []))

    # Channel 3 holds off for 1,000 samples after each trigger, so it gets a quarter of the rate
    for ch in channels:
        rate = RATE_PER_SAMPLE / 4 if ch == 3 else RATE_PER_SAMPLE
        case.stim.poisson(ch, 3000, length - 3000, rate, (100, 8000), keep=keep(ch))

    # Stuck bits: found on channel 0 and later cleared by its enable clock, found on
    # channel 1 one window after it is enabled, and never seen on channel 4
    case.stim.lanes[0].stuck = (2, 1)
    case.stim.lanes[1].stuck = (3, 0)
    case.stim.lanes[4].stuck = (5, 1)

    # Channel 3 arms for at least 15 samples and holds off for 1,000. Its enable clock inside
    # an arm seeds the baseline on the pulse, so a short EXC_TIME re-seeds it within the warm-up.
    long_arm = spec.default_config()
    long_arm["rise"] = 15
    long_arm["min_width"] = 15
    long_arm["holdoff"] = 1000
    long_arm["exc_time"] = 16
    cmds.at(4)
    case.configure(3, long_arm)
    case.apply(0x8)
    masks = []

    def set_enable(clock, mask):
        cmds.at(clock - 4).write(spec.REG_ENABLE, mask)
        if cmds.clock != clock:
            raise ValueError(f"ENABLE 0x{mask:x} takes effect in clock {cmds.clock}, not {clock}")
        masks.append((clock, mask))

    set_enable(48, 0b01101)
    case.load_thresholds(channels)
    case.swap()
    cmds.write(spec.REG_CONTROL, 1)

    # Channel 1 is off under traffic: its status stays at the reset values and nothing counts
    cmds.at(8000)
    cmds.read(spec.channel_address(1, spec.CH_BASELINE_STATUS), 0)
    cmds.read(spec.channel_address(1, spec.CH_NOISE_STATUS), 0)
    cmds.read(spec.channel_address(1, spec.CH_STUCK), 0)
    cmds.read_log(spec.channel_address(1, spec.CH_CHANNEL_STATUS))
    case.snapshot_reads((1,))

    # Channel 1 enabled in an odd clock whose sample is missing
    enabled_1 = 12001
    case.stim.lanes[1].set_missing(enabled_1, 1)
    set_enable(enabled_1, 0b01111)
    cmds.at(enabled_1 + 100).read_log(spec.channel_address(1, spec.CH_CHANNEL_STATUS))
    cmds.at(enabled_1 + 700).read_log(spec.channel_address(1, spec.CH_CHANNEL_STATUS))
    cmds.read_log(spec.channel_address(1, spec.CH_BASELINE_STATUS))
    cmds.read_log(spec.channel_address(1, spec.CH_NOISE_STATUS))

    # Channel 2 switched off with one event held, an arm in progress and a later pulse in
    # their gates, then given new settings while off and enabled again
    off_2 = 20004
    case.stim.pulse(2, off_2 - 50.4, 3000, gen.GAMMA)
    case.stim.pulse(2, off_2 - 2.7, 2000, gen.NEUTRON)
    case.stim.pulse(2, off_2 + 14.2, 1500, gen.GAMMA)
    set_enable(off_2, 0b01011)
    cmds.at(off_2 + 600)
    cmds.read_log(spec.channel_address(2, spec.CH_BASELINE_STATUS))
    cmds.read_log(spec.channel_address(2, spec.CH_CHANNEL_STATUS))
    changed = spec.default_config()
    changed["pre"] = 12
    changed["holdoff"] = 300
    changed["threshold"] = 70
    cmds.at(21500)
    case.configure(2, changed)
    case.apply(0x4)
    cmds.wait(40)
    cmds.read(spec.REG_APPLY, 0)
    cmds.read(spec.channel_address(2, spec.ACTIVE_OFFSET + 0x0C), spec.pack_channel_register(0x0C, changed))
    cmds.read_log(spec.channel_address(2, spec.CH_BASELINE_STATUS))
    cmds.read_log(spec.channel_address(2, spec.CH_CHANNEL_STATUS))
    set_enable(23000, 0b01111)

    # Channel 3 switched off for 40 clocks while an event is held: the enable clock ends the
    # hold-off of the earlier trigger, so the pulse after the warm-up triggers
    case.stim.pulse(3, 29900.4, 3000, gen.NEUTRON)
    set_enable(30004, 0b00111)
    set_enable(30044, 0b01111)
    case.stim.pulse(3, 30700.6, 3000, gen.NEUTRON)

    # Channel 3 switched off for 4 clocks inside an arm: the trigger falls after the enable
    # clock but starts no hold-off, so the first pulse after the warm-up triggers
    case.stim.pulse(3, 39998.3, 4000, gen.NEUTRON)
    set_enable(40004, 0b00111)
    set_enable(40008, 0b01111)
    case.stim.pulse(3, 40700.5, 3000, gen.NEUTRON)
    case.stim.pulse(3, 41200.5, 3000, gen.NEUTRON)

    # Channel 0 finds its stuck bit 65,536 clocks after its enable clock, keeps it while
    # off and loses it at the next enable clock
    cmds.at(68000).read_log(spec.channel_address(0, spec.CH_STUCK))
    set_enable(70004, 0b01110)
    cmds.at(70800).read_log(spec.channel_address(0, spec.CH_STUCK))
    cmds.read_log(spec.channel_address(0, spec.CH_NOISE_STATUS))
    set_enable(72000, 0b01111)
    cmds.at(72100).read_log(spec.channel_address(0, spec.CH_STUCK))

    # Channel 1's first window ends 65,536 clocks after its enable clock
    window_end = enabled_1 + spec.STUCK_WINDOW - 1
    cmds.at(window_end - 60).read_log(spec.channel_address(1, spec.CH_STUCK))
    cmds.at(window_end + 30).read_log(spec.channel_address(1, spec.CH_STUCK))

    # Channel 4 was never on
    cmds.at(length - 2000)
    cmds.read(spec.channel_address(4, spec.CH_BASELINE_STATUS), 0)
    cmds.read(spec.channel_address(4, spec.CH_NOISE_STATUS), 0)
    cmds.read(spec.channel_address(4, spec.CH_STUCK), 0)
    case.finish(channels, length - 1500)
    case.meta["enable_changes"] = masks
    return case


def case_switch_off_sweep(seed):
    length = 9000
    case = Case("switch_off_sweep", length, seed)
    cmds = case.cmds
    channels = range(spec.NUM_CHANNELS)
    rng = np.random.default_rng(seed)
    masks = []

    def set_enable(clock, value):
        cmds.at(clock - 4).write(spec.REG_ENABLE, value)
        if cmds.clock != clock:
            raise ValueError(f"ENABLE 0x{value:x} takes effect in clock {cmds.clock}, not {clock}")
        masks.append((clock, value))

    set_enable(48, ALL_CHANNELS)
    case.load_thresholds(channels)
    case.swap()
    cmds.write(spec.REG_CONTROL, 1)

    # Switch each channel off for 4 clocks, from 3 samples before its pulse to 12 after, so
    # that one of them goes off between its trigger decision's sample and the decision
    for ch in channels:
        arrival = 3000 + 300 * ch + rng.uniform(0.1, 0.9)
        case.stim.pulse(ch, arrival, log_uniform(rng, 1000, 6000), gen.NEUTRON if ch % 2 else gen.GAMMA)
        off = int(arrival) + ch - 3
        set_enable(off, ALL_CHANNELS & ~(1 << ch))
        set_enable(off + 4, ALL_CHANNELS)
    case.finish(channels, length - 1500)
    case.meta["enable_changes"] = masks
    return case


def case_short_reset(seed):
    length = 12000
    case = Case("short_reset", length, seed)
    channels = (0, 1, 2, 3)
    rng = np.random.default_rng(seed)
    cmds = case.cmds

    # Power-up reset of 1 to 6 clocks, one length per simulator seed
    cmds.power_up(1, 6)

    # Access in clock 0, then reset values
    cmds.read(spec.REG_ID, spec.ID_VALUE)
    cmds.read(spec.REG_CONTROL, 0)
    cmds.read(spec.REG_ENABLE, 0)
    cmds.read(spec.REG_APPLY, 0)
    cmds.read(spec.REG_STATUS, spec.STATUS_IDLE)
    cmds.read(spec.REG_BIN_BASE, spec.BIN_BASE_RESET)
    for ch in channels:
        cmds.read(spec.channel_address(ch, spec.CH_CHANNEL_STATUS), spec.CHANNEL_STATUS_IDLE)

    # Pulses on four channels, checked against the model
    case.start(channels)
    isolated_train(case, channels, 2000, 9000, 1000, (200, 8000), rng)
    case.finish(channels, length - 1500)
    return case


def case_sync_back(seed):
    length = 24000
    case = Case("sync_back", length, seed)
    rng = np.random.default_rng(seed)
    cmds = case.cmds
    low_half = range(8)
    high_half = range(8, spec.NUM_CHANNELS)
    status_mask = spec.STATUS_SYNC_ARMED | spec.STATUS_SYNC_MISSED | spec.STATUS_SYNC_LOADED
    case.start(range(spec.NUM_CHANNELS))

    def load(at, value):
        cmds.at(at).write(spec.REG_CONTROL, 0)
        cmds.wait(200)
        cmds.write(spec.REG_SYNC_VALUE_LO, value)
        cmds.write(spec.REG_SYNC_VALUE_HI, 0)
        cmds.write(spec.REG_COMMAND, spec.COMMAND_SYNC_ARM)
        edge = cmds.clock
        cmds.sync()
        cmds.read(spec.REG_STATUS, spec.STATUS_SYNC_LOADED, status_mask)
        cmds.write(spec.REG_STATUS, spec.STATUS_SYNC_LOADED)
        cmds.write(spec.REG_CONTROL, 1)
        log(f"sync_back: load of {value} at edge {edge}, RUN set again in clock {cmds.clock}")
        return edge, cmds.clock

    # One pulse on channel 0, a load that sets now back to 100, and a second pulse 50 clocks after RUN
    case.stim.pulse(0, 2600.3, 3000, gen.GAMMA)
    _edge, running = load(3400, 100)
    case.stim.pulse(0, running + 50.3, 3000, gen.NEUTRON)

    # Records on channels 0 to 7, a load of 0, then records on channels 8 to 15 only
    isolated_train(case, low_half, running + 800, 12000, 1200, (500, 6000), rng)
    _edge, running = load(13000, 0)
    isolated_train(case, high_half, running + 50, 20000, 1200, (500, 6000), rng)
    case.finish(range(spec.NUM_CHANNELS), length - 1500)
    return case


def case_sync_status(seed):
    length = 6000
    case = Case("sync_status", length, seed)
    cmds = case.cmds
    case.start((0,), run=False)
    bank = spec.STATUS_ACTIVE_BANK | spec.STATUS_BANK_VALID
    outcomes = spec.STATUS_SYNC_LOADED | spec.STATUS_SYNC_MISSED
    begin = 800
    load = (0, 0)

    # Reads that return STATUS as it stood in clock t0 + 2, t0 + 3 and t0 + 4, first for a load
    # with RUN at 0 and then for a miss with RUN at 1. A read whose setup is in clock r returns
    # the value of r + 2, and SYNC n puts t0 n clocks after its own clock.
    for outcome in ("loaded", "missed"):
        if outcome == "missed":
            cmds.at(begin).write(spec.REG_CONTROL, 1)
            begin += 200
        for offset in (2, 3, 4):
            value = 0x1000 * (offset + 1) + (0 if outcome == "loaded" else 0x100)
            cmds.at(begin).write(spec.REG_STATUS, outcomes)
            cmds.write(spec.REG_SYNC_VALUE_LO, value)
            cmds.write(spec.REG_SYNC_VALUE_HI, 0)
            cmds.write(spec.REG_COMMAND, spec.COMMAND_SYNC_ARM)
            if offset == 2:
                edge = cmds.clock + 1
                cmds.sync(1)
            else:
                edge = cmds.clock
                cmds.sync(0)
            cmds.at(edge + offset - 2)
            word = bank | (spec.STATUS_IDLE if outcome == "loaded" else 0)
            if offset == 2:
                word |= spec.STATUS_SYNC_ARMED
            else:
                word |= spec.STATUS_SYNC_LOADED if outcome == "loaded" else spec.STATUS_SYNC_MISSED
            log(f"sync_status: {outcome}, edge t0 {edge}, STATUS of clock t0 + {offset} read from clock "
                f"{cmds.clock}, expected 0x{word:02x}")
            cmds.read(spec.REG_STATUS, word)

            # A snapshot shows whether now was loaded
            if outcome == "loaded":
                load = (edge, value)
            snapshot = cmds.at(edge + 100).clock
            cmds.write(spec.REG_COMMAND, spec.COMMAND_SNAPSHOT)
            cmds.read(spec.REG_SNAP_NOW_LO, load[1] + snapshot + 3 - load[0])
            cmds.read(spec.REG_SNAP_NOW_HI, 0)
            begin = cmds.clock + 100
    case.finish((0,), begin)
    return case


CASES = {
    "basic": case_basic, "rate": case_rate, "stall": case_stall,
    "pileup_pairs": case_pileup_pairs, "pileup_single": case_pileup_single,
    "timing": case_timing, "class_agreement": case_class_agreement, "gate_edges": case_gate_edges,
    "overrange_stuck": case_overrange_stuck, "undershoot": case_undershoot,
    "tables_under_traffic": case_tables_under_traffic, "same_clock": case_same_clock,
    "reset_mid_traffic": case_reset_mid_traffic, "sync": case_sync,
    "apply_under_traffic": case_apply_under_traffic, "apply_edge": case_apply_edge,
    "loss_burst": case_loss_burst,
    "local_level": case_local_level, "sync_mid_run": case_sync_mid_run,
    "sync_run_fall": case_sync_run_fall,
    "pileup_shapes": case_pileup_shapes, "polarity_live": case_polarity_live,
    "slow_tail_rate": case_slow_tail_rate, "dc_step": case_dc_step, "apply_busy": case_apply_busy,
    "snapshot_clear": case_snapshot_clear, "short_gate_marks": case_short_gate_marks,
    "registers": case_registers, "disabled_channel": case_disabled_channel,
    "switch_off_sweep": case_switch_off_sweep, "short_reset": case_short_reset,
    "sync_back": case_sync_back, "sync_status": case_sync_status,
}
MEASUREMENT_CASES = ("pileup_pairs", "pileup_single", "timing", "class_agreement")


def build(name, outdir, seed=1):
    if name not in CASES:
        raise SystemExit(f"unknown case {name}; known: {' '.join(sorted(CASES))}")
    log(f"building {name} (seed {seed}) in {outdir}")
    case = CASES[name](seed)
    case.save(outdir)
    return case


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write stim.hex and cmds.txt of a named case")
    parser.add_argument("name", help="case name or 'list'")
    parser.add_argument("outdir", nargs="?")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)
    if args.name == "list":
        print(" ".join(sorted(CASES)))
        return 0
    if args.outdir is None:
        parser.error("outdir is required")
    build(args.name, args.outdir, args.seed)
    return 0


if __name__ == "__main__":
    sys.exit(main())
