#!/usr/bin/env python3
"""The vertical-vote cases show the vertical vote and the run budget in their expected words."""

import os
import sys
import unittest

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases"))

import cases  # noqa: E402
from model import gsn_model  # noqa: E402


def frames(name):
    """Per output frame: words the vertical vote changes, and rows over the run budget."""
    case = cases.CASES[name](1)
    engine = case.simulate()
    result = []
    for frame in engine.output_frames():
        vertical = engine.result(frame)
        left, right = frame.images()
        horizontal = gsn_model.process_frame(left, right, frame.bank, case.num_disp, case.memory,
                                             gsn_model.ModelOptions(vertical_vote=False))
        changed = int((vertical.words != horizontal.words).sum())
        result.append((changed, vertical.run_overflows, case.height))
    return case, result


class VoteCaseTest(unittest.TestCase):
    def test_vertical_vote_future(self):
        case, result = frames("vertical_vote_future")
        self.assertTrue(case.options.vertical_vote)
        self.assertTrue(all(changed > 0 for changed, _, _ in result), result)
        self.assertTrue(any(0 < rows < height for _, rows, height in result), result)

    def test_vertical_vote_planes_future(self):
        case, result = frames("vertical_vote_planes_future")
        self.assertTrue(case.options.vertical_vote)
        self.assertTrue(all(changed > 0 for changed, _, _ in result), result)
        self.assertTrue(all(rows < height // 2 for _, rows, height in result), result)

    def test_refine_cases(self):
        for name in ("refine_run_overflow_future", "refine_odd_height_future",
                     "refine_backpressure_future"):
            with self.subTest(name=name):
                case, result = frames(name)
                self.assertTrue(case.options.vertical_vote)
                self.assertTrue(any(changed > 0 for changed, _, _ in result), result)
                self.assertTrue(any(0 < rows < height for _, rows, height in result), result)


if __name__ == "__main__":
    unittest.main()
