"""Self-tests of the filter's stream generator and measurement statistics."""

import os
import sys
import tempfile
import unittest

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from slk_model.filter import generator as gen  # noqa: E402
from slk_model.filter import measure  # noqa: E402
from slk_model.filter import spec  # noqa: E402
from slk_model.filter import system  # noqa: E402
from slk_model.filter.model import Judge, Record  # noqa: E402

SETTINGS = dict(spec.default_settings(), VETO_CHANNELS=1 << measure.VETO_CHANNEL)


def short_stream(seed=3, crosstalk=True):
    config = gen.ArrayConfig(segment_ms=(2.0, 0.6), segment_start_samples=measure.LINE_SEGMENT_STARTS,
                             veto_channel=measure.VETO_CHANNEL, crosstalk=crosstalk)
    return gen.generate(config, seed)


def judge_all(stream, settings):
    """Cross-talk and veto verdicts of the model's judge, every record enabled."""
    judge = Judge()
    crosstalk = np.zeros(len(stream), dtype=bool)
    vetoed = np.zeros(len(stream), dtype=bool)
    for index in range(len(stream)):
        first, second = stream.beats(index)
        record = Record(index, 0, 0, first, second)
        judge.judge(record, settings, gen.NEIGHBORS, index == 0)
        crosstalk[index] = record.crosstalk
        vetoed[index] = record.vetoed
    return crosstalk, vetoed


class IntervalTest(unittest.TestCase):
    def test_against_a_grid(self):
        rng = np.random.default_rng(5)
        for _trial in range(200):
            starts = np.sort(rng.integers(0, 1000, rng.integers(0, 20)))
            window = int(rng.integers(0, 100))
            others = np.sort(rng.integers(0, 1000, rng.integers(0, 20)))
            other_window = int(rng.integers(1, 50))
            low, high = sorted(int(value) for value in rng.integers(-50, 1100, 2))
            grid = np.zeros(1300, dtype=bool)
            other = np.zeros(1300, dtype=bool)
            inside = np.zeros(1300, dtype=bool)
            for start in starts:
                grid[start + 100:start + window + 100] = True
            for start in others:
                other[start + 100:start + other_window + 100] = True
            inside[low + 100:high + 100] = True
            self.assertEqual(measure.union_length(starts, window, low, high), int((grid & inside).sum()))
            begins, ends = measure.merged(starts, window)
            other_begins, other_ends = measure.merged(others, other_window)
            self.assertEqual(measure.overlap_length(begins, ends, other_begins, other_ends), int((grid & other).sum()))


class GeneratorTest(unittest.TestCase):
    @classmethod
    def setUpClass(cls):
        cls.stream = short_stream()

    def test_time_order(self):
        stream = self.stream
        for segment in range(len(stream.bases)):
            inside = stream.segment == segment
            keys = stream.offset[inside] * gen.CHANNELS + stream.channel[inside]
            self.assertTrue(np.all(np.diff(keys) > 0))
        self.assertLess(stream.bases[1], stream.bases[0])

    def test_crosstalk_links(self):
        stream = self.stream
        for index in np.flatnonzero(stream.origin == gen.CROSSTALK):
            source = stream.reference[index]
            if source < 0:
                continue
            delay = stream.offset[index] - stream.offset[source]
            self.assertTrue(3 * gen.UNITS_PER_NS <= delay <= 20 * gen.UNITS_PER_NS)
            self.assertTrue(gen.NEIGHBORS[stream.channel[index]] >> stream.channel[source] & 1)
            self.assertEqual(stream.segment[index], stream.segment[source])

    def test_bursts_and_muons(self):
        stream = self.stream
        muons = stream.origin == gen.MUON
        self.assertTrue(np.all(stream.channel[muons] == measure.VETO_CHANNEL))
        self.assertFalse(np.any(stream.channel[~muons] == measure.VETO_CHANNEL))
        for index in np.flatnonzero(stream.origin == gen.BURST):
            muon = stream.reference[index]
            self.assertEqual(stream.origin[muon], gen.MUON)
            self.assertTrue(0 < stream.offset[index] - stream.offset[muon] <= 1000 * gen.UNITS_PER_NS)

    def test_side_file(self):
        with tempfile.TemporaryDirectory() as folder:
            path = os.path.join(folder, "origins.txt")
            gen.write_origins(path, self.stream)
            back = gen.read_origins(path)
        for name in ("segment", "offset", "channel", "kind", "flags", "origin", "reference"):
            self.assertTrue(np.array_equal(getattr(back, name), getattr(self.stream, name)), name)
        self.assertEqual(back.bases, self.stream.bases)

    def test_without_crosstalk_keeps_the_rest(self):
        clean = short_stream(crosstalk=False)
        self.assertFalse(np.any(clean.origin == gen.CROSSTALK))
        for origin in (gen.MUON, gen.SIBLING):
            self.assertTrue(np.array_equal(clean.offset[clean.origin == origin],
                                           self.stream.offset[self.stream.origin == origin]))


