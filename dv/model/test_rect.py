import unittest

import numpy as np

from model import gsn_rect, naive


def warped_grid(seed, width, height, spread=40):
    rng = np.random.default_rng(seed)
    grid = gsn_rect.identity_grid(width, height)
    return grid + rng.integers(-spread, spread + 1, grid.shape)


class GridTest(unittest.TestCase):
    def test_layout(self):
        self.assertEqual(gsn_rect.grid_shape(1920, 1200), (61, 39))
        self.assertEqual(gsn_rect.grid_pitch(1920), 256)
        self.assertEqual(gsn_rect.grid_shape(64, 24), (3, 2))
        self.assertEqual(gsn_rect.grid_pitch(64), 64)
        self.assertEqual(gsn_rect.grid_shape(68, 33), (4, 3))

    def test_words_round_trip(self):
        grid = warped_grid(1, 68, 40, spread=2000)
        words = gsn_rect.grid_words(grid)
        np.testing.assert_array_equal(gsn_rect.grid_from_words(words), grid)
        memory = gsn_rect.grid_memory(grid, 0x1000, 68)
        self.assertIn(0x1000 + 64 * 2 + 4 * 3, memory)
        np.testing.assert_array_equal(gsn_rect.grid_from_memory(memory, 0x1000, 68, 40), grid)

    def test_node_word_layout(self):
        # u in bits 15:0, v in bits 31:16, both two's complement
        self.assertEqual(int(gsn_rect.grid_words(np.array([[[-16, 32]]]))[0, 0]), 0x0020FFF0)


class StreamTest(unittest.TestCase):
    def test_mirrored_rows_read_right_to_left(self):
        width, height = 64, 24
        grid = gsn_rect.identity_grid(width, height)
        reach = np.arange(height)
        self.assertFalse(gsn_rect.whole_rows(grid, grid, reach, width, height).any())
        mirror = grid.copy()
        mirror[..., 0] = 16 * (width - 1) - mirror[..., 0]
        self.assertTrue(gsn_rect.whole_rows(grid, mirror, reach, width, height).all())


