"""Self-tests of the gain engine model."""

import os
import random
import tempfile
import unittest

from slk_model.gain import check, files, spec
from slk_model.gain.model import Access, GainModel, clamp_move, loop_step

PEAK = 1000
HALF = 100
LEFT = 950
RIGHT = 1050


class Bench:
    """Drives one model with accesses one after another and records at chosen clocks."""

    def __init__(self):
        self.model = GainModel()
        self.clock = 0
        self.accesses = []
        self.beats = []

    def access(self, write, address, data=0, strobe=0xF, ready=None):
        if ready is not None:
            self.clock = max(self.clock, ready - spec.access_clocks(address) + 1)
        else:
            self.clock = max(self.clock, self.model.done - spec.access_clocks(address) + 2)
        setup = self.clock
        acc = Access(setup, setup + spec.access_clocks(address) - 1, write, address, data & 0xFFFFFFFF, strobe)
        if ready is not None and acc.ready != ready:
            raise ValueError(f"access cannot be ready at {ready}, the bus is free from {self.clock}")
        self.model.access(acc)
        self.accesses.append(acc)
        self.clock = acc.ready + 1
        return acc

    def write(self, address, data, strobe=0xF, ready=None):
        return self.access(True, address, data, strobe, ready)

    def read(self, address, ready=None):
        acc = self.access(False, address, ready=ready)
        self.model.advance(acc.ready)
        return acc

    def value(self, address, ready=None):
        acc = self.read(address, ready)
        if acc.expect_error:
            raise AssertionError(f"read of 0x{address:04x} refused")
        return acc.expect

    def record(self, clock, energy, channel=0, klass=0, flags=0):
        first, second = spec.make_record(channel, energy, klass, flags)
        self.model.deliver(clock - 1, 0, first)
        self.model.deliver(clock, 1, second)
        self.beats += [(clock - 1, 0, first), (clock, 1, second)]
        return clock

    def records(self, start, energies, channel=0, spacing=2):
        clock = start
        for energy in energies:
            self.record(clock, energy, channel)
            clock += spacing
        return clock - spacing

    def setup(self, channel=0, track=True, enable=True, peak=PEAK, half=HALF, **settings):
        values = {"BATCH_LOG2": 4, "SETTLE": 0, "RUN_LIMIT": 0}
        values.update(settings)
        for name, value in values.items():
            self.write(spec.GLOBAL_OFFSET[name], value)
        self.write(spec.channel_address(channel, spec.PEAK), peak)
        self.write(spec.channel_address(channel, spec.HALF_WIDTH), half)
        if track:
            self.write(spec.TRACK, 1 << channel)
        if enable:
            self.write(spec.CTRL, spec.CTRL_ENABLE)
        self.model.advance(self.clock)
        return self.clock

    def settle(self):
        self.clock = max([self.clock] + [beat[0] for beat in self.beats]) + 64
        self.model.advance(self.clock)


def batch(left, right):
    """Energies of one batch with the given side counts, right ones last."""
    return [LEFT] * left + [RIGHT] * right


