import unittest

import numpy as np

from model import gsn_input, gsn_model
from model.gsn_regs import ADDRESS

W, H, D = 12, 8, 8


def image(seed):
    return np.random.default_rng(seed).integers(0, 256, (H, W))


def beats(img):
    return gsn_input.frame_beats(img)


def lines_of(items):
    out, line = [], []
    for item in items:
        line.append(item)
        if item[3]:
            out.append(line)
            line = []
    return out + ([line] if line else [])


def join(lines):
    return [item for line in lines for item in line]


def run(left_frames, right_frames, go_at_start=True, extra_ops=(), skew=0, frame_blank=3600):
    timing = gsn_model.Timing(pixel_gap=2, line_blank=128, frame_blank=frame_blank, right_skew=skew)
    engine = gsn_model.Engine(W, H, D, gsn_model.ModelOptions(vertical_vote=False), timing)
    ops = [("W", ADDRESS["CTRL"], 1, 0xF)] if go_at_start else []
    ops += list(extra_ops)
    ops += [("WAIT", 60000)]
    left = [("gap", 300)] + join(left_frames)
    right = [("gap", 300)] + join(right_frames)
    frames = engine.run(left, right, ops)
    return engine, frames


def error_names(engine):
    return sorted({name for _, name in engine.errors})


class FramingTest(unittest.TestCase):
    def test_clean_frames(self):
        imgs = [image(1), image(2)]
        engine, frames = run([beats(i) for i in imgs], [beats(i + 1) for i in imgs])
        self.assertEqual(len(frames), 2)
        self.assertEqual(error_names(engine), [])
        for frame, img in zip(frames, imgs):
            left, right = frame.images()
            np.testing.assert_array_equal(left, img)
            np.testing.assert_array_equal(right, img + 1)
        self.assertEqual(engine.regs.values["FRAME_COUNT"], 2)

    def check_eye(self, eye, edit, expect_errors, expect_images, frames=3):
        imgs = [image(10 + k) for k in range(frames)]
        streams = [[beats(i) for i in imgs], [beats(i) for i in imgs]]
        streams[eye][1] = edit(streams[eye][1])
        engine, out = run(*streams)
        self.assertEqual(error_names(engine), sorted(expect_errors))
        self.assertEqual(len(out), len(expect_images(imgs)))
        for frame, expected in zip(out, expect_images(imgs)):
            np.testing.assert_array_equal(frame.images()[eye], expected)
        return engine, out

    def test_short_line(self):
        def edit(items):
            lines = lines_of(items)
            lines[2] = lines[2][:9]
            lines[2][-1] = lines[2][-1][:3] + (1,)
            return join(lines)

        def expected(imgs):
            img = imgs[1].copy()
            img[2, 9:] = img[2, 8]
            return [imgs[0], img, imgs[2]]

        for eye in range(2):
            self.check_eye(eye, edit, ["LR"[eye] + "_SHORT_LINE"], expected)

    def test_first_line_short(self):
        def edit(items):
            lines = lines_of(items)
            lines[0] = lines[0][:1]
            lines[0][0] = lines[0][0][:3] + (1,)
            return join(lines)

        def expected(imgs):
            img = imgs[1].copy()
            img[0, 1:] = img[0, 0]
            return [imgs[0], img, imgs[2]]

        self.check_eye(0, edit, ["L_SHORT_LINE"], expected)

    def test_long_line(self):
        def edit(items):
            lines = lines_of(items)
            extra = [("beat", 7, 0, 0)] * 3
            lines[3] = lines[3][:-1] + [lines[3][-1][:3] + (0,)] + extra[:-1] + [("beat", 7, 0, 1)]
            return join(lines)

        for eye in range(2):
            self.check_eye(eye, edit, ["LR"[eye] + "_LONG_LINE"], lambda imgs: imgs)

    def test_short_frame(self):
        def edit(items):
            return join(lines_of(items)[:6])

        def expected(imgs):
            img = imgs[1].copy()
            img[6:] = img[5]
            return [imgs[0], img, imgs[2]]

        for eye in range(2):
            self.check_eye(eye, edit, ["LR"[eye] + "_SHORT_FRAME"], expected)

    def test_long_frame(self):
        def edit(items):
            lines = lines_of(items)
            return join(lines + [lines[4]])

        for eye in range(2):
            self.check_eye(eye, edit, ["LR"[eye] + "_LONG_FRAME"], lambda imgs: imgs)

    def test_last_line_without_tlast(self):
        def edit(items):
            items = list(items)
            items[-1] = items[-1][:3] + (0,)
            return items

        for eye in range(2):
            self.check_eye(eye, edit, [], lambda imgs: imgs)

    def test_mid_line_without_tlast(self):
        def edit(items):
            lines = lines_of(items)
            lines[2][-1] = lines[2][-1][:3] + (0,)
            return join(lines)

        def expected(imgs):
            img = imgs[1].copy()
            img[3:7] = imgs[1][4:8]
            img[7] = imgs[1][7]
            return [imgs[0], img, imgs[2]]

        for eye in range(2):
            self.check_eye(eye, edit, ["LR"[eye] + "_LONG_LINE", "LR"[eye] + "_SHORT_FRAME"], expected)

    def test_start_of_frame_mid_line(self):
        def edit(items):
            return join(lines_of(items)[:5])[:-7]

        def expected(imgs):
            img = imgs[1].copy()
            img[4, 5:] = img[4, 4]
            img[5:] = img[4]
            return [imgs[0], img, imgs[2]]

        for eye in range(2):
            self.check_eye(eye, edit, ["LR"[eye] + "_SHORT_LINE", "LR"[eye] + "_SHORT_FRAME"], expected)

    def test_missing_start_of_frame(self):
        def edit(items):
            # The frame blanking comes before a tuser beat; keep it where the tuser was.
            items = list(items)
            items[0] = items[0][:2] + (0,) + items[0][3:]
            return [("gap", 3000)] + items

        for eye in range(2):
            engine, out = self.check_eye(eye, edit, ["SOF_UNPAIRED", "LR"[eye] + "_LONG_FRAME"],
                                         lambda imgs: [imgs[0], imgs[2]])
            self.assertEqual(engine.regs.values["FRAME_COUNT"], 2)


