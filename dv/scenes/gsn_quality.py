"""Disparity quality against ground truth (RMS error and bad pixels at threshold 1)."""

import numpy as np

INVALID = 0xFFFF


def evaluation_mask(scene_truth, occluded, search_offset, num_disp):
    """Pixels a matcher can get right: visible in the right eye and inside the search range."""
    width = scene_truth.shape[1]
    x = np.arange(width)[None, :]
    inside = (scene_truth >= search_offset) & (scene_truth <= search_offset + num_disp - 1)
    return ~occluded & inside & (x - search_offset >= 0)


def quality(words, truth, mask, threshold=1.0):
    """Share of masked pixels within threshold of the truth, and the RMS error.

    Following "Hardware Components for Real-Time Stereo Matching", section 4.1,
    a pixel is bad when its error exceeds the threshold. An invalid output word
    counts as bad and is left out of the RMS error, which is taken over the
    valid masked pixels.
    """
    disparity = np.asarray(words, dtype=np.int64) & 0xFFFF
    valid = disparity != INVALID
    error = np.abs(disparity / 16.0 - truth)
    count = int(mask.sum())
    good = mask & valid & (error <= threshold)
    judged = mask & valid
    rms = float(np.sqrt(np.mean(error[judged] ** 2))) if judged.any() else float("nan")
    return dict(
        pixels=count,
        good_share=float(good.sum()) / count if count else float("nan"),
        bad_share=1.0 - float(good.sum()) / count if count else float("nan"),
        invalid_share=float((mask & ~valid).sum()) / count if count else float("nan"),
        rms=rms,
    )