class Definitions(unittest.TestCase):
    def test_step_rounds_toward_zero(self):
        self.assertEqual(loop_step(-3, 1, 1, 1 << 20, 0), 1)
        self.assertEqual(loop_step(3, 1, 1, 1 << 20, 0), -1)
        self.assertEqual(loop_step(-3, 1, 1, 1 << 20, 1), -1)
        self.assertEqual(loop_step(-1, 1, 1, 1 << 20, 0), 0)
        self.assertEqual(loop_step(-1000, 255, 0, 0x800, 0), 0x800)
        self.assertEqual(loop_step(1000, 255, 0, 0x800, 1), 0x800)

    def test_clamp_bounds_the_move(self):
        inside = 0x100 << 8
        self.assertEqual(clamp_move(inside, -0x200 * 256, 0x80, 0x200), (0x80 << 8, True))
        self.assertEqual(clamp_move(inside, 0x10, 0x80, 0x200), (inside + 0x10, False))
        above = 0x300 << 8
        self.assertEqual(clamp_move(above, 0x100, 0x80, 0x200), (above, True))
        self.assertEqual(clamp_move(above, -0x100, 0x80, 0x200), (above - 0x100, False))

    def test_map(self):
        self.assertTrue(spec.is_mapped(spec.TIMEOUT))
        self.assertFalse(spec.is_mapped(0x0040))
        self.assertFalse(spec.is_mapped(spec.COUNTER_END))
        self.assertTrue(spec.is_mapped(spec.COUNTER_END - 4))
        self.assertTrue(spec.is_mapped(spec.channel_address(15, spec.BATCHES)))
        self.assertFalse(spec.is_mapped(spec.channel_address(3, 0x24)))
        self.assertFalse(spec.is_mapped(spec.channel_address(3, 0x3C)))
        self.assertFalse(spec.is_mapped(spec.CHANNEL_END))
        self.assertFalse(spec.is_mapped(spec.CTRL + 2))
        self.assertEqual(spec.access_clocks(0x0123), 4)

    def test_codes_line(self):
        codes = tuple(0x1000 + index for index in range(spec.CHANNELS))
        text = files.format_codes(codes)
        self.assertTrue(text.startswith("100f"))
        self.assertEqual(files.parse_codes(text), codes)


class Windows(unittest.TestCase):
    def side_counts(self, energies, peak=PEAK, half=HALF):
        bench = Bench()
        bench.setup(peak=peak, half=half, BATCH_LOG2=15)
        bench.records(bench.clock + 2, energies)
        bench.settle()
        counters = bench.model.counters()
        state = bench.model.channel_state(0)
        return state["left"], state["right"], counters["OUT_OF_WINDOW"]

    def test_edges(self):
        self.assertEqual(self.side_counts([PEAK - HALF]), (1, 0, 0))
        self.assertEqual(self.side_counts([PEAK - 1]), (1, 0, 0))
        self.assertEqual(self.side_counts([PEAK]), (0, 1, 0))
        self.assertEqual(self.side_counts([PEAK + HALF - 1]), (0, 1, 0))
        self.assertEqual(self.side_counts([PEAK + HALF]), (0, 0, 1))
        self.assertEqual(self.side_counts([PEAK - HALF - 1]), (0, 0, 1))

    def test_zero_half_width_empties_both(self):
        self.assertEqual(self.side_counts([PEAK, PEAK - 1], half=0), (0, 0, 2))

    def test_exact_over_the_whole_range(self):
        low = -(1 << 31)
        self.assertEqual(self.side_counts([low, -1, 0x7FFFFFFF], peak=0x7FFFFFFF, half=0xFFFFFFFF), (2, 1, 0))
        self.assertEqual(self.side_counts([low, 0x7FFFFFFE, 0x7FFFFFFF], peak=low, half=0xFFFFFFFF), (0, 2, 1))
        self.assertEqual(self.side_counts([low + 4, low + 5], peak=low + 5, half=0x10), (1, 1, 0))


