"""Census, costs, semi-global aggregation, selection and the left-right check."""

import numpy as np

INVALID_COST = 62
NO_SECOND = 1023
INVALID_DISP = 0xFFFF
BIG = 1 << 20

CENSUS_OFFSETS = [(dy, dx) for dy in range(-3, 4) for dx in range(-4, 5) if (dy, dx) != (0, 0)]

PATH_LEFT, PATH_UPPER_LEFT, PATH_UPPER, PATH_UPPER_RIGHT = range(4)
PATH_STEPS = {PATH_LEFT: (0, -1), PATH_UPPER_LEFT: (-1, -1), PATH_UPPER: (-1, 0),
              PATH_UPPER_RIGHT: (-1, 1)}


def popcount64(values):
    values = np.ascontiguousarray(values, dtype=np.uint64)
    if hasattr(np, "bitwise_count"):
        return np.bitwise_count(values).astype(np.int32)
    table = np.array([bin(n).count("1") for n in range(256)], dtype=np.int32)
    return table[values.view(np.uint8).reshape(values.shape + (8,))].sum(axis=-1)


def census(image):
    """62-bit census signatures of a 12-bit image, borders replicated."""
    image = np.asarray(image, dtype=np.int32)
    height, width = image.shape
    padded = np.pad(image, ((3, 3), (4, 4)), mode="edge")
    signature = np.zeros((height, width), dtype=np.uint64)
    for bit, (dy, dx) in enumerate(CENSUS_OFFSETS):
        window = padded[3 + dy: 3 + dy + height, 4 + dx: 4 + dx + width]
        signature |= (window < image).astype(np.uint64) << np.uint64(bit)
    return signature


def edge_flags(image, threshold):
    """Edge flag of every pixel on each path, shape (4, H, W)."""
    image = np.asarray(image, dtype=np.int32)
    height, width = image.shape
    flags = np.zeros((4, height, width), dtype=bool)
    for path, (dy, dx) in PATH_STEPS.items():
        y0, y1 = max(0, -dy), height
        x0, x1 = max(0, -dx), width - max(0, dx)
        here = image[y0:y1, x0:x1]
        there = image[y0 + dy:y1 + dy, x0 + dx:x1 + dx]
        flags[path, y0:y1, x0:x1] = np.abs(here - there) > threshold
    return flags


def candidate_valid(width, num_disp, offset):
    """valid[x, d] is xr = x - offset - d >= 0."""
    x = np.arange(width)[:, None]
    d = np.arange(num_disp)[None, :]
    return x - offset - d >= 0


def costs(left_sig, right_sig, num_disp, offset):
    """Matching cost C(y, x, d), 62 for invalid candidates."""
    height, width = left_sig.shape
    # One plane a disparity, turned once at the end, because writing every
    # disparity into the last axis strides through the whole volume.
    planes = np.full((num_disp, height, width), INVALID_COST, dtype=np.int32)
    for d in range(num_disp):
        first = offset + d
        if first >= width:
            break
        planes[d, :, first:] = popcount64(left_sig[:, first:] ^ right_sig[:, : width - first])
    return np.ascontiguousarray(planes.transpose(1, 2, 0))


def temporal_bonus(cost, prev_words, luma8, bank):
    """Lower the cost at last frame's disparity; prev_words None means none arrived."""
    if prev_words is None:
        return cost
    height, width, num_disp = cost.shape
    prev_words = np.asarray(prev_words, dtype=np.int64)
    prev_disp = prev_words & 0xFFFF
    prev_luma = (prev_words >> 24) & 0xFF
    k = ((prev_disp + 8) >> 4) - bank.search_offset
    x = np.arange(width)[None, :]
    use = (prev_disp != INVALID_DISP) & (np.abs(prev_luma - luma8) <= bank.temporal_luma_threshold)
    use &= (k >= 0) & (k < num_disp) & (x - bank.search_offset - k >= 0)
    out = cost.copy()
    ys, xs = np.nonzero(use)
    ks = k[ys, xs]
    out[ys, xs, ks] = np.maximum(out[ys, xs, ks] - bank.temporal_bonus, 0)
    return out


def _step(cost, prev, p1, p2e):
    lmin = prev.min(axis=-1, keepdims=True)
    best = prev.copy()
    np.minimum(best[..., 1:], prev[..., :-1] + p1, out=best[..., 1:])
    np.minimum(best[..., :-1], prev[..., 1:] + p1, out=best[..., :-1])
    np.minimum(best, lmin + p2e[..., None], out=best)
    return cost + best - lmin


class AggregationError(AssertionError):
    pass


def path_cost(cost, edges, path, p1, p2):
    """Lr of one path over the frame, shape (H, W, D)."""
    height, width, _ = cost.shape
    p2_edge = max(p1, p2 >> 1)
    p2e = np.where(edges[path], p2_edge, p2).astype(np.int32)
    out = np.empty_like(cost)
    if path == PATH_LEFT:
        out[:, 0] = cost[:, 0]
        for x in range(1, width):
            out[:, x] = _step(cost[:, x], out[:, x - 1], p1, p2e[:, x])
    else:
        dx = PATH_STEPS[path][1]
        out[0] = cost[0]
        for y in range(1, height):
            prev = out[y - 1]
            if dx == 0:
                out[y] = _step(cost[y], prev, p1, p2e[y])
            elif dx < 0:
                out[y, 0] = cost[y, 0]
                out[y, 1:] = _step(cost[y, 1:], prev[:-1], p1, p2e[y, 1:])
            else:
                out[y, -1] = cost[y, -1]
                out[y, :-1] = _step(cost[y, :-1], prev[1:], p1, p2e[y, :-1])
    if out.max() > 62 + p2 or out.min() < 0:
        raise AggregationError(f"path {path} cost out of range 0..{62 + p2}")
    return out


