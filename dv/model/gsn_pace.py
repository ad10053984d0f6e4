"""Output pacing: lag target, floors, targets, deadlines, map envelope and row lag at the ports."""

import numpy as np

LAG_LINES = 16
EDGE_ROWS = 4
CONE_ROWS = 12
FLOOR_MARGIN = 384
STALL_GAP = 31
GROUP_ROWS = 16
LAG_STEP = 64
PACE_AHEAD = 320
PERIOD_LINES = 4
PACE_MARGIN = 1344
LINE_BLANK_MIN = 128
# Refinement to the port, on top of a pair's 4W for the rows two apart
PIPE_CYCLES = 16


def pace_const(width, num_disp):
    """7W + 4D + 1344, capped a lag step inside four line periods of the fastest sensor line."""
    return min(7 * width + 4 * num_disp + PACE_MARGIN, 4 * (2 * width + LINE_BLANK_MIN) - LAG_STEP)


def line_period(events):
    """P of a frame, the shortest of its first line periods E(k) - E(k - 1)."""
    events = np.asarray(events, dtype=np.int64)
    lines = min(PERIOD_LINES, len(events) - 1)
    return int(np.diff(events[:lines + 1]).min())


def look_ahead(width):
    return min(PACE_AHEAD, width)


def lag_target(period, width, num_disp):
    return 12 * period + pace_const(width, num_disp)


def clamped_reach(reach, height):
    return np.clip(np.asarray(reach, dtype=np.int64), 0, height - 1)


def pace_floor(width, num_disp):
    """PACE_FLOOR, from the newest source row of a row's cone to its words being ready.

    The census takes a pair once its newest rectified row is complete, and the pair takes 4W.
    """
    return 4 * width + 4 * num_disp + FLOOR_MARGIN


def envelope(reach, period, width, num_disp):
    """Where a frame's map stands against the envelope bounds.

    The backlog starts at 0 on row 0, grows by W on rows 1 to 4 and by 2W from
    row 5 on, less P times the reach advance, and never falls below zero. It
    must stay at or below 4P - PACE_FLOOR from row 12 on. A row that shares
    source row H - 1 with the row before it leaves the backlog as it is. The
    cone of row y, (Rc(min(y + 12, H - 1)) - Rc(y)) P + PACE_FLOOR, must stay
    within 16P. The 64-cycle promise also asks every floor to lie at or below
    U16, F(y) <= U16(y).
    """
    reach = np.asarray(reach, dtype=np.int64)
    height = len(reach)
    rc = clamped_reach(reach, height)
    margin = 4 * period - pace_floor(width, num_disp)
    backlog = np.zeros(height, dtype=np.int64)
    for y in range(1, height):
        before = int(backlog[y - 1])
        if rc[y] == rc[y - 1] == height - 1:
            backlog[y] = before
        else:
            cost = width if y <= EDGE_ROWS else 2 * width
            backlog[y] = max(0, before + cost - period * int(rc[y] - rc[y - 1]))
    counted = backlog[min(CONE_ROWS, height - 1):]
    ahead = rc[np.minimum(np.arange(height) + CONE_ROWS, height - 1)]
    cone = (ahead - rc) * period + pace_floor(width, num_disp)

    # Stalls, two rows with one reach inside the image
    inside = (reach >= 0) & (reach <= height - 1)
    stalls = np.flatnonzero((np.diff(reach) == 0) & inside[1:]) + 1

    reasons = []
    if reach[0] < -EDGE_ROWS:
        reasons.append(f"row 0 reaches {reach[0]}, more than {EDGE_ROWS} rows above the image")
    if reach[-1] > height - 1 + EDGE_ROWS:
        reasons.append(f"row {height - 1} reaches {reach[-1]}, more than {EDGE_ROWS} rows below the image")
    if counted.max() > margin:
        row = int(counted.argmax()) + min(CONE_ROWS, height - 1)
        reasons.append(f"backlog {int(counted.max())} cycles at row {row}, margin {margin}")
    if cone.max() > LAG_LINES * period:
        row = int(cone.argmax())
        reasons.append(f"cone of row {row} {int(cone.max())} cycles, over {LAG_LINES * period}")

    # Steps of two in the 16 rows above a group that shares source row H - 1
    group = np.flatnonzero(rc == height - 1)
    steps = np.flatnonzero(np.diff(rc) == 2) + 1
    crowded = []
    if group.size >= 2:
        crowded = steps[(steps >= group[0] - GROUP_ROWS) & (steps < group[0])].tolist()
    gaps = np.diff(stalls)

    # Floors above U16, on row events of a constant line period
    events = np.arange(height, dtype=np.int64) * period
    upper, _ = schedules(events, reach, width, num_disp)
    cap = upper + LAG_LINES * period - LAG_STEP - lag_target(period, width, num_disp)
    high = np.flatnonzero(floors(events, rc, period, width, num_disp) > cap)
    return dict(inside=not reasons, reasons=reasons, margin=margin, backlog=int(counted.max()),
                backlog_row=int(counted.argmax()) + min(CONE_ROWS, height - 1), cone=int(cone.max()),
                cone_row=int(cone.argmax()), stalls=stalls.tolist(),
                stall_gap=int(gaps.min()) if gaps.size else None, steps_of_two=steps.tolist(),
                steps_above_group=crowded, floors_above_cap=high.tolist())


