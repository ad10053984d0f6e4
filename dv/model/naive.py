"""Loop-by-loop re-implementation of the algorithm, for the self-tests on tiny frames."""

import numpy as np


def census(image):
    height, width = len(image), len(image[0])
    out = [[0] * width for _ in range(height)]
    for y in range(height):
        for x in range(width):
            bit = 0
            for dy in range(-3, 4):
                for dx in range(-4, 5):
                    if dy == 0 and dx == 0:
                        continue
                    yy = min(max(y + dy, 0), height - 1)
                    xx = min(max(x + dx, 0), width - 1)
                    if image[yy][xx] < image[y][x]:
                        out[y][x] |= 1 << bit
                    bit += 1
    return out


def costs(left, right, num_disp, offset):
    left_sig, right_sig = census(left), census(right)
    height, width = len(left), len(left[0])
    out = np.zeros((height, width, num_disp), dtype=np.int64)
    for y in range(height):
        for x in range(width):
            for d in range(num_disp):
                xr = x - offset - d
                out[y, x, d] = bin(left_sig[y][x] ^ right_sig[y][xr]).count("1") if xr >= 0 else 62
    return out


STEPS = [(0, -1), (-1, -1), (-1, 0), (-1, 1)]


def path(cost, image, path_index, p1, p2, edge_threshold):
    height, width, num_disp = cost.shape
    dy, dx = STEPS[path_index]
    out = np.zeros_like(cost)
    for y in range(height):
        for x in range(width):
            qy, qx = y + dy, x + dx
            if not (0 <= qy < height and 0 <= qx < width):
                out[y, x] = cost[y, x]
                continue
            edge = abs(int(image[y][x]) - int(image[qy][qx])) > edge_threshold
            p2e = max(p1, p2 >> 1) if edge else p2
            prev = [int(v) for v in out[qy, qx]]
            lmin = min(prev)
            for d in range(num_disp):
                options = [prev[d], lmin + p2e]
                if d > 0:
                    options.append(prev[d - 1] + p1)
                if d < num_disp - 1:
                    options.append(prev[d + 1] + p1)
                out[y, x, d] = cost[y, x, d] + min(options) - lmin
    return out


def aggregate(cost, image, path_en, p1, p2, edge_threshold):
    total = np.zeros_like(cost)
    for index in range(4):
        if path_en >> index & 1:
            total += path(cost, image, index, p1, p2, edge_threshold)
    return total


def select_pixel(total_row, x, num_disp, offset, uniq_en, uniqueness, subpix_en):
    """(dstar or None, s1, s2, unique, fraction) of one pixel."""
    valid = [d for d in range(num_disp) if x - offset - d >= 0]
    if not valid:
        return None, 0, 1023, False, 0
    best = min(valid, key=lambda d: (total_row[x][d], d))
    s1 = int(total_row[x][best])
    others = [int(total_row[x][d]) for d in valid if abs(d - best) > 1]
    s2 = min(others) if others else 1023
    unique = s1 * 256 <= s2 * (256 - uniqueness)
    fraction = 0
    if subpix_en and best - 1 in valid and best + 1 in valid:
        c0, c2 = int(total_row[x][best - 1]), int(total_row[x][best + 1])
        n = abs(c0 - c2)
        m = max(c0, c2) - s1
        q = (16 * n + m) // (2 * m)
        fraction = q if c0 > c2 else -q if c2 > c0 else 0
    return best, s1, s2, unique, fraction


def right_disparity(total, y, xr, num_disp, offset):
    width = total.shape[1]
    options = [d for d in range(num_disp) if xr + offset + d <= width - 1]
    if not options:
        return None
    return min(options, key=lambda d: (total[y, xr + offset + d, d], d))


def check(total, bank, flags=None):
    """Disparity, validity, dstar and confidence after uniqueness and the left-right check."""
    height, width, num_disp = total.shape
    disparity = np.full((height, width), 0xFFFF)
    valid = np.zeros((height, width), dtype=bool)
    dstar = np.zeros((height, width), dtype=int)
    confidence = np.zeros((height, width), dtype=int)
    for y in range(height):
        for x in range(width):
            best, s1, s2, unique, fraction = select_pixel(
                total[y], x, num_disp, bank.search_offset, bank.uniq_en, bank.uniqueness, bank.subpix_en)
            if best is None:
                continue
            dstar[y, x] = best
            ok = unique or not bank.uniq_en
            error = 0
            if ok and bank.lrc_en:
                dr = right_disparity(total, y, x - bank.search_offset - best, num_disp, bank.search_offset)
                error = abs(best - dr)
                ok = error <= bank.lrc_tolerance
            if not ok:
                continue
            valid[y, x] = True
            disparity[y, x] = (bank.search_offset + best) * 16 + fraction
            conf = max(min(4 * (s2 - s1), 255) - 32 * error, 0)
            confidence[y, x] = 0 if flags is not None and flags[y][x] else conf
    return disparity, valid, dstar, confidence


def arm(luma8, y, x, dy, dx, limit, threshold):
    height, width = len(luma8), len(luma8[0])
    k = 0
    while k < limit:
        yy, xx = y + dy * (k + 1), x + dx * (k + 1)
        if not (0 <= yy < height and 0 <= xx < width):
            break
        if abs(int(luma8[yy][xx]) - int(luma8[y][x])) > threshold:
            break
        k += 1
    return k


