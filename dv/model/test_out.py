import unittest

import numpy as np

from model import gsn_out


class WordTest(unittest.TestCase):
    def test_fields(self):
        word = gsn_out.output_words(np.array([0x1234]), np.array([0xAB]), np.array([0xCD]))
        self.assertEqual(int(word[0]), 0xCDAB1234)


class MapTest(unittest.TestCase):
    def test_pitch(self):
        self.assertEqual(gsn_out.map_pitch(1920), 7680)
        self.assertEqual(gsn_out.map_pitch(64), 256)
        self.assertEqual(gsn_out.map_pitch(68), 320)
        self.assertEqual(gsn_out.map_address(0x1000, 68, 3, 2), 0x1000 + 640 + 12)

    def test_bursts_and_strobes(self):
        words = np.arange(68 * 2, dtype=np.uint32).reshape(2, 68) + 0x100
        bursts = gsn_out.map_bursts(words, 0x4000)
        self.assertEqual(len(bursts), 10)
        self.assertEqual([address for address, _ in bursts[:5]], [0x4000 + 64 * k for k in range(5)])
        address, beats = bursts[4]
        self.assertEqual([strb for _, strb in beats], [0xFFFF, 0, 0, 0])
        self.assertEqual(beats[0][0], sum(int(words[0, 64 + k]) << (32 * k) for k in range(4)))
        # beat k carries the words at byte offsets 16k .. 16k + 15
        self.assertEqual(bursts[5][1][1][0] & 0xFFFFFFFF, int(words[1, 4]))
        memory = gsn_out.apply_bursts({}, bursts)
        self.assertEqual(len(memory), 68 * 2)
        np.testing.assert_array_equal(gsn_out.read_map(memory, 0x4000, 68, 2), words)
        with self.assertRaises(KeyError):
            gsn_out.read_map(memory, 0x8000, 68, 2)