def step_promised(report):
    """The 64-cycle promise: inside, stalls at least 31 rows apart and every floor at or below U16."""
    sparse = report["stall_gap"] is None or report["stall_gap"] >= STALL_GAP
    return report["inside"] and sparse and not report["floors_above_cap"]


def row_events(left, right):
    """E(s), the later of the two eyes' cycles that complete source row s."""
    return np.maximum(np.asarray(left, dtype=np.int64), np.asarray(right, dtype=np.int64))


def port_lags(events, leave, reach):
    """Lag of every row, its last pixel's cycle minus E(Rc(y))."""
    events = np.asarray(events, dtype=np.int64)
    rc = clamped_reach(reach, len(events))
    return np.asarray(leave, dtype=np.int64) - events[rc]


def floors(events, rc, period, width, num_disp):
    """F(y) = Ev(y) + max(Rc(min(y + 12, H - 1)) - Rc(y), 0) P + PACE_FLOOR."""
    height = len(rc)
    ahead = rc[np.minimum(np.arange(height) + CONE_ROWS, height - 1)]
    return events[rc] + np.maximum(ahead - rc, 0) * period + pace_floor(width, num_disp)


def schedules(events, reach, width, num_disp):
    """U(y) and Lo(y) over the look-ahead of min(320, W) rows."""
    events = np.asarray(events, dtype=np.int64)
    height = len(events)
    rc = clamped_reach(reach, height)
    period = line_period(events)
    lag = lag_target(period, width, num_disp)
    ev = events[rc]
    floor = floors(events, rc, period, width, num_disp)
    advance = np.zeros(height, dtype=bool)
    advance[1:] = np.diff(rc) == 1
    ahead = look_ahead(width)
    # Every row's recursion runs at once, step k taking row i = n - k of each look-ahead.
    rows = np.arange(height)
    last = np.minimum(rows + ahead - 1, height - 1)
    upper = ev[last] + lag
    lower = floor[last].copy()
    for k in range(1, ahead):
        i = last - k
        active = i >= rows
        i = np.where(active, i, 0)
        next_upper = np.minimum(ev[i] + lag, upper - width)
        next_lower = floor[i]
        one = advance[i + 1]
        next_upper = np.where(one, np.minimum(next_upper, upper - ev[i + 1] + ev[i] + LAG_STEP), next_upper)
        next_lower = np.where(one, np.maximum(next_lower, lower - ev[i + 1] + ev[i] - LAG_STEP), next_lower)
        upper = np.where(active, next_upper, upper)
        lower = np.where(active, next_lower, lower)
    return upper, lower


def targets(events, reach, width, num_disp):
    """target(y) = max(U(y), Lo(y))."""
    return np.maximum(*schedules(events, reach, width, num_disp))


def late_bound(due, leave, width, previous=(None, None)):
    """Latest end of every row, max(deadline(y), leave(y - 2) + 4W + 16).

    The pairs behind their source rows complete two rows every 4W cycles.
    previous holds the cycles the last two rows of the frame before left, None
    after reset.
    """
    leave = np.asarray(leave, dtype=np.int64)
    before = [np.iinfo(np.int64).min // 2 if value is None else int(value) for value in previous]
    two_above = np.concatenate((np.array(before, dtype=np.int64), leave))[:len(leave)]
    return np.maximum(np.asarray(due, dtype=np.int64), two_above + 4 * width + PIPE_CYCLES)


def deadlines(events, reach, width, num_disp, leave=None, previous_leave=None, plan=None):
    """deadline(y) = max(target(y), leave(y - 1) + W, K(y)).

    leave holds the cycles the rows actually left; without it every row leaves
    on its deadline. previous_leave is the cycle the last row of the frame
    before left, None for the first frame after reset. plan holds U and Lo from
    schedules, to be reused over calls.
    """
    events = np.asarray(events, dtype=np.int64)
    height = len(events)
    rc = clamped_reach(reach, height)
    period = line_period(events)
    ev = events[rc]
    upper, lower = schedules(events, reach, width, num_disp) if plan is None else plan
    target = np.maximum(upper, lower)
    # U16, the upper schedule walked from 16P - 64 in place of L
    cap = upper + LAG_LINES * period - LAG_STEP - lag_target(period, width, num_disp)
    due = np.zeros(height, dtype=np.int64)
    left = due if leave is None else np.asarray(leave, dtype=np.int64)
    for y in range(height):
        before = previous_leave if y == 0 else int(left[y - 1])
        value = int(target[y])
        if before is not None:
            value = max(value, int(before) + width)
        # K: after a late row the lag falls by at most 64 cycles a row, down to U16
        if y > 0 and rc[y] == rc[y - 1] + 1:
            value = max(value, min(int(left[y - 1]) - int(ev[y - 1]) + int(ev[y]) - LAG_STEP,
                                   int(cap[y])))
        due[y] = value
    return due
