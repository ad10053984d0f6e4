"""Deadline rule and envelope bounds against the figures of the specification."""

import unittest

import numpy as np

from . import gsn_pace, naive

W, H, D = 1920, 1200, 128


def events(period, height=H, start=1000):
    return start + period * np.arange(height, dtype=np.int64)


def lags(reach, period, previous_leave=None, start=1000):
    e = events(period, start=start)
    due = gsn_pace.deadlines(e, reach, W, D, previous_leave=previous_leave)
    return due, due - e[gsn_pace.clamped_reach(reach, H)]


class DeadlineTest(unittest.TestCase):
    def test_identity_at_lag_target(self):
        _, lag = lags(np.arange(H), 3968)
        self.assertTrue((lag == 62912).all())

    def test_shift_down_group_above_floor(self):
        # The rows ahead of the bottom group would leave early at 64 cycles a row, down to
        # L - 4W = 55,232 on row 1195. Rows 1180 to 1183 see source row H - 1 in their cone,
        # so their floor is 12P + PACE_FLOOR = 56,192, 64 to 192 cycles above that ramp on rows
        # 1181 to 1183. K then lets the lag fall by 64 a row to 55,424 on row 1195, and the
        # group, W apart, ends at L + 192, still inside 16P. U16 lies 512 cycles above U, so
        # the floors are below it and the 64-cycle promise holds.
        reach = np.arange(H) + 4
        due, lag = lags(reach, 3968)
        self.assertEqual((int(lag.min()), int(lag.max()), int(lag[-1])), (55424, 63104, 63104))
        self.assertEqual(int(lag[1183]), 12 * 3968 + 8576)
        self.assertLessEqual(lag.max(), 16 * 3968)
        self.assertTrue((np.diff(due[-5:]) == W).all())
        advance = np.diff(gsn_pace.clamped_reach(reach, H)) == 1
        self.assertLessEqual(np.abs(np.diff(lag))[advance].max(), 64)
        report = gsn_pace.envelope(reach, 3968, W, D)
        self.assertEqual(report["floors_above_cap"], [])
        self.assertTrue(gsn_pace.step_promised(report))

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
        plan = gsn_pace.schedules(e, reach, W, D)
        for late, second in ((300, 62912 + 300 - 64), (10000, 62912 + 10000 + W - period)):
            leave = gsn_pace.deadlines(e, reach, W, D, plan=plan)
            leave[100] += late
            for y in range(101, H):
                leave[y] = gsn_pace.deadlines(e, reach, W, D, leave=leave, plan=plan)[y]
            lag = leave - e
            self.assertEqual(lag[101], second)
            within = 101 + int(np.argmax(lag[101:] <= 16 * period))
            self.assertTrue((np.diff(lag[101:within]) == W - period).all())
            self.assertTrue((np.diff(lag[within:]) >= -64).all())
            self.assertEqual(lag[-1], 62912)