class StatisticsTest(unittest.TestCase):
    @classmethod
    def setUpClass(cls):
        cls.stream = short_stream(seed=7)
        cls.crosstalk, cls.vetoed = judge_all(cls.stream, SETTINGS)

    def test_injected_crosstalk(self):
        expected, missed, _others, _marked = measure.crosstalk_injected(self.stream, self.crosstalk, SETTINGS)
        self.assertGreater(len(expected), 100)
        self.assertEqual(len(missed), 0)
        unmarked = self.crosstalk.copy()
        unmarked[expected[0]] = False
        self.assertEqual(len(measure.crosstalk_injected(self.stream, unmarked, SETTINGS)[1]), 1)

    def test_accidental_marks(self):
        tally = measure.crosstalk_accidental(self.stream, self.crosstalk, SETTINGS, gen.NEIGHBORS)
        self.assertTrue(tally.within(), tally.describe())
        doubled = self.crosstalk | (np.random.default_rng(1).random(len(self.stream)) < 0.01)
        self.assertFalse(measure.crosstalk_accidental(self.stream, doubled, SETTINGS, gen.NEIGHBORS).within())

    def test_veto(self):
        _expected, missed, _faulted, _vetoed = measure.veto_bursts(self.stream, self.vetoed, SETTINGS)
        self.assertEqual(len(missed), 0)
        tally, _covered = measure.veto_accidental(self.stream, self.vetoed, SETTINGS)
        self.assertTrue(tally.within(), tally.describe())


class FollowTest(unittest.TestCase):
    def records(self, count):
        return [(2 * index, 2 * index + 1, spec.make_first(1000 + index, index % 16, spec.NEUTRON), index)
                for index in range(count)]

    def test_lost_repeated_reordered(self):
        sent = self.records(10)
        tagged = [(a, b, spec.tag(first, True, False), second) for a, b, first, second in sent]
        self.assertEqual(measure.follow(sent, tagged), (list(range(10)), None))
        self.assertEqual(measure.follow(sent, sent[:4] + sent[5:])[1], None)
        self.assertEqual(measure.follow(sent, sent[:5] + sent[4:])[1], 5)
        self.assertEqual(measure.follow(sent, sent[:3] + [sent[4], sent[3]] + sent[5:])[1], 4)
        self.assertIsNone(measure.flags_by_record(sent, sent[:4] + sent[5:]))


class DoublesTest(unittest.TestCase):
    def test_against_the_definitions(self):
        rng = np.random.default_rng(2)
        keys = np.sort(rng.integers(0, 400_000, 400))
        config = dict(system.ANALYZER_CONFIG, predelay=1, gate=32, long_delay=100, rossi_shift=0)
        units = gen.UNITS_PER_SAMPLE
        values = system.doubles(list(keys), config)
        lookback = max(units * (100 + 1 + 32), 512)
        wanted = []
        for j, key in enumerate(keys):
            if key - keys[0] < lookback:
                continue
            earlier = keys[:j]
            ra = np.sum((earlier > key - units * 33) & (earlier <= key - units))
            a = np.sum((earlier > key - units * 133) & (earlier <= key - units * 101))
            wanted.append(ra - a)
        self.assertEqual(list(values), wanted)


if __name__ == "__main__":
    unittest.main()
