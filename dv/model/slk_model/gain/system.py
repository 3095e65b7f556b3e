"""Closed-loop system case and its figure: python -m slk_model.gain.system case|measure <folder>."""

import argparse
import bisect
import io
import os
import re
import sys
from contextlib import redirect_stdout

import numpy as np

from .. import cases as top_cases
from .. import channel as channel_model
from .. import files as top_files
from .. import generator as pulses
from . import check
from . import files
from . import generator as gen
from . import spec
from .measure import Figures, Recorder
from .model import GainModel

LENGTH = 200000
CALIBRATION_LENGTH = 100000
ONSET_LAG = (-2, 4)
START = 3000
SPACING = (60, 100)
READY_PERCENT = 75
LINE_AMPLITUDE = 2000.0
OFFSET = 0.10
PULSE_STEPS = 4
SPECTRUM = (0.66, 1.25)
MONITOR_PERIOD = 2000
FINAL_ERROR = 0.02
CODE_SPAN = 0x400

# Short gates: a 64 ns total gate, so pulses 120 ns apart never pile up
GATES = dict(pre=4, short=8, tail=6, long=32, holdoff=16, tail_window=0)

# Loop of 32-record batches: the final position is judged, not the batch size
SETTINGS = dict(BATCH_LOG2=5, LOOP_GAIN=110, LOOP_SHIFT=0, MAX_STEP=0x1800, SETTLE=1024, RUN_LIMIT=32, DEADBAND=0)


def log(text):
    print(f"system: {text}", flush=True)


def discriminator_config():
    config = top_cases.measurement_config()
    config.update(GATES)
    return config


def quarter_steps(analog):
    """Pulse samples in quarter steps, as pulse.hex holds them."""
    return np.clip(np.rint(analog * PULSE_STEPS), 0, 0xFFFF).astype(np.int64)


def drive(base, steps, gain=1.0):
    """Samples as the lanes drive them: the pulse scaled by the gain on the baseline word, rounded half up."""
    return np.floor(base + steps / PULSE_STEPS * gain + 0.5).astype(np.int64)


def calibrate(config, seed, spectrum):
    """TOTAL of the line at the nominal amplitude, from the discriminator's model on a lane like the case's.

    The baseline estimate takes in the slow light of earlier pulses, so TOTAL per unit of
    amplitude falls as the rate and the earlier amplitudes rise. The lane therefore carries the
    case's spacing and spectrum at the nominal gain, and PEAK is the median of TOTAL over light
    among the clean line pulses.
    """
    rng = np.random.default_rng([seed, 123])
    lane = pulses.Lane(CALIBRATION_LENGTH, noise=0.0, rng=rng)
    lights = []
    arrival = START + rng.uniform(0, SPACING[1])
    while arrival < CALIBRATION_LENGTH - 3000:
        light = spectrum.draw(rng)
        lane.add_pulse(arrival, LINE_AMPLITUDE * light, pulses.GAMMA)
        lights.append((arrival, light))
        arrival += rng.uniform(*SPACING)
    base = pulses.Lane(CALIBRATION_LENGTH, rng=np.random.default_rng([seed, 124]))
    words, valid, over = base.quantize()
    data = drive(words, quarter_steps(lane.analog))
    inputs = channel_model.ChannelInputs(CALIBRATION_LENGTH)
    inputs.shadow = [(0, config)]
    inputs.apply_requests = [0]
    inputs.enable = [t >= 4 for t in range(CALIBRATION_LENGTH)]
    inputs.run = [True] * CALIBRATION_LENGTH
    model = channel_model.ChannelModel(0, [int(value) for value in data], list(valid), list(over), inputs).run()

    # Pair each clean event with the pulse that armed it, whose light starts near the onset
    arrivals = [item[0] for item in lights]
    ratios = []
    for event in channel_model.build_events(model):
        onset = event["trigger"]["onset"]
        index = bisect.bisect_right(arrivals, onset - ONSET_LAG[0]) - 1
        if event["flags"] or index < 0 or not ONSET_LAG[0] <= onset - arrivals[index] <= ONSET_LAG[1]:
            continue
        light = lights[index][1]
        if abs(light - 1.0) <= gen.HALF_WIDTH_SIGMAS * gen.SIGMA:
            ratios.append(event["total"] / light)
    if len(ratios) < 200:
        raise ValueError(f"calibration found {len(ratios)} clean line events")
    return int(round(float(np.median(ratios)))), len(ratios)


