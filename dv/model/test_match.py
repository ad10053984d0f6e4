import unittest

import numpy as np

from model import gsn_match, gsn_refine, naive
from model.gsn_regs import default_bank, enable_word


def random_pair(seed, height, width, shift, levels=4096):
    rng = np.random.default_rng(seed)
    base = rng.integers(0, levels, (height, width + shift))
    left = base[:, :width].copy()
    right = base[:, shift:shift + width].copy()
    right += rng.integers(-3, 4, right.shape)
    return left.astype(np.int32), np.clip(right, 0, levels - 1).astype(np.int32)


class CensusTest(unittest.TestCase):
    def test_bit_order(self):
        # Only the window pixel at (dx, dy) = (-4, -3) is darker: bit 0. Only (4, 3): bit 61.
        image = np.full((9, 11), 100, dtype=np.int32)
        image[1, 1] = 5
        self.assertEqual(int(gsn_match.census(image)[4, 5]), 1)
        image = np.full((9, 11), 100, dtype=np.int32)
        image[7, 9] = 5
        self.assertEqual(int(gsn_match.census(image)[4, 5]), 1 << 61)
        # dx = +1 on the centre row comes right after the 31 positions before the centre
        image = np.full((9, 11), 100, dtype=np.int32)
        image[4, 6] = 5
        self.assertEqual(int(gsn_match.census(image)[4, 5]), 1 << 31)

    def test_borders_replicate(self):
        # At the corner every outside position copies an edge pixel; equal pixels give 0.
        image = np.full((8, 12), 50, dtype=np.int32)
        image[0, 1] = 10
        sig = int(gsn_match.census(image)[0, 0])
        # positions with dx = 1 and dy <= 0 clamp to (0, 1): dy = -3..0 at dx = +1
        expected = 0
        for bit, (dy, dx) in enumerate(gsn_match.CENSUS_OFFSETS):
            if dx == 1 and dy <= 0:
                expected |= 1 << bit
        self.assertEqual(sig, expected)

    def test_against_naive(self):
        left, _ = random_pair(1, 9, 14, 0, levels=8)
        self.assertEqual(gsn_match.census(left).astype(object).tolist(), naive.census(left.tolist()))


class CostTest(unittest.TestCase):
    def test_against_naive(self):
        for offset in (0, 3, 20):
            left, right = random_pair(2, 8, 16, 3, levels=64)
            sig_l, sig_r = gsn_match.census(left), gsn_match.census(right)
            fast = gsn_match.costs(sig_l, sig_r, 8, offset)
            slow = naive.costs(left.tolist(), right.tolist(), 8, offset)
            np.testing.assert_array_equal(fast, slow)

    def test_popcount_fallback(self):
        values = np.array([0, 1, (1 << 62) - 1, 0x5555], dtype=np.uint64)
        self.assertEqual(gsn_match.popcount64(values).tolist(), [0, 1, 62, 8])

    def test_temporal_bonus(self):
        bank = default_bank(16, 8, 8, ENABLE=enable_word(temporal=True), SEARCH_OFFSET=2,
                            TEMPORAL_BONUS=5, TEMPORAL_LUMA_THRESHOLD=4)
        cost = np.full((1, 16, 8), 30, dtype=np.int32)
        luma8 = np.full((1, 16), 100)
        prev = np.full((1, 16), 0xFFFF, dtype=np.int64)
        # disparity 4.5 rounds up to 5, candidate 3; luma differs by 4 (allowed)
        prev[0, 10] = (104 << 24) | (4 * 16 + 8)
        # luma differs by 5: no bonus
        prev[0, 11] = (105 << 24) | (5 * 16)
        # candidate 3 at x = 4 has xr = -1: not valid, no bonus
        prev[0, 4] = (100 << 24) | (5 * 16)
        # disparity 5.4375 rounds to 5; cost 3 floors at 0
        prev[0, 12] = (100 << 24) | (5 * 16 + 7)
        cost[0, 12, 3] = 3
        out = gsn_match.temporal_bonus(cost, prev, luma8, bank)
        self.assertEqual(out[0, 10, 3], 25)
        self.assertEqual(out[0, 12, 3], 0)
        self.assertEqual(int((out != cost).sum()), 2)