class PacingTest(unittest.TestCase):
    # W 64, D 16 and P 400 give L = 4800 + 960 = 5760 and 2W = 128. PACE_CONST
    # is the cap 4 (2W + 128) - 64 = 960, below 7W + 4D + 1344 = 1856.
    WIDTH, DISP, PERIOD = 64, 16, 400
    LAG = 5760

    def pace(self, reach, **kwargs):
        height = len(reach)
        events = 1000 + self.PERIOD * np.arange(height)
        return events, gsn_out.deadlines(events, np.asarray(reach), self.WIDTH, self.DISP, **kwargs)

    def test_constants(self):
        self.assertEqual(gsn_out.lag_target(self.PERIOD, self.WIDTH, self.DISP), self.LAG)
        self.assertEqual(gsn_out.lag_target(3968, 1920, 128), 62912)
        self.assertEqual(gsn_out.pace_const(640, 32), 5568)
        self.assertEqual(gsn_out.pace_const(12, 8), 544)

    def test_identity(self):
        events, (deadline, lag) = self.pace(np.arange(40))
        self.assertEqual(set(lag.tolist()), {self.LAG})
        self.assertEqual(int(deadline[-1]), int(events[-1]) + self.LAG)

    def test_period_from_first_rows(self):
        events = np.concatenate([[0, 400], 400 + 500 * np.arange(1, 20)])
        _, lag = gsn_out.deadlines(events, np.arange(21), self.WIDTH, self.DISP)
        self.assertEqual(set(lag.tolist()), {self.LAG})

    def test_period_shortest_of_four(self):
        # A 49-cycle gap in line 1 makes E(1) - E(0) 449, but P is the shortest of the
        # first four periods (449, 400, 400, 400), so L stays 6656 on every row.
        events = np.concatenate([[0], 49 + 400 * np.arange(1, 30)])
        self.assertEqual(gsn_out.line_period(events), 400)
        _, lag = gsn_out.deadlines(events, np.arange(30), self.WIDTH, self.DISP)
        self.assertEqual(set(lag.tolist()), {self.LAG})

    def test_period_lines_counted(self):
        # Periods 450, 420, 410, 405 and then 300: the fifth is not looked at.
        events = np.cumsum([0, 450, 420, 410, 405, 300, 300])
        self.assertEqual(gsn_out.line_period(events), 405)
        # Three rows have only two periods.
        self.assertEqual(gsn_out.line_period(np.array([0, 430, 840])), 410)

    def test_shift_up_stall_group(self):
        # v = y - 4: rows 0 to 4 all wait for source row 0 and leave 2W apart.
        events, (deadline, lag) = self.pace(np.arange(20) - 4)
        self.assertEqual(lag.tolist()[:6], [self.LAG - 512, self.LAG - 384, self.LAG - 256,
                                            self.LAG - 128, self.LAG, self.LAG])
        self.assertEqual(set(lag.tolist()[4:]), {self.LAG})
        self.assertEqual(int(deadline[0]), int(events[0]) + self.LAG - 512)

    def test_shift_down_clamps(self):
        # v = y + 4: the last five rows share source row H - 1, and row 14 starts the spread.
        _, (_, lag) = self.pace(np.arange(20) + 4)
        self.assertEqual(lag.tolist()[-6:], [self.LAG - 448, self.LAG - 512, self.LAG - 384,
                                             self.LAG - 256, self.LAG - 128, self.LAG])

    def test_isolated_stall(self):
        # Rows 10 and 11 share reach 10. Row 9 may leave only 64 cycles earlier than L.
        reach = np.concatenate([np.arange(12), np.arange(11, 20)])
        reach[11] = 10
        _, (_, lag) = self.pace(reach)
        self.assertEqual(lag.tolist()[7:13], [self.LAG, self.LAG, self.LAG - 64, self.LAG - 128,
                                              self.LAG, self.LAG])

    def test_isolated_stall_full_width(self):
        # At W 1920 the 3840 cycles of a stall spread over the 60 rows ahead of it.
        width, disp, period = 1920, 128, 3968
        lag_full = gsn_out.lag_target(period, width, disp)
        reach = np.arange(130)
        reach[101:] -= 1
        events = period * np.arange(130)
        deadline, lag = gsn_out.deadlines(events, reach, width, disp)
        self.assertEqual(int(lag[100]), lag_full - 3840)
        self.assertEqual(int(lag[101]), lag_full)
        self.assertEqual([int(lag[100 - m]) for m in (1, 30, 59, 60, 61)],
                         [lag_full - 3776, lag_full - 1920, lag_full - 64, lag_full, lag_full])
        self.assertTrue((np.abs(np.diff(lag[:101])) <= 64).all())
        self.assertTrue((np.diff(deadline) >= 2 * width).all())

    def test_look_ahead_spreads_long_stall(self):
        # With 2W = 4480 the spread needs 70 rows, which the 320-row look-ahead covers:
        # row 100 is 4480 early and each row above it 64 cycles less, back to L at row 30.
        width, disp, period = 2240, 16, 5000
        lag_full = gsn_out.lag_target(period, width, disp)
        reach = np.arange(120)
        reach[101:] -= 1
        _, lag = gsn_out.deadlines(period * np.arange(120), reach, width, disp)
        self.assertEqual([int(lag[y]) for y in (30, 31, 37, 38, 100, 101)],
                         [lag_full, lag_full - 64, lag_full - 448, lag_full - 512,
                          lag_full - 4480, lag_full])
        self.assertTrue((np.abs(np.diff(lag[:101])) <= 64).all())

    def test_look_ahead_is_width_at_most(self):
        # At W 64 the look-ahead is 64 rows. Rows 59 to 99 share reach 59, so row 59 is
        # 40 * 2W = 5120 early with the whole group in view. Row 36 sees it all
        # (L - 5120 + 23 * 64), row 35 only up to row 98 (L - 4992 + 24 * 64), and row 0
        # sees up to row 63, which is back at L eight rows above row 59.
        reach = np.minimum(np.arange(100), 59)
        _, (_, lag) = self.pace(reach)
        self.assertEqual(gsn_out.look_ahead(self.WIDTH), 64)
        self.assertEqual(gsn_out.look_ahead(1920), 320)
        self.assertEqual([int(lag[y]) for y in (0, 35, 36, 59, 99)],
                         [self.LAG, self.LAG - 3456, self.LAG - 3648, self.LAG - 5120, self.LAG])

    def test_previous_frame(self):
        # The previous frame's last row left 500 cycles too late for row 0.
        events, (plain, _) = self.pace(np.arange(10))
        previous = int(plain[0]) - 128 + 500
        _, (deadline, lag) = self.pace(np.arange(10), previous_leave=previous)
        self.assertEqual(int(deadline[0]), previous + 128)
        self.assertEqual(lag.tolist()[:3], [self.LAG + 500, self.LAG + 228, self.LAG])

    def test_late_row(self):
        _, (deadline, _) = self.pace(np.arange(20))
        leave = deadline.copy()
        leave[5] += 1000
        _, (later, lag) = self.pace(np.arange(20), leave=leave)
        self.assertEqual(int(later[6]), int(leave[5]) + 128)
        self.assertEqual(int(lag[5] - lag[4]), 1000)


if __name__ == "__main__":
    unittest.main()