class SystemCase:
    """ADC baselines and pulses apart, discriminator commands and the engine's commands."""

    def __init__(self, seed):
        self.seed = seed
        self.rng = np.random.default_rng([seed, 31])
        self.top = top_cases.Case("system_gain", LENGTH, seed)
        self.pulses = pulses.Stimulus(LENGTH, seed, baseline=0.0, noise=0.0)
        self.cmds = files.CommandWriter()
        self.offsets = [OFFSET if channel % 2 == 0 else -OFFSET for channel in range(spec.CHANNELS)]
        self.meta = {"name": "system_gain", "seed": seed, "kind": "system", "checks": [], "marks": {}}

    def build(self):
        channels = range(spec.CHANNELS)
        config = discriminator_config()
        spectrum = gen.Spectrum(*SPECTRUM)
        peak, clean = calibrate(config, self.seed, spectrum)
        log(f"calibration: TOTAL {peak} for the line at amplitude {LINE_AMPLITUDE} over {clean} clean line pulses")

        # Configure short gates on every channel and keep the readout ready most of the time
        self.top.cmds.at(4)
        self.top.configure_all(channels, config)
        self.top.start(channels)
        self.top.cmds.ready(READY_PERCENT)

        # Draw the reference spectrum with each channel's line 10 % off
        count = 0
        for channel in channels:
            arrival = START + self.rng.uniform(0, SPACING[1])
            amplitude = LINE_AMPLITUDE * (1.0 + self.offsets[channel])
            while arrival < LENGTH - 3000:
                self.pulses.pulse(channel, arrival, amplitude * spectrum.draw(self.rng), pulses.GAMMA)
                arrival += self.rng.uniform(*SPACING)
                count += 1
        self.top.finish(channels, LENGTH - 1500)

        # Run the loop on every channel and read its words as it runs and at the end
        cmds = self.cmds
        cmds.at(8)
        for name, value in SETTINGS.items():
            cmds.write(spec.GLOBAL_OFFSET[name], value)
        for channel in channels:
            cmds.write(spec.channel_address(channel, spec.CODE_MIN), spec.CODE_RESET - CODE_SPAN)
            cmds.write(spec.channel_address(channel, spec.CODE_MAX), spec.CODE_RESET + CODE_SPAN)
            cmds.write(spec.channel_address(channel, spec.PEAK), peak)
            cmds.write(spec.channel_address(channel, spec.HALF_WIDTH), gen.half_width(peak))
        cmds.write(spec.CTRL, spec.CTRL_ENABLE | spec.IRQ_LOST | spec.IRQ_LIMIT)
        cmds.write(spec.TRACK, (1 << spec.CHANNELS) - 1)
        index = 0
        for clock in range(START, LENGTH, MONITOR_PERIOD):
            cmds.at(max(clock, cmds.clock))
            channel = index % spec.CHANNELS
            cmds.read(spec.channel_address(channel, spec.STATE if index % 3 else spec.CODE))
            index += 1
        cmds.at(LENGTH + 1000)
        cmds.read(spec.STATUS)
        for name in spec.COUNTERS:
            cmds.read(spec.COUNTER_OFFSET[name])
            cmds.read(spec.COUNTER_OFFSET[name] + 4)
        for channel in channels:
            for word in range(len(spec.CHANNEL_WORDS)):
                cmds.read(spec.channel_address(channel, 4 * word))
        cmds.end()

        self.meta.update({
            "peak": peak, "offsets": self.offsets, "settings": SETTINGS, "gates": GATES,
            "line_amplitude": LINE_AMPLITUDE, "pulses": count, "ready_percent": READY_PERCENT,
            "spacing": SPACING, "curve": {"codes_per_doubling": gen.CODES_PER_DOUBLING, "analog_delay": 0},
            "checks": ["broadcast beside a readout with random back-pressure",
                       "loop closed through the ADC lanes at the engine's live codes",
                       "engine model on the records the readout took", "final peak position of every channel"],
        })
        log(f"{count} pulses on {spec.CHANNELS} channels over {LENGTH} clocks, PEAK {peak}, HALF_WIDTH "
            f"{gen.half_width(peak)}")
        return self

    def save(self, folder):
        os.makedirs(folder, exist_ok=True)

        # Write the baseline and noise to stim.hex and the pulses alone, in quarter steps, to pulse.hex
        data, valid, over = self.top.stim.lanes_words()
        top_files.write_stim(os.path.join(folder, "stim.hex"), data, valid, over)
        analog = np.array([lane.analog for lane in self.pulses.lanes])
        steps = quarter_steps(analog)
        with open(os.path.join(folder, "pulse.hex"), "w") as handle:
            for column in steps.T:
                handle.write(" ".join(f"{int(word):04x}" for word in column))
                handle.write("\n")
        self.top.cmds.save(os.path.join(folder, "top_cmds.txt"))

        # Judge the engine's accesses by the model, which needs no records to refuse a write
        GainModel().run([], self.cmds.planned[0], self.cmds.clock)
        self.cmds.save(os.path.join(folder, "cmds.txt"))
        self.meta["end"] = self.cmds.clock
        self.meta["top_end"] = self.top.cmds.clock
        files.write_case_json(os.path.join(folder, "case.json"), self.meta)
        log(f"case written to {folder}")
        return 0