class Loop(unittest.TestCase):
    def test_negative_step_rounds_toward_zero(self):
        bench = Bench()
        start = bench.setup(LOOP_GAIN=3, LOOP_SHIFT=2)
        end = bench.records(start + 2, batch(9, 7))
        bench.model.advance(end + spec.L_UPDATE)
        self.assertEqual(bench.model.accumulator(0), (spec.CODE_RESET << 8) + 1)
        self.assertEqual(len(bench.model.strobes), 1)
        self.assertEqual(bench.model.counters()["UPDATES"], 0)
        end = bench.records(end + spec.L_UPDATE + 2, batch(7, 9))
        bench.model.advance(end + spec.L_UPDATE)
        self.assertEqual(bench.model.accumulator(0), spec.CODE_RESET << 8)

    def test_update_timing_and_polarity(self):
        for polarity, sign in ((0, -1), (1, 1)):
            bench = Bench()
            start = bench.setup(POLARITY=polarity, LOOP_GAIN=128, LOOP_SHIFT=0)
            end = bench.records(start + 2, batch(4, 12))
            bench.model.advance(end + spec.L_UPDATE - 1)
            self.assertEqual(bench.model.code(0), spec.CODE_RESET)
            bench.model.advance(end + spec.L_UPDATE)
            self.assertEqual(bench.model.code(0), spec.CODE_RESET + sign * 4)
            clock, mask, codes = bench.model.strobes[-1]
            self.assertEqual((clock, mask, codes[0]), (end + spec.L_UPDATE, 1, spec.CODE_RESET + sign * 4))
            self.assertEqual(bench.model.code_at(0, end + spec.L_UPDATE - 1), spec.CODE_RESET)
            self.assertEqual(bench.model.code_at(0, end + spec.L_UPDATE), spec.CODE_RESET + sign * 4)
            code = bench.value(spec.channel_address(0, spec.CODE), ready=end + spec.L_UPDATE + 1)
            self.assertEqual(code, spec.CODE_RESET + sign * 4)
            updates = bench.value(spec.COUNTER_OFFSET["UPDATES"])
            self.assertEqual(updates, 1)

    def test_move_clamp_with_code_outside_limits(self):
        bench = Bench()
        bench.write(spec.SETTLE, 0)
        bench.write(spec.channel_address(0, spec.CODE), 40000)
        bench.write(spec.channel_address(0, spec.CODE_MAX), 36000)
        start = bench.setup(LOOP_GAIN=255, LOOP_SHIFT=0, MAX_STEP=256)
        self.assertEqual(bench.model.code(0), 40000)

        # Asked to raise the code: held, clamped
        end = bench.records(start + 2, batch(12, 4))
        bench.model.advance(end + spec.L_UPDATE)
        self.assertEqual(bench.model.code(0), 40000)
        self.assertTrue(bench.model.channel_state(0)["at_limit"])
        status = bench.value(spec.STATUS)
        self.assertEqual(status & spec.LIMIT, spec.LIMIT)
        strobes = len(bench.model.strobes)

        # Asked to lower it: one MAX_STEP toward the limits, not onto them
        end = bench.records(bench.clock + 2, batch(4, 12))
        bench.model.advance(end + spec.L_UPDATE)
        self.assertEqual(bench.model.code(0), 39999)
        self.assertFalse(bench.model.channel_state(0)["at_limit"])
        self.assertEqual(len(bench.model.strobes), strobes + 1)
        word = bench.value(spec.channel_address(0, spec.STATE))
        self.assertEqual(word & spec.STATE_AT_LIMIT, 0)


class Settle(unittest.TestCase):
    def after_batch_end(self, settle, gap):
        """Whether a record gap clocks after an acting batch end is skipped."""
        bench = Bench()
        start = bench.setup(SETTLE=settle)
        end = bench.records(start + 2, batch(4, 12))
        bench.record(end + gap, LEFT)
        bench.settle()
        counters = bench.model.counters()
        self.assertEqual(counters["SELECTED"], 17)
        return counters["SETTLE_SKIPS"] == 1

    def test_edges(self):
        self.assertTrue(self.after_batch_end(100, 99))
        self.assertFalse(self.after_batch_end(100, 100))

    def test_back_to_back_across_batch_end(self):
        self.assertTrue(self.after_batch_end(3, 2))
        self.assertFalse(self.after_batch_end(2, 2))
        self.assertFalse(self.after_batch_end(1, 2))
        self.assertFalse(self.after_batch_end(0, 2))

    def test_locked_batch_starts_no_settle(self):
        bench = Bench()
        start = bench.setup(SETTLE=1000, DEADBAND=2)
        end = bench.records(start + 2, batch(7, 9))
        bench.record(end + 2, LEFT)
        bench.settle()
        self.assertEqual(bench.model.counters()["SETTLE_SKIPS"], 0)
        self.assertTrue(bench.model.channel_state(0)["locked"])

    def test_code_write_settle_and_strobe(self):
        bench = Bench()
        bench.setup(track=False, SETTLE=50)
        acc = bench.write(spec.channel_address(0, spec.CODE), spec.CODE_RESET)
        write_clock = acc.ready
        bench.model.advance(write_clock + 1)
        self.assertEqual(bench.model.strobes[-1][:2], (write_clock + 1, 1))
        word = bench.value(spec.channel_address(0, spec.STATE), ready=write_clock + spec.L_COUNT)
        self.assertEqual(word & spec.STATE_SETTLING, 0)
        word = bench.value(spec.channel_address(0, spec.STATE), ready=write_clock + spec.L_COUNT + 4)
        self.assertEqual(word & spec.STATE_SETTLING, spec.STATE_SETTLING)
        bench.write(spec.TRACK, 1)
        bench.record(write_clock + 49, LEFT)
        bench.record(write_clock + 51, LEFT)
        bench.settle()
        self.assertEqual(bench.model.counters()["SETTLE_SKIPS"], 1)
        self.assertEqual(bench.model.counters()["WINDOWED"], 1)