class SamplerTest(unittest.TestCase):
    def test_identity(self):
        rng = np.random.default_rng(2)
        left = rng.integers(0, 4096, (24, 64)).astype(np.int32)
        right = rng.integers(0, 4096, (24, 64)).astype(np.int32)
        grid = gsn_rect.identity_grid(64, 24)
        out_l, out_r, flags, reach = gsn_rect.rectify_pair(left, right, grid, grid)
        np.testing.assert_array_equal(out_l, left)
        np.testing.assert_array_equal(out_r, right)
        self.assertFalse(flags.any())
        self.assertEqual(reach.tolist(), list(range(24)))

    def test_half_pixel_rounds_up(self):
        image = np.array([[0, 1, 0], [0, 0, 0], [0, 0, 0]] * 3, dtype=np.int32)[:8]
        image = np.pad(image, ((0, 0), (0, 9)))
        u = np.array([[8192]], dtype=np.int64)
        v = np.array([[0]], dtype=np.int64)
        # (8192 * 16384 * 1 + 2^27) >> 28 = 1
        self.assertEqual(int(gsn_rect.sample(image, u, v)[0, 0]), 1)
        u = np.array([[8191]], dtype=np.int64)
        self.assertEqual(int(gsn_rect.sample(image, u, v)[0, 0]), 0)

    def test_against_naive(self):
        width, height = 68, 40
        rng = np.random.default_rng(3)
        image = rng.integers(0, 4096, (height, width)).astype(np.int32)
        for seed, spread in ((4, 40), (5, 900), (6, 3000)):
            grid = warped_grid(seed, width, height, spread)
            reach = gsn_rect.eye_reach(grid, width, height)
            self.assertEqual(reach.tolist(), [naive.reach(grid, width, height, y) for y in range(height)])
            u, v = gsn_rect.source_coordinates(grid, width, height)
            u, v, flag = gsn_rect.limit_coordinates(u, v, reach, width, height)
            fast = gsn_rect.sample(image, u, v)
            for y in range(0, height, 3):
                for x in range(0, width, 5):
                    value, flagged = naive.rectify_sample(image, grid, x, y, int(reach[y]))
                    self.assertEqual((int(fast[y, x]), bool(flag[y, x])), (value, flagged), (x, y))

    def test_span_limit(self):
        # The left eye looks 70 rows below: rows older than r(y) - 62 are flagged.
        width, height = 64, 100
        grid = gsn_rect.identity_grid(width, height)
        far = grid.copy()
        far[..., 1] += 70 * 16
        image = np.tile(np.arange(height, dtype=np.int32)[:, None], (1, width))
        out_l, _, flags, reach = gsn_rect.rectify_pair(image, image, grid, far)
        self.assertEqual(int(reach[0]), 70)
        # row 0 is limited to row 70 - 62 = 8
        self.assertTrue(flags[0].all())
        self.assertEqual(int(out_l[0, 0]), 8)
        # from row 29 on the reach is past the last row: the span starts at 99 - 62 = 37
        self.assertEqual(int(out_l[30, 0]), 37)
        self.assertTrue(flags[30].all())
        self.assertFalse(flags[37].any())
        self.assertEqual(int(out_l[37, 0]), 37)

    def test_float_model_agrees(self):
        width, height = 64, 48
        rng = np.random.default_rng(7)
        image = rng.integers(0, 4096, (height, width)).astype(np.int32)
        grid = warped_grid(8, width, height, 300)
        out_l, out_r, _, _ = gsn_rect.rectify_pair(image, image, grid, gsn_rect.identity_grid(width, height))
        float_l, float_r = gsn_rect.rectify_pair_float(image, image, grid,
                                                       gsn_rect.identity_grid(width, height))
        self.assertLessEqual(float(np.abs(out_l - float_l).max()), 0.5 + 1e-9)
        self.assertLessEqual(float(np.abs(out_r - float_r).max()), 0.5 + 1e-9)

    def test_identity_rows(self):
        width, height = 64, 24
        grid = gsn_rect.identity_grid(width, height)
        shifted = grid.copy()
        shifted[..., 1] += 3 * 16
        image = np.tile(np.arange(height, dtype=np.int32)[:, None] * 10, (1, width))
        _, out_r, flags, reach = gsn_rect.rectify_pair(image, image, grid, shifted, identity_rows=(0, 1))
        self.assertEqual(reach[:3].tolist(), [0, 1, 5])
        self.assertEqual(out_r[:3, 0].tolist(), [0, 10, 50])
        self.assertTrue(flags[:2].all())
        self.assertFalse(flags[2].any())

    def test_identity_rows_one_eye(self):
        # Left rows 0 and 1 late: the left eye takes the identity with reach y there, the
        # right eye keeps its grid, and r(y) is the larger of the two.
        width, height = 64, 24
        grid = gsn_rect.identity_grid(width, height)
        shifted = grid.copy()
        shifted[..., 1] += 3 * 16
        image = np.tile(np.arange(height, dtype=np.int32)[:, None] * 10, (1, width))
        out_l, out_r, flags, reach = gsn_rect.rectify_pair(image, image, shifted, grid, identity_rows=(0, 1),
                                                           identity_rows_right=())
        self.assertEqual(reach[:3].tolist(), [0, 1, 5])
        self.assertEqual(out_l[:3, 0].tolist(), [0, 10, 50])
        self.assertEqual(out_r[:3, 0].tolist(), [0, 10, 20])
        self.assertTrue(flags[:2].all())
        self.assertFalse(flags[2:20].any())
        # Right rows late only: the left flags stay clear.
        _, out_r, flags, reach = gsn_rect.rectify_pair(image, image, grid, shifted, identity_rows=(),
                                                       identity_rows_right=(0,))
        self.assertEqual(reach[:2].tolist(), [0, 4])
        self.assertEqual(out_r[:2, 0].tolist(), [0, 40])
        self.assertFalse(flags.any())
        # Both lists the same give the two-eye result.
        both = gsn_rect.rectify_pair(image, image, grid, shifted, identity_rows=(0, 1))
        apart = gsn_rect.rectify_pair(image, image, grid, shifted, identity_rows=(0, 1), identity_rows_right=(0, 1))
        for one, other in zip(both, apart):
            np.testing.assert_array_equal(one, other)

    def test_newest_grid_row(self):
        # Grid row 0 arrived and row 1 did not: late rows take row 0 for both, so every
        # late row reads source row 2 (v of grid row 0), with that reach, flagged.
        width, height = 64, 24
        grid = gsn_rect.identity_grid(width, height)
        grid[0, :, 1] += 2 * 16
        image = np.tile(np.arange(height, dtype=np.int32)[:, None] * 10, (1, width))
        late = {0: 0, 1: 0, 5: 0}
        out_l, out_r, flags, reach = gsn_rect.rectify_pair(image, image, grid, grid, newest_rows=(late, late))
        self.assertEqual(reach[[0, 1, 5]].tolist(), [2, 2, 2])
        self.assertEqual(out_l[[0, 1, 5], 0].tolist(), [20, 20, 20])
        self.assertEqual(out_r[[0, 1, 5], 0].tolist(), [20, 20, 20])
        self.assertTrue(flags[[0, 1, 5]].all())
        self.assertFalse(flags[[2, 3, 4, 6]].any())
        # The rows in time interpolate between the two grid rows as usual.
        self.assertEqual(int(reach[16]), 17)
        # One eye late alone: r(y) takes the larger reach of the two eyes.
        _, out_r, flags, reach = gsn_rect.rectify_pair(image, image, gsn_rect.identity_grid(width, height), grid,
                                                       newest_rows=({}, {10: 0}))
        self.assertEqual(int(reach[10]), 10)
        self.assertEqual(int(out_r[10, 0]), 20)
        self.assertFalse(flags[10].any())