class AcceptanceTest(unittest.TestCase):
    def test_go_clear_discards(self):
        imgs = [image(20 + k) for k in range(3)]
        # GO is written during frame 1: frame 0 is discarded, 1 and 2 run
        ops = [("WAIT", 2000), ("W", ADDRESS["CTRL"], 1, 0xF)]
        engine, out = run([beats(i) for i in imgs], [beats(i) for i in imgs], go_at_start=False,
                          extra_ops=ops)
        self.assertEqual([frame.images()[0].tolist() for frame in out], [imgs[1].tolist(), imgs[2].tolist()])
        self.assertEqual(error_names(engine), [])

    def test_frame_skipped(self):
        imgs = [image(30 + k) for k in range(6)]
        engine, out = run([beats(i) for i in imgs], [beats(i) for i in imgs], frame_blank=0)
        kept = [next(k for k, img in enumerate(imgs) if np.array_equal(img, f.images()[0])) for f in out]
        # Frames start 1216 cycles apart and are done about 1088 + L = 3456 cycles after
        # their start (L = 12 * 152 + 544), so frames 2 and 5 each find two in flight.
        self.assertEqual(kept, [0, 1, 3, 4])
        self.assertEqual(error_names(engine), ["FRAME_SKIPPED"])

    def test_skew_within_window(self):
        imgs = [image(40 + k) for k in range(2)]
        engine, out = run([beats(i) for i in imgs], [beats(i) for i in imgs], skew=700)
        self.assertEqual(len(out), 2)
        self.assertEqual(error_names(engine), [])

    def test_skew_past_window(self):
        imgs = [image(40 + k) for k in range(2)]
        engine, out = run([beats(i) for i in imgs], [beats(i) for i in imgs], skew=1400)
        self.assertEqual(len(out), 0)
        self.assertIn("SOF_UNPAIRED", error_names(engine))

    def test_port_times_decide_pairing(self):
        # The same streams, but the right eye was held 1,500 cycles before its first start of
        # frame: at the ports that start comes past SOF_WINDOW, so frame 0 is discarded.
        imgs = [image(60 + k) for k in range(2)]
        left = [("gap", 300)] + join([beats(i) for i in imgs])
        right = list(left)
        nominal = gsn_model.Engine(W, H, D, gsn_model.ModelOptions(vertical_vote=False),
                                   gsn_model.Timing(pixel_gap=2, line_blank=128, frame_blank=3600))
        nominal.run(left, right, [("W", ADDRESS["CTRL"], 1, 0xF), ("WAIT", 60000)])
        self.assertEqual(len(nominal.output_frames()), 2)
        times = [list(log) for log in nominal.stream_times]
        times[1] = [time + 1500 for time in times[1]]
        timing = gsn_model.Timing(pixel_gap=2, line_blank=128, frame_blank=3600, port_times=tuple(times))
        engine = gsn_model.Engine(W, H, D, gsn_model.ModelOptions(vertical_vote=False), timing)
        out = engine.run(left, right, [("W", ADDRESS["CTRL"], 1, 0xF), ("WAIT", 60000)])
        self.assertEqual(len(out), 0)
        self.assertIn("SOF_UNPAIRED", error_names(engine))
        self.assertEqual(engine.stream_times[1], times[1])

    def test_margin_refused(self):
        imgs = [image(50)]
        with self.assertRaises(gsn_model.TimingMarginError):
            run([beats(i) for i in imgs], [beats(i) for i in imgs], skew=1000)


if __name__ == "__main__":
    unittest.main()