class Guard(unittest.TestCase):
    def run_batches(self, run_limit, batches):
        bench = Bench()
        start = bench.setup(RUN_LIMIT=run_limit, LOOP_GAIN=128, LOOP_SHIFT=0, SETTLE=0)
        clock = start
        for _ in range(batches):
            clock = bench.records(clock + 2, batch(4, 12))
        bench.model.advance(clock + spec.L_UPDATE)
        bench.clock = max(bench.clock, clock + spec.L_UPDATE)
        return bench

    def test_below_limit(self):
        bench = self.run_batches(3, 2)
        state = bench.model.channel_state(0)
        self.assertEqual((state["run"], state["run_sign"], state["guard"]), (2, 1, False))
        self.assertEqual(bench.model.code(0), spec.CODE_RESET - 8)
        self.assertEqual(bench.model.counters()["LOST_PEAKS"], 0)

    def test_at_limit(self):
        bench = self.run_batches(3, 3)
        state = bench.model.channel_state(0)
        self.assertEqual((state["run"], state["guard"], state["no_peak"]), (3, True, True))
        self.assertEqual(bench.model.code(0), spec.CODE_RESET - 8)
        self.assertEqual(bench.model.counters()["LOST_PEAKS"], 1)
        self.assertEqual(bench.value(spec.STATUS) & spec.LOST, spec.LOST)

        # Held batches still end, nothing acts until tracking restarts
        clock = bench.records(bench.clock + 2, batch(4, 12))
        bench.model.advance(clock + spec.L_UPDATE)
        self.assertEqual(bench.model.code(0), spec.CODE_RESET - 8)
        self.assertEqual(bench.model.channel_state(0)["batches"], 4)
        bench.clock = clock + spec.L_UPDATE
        bench.write(spec.TRACK, 0)
        bench.write(spec.TRACK, 1)
        bench.model.advance(bench.clock)
        state = bench.model.channel_state(0)
        self.assertEqual((state["run"], state["guard"], state["no_peak"]), (0, False, False))
        clock = bench.records(bench.clock + 2, batch(4, 12))
        bench.model.advance(clock + spec.L_UPDATE)
        self.assertEqual(bench.model.code(0), spec.CODE_RESET - 12)

    def test_sign_change_and_lock_restart_the_run(self):
        bench = Bench()
        start = bench.setup(RUN_LIMIT=2, LOOP_GAIN=128, LOOP_SHIFT=0, DEADBAND=2)
        clock = bench.records(start + 2, batch(4, 12))
        clock = bench.records(clock + 2, batch(12, 4))
        clock = bench.records(clock + 2, batch(7, 9))
        clock = bench.records(clock + 2, batch(12, 4))
        bench.model.advance(clock + spec.L_UPDATE)
        state = bench.model.channel_state(0)
        self.assertEqual((state["run"], state["run_sign"], state["guard"]), (1, 0, False))
        self.assertEqual(bench.model.code(0), spec.CODE_RESET + 4)


