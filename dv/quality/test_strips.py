#!/usr/bin/env python3
"""The strip runner against the model's whole-frame process_frame."""

import os
import sys
import unittest

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import quality_run  # noqa: E402
from model import gsn_model, gsn_rect  # noqa: E402
from model.gsn_regs import default_bank, enable_word  # noqa: E402

WIDTH, HEIGHT, DISP = 96, 40, 16
GRID_BASE_R = 0x1000


class StripTest(unittest.TestCase):
    def compare(self, kind, misaligned, strip, **registers):
        _, grids, left, right = quality_run.scene_inputs(kind, misaligned, WIDTH, HEIGHT, DISP, seed=3)
        enable = enable_word(rect=misaligned)
        bank = default_bank(WIDTH, HEIGHT, DISP, ENABLE=enable, GRID_BASE_R=GRID_BASE_R, **registers)
        memory = {}
        if misaligned:
            memory.update(gsn_rect.grid_memory(grids[0], 0, WIDTH))
            memory.update(gsn_rect.grid_memory(grids[1], GRID_BASE_R, WIDTH))
        whole = gsn_model.process_frame(left, right, bank, DISP, memory)
        words, overflows = quality_run.process_frame_strips(left, right, bank, DISP, grids, True, strip)
        np.testing.assert_array_equal(words, whole.words)
        self.assertEqual(overflows, whole.run_overflows)
        return whole

    def test_scenes(self):
        for kind in ("plane", "slanted", "steps"):
            for misaligned in (False, True):
                with self.subTest(kind=kind, misaligned=misaligned):
                    self.compare(kind, misaligned, strip=7)

    def test_strip_sizes(self):
        # one row, a size that divides the height and one that does not
        for strip in (1, 8, 13, HEIGHT):
            with self.subTest(strip=strip):
                self.compare("steps", False, strip)

    def test_run_budget_and_settings(self):
        whole = self.compare("steps", True, strip=5, P1=3, P2=60, EDGE_THRESHOLD=64, ARM_THRESHOLD=40)
        self.assertGreater(whole.run_overflows, 0)


if __name__ == "__main__":
    unittest.main()
