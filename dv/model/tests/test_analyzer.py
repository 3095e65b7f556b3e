"""Self-tests of the analyzer model."""

import contextlib
import io
import os
import sys
import tempfile
import unittest

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from slk_model.analyzer import cases  # noqa: E402
from slk_model.analyzer import check  # noqa: E402
from slk_model.analyzer import files  # noqa: E402
from slk_model.analyzer import generator as gen  # noqa: E402
from slk_model.analyzer import loopback  # noqa: E402
from slk_model.analyzer import spec  # noqa: E402
from slk_model.analyzer.model import Access, SegmentModel, engine_results, frame  # noqa: E402

UNITS = spec.UNITS_PER_SAMPLE
CONFIG = dict(spec.default_config(), predelay=4, gate=10, long_delay=100, rossi_shift=0)


def brute_force(times, breaks, config):
    """Gates and Rossi window straight from their definitions, one pair at a time."""
    predelay = UNITS * config["predelay"]
    gate = UNITS * config["gate"]
    delay = UNITS * config["long_delay"]
    span = spec.ROSSI_BINS << config["rossi_shift"]
    rows = []
    for j, time in enumerate(times):
        first = max(index for index in range(j + 1) if breaks[index])
        earlier = list(range(first, j))
        ra = sum(1 for i in earlier if time - (predelay + gate) < times[i] <= time - predelay)
        a = sum(1 for i in earlier if time - (delay + predelay + gate) < times[i] <= time - (delay + predelay))
        window = earlier[-spec.ROSSI_WINDOW:]
        hits = [(time - times[i]) >> config["rossi_shift"] for i in window if time - times[i] < span]
        truncated = len(window) == spec.ROSSI_WINDOW and time - times[window[0]] < span
        rows.append((ra, a, sorted(hits), truncated))
    return rows


def run_model(times, clock_step=40, config=None, flags=None):
    """Model of a stream of one-channel neutron events inside one running cycle."""
    config = config or CONFIG
    rng = np.random.default_rng(1)
    accesses = []
    clock = 0
    for name, value in config.items():
        if name in spec.CONFIG_OFFSET:
            accesses.append(Access(clock, clock + 3, True, spec.CONFIG_OFFSET[name], value, 0xF))
            clock += 4
    for address, data in ((spec.COMMAND, spec.CLEAR), (spec.CTRL, spec.CTRL_ENABLE), (spec.COMMAND, spec.START)):
        accesses.append(Access(clock, clock + 3, True, address, data, 0xF))
        clock += 4 if data != spec.CLEAR else 300
    events = [gen.Event(time, 3, flags=(flags or {}).get(index, 0)) for index, time in enumerate(times)]
    beats = gen.beats_for(events, rng, clock + 10, spacing=clock_step)
    return SegmentModel(beats, accesses, observed=False).run()