class Timeout(unittest.TestCase):
    def test_tick_in_batch_end_clock(self):
        bench = Bench()
        bench.setup(TIMEOUT=1)
        tick = spec.TICK_PERIOD - 1
        bench.records(tick - 30, batch(4, 12))
        bench.model.advance(tick + 10)
        self.assertEqual(bench.model.counters()["TIMEOUTS"], 0)
        self.assertEqual(bench.model.channel_state(0)["ticks"], 0)

        # The next tick times out, and the record in its clock is counted, then discarded
        bench.record(2 * spec.TICK_PERIOD - 1, LEFT)
        bench.model.advance(2 * spec.TICK_PERIOD + 10)
        counters = bench.model.counters()
        self.assertEqual((counters["TIMEOUTS"], counters["WINDOWED"]), (1, 17))
        state = bench.model.channel_state(0)
        self.assertEqual((state["left"], state["timed_out"], state["no_peak"], state["ticks"]), (0, True, True, 0))
        self.assertEqual(bench.model.discarded, 1)

        # A batch end clears NO_PEAK
        bench.records(2 * spec.TICK_PERIOD + 20, batch(8, 8))
        bench.model.advance(2 * spec.TICK_PERIOD + 80)
        self.assertFalse(bench.model.channel_state(0)["no_peak"])

    def test_silent_channel_times_out_every_timeout(self):
        bench = Bench()
        bench.setup(TIMEOUT=2)
        bench.model.advance(7 * spec.TICK_PERIOD)
        self.assertEqual(bench.model.counters()["TIMEOUTS"], 3)
        self.assertEqual(bench.model.channel_state(0)["ticks"], 1)
        bench.clock = 7 * spec.TICK_PERIOD + 8
        word = bench.value(spec.channel_address(0, spec.STATE))
        self.assertEqual(word >> spec.STATE_TICKS_SHIFT, 1)
        self.assertEqual(bench.value(spec.STATUS) & spec.TIMEOUT_BIT, spec.TIMEOUT_BIT)


class Cancel(unittest.TestCase):
    def clear_at(self, offset):
        bench = Bench()
        start = bench.setup(LOOP_GAIN=128, LOOP_SHIFT=0, SETTLE=500)
        end = bench.records(start + 2, batch(4, 12))
        bench.clock = start
        bench.write(spec.TRACK, 0, ready=end + offset)
        bench.model.advance(end + 40)
        self.assertEqual(bench.model.channel_state(0)["batches"], 1)
        self.assertEqual(bench.model.channel_state(0)["settle_start"], end)
        return bench.model.code(0) != spec.CODE_RESET

    def test_clear_cancels_up_to_two_before(self):
        self.assertFalse(self.clear_at(0))
        self.assertFalse(self.clear_at(spec.L_UPDATE - 2))
        self.assertTrue(self.clear_at(spec.L_UPDATE - 1))
        self.assertTrue(self.clear_at(spec.L_UPDATE))

    def test_clear_in_clock_before_batch_end(self):
        bench = Bench()
        start = bench.setup()
        end = bench.records(start + 2, batch(4, 12))
        bench.clock = start
        bench.write(spec.TRACK, 0, ready=end - 1)
        bench.model.advance(end + 40)
        self.assertEqual(bench.model.channel_state(0)["batches"], 0)
        self.assertEqual(bench.model.discarded, 15)