class AggregationTest(unittest.TestCase):
    def test_hand_worked_left_path(self):
        # Two pixels on the left path, D = 3, P1 = 2, P2 = 10, no edge.
        cost = np.array([[[5, 1, 9], [4, 4, 0]]], dtype=np.int32)
        edges = np.zeros((4, 1, 2), dtype=bool)
        out = gsn_match.path_cost(cost, edges, gsn_match.PATH_LEFT, 2, 10)
        # Lmin(q) = 1: d0 = 4 + min(5, 1+2, 11) - 1 = 6, d1 = 4 + min(1, 11) - 1 = 4,
        # d2 = 0 + min(9, 1+2, 11) - 1 = 2
        self.assertEqual(out[0, 1].tolist(), [6, 4, 2])
        edges[0, 0, 1] = True
        out = gsn_match.path_cost(cost, edges, gsn_match.PATH_LEFT, 2, 10)
        # P2e = max(2, 5) = 5: d2 = 0 + min(9, 3, 1+5) - 1 = 2 unchanged, d0 = 4 + min(5, 3, 6) - 1
        self.assertEqual(out[0, 1].tolist(), [6, 4, 2])
        cost = np.array([[[0, 40, 40, 40], [40, 40, 40, 0]]], dtype=np.int32)
        out = gsn_match.path_cost(cost, np.zeros((4, 1, 2), dtype=bool), gsn_match.PATH_LEFT, 2, 10)
        self.assertEqual(out[0, 1, 3], 10)
        out = gsn_match.path_cost(cost, np.ones((4, 1, 2), dtype=bool), gsn_match.PATH_LEFT, 2, 10)
        self.assertEqual(out[0, 1, 3], 5)

    def test_paths_against_naive(self):
        left, right = random_pair(3, 7, 12, 2, levels=512)
        sig_l, sig_r = gsn_match.census(left), gsn_match.census(right)
        cost = gsn_match.costs(sig_l, sig_r, 8, 1)
        for threshold in (0, 100, 4095):
            edges = gsn_match.edge_flags(left, threshold)
            for path in range(4):
                for p1, p2 in ((10, 120), (7, 9), (193, 193)):
                    fast = gsn_match.path_cost(cost, edges, path, p1, p2)
                    slow = naive.path(cost.astype(np.int64), left.tolist(), path, p1, p2, threshold)
                    np.testing.assert_array_equal(fast, slow, err_msg=f"path {path} p1 {p1} p2 {p2}")

    def test_invariant(self):
        cost = np.full((3, 5, 8), 62, dtype=np.int32)
        cost[:, :, 0] = 0
        edges = np.zeros((4, 3, 5), dtype=bool)
        out = gsn_match.aggregate(cost, edges, 0xF, 193, 193)
        self.assertLessEqual(int(out.max()), 4 * (62 + 193))
        self.assertEqual(int(gsn_match.aggregate(cost, edges, 0, 10, 120).max()), 0)


class SelectionTest(unittest.TestCase):
    def test_subpixel_hand_worked(self):
        bank = default_bank(8, 8, 8)
        total = np.full((1, 8, 8), 500, dtype=np.int32)
        # c0 = 10, c1 = 4, c2 = 6: n = 4, m = 6, q = (64 + 6) // 12 = 5, toward d* + 1
        total[0, 7, 2:5] = [10, 4, 6]
        sel = gsn_match.select(total, bank)
        self.assertEqual(int(sel["dstar"][0, 7]), 3)
        self.assertEqual(int(sel["fraction"][0, 7]), 5)
        # c0 = c2: no shift; c2 > c0: negative
        total[0, 7, 2:5] = [9, 4, 9]
        self.assertEqual(int(gsn_match.select(total, bank)["fraction"][0, 7]), 0)
        total[0, 7, 2:5] = [5, 4, 20]
        # n = 15, m = 16: q = (240 + 16) // 32 = 8
        self.assertEqual(int(gsn_match.select(total, bank)["fraction"][0, 7]), -8)
        # half a sixteenth rounds up: n = 1, m = 16 -> (16 + 16) // 32 = 1
        total[0, 7, 2:5] = [20, 4, 19]
        self.assertEqual(int(gsn_match.select(total, bank)["fraction"][0, 7]), 1)

    def test_ties_and_validity(self):
        bank = default_bank(8, 8, 8, SEARCH_OFFSET=2)
        total = np.zeros((1, 8, 8), dtype=np.int32)
        sel = gsn_match.select(total, bank)
        self.assertFalse(bool(sel["has_candidate"][0, 1]))
        self.assertEqual(sel["dstar"][0].tolist()[2:], [0] * 6)
        # x = 3 has candidates 0 and 1 only: no second best
        self.assertEqual(int(sel["s2"][0, 3]), 1023)
        # an invalid candidate with a lower cost is never selected
        total[0, 4, 5] = 0
        total[0, 4, :3] = [9, 8, 7]
        total[0, 4, 3:] = 100
        sel = gsn_match.select(total, bank)
        self.assertEqual(int(sel["dstar"][0, 4]), 2)
        self.assertEqual(int(sel["fraction"][0, 4]), 0)

    def test_uniqueness_boundary(self):
        bank = default_bank(8, 8, 8, UNIQUENESS=16)
        total = np.full((1, 8, 8), 300, dtype=np.int32)
        # 240 * 256 <= 256 * 240
        total[0, 7, 1] = 240
        total[0, 7, 5] = 256
        self.assertTrue(bool(gsn_match.select(total, bank)["unique"][0, 7]))
        total[0, 7, 1] = 241
        self.assertFalse(bool(gsn_match.select(total, bank)["unique"][0, 7]))

    def test_float_fit_within_a_sixteenth(self):
        rng = np.random.default_rng(5)
        total = rng.integers(0, 1020, (4, 32, 16)).astype(np.int32)
        bank = default_bank(32, 4, 16)
        sel = gsn_match.select(total, bank)
        exact = gsn_match.subpixel_float(total, sel["dstar"], 0)
        fit = ~np.isnan(exact)
        self.assertGreater(int(fit.sum()), 50)
        self.assertLessEqual(float(np.abs(sel["fraction"][fit] - exact[fit]).max()), 0.5)

    def test_check_against_naive(self):
        left, right = random_pair(4, 6, 20, 4, levels=256)
        cost = gsn_match.costs(gsn_match.census(left), gsn_match.census(right), 8, 1)
        edges = gsn_match.edge_flags(left, 256)
        for enable in (enable_word(path_en=1), enable_word(path_en=0xF, uniq=False),
                       enable_word(path_en=5, lrc=False, subpix=False)):
            for tolerance in (0, 1, 3):
                bank = default_bank(20, 6, 8, ENABLE=enable, SEARCH_OFFSET=1, LRC_TOLERANCE=tolerance,
                                    UNIQUENESS=40)
                total = gsn_match.aggregate(cost, edges, bank.path_en, bank.p1, bank.p2)
                np.testing.assert_array_equal(
                    total, naive.aggregate(cost.astype(np.int64), left.tolist(), bank.path_en,
                                           bank.p1, bank.p2, 256))
                sel = gsn_match.select(total, bank)
                d_right = gsn_match.right_view(total, bank.search_offset)
                flags = np.zeros(left.shape, dtype=bool)
                flags[2, 5] = True
                fast = gsn_match.check_and_confidence(sel, d_right, flags, bank)
                slow = naive.check(total, bank, flags)
                for a, b, name in zip(fast, slow, ("disparity", "valid", "dstar", "confidence")):
                    if name == "dstar":
                        a, b = np.where(fast[1], a, 0), np.where(slow[1], b, 0)
                    np.testing.assert_array_equal(a, b, err_msg=name)

    def test_right_view(self):
        total = np.full((1, 6, 4), 50, dtype=np.int32)
        # right column 1 sees left (1, d0), (2, d1), (3, d2), (4, d3)
        total[0, 3, 2] = 10
        total[0, 4, 3] = 10
        d_right = gsn_match.right_view(total, 0)
        self.assertEqual(int(d_right[0, 1]), 2)
        # right column 5 reaches only d = 0
        self.assertEqual(int(d_right[0, 5]), 0)
        self.assertEqual(gsn_match.right_view(total, 6)[0].tolist(), [-1] * 6)