def aggregate(cost, edges, path_en, p1, p2):
    """S(y, x, d), the sum of the enabled paths."""
    total = np.zeros_like(cost)
    for path in range(4):
        if path_en >> path & 1:
            total += path_cost(cost, edges, path, p1, p2)
    return total


def select(total, bank):
    """Winner, second best, uniqueness and the subpixel fraction.

    Returns a dict of arrays over (H, W): dstar, has_candidate, s1, s2, unique,
    fraction.
    """
    height, width, num_disp = total.shape
    valid = candidate_valid(width, num_disp, bank.search_offset)[None]
    masked = np.where(valid, total, BIG)
    dstar = masked.argmin(axis=-1)
    has_candidate = valid[0].any(axis=-1)[None, :].repeat(height, axis=0)
    s1 = np.take_along_axis(masked, dstar[..., None], axis=-1)[..., 0]

    s2 = _second_best(masked, dstar)
    unique = s1 * 256 <= s2 * (256 - bank.uniqueness)

    fraction = np.zeros((height, width), dtype=np.int32)
    if bank.subpix_en:
        lower = np.clip(dstar - 1, 0, num_disp - 1)
        upper = np.clip(dstar + 1, 0, num_disp - 1)
        c0 = np.take_along_axis(masked, lower[..., None], axis=-1)[..., 0]
        c2 = np.take_along_axis(masked, upper[..., None], axis=-1)[..., 0]
        fit = (dstar >= 1) & (dstar + 1 < num_disp) & (c0 < BIG) & (c2 < BIG) & has_candidate
        n = np.abs(c0 - c2)
        m = np.maximum(np.maximum(c0, c2) - s1, 1)
        q = (16 * n + m) // (2 * m)
        f = np.where(c0 > c2, q, np.where(c2 > c0, -q, 0))
        fraction = np.where(fit, f, 0).astype(np.int32)
    return dict(dstar=dstar.astype(np.int32), has_candidate=has_candidate, s1=s1.astype(np.int32),
                s2=s2.astype(np.int32), unique=unique, fraction=fraction)


def _second_best(masked, dstar):
    """Lowest cost more than one disparity from dstar, NO_SECOND where there is none."""
    num_disp = masked.shape[-1]
    far = masked.copy()
    for step in (-1, 0, 1):
        near = np.clip(dstar + step, 0, num_disp - 1)[..., None]
        np.put_along_axis(far, near, BIG, axis=-1)
    s2 = far.min(axis=-1)
    return np.where(s2 >= BIG, NO_SECOND, s2)


def subpixel_float(total, dstar, offset):
    """Equiangular fit in floating point, in 1/16 pixel; NaN where no fit applies."""
    height, width, num_disp = total.shape
    valid = candidate_valid(width, num_disp, offset)
    y, x = np.meshgrid(np.arange(height), np.arange(width), indexing="ij")
    lower, upper = dstar - 1, dstar + 1
    ok = (lower >= 0) & (upper < num_disp)
    ok &= valid[x, np.clip(lower, 0, num_disp - 1)] & valid[x, np.clip(upper, 0, num_disp - 1)]
    c0 = total[y, x, np.clip(lower, 0, num_disp - 1)].astype(np.float64)
    c1 = total[y, x, dstar].astype(np.float64)
    c2 = total[y, x, np.clip(upper, 0, num_disp - 1)].astype(np.float64)
    slope = np.maximum(np.maximum(c0, c2) - c1, 1e-9)
    return np.where(ok, 16.0 * (c0 - c2) / (2.0 * slope), np.nan)


def right_view(total, offset):
    """dR(y, xr), -1 where no candidate reaches the image."""
    height, width, num_disp = total.shape
    xr = np.arange(width)[:, None]
    d = np.arange(num_disp)[None, :]
    x = xr + offset + d
    inside = x <= width - 1
    gathered = total[:, np.clip(x, 0, width - 1), d]
    gathered = np.where(inside[None], gathered, BIG)
    best = gathered.argmin(axis=-1).astype(np.int32)
    return np.where(inside.any(axis=-1)[None, :], best, -1)


def check_and_confidence(selection, d_right, flags, bank):
    """Apply uniqueness and the left-right check; returns disparity, validity, dstar, confidence."""
    height, width = selection["dstar"].shape
    dstar = selection["dstar"]
    valid = selection["has_candidate"].copy()
    if bank.uniq_en:
        valid &= selection["unique"]
    error = np.zeros((height, width), dtype=np.int32)
    if bank.lrc_en:
        xr = np.arange(width)[None, :] - bank.search_offset - dstar
        rows = np.arange(height)[:, None]
        dr = d_right[rows, np.clip(xr, 0, width - 1)]
        diff = np.abs(dstar - dr)
        diff = np.where((xr >= 0) & (dr >= 0), diff, BIG)
        valid &= diff <= bank.lrc_tolerance
        error = np.where(valid, diff, 0)
    disparity = (bank.search_offset + dstar) * 16 + selection["fraction"]
    disparity = np.where(valid, disparity, INVALID_DISP).astype(np.int32)
    margin = np.minimum(4 * (selection["s2"] - selection["s1"]), 255) - 32 * error
    confidence = np.where(valid & ~flags, np.maximum(margin, 0), 0).astype(np.int32)
    return disparity, valid, dstar, confidence
