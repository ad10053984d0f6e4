"""Deadline rule and envelope bounds against the figures of the specification."""

import unittest

import numpy as np

from . import gsn_out, gsn_pace, naive

W, H, D = 1920, 1200, 128


def events(period, height=H, start=1000):
    return start + period * np.arange(height, dtype=np.int64)


def lags(reach, period, previous_leave=None, start=1000):
    e = events(period, start=start)
    due = gsn_pace.deadlines(e, reach, W, D, previous_leave=previous_leave)
    return due, due - e[gsn_out.clamped_reach(reach, H)]


class DeadlineTest(unittest.TestCase):
    def test_identity_at_lag_target(self):
        _, lag = lags(np.arange(H), 3968)
        self.assertTrue((lag == 62912).all())

    def test_shift_down_group_meets_target(self):
        # The rows ahead of the bottom group leave early at 64 cycles a row, and the group W apart.
        reach = np.arange(H) + 4
        due, lag = lags(reach, 3968)
        self.assertLessEqual(lag.max(), 62912)
        self.assertEqual(lag[-1], 62912)
        self.assertTrue((np.diff(due[-5:]) == W).all())
        advance = np.diff(gsn_out.clamped_reach(reach, H)) == 1
        self.assertLessEqual(np.abs(np.diff(lag))[advance].max(), 64)
        self.assertEqual(62912 - lag.min(), 4 * W)

    def test_seam_at_60_fps(self):
        # Identity, then v = y - 4 after 800 cycles of blanking at P = 6666: row 4 at L + 2134,
        # back at L by row 38.
        period = 6666
        first, _ = lags(np.arange(H), period)
        start = 1000 + period * H + 800
        due, lag = lags(np.arange(H) - 4, period, previous_leave=int(first[-1]), start=start)
        target = 12 * period + 15296
        self.assertEqual(lag[4], target + 2134)
        self.assertEqual(lag[38], target)
        self.assertGreater(lag[37], target)
        self.assertTrue((np.abs(np.diff(lag[4:])) <= 64).all())

    def test_late_row_recovers_at_64_a_row(self):
        # A row 300 cycles late pulls the next rows down at 64 cycles a row. After one late past
        # 16P the next rows follow W apart down to 16P, and from there fall at 64 cycles a row.
        period = 3968
        e = events(period)
        reach = np.arange(H)
        target = gsn_pace.targets(e, reach, W, D)
        for late, second in ((300, 62912 + 300 - 64), (10000, 62912 + 10000 + W - period)):
            leave = gsn_pace.deadlines(e, reach, W, D, target=target)
            leave[100] += late
            for y in range(101, H):
                leave[y] = gsn_pace.deadlines(e, reach, W, D, leave=leave, target=target)[y]
            lag = leave - e
            self.assertEqual(lag[101], second)
            within = 101 + int(np.argmax(lag[101:] <= 16 * period))
            self.assertTrue((np.diff(lag[101:within]) == W - period).all())
            self.assertTrue((np.diff(lag[within:]) >= -64).all())
            self.assertEqual(lag[-1], 62912)


class TargetTest(unittest.TestCase):
    def test_against_loops(self):
        rng = np.random.default_rng(5)
        for width, height in ((64, 200), (640, 400)):
            for _ in range(3):
                steps = rng.choice([0, 1, 1, 1, 1, 1, 2], size=height)
                reach = np.cumsum(steps) - rng.integers(0, 5)
                e = 500 + (2 * width + 128) * np.arange(height)
                np.testing.assert_array_equal(gsn_pace.targets(e, reach, width, 16),
                                              naive.pace_targets(e, reach, width, 16))


class EnvelopeTest(unittest.TestCase):
    def test_full_size_margin(self):
        report = gsn_pace.envelope(np.arange(H), 3968, W, D)
        self.assertEqual(report["margin"], 11008)
        self.assertTrue(report["inside"])

    def test_band_outside(self):
        # v = y down to row 608, v = y - 4 from 640: 11,776 cycles of backlog
        reach = np.arange(H).copy()
        reach[608:640] = 608 + np.ceil((np.arange(32) + 1) * 28 / 32).astype(np.int64) - 1
        reach[640:] -= 4
        report = gsn_pace.envelope(reach, 3968, W, D)
        self.assertFalse(report["inside"])

    def test_cone_allows_two_steps_of_two_in_13_rows(self):
        step = np.ones(H, dtype=np.int64)
        step[0] = 0
        step[[604, 608]] = 2
        self.assertTrue(gsn_pace.envelope(np.cumsum(step), 3968, W, D)["inside"])
        step[612] = 2
        report = gsn_pace.envelope(np.cumsum(step), 3968, W, D)
        self.assertFalse(report["inside"])
        self.assertEqual(report["cone"], 15 * 3968 + 4864)

    def test_stalls_31_apart_inside(self):
        step = np.ones(H, dtype=np.int64)
        step[0] = 0
        step[30::31] = 0
        self.assertTrue(gsn_pace.envelope(np.cumsum(step), 3968, W, D)["inside"])
        step[30::30] = 0
        self.assertFalse(gsn_pace.envelope(np.cumsum(step) , 3968, W, D)["inside"])

    def test_shift_ends_inside(self):
        for offset in (-4, 4):
            self.assertTrue(gsn_pace.envelope(np.arange(H) + offset, 3968, W, D)["inside"])
        self.assertFalse(gsn_pace.envelope(np.arange(H) + 5, 3968, W, D)["inside"])


if __name__ == "__main__":
    unittest.main()