class BoundTest(unittest.TestCase):
    @staticmethod
    def row_bound(grid, width, height, row):
        # One row at a time in plain integers, from the specification's text
        j, b = row // 32, row % 32
        reach, low = None, None
        for node in range((width - 1) // 32 + 2):
            vn = 32 * ((32 - b) * int(grid[j, node, 1]) + b * int(grid[j + 1, node, 1]))
            reach = -((-vn) // 16384) if reach is None else max(reach, -((-vn) // 16384))
            low = vn // 16384 if low is None else min(low, vn // 16384)
        floor = min(max(low, 0), height - 1)
        return min(floor, max(min(max(reach, 0), height - 1) - 62, 0))

    def test_against_rows(self):
        for seed, (width, height, spread) in enumerate(((68, 70, 2000), (64, 160, 600), (12, 8, 300))):
            grid = warped_grid(20 + seed, width, height, spread)
            bound = gsn_rect.write_bound(grid, width, height)
            expected = [self.row_bound(grid, width, height, row) for row in range(height)]
            self.assertEqual(bound.tolist(), expected)

    def test_samples_at_or_above_bound(self):
        width, height = 100, 140
        grid = warped_grid(31, width, height, 1500)
        bound = gsn_rect.write_bound(grid, width, height)
        u, v = gsn_rect.source_coordinates(grid, width, height)
        _, v, _ = gsn_rect.limit_coordinates(u, v, gsn_rect.eye_reach(grid, width, height), width, height)
        self.assertTrue(((v // gsn_rect.ONE) >= bound[:, None]).all())

    def test_floor_below_span(self):
        # Node column 1 looks 80 rows up from row 64 on, so those rows take their floor.
        width, height = 64, 160
        grid = gsn_rect.identity_grid(width, height)
        grid[3:, 1, 1] -= 80 * 16
        bound = gsn_rect.write_bound(grid, width, height)
        self.assertEqual(int(bound[96]), 16)
        self.assertEqual(int(bound[40]), 0)
        self.assertEqual(int(bound[150]), 70)

    def test_identity_rows(self):
        width, height = 64, 100
        shifted = gsn_rect.identity_grid(width, height)
        shifted[..., 1] -= 20 * 16
        bound = gsn_rect.write_bound(shifted, width, height, identity_rows=(90,))
        self.assertEqual(int(bound[90]), 28)
        self.assertEqual(int(bound[91]), 71 - 62)


if __name__ == "__main__":
    unittest.main()
