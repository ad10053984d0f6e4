"""Cross-based refinement: arms, horizontal and vertical votes, run budget."""

import numpy as np

H_ARM = 15
V_ARM = 8
NO_VOTE = -1
ROW_CHUNK = 64


def arms(luma8, threshold):
    """Left, right, up and down arms of every pixel."""
    luma8 = np.asarray(luma8, dtype=np.int32)
    height, width = luma8.shape
    result = []
    for axis, reach, sign in ((1, H_ARM, -1), (1, H_ARM, 1), (0, V_ARM, -1), (0, V_ARM, 1)):
        size = luma8.shape[axis]
        index = np.arange(size)
        ok = np.zeros((reach,) + luma8.shape, dtype=bool)
        for k in range(1, reach + 1):
            other = index + sign * k
            inside = (other >= 0) & (other < size)
            clipped = np.clip(other, 0, size - 1)
            neighbour = np.take(luma8, clipped, axis=axis)
            shape = [1, 1]
            shape[axis] = size
            ok[k - 1] = (np.abs(neighbour - luma8) <= threshold) & inside.reshape(shape)
        result.append(np.logical_and.accumulate(ok, axis=0).sum(axis=0).astype(np.int32))
    return tuple(result)


def _segment_vote(values, low, high, num_values, axis):
    """Most frequent value >= 0 in [i - low, i + high] along axis, ties to the lowest."""
    values = np.moveaxis(values, axis, -1)
    low = np.moveaxis(low, axis, -1)
    high = np.moveaxis(high, axis, -1)
    lines, size = values.shape
    vote = np.full((lines, size), NO_VOTE, dtype=np.int32)
    index = np.arange(size)[None, :]
    for start in range(0, lines, ROW_CHUNK):
        part = slice(start, min(start + ROW_CHUNK, lines))
        chunk = values[part]
        onehot = np.zeros(chunk.shape + (num_values,), dtype=np.int16)
        rows, cols = np.nonzero(chunk >= 0)
        onehot[rows, cols, chunk[rows, cols]] = 1
        cumulative = np.zeros((chunk.shape[0], size + 1, num_values), dtype=np.int16)
        np.cumsum(onehot, axis=1, out=cumulative[:, 1:])
        # Whole rows of counts are gathered by plain indexing, which is several
        # times faster than take_along_axis on the same indices.
        line = np.arange(chunk.shape[0])[:, None]
        counts = cumulative[line, index + high[part] + 1]
        counts -= cumulative[line, index - low[part]]
        best = counts.argmax(axis=-1)
        peak = np.take_along_axis(counts, best[..., None], axis=-1)[..., 0]
        vote[part] = np.where(peak > 0, best, NO_VOTE)
    return np.moveaxis(vote, -1, axis)


def horizontal_vote(dstar, valid, left_arm, right_arm, num_disp):
    values = np.where(valid, dstar, NO_VOTE)
    return _segment_vote(values, left_arm, right_arm, num_disp, axis=1)


def vertical_vote(hvote, up_arm, down_arm, num_disp):
    return _segment_vote(hvote, up_arm, down_arm, num_disp, axis=0)


def run_overflow_columns(hvote):
    """Columns of each row that found no room in the row's budget of W/8 runs."""
    height, width = hvote.shape
    change = np.ones((height, width), dtype=np.int32)
    change[:, 1:] = hvote[:, 1:] != hvote[:, :-1]
    run_index = np.cumsum(change, axis=1) - 1
    return run_index >= width // 8


def refine(disparity, valid, dstar, luma8, bank, num_disp, vertical=True):
    """Refined disparity and the number of rows that overflowed the run budget."""
    left_arm, right_arm, up_arm, down_arm = arms(luma8, bank.arm_threshold)
    h = horizontal_vote(dstar, valid, left_arm, right_arm, num_disp)
    overflows = 0
    if vertical:
        v = vertical_vote(h, up_arm, down_arm, num_disp)
        overflow = run_overflow_columns(h)
        overflows = int(overflow.any(axis=1).sum())
        height = h.shape[0]
        touched = np.zeros_like(overflow)
        rows = np.arange(height)[:, None]
        for k in range(-V_ARM, V_ARM + 1):
            other = rows + k
            inside = (other >= 0) & (other < height)
            if k < 0:
                reach = up_arm >= -k
            elif k > 0:
                reach = down_arm >= k
            else:
                reach = True
            touched |= inside & reach & overflow[np.clip(other[:, 0], 0, height - 1)]
        vote = np.where(touched, h, v)
    else:
        vote = h
    target = (bank.search_offset + vote) * 16
    keep = valid & (np.abs(disparity - target) <= 16)
    refined = np.where((vote == NO_VOTE) | keep, disparity, target)
    return refined.astype(np.int32), overflows, dict(h=h, vote=vote, down_arm=down_arm if vertical else None)