def measure(folder):
    figures = Figures()
    meta = files.read_case_json(folder) or {}
    report = check.Report(limit=20)
    text = io.StringIO()
    check.GainModel = Recorder
    with redirect_stdout(text):
        report, models = check.check_folder(folder, report)
    figures.target("model_match", f"{report.errors} mismatches", "0", report.errors == 0)
    for line in [line for line in text.getvalue().splitlines() if "MISMATCH" in line][:5]:
        print(f"measure:   {line}", flush=True)
    if not models or models[-1] is None or "offsets" not in meta:
        figures.missing("system_final_peak", "the model or case.json could not be read")
        return figures
    model = models[-1]
    strobes = files.read_codes(os.path.join(folder, files.CODES_LOG))[-1]
    final = strobes[-1][2] if strobes else (spec.CODE_RESET,) * spec.CHANNELS
    errors = []
    for channel in range(spec.CHANNELS):
        position = (1.0 + meta["offsets"][channel]) * gen.analog_gain(final[channel])
        errors.append(position - 1.0)
        batches = len(model.ends[channel])
        print(f"measure: channel {channel}: start {100 * meta['offsets'][channel]:+.1f} %, code "
              f"0x{final[channel]:04x} after {batches} batches, peak at {100 * (position - 1):+.2f} % of PEAK",
              flush=True)
    totals = model.counters()
    print(f"measure: {totals['RECORDS']} records, {totals['WINDOWED']} windowed, {totals['BATCHES']} batches, "
          f"{totals['UPDATES']} updates, {totals['SETTLE_SKIPS']} settle skips", flush=True)
    worst = max(abs(error) for error in errors)
    least = min(len(model.ends[channel]) for channel in range(spec.CHANNELS))
    lock = gen.Spectrum(*SPECTRUM).lock() - 1.0
    print(f"measure: average final position {100 * float(np.mean(errors)):+.2f} %, spread "
          f"{100 * float(np.std(errors)):.2f} % rms, lock point of the spectrum {100 * lock:+.2f} %", flush=True)
    figures.target("system_final_peak", f"worst {100 * worst:.2f} % over {spec.CHANNELS} channels, "
                   f"{least} batches or more each", "within 2 % from 10 % off", worst <= FINAL_ERROR)
    discriminator_match(folder, figures)
    return figures


def discriminator_match(folder, figures):
    """Records of slk_top against the discriminator's model, from the log of the system check."""
    path = os.path.join(folder, "slk_model.gain.system_check.log")
    if not os.path.exists(path):
        figures.missing("discriminator_match", "the discriminator's check log is missing")
        return
    with open(path) as handle:
        text = handle.read()
    compared = re.search(r"(\d+) records compared field by field", text)
    seen = re.search(r"(\d+) records from the testbench, (\d+) from the model", text)
    dropped = re.search(r"(\d+) records missing under the stall", text)
    verdict = re.search(r"^(PASS|FAIL) system check.*?(?:: (\d+) mismatches)?$", text, re.MULTILINE)
    if not (compared and seen and dropped and verdict):
        figures.missing("discriminator_match", "the discriminator's check log is incomplete")
        return
    passed = verdict.group(1) == "PASS"
    outcome = "0 mismatches" if passed else f"{verdict.group(2) or 'unknown'} mismatches"
    figures.target("discriminator_match", f"{outcome}, {compared.group(1)} of {seen.group(2)} model records "
                   f"compared field by field, {dropped.group(1)} dropped under the readout's stalls and checked",
                   "0", passed)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the gain system case or print its figure.")
    parser.add_argument("action", choices=("case", "measure"))
    parser.add_argument("folder")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)
    if args.action == "case":
        return SystemCase(args.seed).build().save(args.folder)
    try:
        figures = measure(args.folder)
    except (OSError, ValueError, KeyError) as fault:
        print(f"measure: ERROR {fault}", flush=True)
        print("FAIL gain system measurement: the run could not be read", flush=True)
        return 1
    if figures.missed or not figures.passed:
        print(f"FAIL gain system measurement: {figures.missed} missed", flush=True)
        return 1
    print(f"PASS gain system measurement: {figures.passed} figures", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