class RefineTest(unittest.TestCase):
    def test_arms(self):
        luma8 = np.array([[10, 12, 40, 41, 40, 10]])
        left, right, up, down = gsn_refine.arms(luma8, 2)
        self.assertEqual(left[0].tolist(), [0, 1, 0, 1, 2, 0])
        self.assertEqual(right[0].tolist(), [1, 0, 2, 1, 0, 0])
        self.assertEqual(up.tolist(), [[0] * 6])
        # arms stop at 15 and 8
        flat = np.zeros((20, 40), dtype=np.int32)
        left, right, up, down = gsn_refine.arms(flat, 0)
        self.assertEqual(int(right[0, 0]), 15)
        self.assertEqual(int(down[0, 0]), 8)
        self.assertEqual(int(up[19, 0]), 8)
        self.assertEqual(int(right[0, 30]), 9)

    def test_vote_ties_to_lowest(self):
        dstar = np.array([[5, 5, 3, 3, 9]])
        valid = np.array([[True, True, True, True, False]])
        zeros = np.zeros_like(dstar)
        left, right = np.array([[0, 1, 2, 3, 4]]), np.array([[4, 3, 2, 1, 0]])
        h = gsn_refine.horizontal_vote(dstar, valid, left, right, 16)
        self.assertEqual(h[0].tolist(), [3, 3, 3, 3, 3])
        h = gsn_refine.horizontal_vote(dstar, valid, zeros, zeros, 16)
        self.assertEqual(h[0].tolist(), [5, 5, 3, 3, -1])

    def test_run_budget(self):
        # W = 16: budget of 2 runs; the third run starts at column 6
        h = np.array([[1] * 3 + [2] * 3 + [-1] * 2 + [4] * 8])
        self.assertEqual(np.nonzero(gsn_refine.run_overflow_columns(h)[0])[0].tolist(), list(range(6, 16)))

    def test_against_naive(self):
        rng = np.random.default_rng(9)
        for vertical in (False, True):
            for trial in range(3):
                height, width = 12, 24
                luma8 = rng.integers(0, 40, (height, width))
                dstar = rng.integers(0, 3, (height, width))
                valid = rng.random((height, width)) < 0.7
                disparity = np.where(valid, (2 + dstar) * 16 + rng.integers(-8, 9, (height, width)), 0xFFFF)
                bank = default_bank(width, height, 8, SEARCH_OFFSET=2, ARM_THRESHOLD=12)
                fast, overflow_fast, _ = gsn_refine.refine(disparity, valid, dstar, luma8, bank, 8, vertical)
                slow, overflow_slow = naive.refine(disparity, valid, dstar, luma8.tolist(), bank, vertical)
                np.testing.assert_array_equal(fast, slow)
                self.assertEqual(overflow_fast, overflow_slow)


if __name__ == "__main__":
    unittest.main()