def most_frequent(values):
    values = [v for v in values if v is not None]
    if not values:
        return None
    return min(set(values), key=lambda v: (-values.count(v), v))


def refine(disparity, valid, dstar, luma8, bank, vertical=True):
    height, width = len(luma8), len(luma8[0])
    t = bank.arm_threshold
    h = [[None] * width for _ in range(height)]
    for y in range(height):
        for x in range(width):
            left = arm(luma8, y, x, 0, -1, 15, t)
            right = arm(luma8, y, x, 0, 1, 15, t)
            h[y][x] = most_frequent([int(dstar[y, xx]) if valid[y, xx] else None
                                     for xx in range(x - left, x + right + 1)])
    overflow = [[False] * width for _ in range(height)]
    overflowed_rows = 0
    if vertical:
        for y in range(height):
            runs = 0
            for x in range(width):
                if x == 0 or h[y][x] != h[y][x - 1]:
                    runs += 1
                if runs > width // 8:
                    overflow[y][x] = True
            overflowed_rows += any(overflow[y])
    out = np.array(disparity, dtype=np.int64)
    for y in range(height):
        for x in range(width):
            if vertical:
                up = arm(luma8, y, x, -1, 0, 8, t)
                down = arm(luma8, y, x, 1, 0, 8, t)
                rows = range(y - up, y + down + 1)
                vote = most_frequent([h[yy][x] for yy in rows])
                if any(overflow[yy][x] for yy in rows):
                    vote = h[y][x]
            else:
                vote = h[y][x]
            if vote is None:
                continue
            target = (bank.search_offset + vote) * 16
            if valid[y, x] and abs(int(disparity[y, x]) - target) <= 16:
                continue
            out[y, x] = target
    return out, overflowed_rows


def rectify_sample(image, grid, x, y, reach):
    """One rectified sample and its clamp flag, straight from the formulas."""
    height, width = len(image), len(image[0])
    i, a, j, b = x // 32, x % 32, y // 32, y % 32

    def interp(c):
        return ((32 - a) * (32 - b) * int(grid[j][i][c]) + a * (32 - b) * int(grid[j][i + 1][c])
                + (32 - a) * b * int(grid[j + 1][i][c]) + a * b * int(grid[j + 1][i + 1][c]))

    u, v = interp(0), interp(1)
    oldest = min(max(reach, 0), height - 1) - 62
    flag = u < 0 or u > (width - 1) * 16384 or v < 0 or v > (height - 1) * 16384 \
        or v // 16384 < oldest
    u = min(max(u, 0), (width - 1) * 16384)
    v = min(max(v, 0), (height - 1) * 16384)
    if v // 16384 < oldest:
        v = oldest * 16384
    u0, fu, v0, fv = u // 16384, u % 16384, v // 16384, v % 16384
    total = 0
    for weight, yy, xx in (((16384 - fu) * (16384 - fv), v0, u0), (fu * (16384 - fv), v0, u0 + 1),
                           ((16384 - fu) * fv, v0 + 1, u0), (fu * fv, v0 + 1, u0 + 1)):
        if weight:
            total += weight * int(image[yy][xx])
    return (total + (1 << 27)) >> 28, flag


def reach(grid, width, height, y):
    j, b = y // 32, y % 32
    best = None
    for n in range((width - 1) // 32 + 2):
        vn = 32 * ((32 - b) * int(grid[j][n][1]) + b * int(grid[j + 1][n][1]))
        r = -(-vn // 16384)
        best = r if best is None else max(best, r)
    return best


def pace_targets(events, reach, width, num_disp):
    """target(y) of the output pacing, one look-ahead at a time."""
    from . import gsn_pace
    events = np.asarray(events, dtype=np.int64)
    height = len(events)
    rc = gsn_pace.clamped_reach(reach, height)
    period = gsn_pace.line_period(events)
    lag = gsn_pace.lag_target(period, width, num_disp)
    ev = events[rc]
    floor = gsn_pace.floors(events, rc, period, width, num_disp)
    ahead = gsn_pace.look_ahead(width)
    result = np.zeros(height, dtype=np.int64)
    for y in range(height):
        # Source rows past Rc(y) are predicted from E(Rc(y)).
        seen = [int(ev[i]) if rc[i] <= rc[y] else int(ev[y]) + int(rc[i] - rc[y]) * period
                for i in range(height)]
        n = min(y + ahead - 1, height - 1)
        upper, lower = seen[n] + lag, seen[n] + int(floor[n] - ev[n])
        for i in range(n - 1, y - 1, -1):
            next_upper = min(seen[i] + lag, upper - width)
            next_lower = seen[i] + int(floor[i] - ev[i])
            if rc[i + 1] == rc[i] + 1:
                next_upper = min(next_upper, upper - seen[i + 1] + seen[i] + gsn_pace.LAG_STEP)
                next_lower = max(next_lower, lower - seen[i + 1] + seen[i] - gsn_pace.LAG_STEP)
            upper, lower = next_upper, next_lower
        result[y] = max(upper, lower)
    return result