class Registers(unittest.TestCase):
    def test_refused_writes(self):
        bench = Bench()
        bench.setup(LOOP_GAIN=10)
        checks = [
            (spec.LOOP_GAIN, 20, 0xF, True),
            (spec.POLARITY, 1, 0x0, True),
            (spec.channel_address(0, spec.PEAK), 5, 0xF, True),
            (spec.channel_address(0, spec.CODE), 5, 0xF, True),
            (spec.channel_address(1, spec.PEAK), 5, 0xF, False),
            (spec.channel_address(1, spec.CODE_MAX), 0x7000, 0xF, False),
            (spec.channel_address(1, spec.CODE_MIN), 0x7001, 0xF, True),
            (spec.channel_address(1, spec.CODE_MIN), 0x7001, 0x0, True),
            (spec.channel_address(1, spec.CODE), 0x7001, 0xF, True),
            (spec.channel_address(1, spec.CODE), 0x7001, 0x0, True),
            (spec.channel_address(1, spec.CODE), 0x6000, 0x0, False),
            (spec.channel_address(1, spec.CODE), 0x7100, 0x2, True),
            (spec.channel_address(1, spec.CODE_MAX), 0x9000, 0xF, False),
            (spec.channel_address(1, spec.LAST), 0, 0xF, True),
            (spec.channel_address(1, 0x24), 0, 0xF, True),
            (spec.ID, 0, 0xF, True),
            (spec.COUNTER_OFFSET["RECORDS"], 0, 0xF, True),
            (0x0040, 0, 0xF, True),
            (spec.CTRL + 1, 0, 0xF, True),
            (spec.STATUS, spec.STICKY, 0xF, False),
            (spec.TRACK, 3, 0xF, False),
        ]
        for address, data, strobe, refused in checks:
            acc = bench.write(address, data, strobe)
            bench.model.advance(acc.ready)
            self.assertEqual(acc.expect_error, refused, f"write 0x{address:04x} 0x{data:x} strobe {strobe}")
        self.assertEqual(bench.value(spec.LOOP_GAIN), 10)
        self.assertEqual(bench.value(spec.POLARITY), 0)
        self.assertEqual(bench.value(spec.channel_address(1, spec.PEAK)), 5)
        self.assertEqual(bench.value(spec.channel_address(1, spec.CODE_MAX)), 0x9000)
        self.assertEqual(bench.value(spec.channel_address(1, spec.CODE)), spec.CODE_RESET)
        self.assertEqual(len(bench.model.strobes), 1)
        acc = bench.read(0x0802)
        self.assertEqual((acc.expect_error, acc.expect), (True, 0))

    def test_field_clamps(self):
        bench = Bench()
        bench.write(spec.BATCH_LOG2, 2)
        self.assertEqual(bench.value(spec.BATCH_LOG2), 4)
        bench.write(spec.BATCH_LOG2, 0x13)
        self.assertEqual(bench.value(spec.BATCH_LOG2), 4)
        bench.write(spec.LOOP_SHIFT, 0xFFFF)
        self.assertEqual(bench.value(spec.LOOP_SHIFT), 15)
        bench.write(spec.CTRL, 0xFFFFFFFE)
        self.assertEqual(bench.value(spec.CTRL), 0xF00)
        bench.write(spec.channel_address(2, spec.CODE), 0x12345, 0x3)
        self.assertEqual(bench.value(spec.channel_address(2, spec.CODE)), 0x2345)

    def test_count_visibility(self):
        bench = Bench()
        start = bench.setup()
        record = bench.record(start + 20, LEFT)
        self.assertEqual(bench.value(spec.COUNTER_OFFSET["RECORDS"], ready=record + spec.L_COUNT), 0)
        self.assertEqual(bench.value(spec.COUNTER_OFFSET["RECORDS"], ready=record + spec.L_COUNT + 4), 1)
        bench.record(bench.clock + 10, LEFT)
        count_clock = bench.clock + 14
        bench.record(count_clock, RIGHT)
        address = spec.channel_address(0, spec.COUNT)
        self.assertEqual(bench.value(address, ready=count_clock + spec.L_COUNT), 2)
        self.assertEqual(bench.value(address, ready=count_clock + spec.L_COUNT + 4), 2 | 1 << 16)

    def test_state_visibility(self):
        bench = Bench()
        bench.setup(enable=False)
        acc = bench.write(spec.CTRL, spec.CTRL_ENABLE)
        address = spec.channel_address(0, spec.STATE)
        self.assertEqual(bench.value(address, ready=acc.ready + spec.L_COUNT + 1), 0)
        self.assertEqual(bench.value(address, ready=acc.ready + spec.L_COUNT + 5), spec.STATE_TRACKING)
        self.assertEqual(bench.value(spec.STATUS) & spec.ENABLED, spec.ENABLED)

    def test_counter_high_and_low(self):
        bench = Bench()
        bench.model.visible[spec.COUNTER_INDEX["RECORDS"]] = 0x1_0000_0005
        bench.model.visible[spec.COUNTER_INDEX["SELECTED"]] = 0x7_0000_0003
        self.assertEqual(bench.value(spec.COUNTER_OFFSET["RECORDS"] + 4), 0)
        self.assertEqual(bench.value(spec.COUNTER_OFFSET["RECORDS"]), 5)
        self.assertEqual(bench.value(spec.COUNTER_OFFSET["RECORDS"] + 4), 1)
        self.assertEqual(bench.value(spec.COUNTER_OFFSET["SELECTED"] + 4), 1)
        self.assertEqual(bench.value(spec.COUNTER_OFFSET["SELECTED"]), 3)
        self.assertEqual(bench.value(spec.COUNTER_OFFSET["RECORDS"] + 4), 7)

    def test_sticky_and_irq(self):
        bench = Bench()
        bench.write(spec.CTRL, spec.IRQ_FRAME_ERROR | spec.CTRL_ENABLE)
        bench.model.advance(bench.clock)
        error_clock = bench.clock + 10
        bench.model.deliver(error_clock, 1, 0)
        bench.model.advance(error_clock + 20)
        self.assertEqual(bench.model.irq_changes, [(0, 0), (error_clock + spec.L_COUNT + 1, 1)])
        bench.clock = error_clock + 20
        clear = bench.write(spec.STATUS, spec.FRAME_ERROR)
        bench.model.advance(clear.ready + 5)
        self.assertEqual(bench.model.irq_changes[-1], (clear.ready + 2, 0))

        # A clear in the clock the event sets the bit leaves it set
        event = bench.clock + 20
        bench.model.deliver(event, 1, 0)
        bench.write(spec.STATUS, spec.FRAME_ERROR, ready=event + spec.L_COUNT - 1)
        bench.model.advance(event + 20)
        bench.clock = event + 20
        self.assertEqual(bench.value(spec.STATUS) & spec.FRAME_ERROR, spec.FRAME_ERROR)
        counters = bench.model.counters()
        self.assertEqual(counters["FRAME_ERRORS"], 2)

    def test_framing(self):
        bench = Bench()
        bench.write(spec.CTRL, spec.CTRL_ENABLE)
        bench.model.advance(bench.clock)
        clock = bench.clock + 2
        for last in (1, 0, 0, 0, 1, 0, 1):
            bench.model.deliver(clock, last, 0)
            clock += 1
        bench.model.advance(clock + 10)
        counters = bench.model.counters()
        self.assertEqual((counters["FRAME_ERRORS"], counters["RECORDS"]), (2, 1))