class SmallFrameTest(unittest.TestCase):
    # W 64, D 16 and P 400 give L = 4800 + 960 = 5760, with PACE_CONST at its cap
    # 4 (2W + 128) - 64 = 960, below 7W + 4D + 1344 = 1856. PACE_FLOOR is 704, so
    # no floor reaches L here.
    WIDTH, DISP, PERIOD = 64, 16, 400
    LAG = 5760

    def pace(self, reach, **kwargs):
        e = 1000 + self.PERIOD * np.arange(len(reach))
        due = gsn_pace.deadlines(e, reach, self.WIDTH, self.DISP, **kwargs)
        return e, due, gsn_pace.port_lags(e, due, reach)

    def test_constants(self):
        self.assertEqual(gsn_pace.lag_target(self.PERIOD, self.WIDTH, self.DISP), self.LAG)
        self.assertEqual(gsn_pace.lag_target(3968, 1920, 128), 62912)
        self.assertEqual(gsn_pace.pace_const(640, 32), 5568)
        self.assertEqual(gsn_pace.pace_const(12, 8), 544)
        self.assertEqual(gsn_pace.pace_floor(1920, 128), 8576)
        self.assertEqual(gsn_pace.pace_floor(640, 32), 3072)
        self.assertEqual(gsn_pace.pace_floor(12, 8), 464)
        self.assertEqual(gsn_pace.look_ahead(self.WIDTH), 64)
        self.assertEqual(gsn_pace.look_ahead(1920), 320)

    def test_identity(self):
        e, due, lag = self.pace(np.arange(40))
        self.assertEqual(set(lag.tolist()), {self.LAG})
        self.assertEqual(int(due[-1]), int(e[-1]) + self.LAG)

    def test_period_from_first_rows(self):
        e = np.concatenate([[0, 400], 400 + 500 * np.arange(1, 20)])
        due = gsn_pace.deadlines(e, np.arange(21), self.WIDTH, self.DISP)
        self.assertEqual(set((due - e).tolist()), {self.LAG})

    def test_period_shortest_of_four(self):
        # A 49-cycle gap in line 1 makes E(1) - E(0) 449, but P is the shortest of the
        # first four periods (449, 400, 400, 400), so L stays 5760 on every row.
        e = np.concatenate([[0], 49 + 400 * np.arange(1, 30)])
        self.assertEqual(gsn_pace.line_period(e), 400)
        due = gsn_pace.deadlines(e, np.arange(30), self.WIDTH, self.DISP)
        self.assertEqual(set((due - e).tolist()), {self.LAG})

    def test_period_lines_counted(self):
        # Periods 450, 420, 410, 405 and then 300: the fifth is not looked at.
        self.assertEqual(gsn_pace.line_period(np.cumsum([0, 450, 420, 410, 405, 300, 300])), 405)
        self.assertEqual(gsn_pace.line_period(np.array([0, 430, 840])), 410)

    def test_shift_up_group(self):
        # v = y - 4: rows 0 to 4 share source row 0 and leave W apart, row 4 on L.
        e, due, lag = self.pace(np.arange(20) - 4)
        self.assertEqual(lag.tolist()[:6], [self.LAG - 256, self.LAG - 192, self.LAG - 128,
                                            self.LAG - 64, self.LAG, self.LAG])
        self.assertEqual(set(lag.tolist()[4:]), {self.LAG})
        self.assertTrue((np.diff(due[:5]) == self.WIDTH).all())

    def test_shift_down_group(self):
        # v = y + 4: rows 15 to 19 share source row 19 and leave W apart. The rows
        # above row 15 come down to it at 64 cycles a row.
        _, due, lag = self.pace(np.arange(20) + 4)
        self.assertEqual(lag.tolist()[-9:], [self.LAG, self.LAG - 64, self.LAG - 128, self.LAG - 192,
                                             self.LAG - 256, self.LAG - 192, self.LAG - 128,
                                             self.LAG - 64, self.LAG])
        self.assertTrue((np.diff(due[-5:]) == self.WIDTH).all())

    def test_isolated_stall(self):
        # Rows 10 and 11 share reach 10, so row 10 leaves W ahead of row 11 and 64
        # cycles early.
        reach = np.concatenate([np.arange(11), np.arange(10, 20)])
        _, _, lag = self.pace(reach)
        self.assertEqual(lag.tolist()[7:13], [self.LAG, self.LAG, self.LAG, self.LAG - 64,
                                              self.LAG, self.LAG])

    def test_late_previous_frame(self):
        # The previous frame's last row left 500 cycles too late for row 0. The lag
        # then falls by 64 cycles a row.
        e, plain, _ = self.pace(np.arange(10))
        previous = int(plain[0]) - self.WIDTH + 500
        _, due, lag = self.pace(np.arange(10), previous_leave=previous)
        self.assertEqual(int(due[0]), previous + self.WIDTH)
        self.assertEqual(lag.tolist(), [self.LAG + 500 - 64 * k for k in range(8)] + [self.LAG] * 2)

    def test_late_row(self):
        # 300 cycles late: K lets the next row's lag fall by 64. 1000 cycles late puts
        # row 5 past 16P, so K stops at 16P and row 6 leaves W behind row 5.
        e, due, _ = self.pace(np.arange(20))
        for late, gap in ((300, self.PERIOD - 64), (1000, self.WIDTH)):
            leave = due.copy()
            leave[5] += late
            later = gsn_pace.deadlines(e, np.arange(20), self.WIDTH, self.DISP, leave=leave)
            self.assertEqual(int(later[6]), int(leave[5]) + gap)
            lag = gsn_pace.port_lags(e, leave, np.arange(20))
            self.assertEqual(int(lag[5] - lag[4]), late)

    def test_words_ready_whole_rows(self):
        # Rows that can't stream are complete W after their source row, so every R is W later.
        e = 1000 + self.PERIOD * np.arange(40)
        ready, start = gsn_pace.words_ready(e, np.arange(40), self.WIDTH, self.DISP)
        whole, whole_start = gsn_pace.words_ready(e, np.arange(40), self.WIDTH, self.DISP, whole_rows=True)
        self.assertEqual((whole - ready).tolist(), [self.WIDTH] * 40)
        self.assertEqual(whole_start, start)

    def test_late_bound_chain(self):
        # W = 64: the first two rows take 4W after the rows two above them, the later rows
        # the earlier of X and leave two rows up, and row 4 waits for its source row, so R.
        step = 4 * self.WIDTH
        ready = np.array([0, 0, 0, 0, 3000, 0])
        leave = np.array([100, 900, 950, 1300, 3100, 3200])
        x, end = gsn_pace.late_bound(ready, leave, self.WIDTH, 2, ((40, None), (60, None)))
        self.assertEqual(x.tolist(), [0, 0, 100 + step, 900 + step, 3000, 900 + 2 * step])
        self.assertEqual(end, 6)
        x, _ = gsn_pace.late_bound(ready, np.array([100, 900, 950, 1000, 1500, 1600]), self.WIDTH, 2)
        self.assertEqual(x[4:].tolist(), [3000, 1000 + step])

    def test_late_bound_seam(self):
        # Rows 0 and 1 count 20W from rows H - 2 and H - 1 of the frame before, taking X there
        # where it is the earlier.
        x, _ = gsn_pace.late_bound(np.zeros(4), np.array([5000, 5100, 5200, 5300]), self.WIDTH, 0,
                                   ((4000, 3900), (4100, None)))
        self.assertEqual(x.tolist(), [3900 + 20 * self.WIDTH, 4100 + 20 * self.WIDTH, 5256, 5356])

    def test_late_bound_ends_on_schedule(self):
        # X meets R on rows 3 and 4, so the bound hands over to R(y) + 16 from row 5.
        ready = np.array([0, 0, 200, 2000, 2300, 2400, 2500])
        leave = np.array([100, 200, 300, 400, 2100, 2400, 2600])
        x, end = gsn_pace.late_bound(ready, leave, self.WIDTH, 2)
        self.assertEqual(x[:5].tolist(), [0, 0, 356, 2000, 2300])
        self.assertEqual(end, 5)

    def test_late_bound_tall_seam(self):
        # 32 columns at P = 192, output held across a seam: the earlier frame's rows 139 to 159
        # leave W apart from 34,415 to 35,055 and the later frame's row 0 ends at 35,325.
        # 4W + 16 from row 158 gives 35,167, but pairs 0 to 3 add 16W, so X(0) + 16 is 35,679.
        width = 32
        x, _ = gsn_pace.late_bound(np.zeros(1), np.array([35325]), width, 0, ((35023, None), (35055, None)))
        self.assertEqual(int(x[0]) + gsn_pace.PIPE_CYCLES, 35679)
        self.assertLess(35023 + 4 * width + gsn_pace.PIPE_CYCLES, 35325)
        self.assertLessEqual(35325, int(x[0]) + gsn_pace.PIPE_CYCLES)

    def test_late_bound_pair_waits(self):
        # Rows 144 to 146 of the same build behind a short hold. The pair of row 146 waits for
        # source row 158, so R(146) = 31,150 bounds it, 319 cycles past leave(144) + 4W.
        x, _ = gsn_pace.late_bound(np.array([30500, 30600, 31150]), np.array([30703, 30798, 30967]), 32, 2)
        self.assertEqual(int(x[2]), 31150)

    def test_group_past_look_ahead(self):
        # Rows 59 to 99 share reach 59, and the look-ahead is 64 rows. From row 28 on the
        # targets fall as more of the group comes into view, down to the identity floor
        # 12P + 704 = 5504 until row 47 and then to the group's ramp. K would hold the
        # fall of the lags to 64 cycles a row, but U16, 576 cycles above U here, bounds it,
        # so from row 48 the rows leave W apart and the group ends on 16P - 64. The group's
        # backlog reaches 40 x 2W = 5,120 on row 99, and the data bound of row 87,
        # PACE_FLOOR + 5,120 = 5,824, stays within 16P = 6,400, so the map is inside.
        reach = np.minimum(np.arange(100), 59)
        e = 1000 + self.PERIOD * np.arange(100)
        target = gsn_pace.targets(e, reach, self.WIDTH, self.DISP)
        ev = e[gsn_pace.clamped_reach(reach, 100)]
        self.assertEqual([int(target[y] - ev[y]) for y in (27, 28, 29, 31, 47, 48, 51, 59, 99)],
                         [self.LAG, self.LAG - 64, self.LAG - 192, 5504, 5504, 5104, 3904,
                          self.LAG - 2560, self.LAG])
        _, _, lag = self.pace(reach)
        self.assertEqual([int(lag[y]) for y in (0, 27, 28, 33, 47, 48, 58, 59, 99)],
                         [self.LAG, self.LAG, self.LAG - 64, 5504, 5504, 5168, 3840, 3776,
                          16 * self.PERIOD - 64])
        report = gsn_pace.envelope(reach, self.PERIOD, self.WIDTH, self.DISP)
        self.assertEqual((report["inside"], report["backlog"]), (True, 5120))

    def test_stall_at_full_width(self):
        # At W 1920 a stall costs the rows ahead of it W, made up over 30 rows.
        width, disp, period = 1920, 128, 3968
        full = gsn_pace.lag_target(period, width, disp)
        reach = np.arange(130)
        reach[101:] -= 1
        e = period * np.arange(130)
        due = gsn_pace.deadlines(e, reach, width, disp)
        lag = gsn_pace.port_lags(e, due, reach)
        self.assertEqual([int(lag[y]) for y in (69, 70, 71, 99, 100, 101)],
                         [full, full, full - 64, full - 1856, full - 1920, full])
        self.assertTrue((np.abs(np.diff(lag[:101])) <= 64).all())
        self.assertTrue((np.diff(due) >= width).all())

    def test_look_ahead_spreads_long_stall(self):
        # Rows 100 to 102 share one reach. At 2W = 4480 the spread needs 70 rows, which
        # the 320-row look-ahead covers: back at L at row 30.
        width, disp, period = 2240, 16, 5000
        full = gsn_pace.lag_target(period, width, disp)
        reach = np.arange(120)
        reach[101] -= 1
        reach[102:] -= 2
        e = period * np.arange(120)
        lag = gsn_pace.port_lags(e, gsn_pace.deadlines(e, reach, width, disp), reach)
        self.assertEqual([int(lag[y]) for y in (30, 31, 37, 38, 100, 101, 102)],
                         [full, full - 64, full - 448, full - 512, full - 4480, full - 2240, full])
        self.assertTrue((np.abs(np.diff(lag[:101])) <= 64).all())

    def test_stalls_every_31_rows(self):
        # The specification's example: y - y // 31 keeps every lag within L, at most W
        # below it, moving by at most 64 cycles where the reach advances by one.
        reach = np.arange(H) - np.arange(H) // 31
        due, lag = lags(reach, 3968)
        rc = gsn_pace.clamped_reach(reach, H)
        advance = np.flatnonzero(np.diff(rc) == 1) + 1
        self.assertEqual(int(lag.max()), 62912)
        self.assertEqual(int(lag.min()), 62912 - W)
        self.assertLessEqual(int(np.abs(lag[advance] - lag[advance - 1]).max()), 64)
        self.assertTrue(gsn_pace.step_promised(gsn_pace.envelope(reach, 3968, W, D)))