class GateTest(unittest.TestCase):
    def results(self, times, config=CONFIG):
        breaks = [index == 0 for index in range(len(times))]
        return engine_results(times, breaks, config)

    def test_ra_gate_edges(self):
        predelay, gate = UNITS * CONFIG["predelay"], UNITS * CONFIG["gate"]
        trigger = 10 ** 6
        for offset, inside in ((predelay - 1, False), (predelay, True), (predelay + 1, True),
                               (predelay + gate - 1, True), (predelay + gate, False), (predelay + gate + 1, False)):
            ra, _a, _hits, _truncated, _bins = self.results([trigger - offset, trigger])
            self.assertEqual(ra[1], int(inside), f"offset {offset}")

    def test_a_gate_edges(self):
        base = UNITS * (CONFIG["long_delay"] + CONFIG["predelay"])
        gate = UNITS * CONFIG["gate"]
        trigger = 10 ** 7
        for offset, inside in ((base - 1, False), (base, True), (base + gate - 1, True), (base + gate, False)):
            _ra, a, _hits, _truncated, _bins = self.results([trigger - offset, trigger])
            self.assertEqual(a[1], int(inside), f"offset {offset}")

    def test_equal_times_never_in_gates(self):
        ra, a, hits, _truncated, bins = self.results([500, 500, 500])
        self.assertEqual(list(ra), [0, 0, 0])
        self.assertEqual(list(a), [0, 0, 0])
        self.assertEqual(list(hits), [0, 1, 2])
        self.assertEqual(list(bins[2]), [0, 0])

    def test_rossi_bin_edges(self):
        for shift in (0, 3, 6):
            config = dict(CONFIG, rossi_shift=shift)
            width = 1 << shift
            span = spec.ROSSI_BINS * width
            for difference, expected in ((0, 0), (width - 1, 0), (width, 1), (span - 1, 511), (span, None)):
                _ra, _a, hits, _truncated, bins = self.results([10 ** 6 - difference, 10 ** 6], config)
                if expected is None:
                    self.assertEqual(hits[1], 0)
                else:
                    self.assertEqual(list(bins[1]), [expected], f"shift {shift} difference {difference}")

    def test_truncation(self):
        times = list(range(1000, 1000 + 40 * 10, 10))
        _ra, _a, hits, truncated, _bins = self.results(times)
        self.assertEqual(list(hits[:33]), list(range(33)))
        self.assertFalse(truncated[31])
        self.assertTrue(truncated[32])
        self.assertEqual(hits[39], 32)

    def test_window_of_32_with_oldest_outside_is_not_truncated(self):
        span = spec.ROSSI_BINS << CONFIG["rossi_shift"]
        times = [0] + list(range(span, span + 32))
        _ra, _a, hits, truncated, _bins = self.results(times)
        self.assertEqual(hits[32], 31)
        self.assertFalse(truncated[32])

    def test_matches_definitions_on_random_streams(self):
        rng = np.random.default_rng(7)
        for config in (CONFIG, dict(CONFIG, predelay=1, gate=1, long_delay=0, rossi_shift=2)):
            gaps = rng.choice([0, 0, 1, 31, 64, 200, 700, 1 << 22], size=400)
            times = list(np.cumsum(gaps) + (1 << 37) - 5000)
            breaks = [index == 0 or times[index] - times[index - 1] >= spec.BREAK_GAP for index in range(len(times))]
            ra, a, hits, truncated, bins = engine_results(times, breaks, config)
            for j, row in enumerate(brute_force(times, breaks, config)):
                self.assertEqual((ra[j], a[j], sorted(bins[j]), truncated[j]), row, f"trigger {j}")
                self.assertEqual(hits[j], len(row[2]))


class StreamTest(unittest.TestCase):
    def test_framing(self):
        beats = [(0, 1, 1), (1, 0, 2), (2, 1, 3), (3, 0, 4), (4, 0, 5), (5, 0, 6), (6, 1, 7), (7, 0, 8),
                 (8, 1, 9)]
        records, errors = frame(beats)
        self.assertEqual(records, [(2, 2), (8, 8)])
        self.assertEqual(errors, [0, 4])

    def test_break_at_gap(self):
        start = 1 << 36
        times = [start, start + spec.BREAK_GAP - 1, start + 2 * spec.BREAK_GAP - 1, start + 5 * spec.BREAK_GAP]
        model = run_model(times)
        self.assertEqual(model.stored_breaks, [True, False, True, True])

    def test_time_past_2_to_37(self):
        base = (1 << 37) - 3 * 64
        times = [base + 64 * index for index in range(8)] + [base + (5 << 37) + 64 * index for index in range(4)]
        model = run_model(times)
        self.assertEqual(len(model.stored_times), 12)
        self.assertEqual(model.counter_value("ORDER_ERRORS", 1 << 40, 0), 0)
        self.assertEqual(model.stored_breaks.count(True), 2)

    def test_order_error_on_full_width(self):
        top = (1 << 64) - 2
        times = [top * 64, top * 64 + 63, 5]
        model = run_model(times)
        self.assertEqual(model.counter_value("ORDER_ERRORS", 1 << 40, 0), 1)
        self.assertEqual(len(model.stored_times), 2)

    def test_warm_needs_lookback_after_anchor(self):
        lookback = spec.lookback(CONFIG)
        times = [0, lookback - 1, lookback, lookback + 1]
        model = run_model(times)
        self.assertEqual(model.stored_counted, [False, False, True, True])

    def test_after_loss_moves_anchor(self):
        lookback = spec.lookback(CONFIG)
        times = [0, lookback, lookback + 10, 2 * lookback + 9, 2 * lookback + 10]
        model = run_model(times, flags={2: spec.AFTER_LOSS})
        self.assertEqual(model.stored_counted, [False, True, False, False, True])
        self.assertEqual(model.counter_value("UPSTREAM_LOSS", 1 << 40, 0), 1)



