import time
import unittest

import numpy as np

from model import gsn_input, gsn_match, gsn_model, gsn_out, gsn_pace
from model.gsn_regs import ADDRESS, default_bank, enable_word


def random_frame(seed, height, width, shift=3):
    rng = np.random.default_rng(seed)
    base = rng.integers(0, 256, (height, width + shift))
    return base[:, :width], base[:, shift:]


class FrameTest(unittest.TestCase):
    def test_all_invalid_past_width(self):
        left, right = random_frame(1, 24, 64)
        bank = default_bank(64, 24, 16, SEARCH_OFFSET=64)
        words = gsn_model.process_frame(left, right, bank, 16).words
        self.assertTrue(((words & 0xFFFFFF) == 0xFFFF).all())
        np.testing.assert_array_equal(words >> 24, left)

    def test_shifted_texture_is_found(self):
        left, right = random_frame(2, 24, 64, shift=5)
        bank = default_bank(64, 24, 16, ENABLE=enable_word(path_en=1))
        words = gsn_model.process_frame(left, right, bank, 16).words
        disparity = words[:, 20:] & 0xFFFF
        self.assertGreater(float(np.mean(np.abs(disparity.astype(int) - 80) <= 8)), 0.95)

    def test_temporal_bonus_moves_a_tie(self):
        left = np.full((24, 64), 128)
        bank = default_bank(64, 24, 16, ENABLE=enable_word(path_en=0, temporal=True, refine=False,
                                                           lrc=False, uniq=False), TEMPORAL_BONUS=1)
        prev = np.full((24, 64), (128 << 24) | (3 * 16), dtype=np.int64)
        words = gsn_model.process_frame(left, left, bank, 16, prev_words=prev).words
        # costs are all 0 and clamp at 0, so the bonus changes nothing and d = 0 wins
        self.assertTrue(((words[:, 3:] & 0xFFFF) == 0).all())
        left, right = random_frame(3, 24, 64, shift=4)
        base = gsn_model.process_frame(left, right, default_bank(64, 24, 16), 16).detail["cost"]
        bank = default_bank(64, 24, 16, ENABLE=enable_word(temporal=True), TEMPORAL_BONUS=63)
        prev = ((left >> 0) << 24 | 2 * 16).astype(np.int64)
        cost = gsn_model.process_frame(left, right, bank, 16, prev_words=prev).detail["cost"]
        self.assertEqual(int((cost != base).sum()), int((base[:, 2:, 2] > 0).sum()))
        self.assertTrue((cost[:, 2:, 2] == 0).all())

    def test_speed(self):
        left, right = random_frame(4, 24, 64)
        bank = default_bank(64, 24, 16)
        start = time.time()
        gsn_model.process_frame(left, right, bank, 16)
        self.assertLess(time.time() - start, 2.0)
        left, right = random_frame(5, 32, 1920, shift=40)
        bank = default_bank(1920, 32, 128)
        start = time.time()
        gsn_model.process_frame(left, right, bank, 128)
        self.assertLess(time.time() - start, 30.0)


class EngineTest(unittest.TestCase):
    def run_engine(self, frames, enable, map_base=0, line_blank=320):
        width, height, disp = 64, 24, 16
        timing = gsn_model.Timing(pixel_gap=2, line_blank=line_blank, frame_blank=2000)
        engine = gsn_model.Engine(width, height, disp, timing=timing)
        items = [("gap", 500)]
        for left, _ in frames:
            items += gsn_input.frame_beats(left)
        right_items = [("gap", 500)]
        for _, right in frames:
            right_items += gsn_input.frame_beats(right)
        ops = [("W", ADDRESS["ENABLE"], enable, 0xF), ("W", ADDRESS["MAP_BASE"], map_base, 0xF),
               ("W", ADDRESS["CTRL"], 1, 0xF), ("WAITFRAME", len(frames)), ("WAIT", 40000),
               ("R", ADDRESS["FRAME_COUNT"], None, 0xFFFFFFFF)]
        out = engine.run(items, right_items, ops)
        return engine, out

    def test_constant_lag(self):
        frames = [random_frame(6, 24, 64), random_frame(7, 24, 64)]
        engine, out = self.run_engine(frames, enable_word(path_en=1))
        period = 64 * 2 + 320
        for frame in out:
            self.assertEqual(set(frame.lag.tolist()), {gsn_pace.lag_target(period, 64, 16)})
        self.assertEqual(engine.apb_ops[-1].args[1], 2)

    def test_map_written(self):
        frames = [random_frame(8, 24, 64)]
        engine, out = self.run_engine(frames, enable_word(path_en=1, map_en=True), map_base=0x40000)
        words = engine.result(out[0]).words
        np.testing.assert_array_equal(gsn_out.read_map(engine.memory, 0x40000, 64, 24), words)

    def test_results_match_frame_model(self):
        frames = [random_frame(9, 24, 64)]
        engine, out = self.run_engine(frames, enable_word(path_en=1))
        bank = default_bank(64, 24, 16, ENABLE=enable_word(path_en=1))
        expected = gsn_model.process_frame(frames[0][0], frames[0][1], bank, 16).words
        np.testing.assert_array_equal(engine.result(out[0]).words, expected)


class AggregationGuardTest(unittest.TestCase):
    def test_guard_fires(self):
        cost = np.full((1, 2, 4), 62, dtype=np.int32)
        cost[0, 1, 0] = 200
        with self.assertRaises(gsn_match.AggregationError):
            gsn_match.path_cost(cost, np.zeros((4, 1, 2), dtype=bool), gsn_match.PATH_LEFT, 10, 120)


if __name__ == "__main__":
    unittest.main()