class RoomTest(unittest.TestCase):
    # W 64, D 16 as in SmallFrameTest, so L = 12P + 960, 4W = 256 and
    # A(p) - W = max(E(s - 3) + 384, E(0) + 256(p + 1)) - 68.
    WIDTH, DISP = 64, 16

    def test_band_hand_worked(self):
        # P 400, H 48, rows 0 to 24 on source row 8 and r(y) = y - 16 below. G(0) = E(8) + 4W
        # = 4456, and pairs 0 to 15 run back to back from it, 4W apart. Row 0 takes pair 10
        # (rectified row 20): S(8) + 4W = 6504 + 256 = 6760, and A(10) has s = Rc(24) = 8, so
        # max(E(5) + 6W, E(0) + 44W) - 4 = 3816 - 4 = 3812, and N(0) = 6760 against a target of
        # 8424 (row 24 on E(8) + L = 9960, the rows above it W apart). Row 12 takes pair 16,
        # s = Rc(36) = 20, and A(16) - W = E(17) + 316 = 8116 lies below S(14) + 4W = 8296.
        # Row 14 takes pair 17, A(17) - W = E(19) + 316 = 8916, past S(15) + 4W = 8552. Row 16
        # takes pair 18, A(18) - W = E(21) + 316 = 9716, past its target 9448, so rows 0 to 15
        # leave in twos, on N for the even row and W behind it for the odd one. Rows 28 on are
        # made by rows of a next frame, which this run lacks.
        period, height = 400, 48
        e = 1000 + period * np.arange(height)
        reach = np.where(np.arange(height) <= 24, 8, np.arange(height) - 16)
        starts = gsn_pace.pair_starts(e, reach, self.WIDTH)
        self.assertEqual(starts[:17].tolist(), [4456 + 256 * p for p in range(16)] + [9000])
        floors = gsn_pace.start_floors(e, reach, self.WIDTH)
        self.assertEqual(floors[[10, 16, 18]].tolist(), [3812, 8180, 9780])
        room = gsn_pace.room_bounds([(e, reach)], [starts], 0, self.WIDTH)
        self.assertEqual([int(room[y]) for y in (0, 1, 2, 12, 14, 16)], [6760, 6760, 7016, 8296, 8916, 9716])
        self.assertTrue((room[28:] == gsn_pace.NO_BOUND).all())
        plain = gsn_pace.deadlines(e, reach, self.WIDTH, self.DISP)
        self.assertEqual(plain[[0, 12, 16, 24]].tolist(), [8424, 9192, 9448, 9960])
        due = gsn_pace.deadlines(e, reach, self.WIDTH, self.DISP, room=room)
        self.assertEqual(due[:5].tolist(), [6760, 6824, 7016, 7080, 7272])
        self.assertEqual(due[12:17].tolist(), [8296, 8360, 8916, 8980, 9448])
        np.testing.assert_array_equal(due[16:], plain[16:])

    def test_words_ready_uses_pair_starts(self):
        e = 1000 + 400 * np.arange(40)
        reach = np.arange(40)
        starts = gsn_pace.pair_starts(e, reach, self.WIDTH, previous_start=500)
        ready, last = gsn_pace.words_ready(e, reach, self.WIDTH, self.DISP, previous_start=500)
        self.assertEqual(last, int(starts[-1]))
        self.assertEqual(int(ready[0]), int(starts[4]) + gsn_pace.pace_floor(self.WIDTH, self.DISP))

    def test_identity_far_from_target(self):
        # On the identity map A(p) - W = E(y + 21 or y + 20) + 5W - 4, for even and odd
        # rows, at least 8P + 5W - 4 - PACE_CONST past the target, so N never binds.
        period, height = 256, 64
        e = 1000 + period * np.arange(height)
        frames = [(e, np.arange(height))] * 2
        starts = gsn_pace.run_starts(frames, self.WIDTH)
        room = gsn_pace.room_bounds(frames, starts, 0, self.WIDTH)
        plain = gsn_pace.deadlines(e, np.arange(height), self.WIDTH, self.DISP)
        gap = 8 * period + 5 * self.WIDTH - 4 - gsn_pace.pace_const(self.WIDTH, self.DISP)
        self.assertGreaterEqual(int((room[:44] - plain[:44]).min()), gap)

    def next_frame_run(self, height=32):
        # P 256: frame A on the identity map, then frame B without vertical blanking with rows 0
        # to 20 on source row 0. A's last pairs wait for the virtual events past its last row, and
        # B's pair 0 follows A's last one 4W later, ahead of its own G(0) = E_B(0) + 4W. B's
        # pairs then run back to back.
        period = 256
        first = 1000 + period * np.arange(height)
        second = first[-1] + period * (1 + np.arange(height))
        band = np.where(np.arange(height) <= 20, 0, np.arange(height) - 20)
        frames = [(first, np.arange(height)), (second, band)]
        return first, frames, gsn_pace.run_starts(frames, self.WIDTH)

    def test_next_frame(self):
        # H 32. S_A(14) = E_A(32) = E_A(31) + 256, S_A(15) = E_A(34) = E_A(31) + 768 and
        # S_B(0) = S_A(15) + 4W. Row 12 takes B's pair 0, whose pair p - 2 is A's pair 14, so
        # S_A(14) + 4W = E_A(31) + 512, past A_B(0) - W = E_B(0) + 188. Row 14 takes B's pair 1
        # and S_A(15) + 4W, and row y from 16 on B's pair (y - 12) // 2 and S_B((y - 16) // 2)
        # + 4W. From row 25 on N lies below the target E_A(y) + L, and rows 25 to 31 leave in
        # twos on N, row 31 at E_A(31) + 3136 against L = 4032.
        first, frames, (own, following) = self.next_frame_run()
        end = int(first[-1])
        self.assertEqual((own[-2:] - end).tolist(), [256, 768])
        self.assertEqual((following[:4] - end).tolist(), [1024, 1280, 1536, 1792])
        room = gsn_pace.room_bounds(frames, [own, following], 0, self.WIDTH)
        self.assertEqual((room[12:16] - end).tolist(), [512, 512, 1024, 1024])
        self.assertEqual((room[16:] - end).tolist(), [1280 + 256 * (k // 2) for k in range(16)])
        # Row 10 takes A's own last pair, s = 34 virtual: A(15) - W = E_A(31) + 316
        self.assertEqual(int(room[10] - end), 316)
        plain = gsn_pace.deadlines(first, np.arange(32), self.WIDTH, self.DISP)
        due = gsn_pace.deadlines(first, np.arange(32), self.WIDTH, self.DISP, room=room)
        np.testing.assert_array_equal(due[:25], plain[:25])
        self.assertEqual((due[24:] - end).tolist(), [2240, 2304, 2560, 2624, 2816, 2880, 3072, 3136])
        self.assertEqual(int(plain[-1] - end), 4032)

    def test_no_next_frame(self):
        # Without B in the run, A's rows from 12 on have no bound and keep the plain rule.
        first, frames, (own, _) = self.next_frame_run()
        room = gsn_pace.room_bounds(frames[:1], [own], 0, self.WIDTH)
        self.assertTrue((room[12:] == gsn_pace.NO_BOUND).all())
        self.assertTrue((room[:12] < gsn_pace.NO_BOUND).all())
        np.testing.assert_array_equal(gsn_pace.deadlines(first, np.arange(32), self.WIDTH, self.DISP, room=room),
                                      gsn_pace.deadlines(first, np.arange(32), self.WIDTH, self.DISP))

    def test_odd_height(self):
        # H 33: rectified row 32 = H - 1 is the first row of A's last pair 16, whose second row
        # lies past the frame. S_A(14) = E_A(32), S_A(15) = E_A(32) + 512, S_A(16) = E_A(32) +
        # 1024 and S_B(0) = E_A(32) + 1280. Row 11 takes A's pair 15 with s = 34 virtual, so
        # A(15) - W = E_A(31) + 316 = E_A(32) + 60. Row 12 takes A's pair 16 with s = 36
        # virtual, so A(16) - W = E_A(33) + 316 = E_A(32) + 572, past S_A(14) + 4W. Row 13 takes B's pair 0,
        # made of B's rows 0 and 1 (y + 20 - H = 0 and 1 for rows 13 and 14), whose pair p - 2
        # is A's pair 15 of 17, so N = E_A(32) + 768. Rows 15 and 16 take B's pair 1 and
        # S_A(16) + 4W, and row 32 B's pair 9 and S_B(7) + 4W.
        first, frames, (own, following) = self.next_frame_run(33)
        end = int(first[-1])
        self.assertEqual(len(own), 17)
        self.assertEqual((own[14:] - end).tolist(), [0, 512, 1024])
        self.assertEqual(int(following[0] - end), 1280)
        room = gsn_pace.room_bounds(frames, [own, following], 0, self.WIDTH)
        self.assertEqual([int(room[y]) - end for y in (11, 12, 13, 14, 15, 16, 32)],
                         [60, 572, 768, 768, 1280, 1280, 3328])

    def test_short_frames_no_bound_past_next(self):
        # At H 8 rectified row y + 20 of row y lies two frames on for rows 0 to 3 and three for
        # rows 4 to 7, past the next frame, so no row has a bound although the frames are there.
        frames = [(3000 * k + 1000 + 200 * np.arange(8), np.arange(8)) for k in range(4)]
        starts = gsn_pace.run_starts(frames, self.WIDTH)
        self.assertEqual(starts[2].tolist(), [7800, 8200, 8600, 9000])
        room = gsn_pace.room_bounds(frames, starts, 0, self.WIDTH)
        self.assertTrue((room == gsn_pace.NO_BOUND).all())
        # At H 12 rows 0 to 3 reach into the next frame (rows 8 to 11) and keep their bound
        frames = [(3000 * k + 1000 + 200 * np.arange(12), np.arange(12)) for k in range(3)]
        starts = gsn_pace.run_starts(frames, self.WIDTH)
        room = gsn_pace.room_bounds(frames, starts, 0, self.WIDTH)
        self.assertTrue((room[:4] != gsn_pace.NO_BOUND).all())
        self.assertTrue((room[4:] == gsn_pace.NO_BOUND).all())
        room = gsn_pace.room_bounds(frames[:1], starts[:1], 0, self.WIDTH)
        self.assertTrue((room == gsn_pace.NO_BOUND).all())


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
        self.assertEqual(report["margin"], 7296)
        self.assertTrue(report["inside"])

    def test_band_outside(self):
        # v = y down to row 608, v = y - 4 from 640: four stalls in 32 rows
        reach = np.arange(H).copy()
        reach[608:640] = 608 + np.ceil((np.arange(32) + 1) * 28 / 32).astype(np.int64) - 1
        reach[640:] -= 4
        report = gsn_pace.envelope(reach, 3968, W, D)
        self.assertFalse(report["inside"])

    def test_cone_allows_one_step_of_two_in_13_rows(self):
        step = np.ones(H, dtype=np.int64)
        step[0] = 0
        step[604] = 2
        self.assertTrue(gsn_pace.envelope(np.cumsum(step), 3968, W, D)["inside"])
        step[608] = 2
        report = gsn_pace.envelope(np.cumsum(step), 3968, W, D)
        self.assertFalse(report["inside"])
        self.assertEqual(report["cone"], 14 * 3968 + 8576)

    def test_stalls_31_apart_inside(self):
        step = np.ones(H, dtype=np.int64)
        step[0] = 0
        step[30::31] = 0
        self.assertTrue(gsn_pace.envelope(np.cumsum(step), 3968, W, D)["inside"])
        step[30::30] = 0
        self.assertFalse(gsn_pace.envelope(np.cumsum(step) , 3968, W, D)["inside"])

    def test_top_group_charged(self):
        # v = y - 4 has X(4) = 4W = 7,680 and X(12) = 6,656, inside. A stall at row 8 leaves
        # X(20) = 9,600, so row 8's data bound 12P + PACE_FLOOR + 9,600 = 65,792 is past 16P.
        # Six rows on source row 0 give X(5) = 11,520, outside as well.
        reach = np.arange(H) - 4
        report = gsn_pace.envelope(reach, 3968, W, D)
        self.assertEqual((report["inside"], report["backlog"]), (True, 7680))
        stall = reach.copy()
        stall[8:] -= 1
        report = gsn_pace.envelope(stall, 3968, W, D)
        self.assertEqual((report["inside"], report["data"]), (False, 65792))
        six = np.concatenate([[-4, -3, -2, -2, -1, 0], np.arange(6, H) - 5])
        report = gsn_pace.envelope(six, 3968, W, D)
        self.assertEqual((report["inside"], report["backlog"]), (False, 11520))

    def test_shift_ends_inside(self):
        for offset in (-4, 4):
            self.assertTrue(gsn_pace.envelope(np.arange(H) + offset, 3968, W, D)["inside"])
        self.assertFalse(gsn_pace.envelope(np.arange(H) + 5, 3968, W, D)["inside"])


if __name__ == "__main__":
    unittest.main()