def writes(*entries):
    """Accesses from (ready clock, address, data) with register timing."""
    return [Access(clock - 3, clock, True, address, data, 0xF) for clock, address, data in entries]


class ControlTest(unittest.TestCase):
    def model(self, accesses, beats=()):
        return SegmentModel(list(beats), accesses, observed=False).run()

    def test_preset_runs_exactly_preset_clocks(self):
        accesses = writes((3, spec.PRESET_LO, 100), (7, spec.CTRL, 1), (11, spec.COMMAND, spec.START))
        model = self.model(accesses)
        self.assertFalse(model.running(11))
        self.assertTrue(model.running(12))
        self.assertTrue(model.running(111))
        self.assertFalse(model.running(112))

    def test_stop_in_last_running_clock_and_after(self):
        base = writes((3, spec.PRESET_LO, 100), (7, spec.CTRL, 1), (11, spec.COMMAND, spec.START))
        model = self.model(base + writes((111, spec.COMMAND, spec.STOP)))
        self.assertFalse(model.accesses[-1].expect_error)
        model = self.model(base + writes((112, spec.COMMAND, spec.STOP)))
        self.assertTrue(model.accesses[-1].expect_error)
        model = self.model(base + writes((111, spec.COMMAND, spec.START)))
        self.assertTrue(model.accesses[-1].expect_error)

    def test_refused_commands(self):
        model = self.model(writes((3, spec.COMMAND, spec.START), (7, spec.COMMAND, spec.START | spec.CLEAR),
                                  (11, spec.COMMAND, 0), (15, spec.COMMAND, spec.CLEAR),
                                  (19, spec.CTRL, 1), (23, spec.COMMAND, spec.START),
                                  (23 + 256, spec.COMMAND, spec.START), (23 + 260, spec.GATE, 5),
                                  (23 + 264, spec.CTRL, 0x101)))
        self.assertEqual([access.expect_error for access in model.accesses],
                         [True, True, False, False, False, True, False, True, False])

    def test_clear_loads_its_own_clock(self):
        rng = np.random.default_rng(2)
        beats = gen.beats_for([gen.Event(1000 + 64 * index, 1, kind=0) for index in range(3)], rng, 20, spacing=4)
        model = self.model(writes((3, spec.CTRL, 1), (25, spec.COMMAND, spec.CLEAR)), beats)
        self.assertEqual([clock for clock, _beat in model.records], [21, 25, 29])
        self.assertEqual(model.counter_value("RECORDS", 40, 0), 2)
        self.assertEqual(model.counter_value("RECORDS", 40, 4), 3)

    def test_status_write_one_to_clear(self):
        rng = np.random.default_rng(3)
        beats = gen.beats_for([gen.Event(1000, 1, flags=spec.AFTER_LOSS)], rng, 20)
        model = self.model(writes((3, spec.CTRL, 1), (21, spec.STATUS, spec.LOST)), beats)
        self.assertTrue(model.lost_visible(30, 0))
        model = self.model(writes((3, spec.CTRL, 1), (22, spec.STATUS, spec.LOST)), beats)
        self.assertFalse(model.lost_visible(30, 0))
        self.assertTrue(model.lost_visible(30, 1))

    def test_register_clamps(self):
        model = self.model(writes((3, spec.PREDELAY, 0), (7, spec.ROSSI_SHIFT, 7), (11, spec.GATE, 0x12345)))
        self.assertEqual(model.config["predelay"], 1)
        self.assertEqual(model.config["rossi_shift"], 6)
        self.assertEqual(model.config["gate"], 0x345)