class RandomTraffic(unittest.TestCase):
    def test_invariants(self):
        generator = random.Random(5)
        bench = Bench()
        bench.setup(channel=1, track=False, SETTLE=40, RUN_LIMIT=6, TIMEOUT=1, LOOP_GAIN=200, LOOP_SHIFT=2)
        for channel in range(4):
            bench.write(spec.channel_address(channel, spec.PEAK), PEAK)
            bench.write(spec.channel_address(channel, spec.HALF_WIDTH), HALF)
        clock = bench.clock + 2
        addresses = [spec.CTRL, spec.STATUS, spec.TRACK] + list(spec.COUNTER_OFFSET.values()) + \
            [spec.channel_address(channel, offset) for channel in range(4) for offset in range(0, 0x24, 4)]
        while clock < 3 * spec.TICK_PERIOD:
            if generator.random() < 0.98:
                bench.record(clock, generator.choice([LEFT, RIGHT, RIGHT, PEAK + 500]), generator.randrange(4))
                clock += generator.choice([2, 2, 4, 40])
                continue
            bench.clock = max(bench.clock, clock)
            kind = generator.random()
            if kind < 0.2:
                acc = bench.write(spec.TRACK, generator.randrange(16))
            elif kind < 0.25:
                acc = bench.write(spec.CTRL, generator.choice([0, 1, 0xF01]))
            elif kind < 0.35:
                acc = bench.write(spec.channel_address(generator.randrange(4), spec.CODE), generator.randrange(0x10000))
            elif kind < 0.4:
                acc = bench.write(spec.STATUS, spec.STICKY)
            else:
                acc = bench.read(generator.choice(addresses))
            clock = acc.ready + 2
        bench.settle()
        model = bench.model
        totals = model.counters()
        self.assertEqual(totals["SELECTED"], totals["SETTLE_SKIPS"] + totals["OUT_OF_WINDOW"] + totals["WINDOWED"])
        self.assertEqual(totals["WINDOWED"], 16 * totals["BATCHES"] + model.discarded + model.under_way())
        self.assertGreater(totals["UPDATES"], 10)
        self.assertGreater(totals["SETTLE_SKIPS"], 10)
        self.assertGreater(totals["TIMEOUTS"], 0)
        for acc in bench.accesses:
            self.assertIsNotNone(acc.expect_error)
        for clock, mask, codes in model.strobes:
            for channel in range(spec.CHANNELS):
                self.assertEqual(model.code_at(channel, clock), codes[channel])
            self.assertNotEqual(mask, 0)


