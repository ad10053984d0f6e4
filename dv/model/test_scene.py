import unittest

import numpy as np

from model import gsn_rect
from scenes import gsn_quality, gsn_scene


class SceneTest(unittest.TestCase):
    def test_plane_shifts_by_its_disparity(self):
        scene = gsn_scene.SceneBuilder(48, 12, seed=3).plane(5).build()
        np.testing.assert_allclose(scene.right[:, :40], scene.left[:, 5:45], atol=1e-12)
        self.assertTrue((scene.truth == 5).all())
        self.assertTrue(scene.occluded[:, :5].all())
        self.assertFalse(scene.occluded[:, 5:].any())

    def test_step_occludes_background(self):
        scene = gsn_scene.SceneBuilder(64, 16, seed=4).plane(2).step(10, 20, 40, 0, 16).build()
        self.assertTrue((scene.truth[:, 20:40] == 10).all())
        # background just left of the block is hidden behind it in the right eye
        self.assertTrue(scene.occluded[:, 12:20].all())
        self.assertFalse(scene.occluded[:, 20:].any())
        self.assertFalse(scene.occluded[:, 2:12].any())
        np.testing.assert_allclose(scene.right[:, 15:25], scene.left[:, 25:35], atol=1e-12)

    def test_slanted_truth(self):
        scene = gsn_scene.SceneBuilder(64, 8, seed=5).plane(2, slope_x=0.1).build()
        self.assertAlmostEqual(float(scene.truth[0, 30]), 5.0)
        # the right eye sees the left pixel x at x - d(x)
        x = 40
        xr = x - 2 - 0.1 * x
        self.assertTrue(float(xr).is_integer())
        self.assertAlmostEqual(float(scene.right[3, int(xr)]), float(scene.left[3, x]), places=9)

    def test_misalignment_grid(self):
        left, right, shift = gsn_scene.misalignment(64, 24, [2.0, 3.0, 4.0])
        np.testing.assert_array_equal(left, gsn_rect.identity_grid(64, 24))
        self.assertEqual(right[1, 1, 1], 32 * 16 + 48)
        self.assertAlmostEqual(float(shift[16]), 2.5)
        scene = gsn_scene.SceneBuilder(64, 24, seed=6).plane(4).build(right_shift=shift)
        aligned = gsn_scene.SceneBuilder(64, 24, seed=6).plane(4).build()
        # the integer shift of column 0 moves the rows down by 2
        np.testing.assert_allclose(scene.right[2:, 0], aligned.right[:-2, 0], atol=1e-12)

    def test_quantize(self):
        values = gsn_scene.quantize(np.array([0.0, 0.5, 1.0]), 10)
        self.assertEqual(values.tolist(), [0, 512, 1023])
        noisy = gsn_scene.quantize(np.full(100, 0.5), 10, np.random.default_rng(1), garbage=True)
        self.assertTrue(((noisy & 0x3FF) == 512).all())
        self.assertTrue((noisy >> 10).any())


class QualityTest(unittest.TestCase):
    def test_hand_worked(self):
        truth = np.array([[2.0, 2.0, 3.0, 5.0]])
        mask = np.array([[True, True, True, False]])
        # 2.0 exact, 3.0 against 2.0 is within 1, 4.5 against 3.0 is bad
        words = np.array([[0x20, 0x30, 0x48, 0xFFFF]])
        q = gsn_quality.quality(words, truth, mask)
        self.assertEqual(q["pixels"], 3)
        self.assertAlmostEqual(q["good_share"], 2 / 3)
        self.assertAlmostEqual(q["rms"], np.sqrt((0 + 1 + 2.25) / 3))
        words = np.array([[0x20, 0xFFFF, 0x48, 0x50]])
        q = gsn_quality.quality(words, truth, mask)
        self.assertAlmostEqual(q["good_share"], 1 / 3)
        self.assertAlmostEqual(q["invalid_share"], 1 / 3)
        self.assertAlmostEqual(q["rms"], np.sqrt(2.25 / 2))

    def test_mask(self):
        truth = np.array([[3.0, 3.0, 30.0, 3.0]])
        occluded = np.array([[False, False, False, True]])
        mask = gsn_quality.evaluation_mask(truth, occluded, 1, 8)
        self.assertEqual(mask.tolist(), [[False, True, False, False]])


if __name__ == "__main__":
    unittest.main()