class CheckerTest(unittest.TestCase):
    """The checker passes the model's own logs and fails each kind of planted difference."""

    @classmethod
    def setUpClass(cls):
        cls.folder = tempfile.TemporaryDirectory()
        case_folder = os.path.join(cls.folder.name, "case")
        with contextlib.redirect_stdout(io.StringIO()):
            cases.m5_after_loss().save(case_folder)
        cls.run_folder = os.path.join(cls.folder.name, "run")
        loopback.loopback(case_folder, cls.run_folder)
        cls.accesses = files.read_accesses(os.path.join(cls.run_folder, "analyzer_apb.txt"))
        cls.irq = files.read_irq(os.path.join(cls.run_folder, "irq.txt"))

    @classmethod
    def tearDownClass(cls):
        cls.folder.cleanup()

    def errors(self, accesses=None, irq=None):
        files.write_accesses(os.path.join(self.run_folder, "analyzer_apb.txt"), accesses or self.accesses)
        files.write_irq(os.path.join(self.run_folder, "irq.txt"), irq or self.irq)
        with contextlib.redirect_stdout(io.StringIO()):
            report, _models = check.check_folder(self.run_folder)
        return report.errors

    def changed(self, pick, change):
        segments = [[access for access in segment] for segment in self.accesses]
        target = next(access for access in segments[0] if pick(access))
        copy = files.Access(target.setup, target.ready, target.write, target.address, target.data,
                            target.strobe, target.error, target.line)
        change(copy)
        segments[0][segments[0].index(target)] = copy
        return segments

    def test_model_logs_pass(self):
        self.assertEqual(self.errors(), 0)

    def test_bin_off_by_one(self):
        segments = self.changed(lambda access: access.address == spec.HIST_ROSSI + 4 * 3,
                                lambda access: setattr(access, "data", access.data + 1))
        self.assertGreater(self.errors(segments), 0)

    def test_pslverr_flipped(self):
        segments = self.changed(lambda access: access.write and access.address == spec.COMMAND,
                                lambda access: setattr(access, "error", not access.error))
        self.assertGreater(self.errors(segments), 0)

    def test_status_bit(self):
        segments = self.changed(lambda access: not access.write and access.address == spec.STATUS,
                                lambda access: setattr(access, "data", access.data ^ spec.WARM))
        self.assertGreater(self.errors(segments), 0)

    def test_counter(self):
        segments = self.changed(lambda access: access.address == spec.COUNTER_OFFSET["UPSTREAM_LOSS"],
                                lambda access: setattr(access, "data", access.data - 1))
        self.assertGreater(self.errors(segments), 0)

    def test_wait_states(self):
        segments = self.changed(lambda access: access.address == spec.HIST_A,
                                lambda access: setattr(access, "ready", access.ready - 1))
        self.assertGreater(self.errors(segments), 0)

    def test_irq_late(self):
        irq = [[(clock + (1 if index == 1 else 0), value) for index, (clock, value) in enumerate(self.irq[0])]]
        self.assertGreater(self.errors(irq=irq), 0)

    def test_missing_access(self):
        self.assertGreater(self.errors([self.accesses[0][:-1]]), 0)


if __name__ == "__main__":
    unittest.main()
