"""Self-tests of the model pieces."""

import os
import sys
import tempfile
import unittest

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from slk_model import block  # noqa: E402
from slk_model import channel  # noqa: E402
from slk_model import files  # noqa: E402
from slk_model import generator  # noqa: E402
from slk_model import processor  # noqa: E402
from slk_model import spec  # noqa: E402


class ProcessorTest(unittest.TestCase):
    def test_reciprocal_is_18_bits(self):
        self.assertEqual(len(processor.RECIPROCAL), 1024)
        self.assertTrue(all(1 << 17 < value < 1 << 18 for value in processor.RECIPROCAL))
        self.assertEqual(processor.RECIPROCAL[0], round(2 ** 29 / 2049))

    def test_ratio_close_to_exact(self):
        for total in (1, 3, 1000, 4097, 123456, spec.SUM_MAX):
            for tail in (0, total // 3, total - 1):
                value, invalid = processor.ratio(total, tail)
                self.assertFalse(invalid)
                self.assertLessEqual(abs(value - tail / total * 65536), 2 + 65536 / 2048)

    def test_invalid_and_full_ratio(self):
        self.assertEqual(processor.ratio(0, 5), (0, True))
        self.assertEqual(processor.ratio(10, -1), (0, True))
        self.assertEqual(processor.ratio(10, 10), (0xFFFF, False))

    def test_bins(self):
        self.assertEqual(processor.energy_bin(0, 8), 0)
        self.assertEqual(processor.energy_bin(1 << 12, 8), 16)
        self.assertEqual(processor.energy_bin(7 << 10, 8), 4 * (12 - 8) + 3)
        self.assertEqual(processor.energy_bin(3, 0), 6)
        self.assertEqual(processor.energy_bin(spec.SUM_MAX, 0), 31)

    def test_class_order(self):
        flags = spec.FLAG_SAT_TAIL
        self.assertEqual(processor.classify(100, flags, 0, 10, True), spec.CLASS_INVALID)
        self.assertEqual(processor.classify(100, 0, 0, 10, False), spec.CLASS_INVALID)
        self.assertEqual(processor.classify(100, 0, 200, 100, True), spec.CLASS_NEUTRON)
        self.assertEqual(processor.classify(99, 0, 100, 200, True), spec.CLASS_GAMMA)
        self.assertEqual(processor.classify(150, 0, 100, 200, True), spec.CLASS_AMBIGUOUS)


class ChannelPiecesTest(unittest.TestCase):
    def test_raw_fraction(self):
        self.assertEqual(channel.raw_fraction(1, 0), 63)
        self.assertEqual(channel.raw_fraction(1, 1), 32)
        self.assertEqual(channel.raw_fraction(1, 63), 1)

    def test_gate_integral_rounds_once(self):
        prefix = [100 * (t + 1) for t in range(20)]
        value, saturated = channel.gate_integral(prefix, 5, 10, 100 << 10)
        self.assertEqual((value, saturated), (0, False))
        value, _ = channel.gate_integral(prefix, 5, 3, (100 << 10) + 43)
        self.assertEqual(value, 4 * 300 - (3 * ((100 << 10) + 43) + 128) // 256)
        self.assertEqual(channel.gate_integral(prefix, 5, 0, 0), (0, False))

    def test_integral_saturates(self):
        prefix = [16383 * (t + 1) for t in range(300)]
        self.assertEqual(channel.gate_integral(prefix, 10, 256, 0), (spec.SUM_MAX, True))

    def test_trigger_on_step(self):
        x = [1000] * 40 + [1000 + 500] * 40
        config = spec.default_config()
        arm = {"onset": 40, "level": 1000, "config": config, "crossing": None}
        outcome = None
        for t in range(40, 60):
            outcome = channel.step_arm(arm, t, x, x[t] - x[t - config["rise"]])
            if outcome is not None:
                break
        self.assertEqual(outcome[0], 42)


class ChannelRunTest(unittest.TestCase):
    def test_isolated_pulse_gives_one_clean_record(self):
        length = 6000
        lane = generator.Lane(length, noise=2.0)
        lane.add_pulse(3000.4, 3000, generator.GAMMA)
        data, valid, over = lane.quantize()
        inputs = channel.ChannelInputs(length)
        inputs.enable = [t >= 4 for t in range(length)]
        inputs.run = [True] * length
        model = channel.ChannelModel(0, data.tolist(), valid.tolist(), over.tolist(), inputs).run()
        events = channel.build_events(model)
        self.assertEqual(len(events), 1)
        event = events[0]
        self.assertFalse(event["flags"] & (spec.FLAG_SECOND_TRIGGER | spec.FLAG_RIDING | spec.FLAG_BAD_SAMPLE | spec.FLAG_BASELINE_UNSETTLED))
        self.assertAlmostEqual(model.baseline[2990] / 1024, 1000, delta=2)
        self.assertIn(event["trigger"]["reference"], (3000, 3001, 3002))

    def test_warmup_blocks_arming(self):
        length = 2000
        lane = generator.Lane(length, noise=1.0)
        lane.add_pulse(300.0, 3000, generator.GAMMA)
        data, valid, over = lane.quantize()
        inputs = channel.ChannelInputs(length)
        inputs.enable = [t >= 100 for t in range(length)]
        inputs.run = [True] * length
        model = channel.ChannelModel(0, data.tolist(), valid.tolist(), over.tolist(), inputs).run()
        self.assertEqual(model.triggers, [])
        self.assertTrue(model.warmup_flag[611] and not model.warmup_flag[612])

    def test_enable_restarts_as_after_reset(self):
        length = 12000
        lane = generator.Lane(length, noise=3.0)
        for time in range(1500, length - 1000, 700):
            lane.add_pulse(time + 0.3, 2500, generator.GAMMA)
        data, valid, over = lane.quantize()
        valid[6000:6003] = False
        runs = []
        for enable in ([4 <= t < 5000 or t >= 6000 for t in range(length)],
                       [t >= 6000 for t in range(length)]):
            inputs = channel.ChannelInputs(length)
            inputs.enable = enable
            inputs.run = [True] * length
            model = channel.ChannelModel(0, data.tolist(), valid.tolist(), over.tolist(), inputs).run()
            runs.append((model, channel.build_events(model)))
        (again, again_events), (fresh, fresh_events) = runs

        # Off from 5000: the status holds and nothing arms
        self.assertTrue(all(again.baseline[t] == again.baseline[5100] for t in range(5100, 6000)))
        self.assertTrue(all(again.noise[t] == again.noise[5100] for t in range(5100, 6000)))
        self.assertFalse(any(again.warmup_flag[5000:6000]))
        self.assertFalse(any(5000 <= trigger["onset"] < 6000 for trigger in again.triggers))

        # From the enable clock on, the same as a channel enabled once after reset
        self.assertEqual(again.x[6000:6003], [0, 0, 0])
        for name in ("baseline", "noise", "stuck", "settled", "excursion_flag", "warmup_flag", "busy"):
            self.assertEqual(getattr(again, name)[6000:], getattr(fresh, name)[6000:], name)
        fields = ("short", "tail", "total", "flags")
        late = [tuple(event[name] for name in fields) for event in again_events
                if event["trigger"]["onset"] >= 6000]
        self.assertEqual(late, [tuple(event[name] for name in fields) for event in fresh_events])
        self.assertEqual(len(late), 6)


def run_lane(data, config=None, enable_at=None, valid=None, apply_at=(), length=None, run=True):
    """Channel model over a lane with ENABLE from enable_at and RUN as given."""
    length = length or len(data)
    inputs = channel.ChannelInputs(length)
    if config is not None:
        inputs.shadow = [(0, config)]
    inputs.apply_requests = list(apply_at)
    inputs.enable = [enable_at is not None and t >= enable_at for t in range(length)]
    inputs.run = [run] * length
    valid = valid if valid is not None else [True] * length
    return channel.ChannelModel(0, list(data), list(valid), [False] * length, inputs).run()


class ConditionerTest(unittest.TestCase):
    def test_baseline_step_rounds_half_up(self):
        self.assertEqual(channel.baseline_step(1000, 0), 1000)
        self.assertEqual(channel.baseline_step(-7, 0), -7)
        self.assertEqual(channel.baseline_step(32, 6), 1)
        self.assertEqual(channel.baseline_step(31, 6), 0)
        self.assertEqual(channel.baseline_step(-32, 6), 0)
        self.assertEqual(channel.baseline_step(-33, 6), -1)
        self.assertEqual(channel.baseline_step(-3, 1), -1)

    def test_baseline_settles_within_half_a_step(self):
        length = 4000
        data = [2000] * 600 + [2010] * (length - 600)
        model = run_lane(data, enable_at=4)
        self.assertEqual(model.baseline[10], 2000 << 10)
        error = model.baseline[-1] - (2010 << 10)
        self.assertLessEqual(abs(error), 1 << 5)
        self.assertTrue(model.settled[-1])

    def test_reseed_after_long_excursion(self):
        config = spec.default_config()
        config["exc_time"] = 1
        data = [1000] * 1000 + [3000] * 200
        model = run_lane(data, config=config, enable_at=0, apply_at=[0], run=False)
        self.assertEqual(model.baseline[1000], model.baseline[999])
        # Sixteen outside samples, then the next evaluated sample seeds
        self.assertNotEqual(model.baseline[1031], 3000 << 10)
        self.assertEqual(model.baseline[1032], 3000 << 10)
        self.assertTrue(model.excursion_flag[1002])
        self.assertFalse(model.settled[1032])

    def test_noise_saturates(self):
        config = spec.default_config()
        config["bl_shift"] = 0
        config["bl_window"] = 16383
        data = [16383 if t % 4 < 2 else 1 for t in range(6000)]
        model = run_lane(data, config=config, enable_at=0, apply_at=[0], run=False)
        self.assertEqual(model.noise[-1], spec.NOISE_MAX)

    def test_stuck_toggles_stay_inside_a_window(self):
        window = spec.STUCK_WINDOW
        data = []
        for t in range(2 * window + 1):
            bit1 = 2 if t < window else 0
            data.append(0x1000 | bit1 | (0x20 if t % 2 else 0))
        valid = [t % 7 != 3 for t in range(2 * window + 1)]
        model = run_lane(data, valid=valid, enable_at=0)
        # Bits 0 to 4 never toggle below bit 5, and bit 1 changes only across the window edge
        self.assertEqual(model.stuck[window], 0x2 << 16 | 0x1D)
        self.assertEqual(model.stuck[-1], 0x2 << 16 | 0x1F)

    def test_apply_copies_eight_clocks_after_the_write(self):
        length = 2000
        data = [1000] * length
        written = 1000
        model = run_lane(data, enable_at=4, apply_at=[written + 1])
        self.assertEqual(model.apply_copies, [written + spec.APPLY_WAIT])
        self.assertFalse(model.pending_flag[written])
        self.assertTrue(all(model.pending_flag[written + 1:written + 9]))
        self.assertFalse(model.pending_flag[written + 9])
        self.assertEqual(model.config_changes[-1][0], written + spec.APPLY_WAIT + 1)

    def test_pending_apply_blocks_arming(self):
        length = 3000
        data = [1000] * 1004 + [3000] * (length - 1004)
        model = run_lane(data, enable_at=4, apply_at=[1001])
        self.assertEqual(model.triggers, [])
        self.assertEqual(model.rejects, [])
        self.assertTrue(model.dead[1004] and not model.live[1004])


class PileupTest(unittest.TestCase):
    def test_mark_onset_is_bounded(self):
        start = 700
        p_values = [0] * start + [5, -5, 5] + [3] * 20 + [-5] + [0] * 60
        first = [0, 0]
        for t in range(2, len(p_values)):
            first.append(p_values[t] + first[t - 2])
        data = []
        level = 1000
        for step in first:
            level += step
            data.append(level)
        model = run_lane(data, enable_at=0, run=False)
        marks = [mark for mark in model.marks if mark["at"] > start]
        mark_at = start + 23
        self.assertEqual([(mark["at"], mark["onset"]) for mark in marks], [(mark_at, mark_at - 15)])

    def test_after_loss_goes_to_the_next_kept_event(self):
        events = [{"lost": lost, "flags": 0} for lost in (False, True, True, False, False, True)]
        channel.mark_after_loss(events)
        self.assertEqual([event["flags"] for event in events],
                         [0, 0, 0, spec.FLAG_AFTER_LOSS, 0, 0])


class FormatTest(unittest.TestCase):
    def test_record_round_trip(self):
        record = {"ts": (5 << 48) | 123456, "frac": 33, "channel": 11, "ratio": 40000, "bin": 17,
                  "class": 2, "bank": 1, "flags": 0x405, "short": -5, "tail": 8388607, "total": -8388608}
        beat0, beat1 = spec.pack_record(record)
        unpacked = spec.unpack_record(beat0, beat1)
        for name in spec.RECORD_FIELDS:
            self.assertEqual(unpacked[name], record[name])
        self.assertEqual(unpacked["unused0"], 0)

    def test_clamps(self):
        config = spec.default_config()
        spec.unpack_channel_register(0x0C, 0xFFFFFFFF, config)
        self.assertEqual((config["pre"], config["short"]), (32, 256))
        spec.unpack_channel_register(0x08, 0, config)
        self.assertEqual((config["min_width"], config["holdoff"]), (1, 16))

    def test_records_split_at_reset_marker(self):
        record = {"ts": 100, "frac": 0, "channel": 1, "ratio": 0, "bin": 0, "class": 3, "bank": 0,
                  "flags": 0, "short": 0, "tail": 0, "total": 0}
        beat0, beat1 = spec.pack_record(record)
        line = f"{{}} {beat0:032x} {beat1:032x}\n"
        with tempfile.TemporaryDirectory() as folder:
            path = os.path.join(folder, "records.txt")
            with open(path, "w") as handle:
                handle.write(line.format(500) + "# RESET\n" + line.format(900) + "# RESET\n")
            segments = files.read_records(path)
        self.assertEqual([len(segment) for segment in segments], [1, 1, 0])

    def test_command_writer_clocks(self):
        writer = files.CommandWriter()
        writer.at(10).write(0x8, 1)
        writer.read(0x0, 0)
        writer.sync()
        writer.end()
        self.assertEqual(writer.lines[0].split()[0], "10")
        self.assertEqual(writer.lines[1].split()[0], "14")
        self.assertEqual(writer.lines[2].split()[0], "18")
        self.assertEqual(writer.lines[3].split()[0], "26")

    def test_delayed_sync_frees_the_slot(self):
        writer = files.CommandWriter()
        writer.at(10).sync(3)
        writer.write(0x8, 0)
        writer.end()
        self.assertEqual(writer.lines[0], "10 SYNC 3")
        self.assertEqual(writer.lines[1].split()[0], "11")
        commands = [(10, "SYNC", [3], 1), (10, "W", [0x8, 0], 2), (0, "END", [], 3)]
        schedule = block.Schedule(commands)
        self.assertEqual([action[0] for action in schedule.segments[0]], [10, 11, 15])


class SyncAtRunFallTest(unittest.TestCase):
    def decide(self, offset, pulse_at=None, enable_lead=None, stopped=False):
        """Outcome of a sync decided offset clocks after the last clock with RUN = 1.

        When stopped, RUN stays 0 and the ENABLE bit clears in place of RUN."""
        writer = files.CommandWriter()
        writer.at(4).write(spec.REG_ENABLE, 1)
        writer.write(spec.REG_COMMAND, spec.COMMAND_SYNC_ARM)
        writer.write(spec.REG_SYNC_VALUE_LO, 0x1000)
        if not stopped:
            writer.write(spec.REG_CONTROL, 1)

        # The write issued in clock s clears RUN from s + 4, and t0 = issue + delay
        stop = 1000
        last_run = stop + 3
        edge = last_run + offset - 2
        if enable_lead is None:
            writer.at(stop - 1).sync(edge - (stop - 1))
        else:
            writer.at(stop - enable_lead - 1).sync(edge - (stop - enable_lead - 1))
            writer.write(spec.REG_ENABLE, 0)
        writer.at(stop).write(spec.REG_ENABLE if stopped else spec.REG_CONTROL, 0)
        writer.at(1600).end()
        length = 1700
        lane = generator.Lane(length, noise=0.0)
        if pulse_at is not None:
            lane.add_pulse(pulse_at, 3000, generator.GAMMA)
        data, valid, over = lane.quantize()
        path = os.path.join(self.folder, "cmds.txt")
        writer.save(path)
        model = block.BlockModel(data[None, :], valid[None, :], over[None, :], files.read_commands(path),
                                 channels=1, verbose=False)
        self.model = model.run()
        segment = model.segments[0]
        self.assertEqual(segment.syncs, [edge])
        if stopped:
            self.assertFalse(segment.run.any())
            self.assertEqual(segment.enable[0, last_run:last_run + 2].tolist(), [1, 0])
        else:
            self.assertFalse(segment.run[last_run + 1] or not segment.run[last_run])
        if enable_lead is not None:
            self.assertEqual(segment.enable[0, last_run - enable_lead:last_run + 2].tolist(),
                             [1] + [0] * (enable_lead + 1))
        return segment

    def setUp(self):
        self.temporary = tempfile.TemporaryDirectory()
        self.folder = self.temporary.name

    def tearDown(self):
        self.temporary.cleanup()

    def test_last_run_clock_misses(self):
        self.assertEqual(self.decide(0).sync_events[0][1], "missed")

    def test_first_five_stopped_clocks_miss(self):
        for offset in (1, 2, 3, 4, 5):
            with self.subTest(offset=offset):
                self.assertEqual(self.decide(offset).sync_events[0][1], "missed")

    def test_sixth_stopped_clock_loads(self):
        segment = self.decide(6)
        self.assertEqual(segment.sync_events[0][1], "loaded")
        self.assertEqual(segment.loads, [(1007, 0x1000)])
        self.assertEqual(self.model.now(segment, 1007 + 2), 1009)
        self.assertEqual(self.model.now(segment, 1007 + 3), 0x1003)

    def test_arm_on_last_run_sample_misses(self):
        for offset in (2, 6):
            with self.subTest(offset=offset):
                segment = self.decide(offset, pulse_at=1003.4)
                self.assertEqual([trigger["onset"] for trigger in segment.models[0].triggers], [1003])
                self.assertEqual(segment.sync_events[0][1], "missed")

    def test_enable_cleared_before_run_falls(self):
        self.assertEqual(self.decide(5, enable_lead=4).sync_events[0][1], "missed")
        self.assertEqual(self.decide(6, enable_lead=4).sync_events[0][1], "loaded")

    def test_enable_cleared_while_stopped_loads(self):
        for offset in (0, 1):
            with self.subTest(offset=offset):
                self.assertEqual(self.decide(offset, stopped=True).sync_events[0][1], "loaded")


class GeneratorTest(unittest.TestCase):
    def test_rise_time(self):
        for kind in (generator.GAMMA, generator.NEUTRON):
            self.assertAlmostEqual(generator.shape(kind).rise_ns(), 2.0, delta=0.05)

    def test_slow_fraction_orders_tail(self):
        gamma = generator.shape(generator.GAMMA).values
        neutron = generator.shape(generator.NEUTRON).values
        self.assertGreater(neutron[-20000:].sum(), gamma[-20000:].sum())


if __name__ == "__main__":
    unittest.main()