class CheckRoundTrip(unittest.TestCase):
    def make_run(self, folder):
        bench = Bench()
        start = bench.setup(LOOP_GAIN=128, LOOP_SHIFT=0, SETTLE=6)
        bench.write(spec.CTRL, spec.CTRL_ENABLE | spec.IRQ_LIMIT | spec.IRQ_FRAME_ERROR)
        clock = bench.records(start + 20, batch(4, 12) + batch(5, 13))
        bench.model.deliver(clock + 3, 1, 0)
        bench.beats.append((clock + 3, 1, 0))
        bench.clock = clock + 40
        for name in spec.COUNTERS:
            bench.read(spec.COUNTER_OFFSET[name])
            bench.read(spec.COUNTER_OFFSET[name] + 4)
        for channel in range(spec.CHANNELS):
            bench.read(spec.channel_address(channel, spec.COUNT))
        bench.read(spec.channel_address(0, spec.STATE))
        bench.read(0x0044)
        end = bench.clock + 10
        bench.model.advance(end)
        for acc in bench.accesses:
            acc.error = acc.expect_error
            if not acc.write:
                acc.data = acc.expect
        lines = []
        for acc in bench.accesses:
            kind = "W" if acc.write else ("RE" if acc.expect_error else "RL")
            if acc.write and acc.expect_error:
                kind = "WE"
            lines.append(f"{acc.setup} {kind} 0x{acc.address:04x} 0x{acc.data:08x}")
        lines.append(f"{end} END")
        with open(os.path.join(folder, "cmds.txt"), "w") as handle:
            handle.write("\n".join(lines) + "\n")
        files.write_case_json(os.path.join(folder, "case.json"), {"name": "round_trip", "seed": 1})
        files.write_beats(os.path.join(folder, files.BEATS_LOG), [bench.beats])
        files.write_accesses(os.path.join(folder, files.APB_LOG), [bench.accesses])
        files.write_irq(os.path.join(folder, files.IRQ_LOG), [bench.model.irq_changes[1:]])
        files.write_codes(os.path.join(folder, files.CODES_LOG), [bench.model.strobes])
        return bench

    def test_pass_and_fail(self):
        with tempfile.TemporaryDirectory() as folder:
            bench = self.make_run(folder)
            self.assertGreater(len(bench.model.strobes), 2)
            self.assertGreater(len(bench.model.irq_changes), 1)
            report, _models = check.check_folder(folder, check.Report(limit=None))
            self.assertEqual(report.errors, 0)

            # One wrong read, one wrong code, one missing irq change
            reads = [acc for acc in bench.accesses if not acc.write]
            reads[-2].data ^= 1
            files.write_accesses(os.path.join(folder, files.APB_LOG), [bench.accesses])
            strobes = list(bench.model.strobes)
            clock, mask, codes = strobes[1]
            strobes[1] = (clock, mask, (codes[0] + 1,) + codes[1:])
            files.write_codes(os.path.join(folder, files.CODES_LOG), [strobes])
            files.write_irq(os.path.join(folder, files.IRQ_LOG), [[]])
            report, _models = check.check_folder(folder, check.Report(limit=None))
            self.assertEqual(report.errors, 3)

            os.remove(os.path.join(folder, files.CODES_LOG))
            report, _models = check.check_folder(folder, check.Report(limit=None))
            self.assertEqual(report.errors, 1)


if __name__ == "__main__":
    unittest.main()
