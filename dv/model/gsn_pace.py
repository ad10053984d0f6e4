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
# The room bound of row y follows the pair of rectified row y + 20
ROOM_ROWS = 20
NO_BOUND = np.iinfo(np.int64).max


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
    row 5 on, less P times the reach advance, and never falls below zero. A row
    that shares source row H - 1 with the row before it leaves the backlog as it
    is. The data bound of row y, B(y) = F(y) + X(min(y + 12, H - 1)), must lie
    within 16P of Ev(y). The 64-cycle promise also asks every floor to lie at
    or below U16, and B at or below U wherever that backlog is not zero.
    """
    reach = np.asarray(reach, dtype=np.int64)
    height = len(reach)
    rc = clamped_reach(reach, height)
    backlog = np.zeros(height, dtype=np.int64)
    for y in range(1, height):
        before = int(backlog[y - 1])
        if rc[y] == rc[y - 1] == height - 1:
            backlog[y] = before
        else:
            cost = width if y <= EDGE_ROWS else 2 * width
            backlog[y] = max(0, before + cost - period * int(rc[y] - rc[y - 1]))
    below = np.minimum(np.arange(height) + CONE_ROWS, height - 1)
    cone = np.maximum(rc[below] - rc, 0) * period + pace_floor(width, num_disp)
    data = cone + backlog[below]

    # Stalls, two rows with one reach inside the image
    inside = (reach >= 0) & (reach <= height - 1)
    stalls = np.flatnonzero((np.diff(reach) == 0) & inside[1:]) + 1

    reasons = []
    if reach[0] < -EDGE_ROWS:
        reasons.append(f"row 0 reaches {reach[0]}, more than {EDGE_ROWS} rows above the image")
    if reach[-1] > height - 1 + EDGE_ROWS:
        reasons.append(f"row {height - 1} reaches {reach[-1]}, more than {EDGE_ROWS} rows below the image")
    if data.max() > LAG_LINES * period:
        row = int(data.argmax())
        reasons.append(f"data bound of row {row} {int(data.max())} cycles after its source row, over "
                       f"{LAG_LINES * period}")
    steps = np.flatnonzero(np.diff(rc) == 2) + 1
    gaps = np.diff(stalls)

    # Floors above U16 and data bounds above U, on row events of a constant line period
    events = np.arange(height, dtype=np.int64) * period
    upper, _ = schedules(events, reach, width, num_disp)
    cap = upper + LAG_LINES * period - LAG_STEP - lag_target(period, width, num_disp)
    high = np.flatnonzero(floors(events, rc, period, width, num_disp) > cap)
    late = np.flatnonzero((backlog[below] > 0) & (events[rc] + data > upper))
    return dict(inside=not reasons, reasons=reasons, margin=4 * period - pace_floor(width, num_disp),
                backlog=int(backlog.max()), backlog_row=int(backlog.argmax()), data=int(data.max()),
                data_row=int(data.argmax()), cone=int(cone.max()), cone_row=int(cone.argmax()),
                stalls=stalls.tolist(), stall_gap=int(gaps.min()) if gaps.size else None,
                steps_of_two=steps.tolist(), floors_above_cap=high.tolist(), data_above_upper=late.tolist())


def step_promised(report):
    """The 64-cycle promise: inside, stalls 31 rows apart, floors at or below U16 and data bounds by U."""
    sparse = report["stall_gap"] is None or report["stall_gap"] >= STALL_GAP
    return report["inside"] and sparse and not report["floors_above_cap"] and not report["data_above_upper"]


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
    """U(y) and Lo(y) over the look-ahead of min(320, W) rows.

    Row y takes E of the source rows at or above Rc(y) from the events and
    predicts every source row s past it as E(Rc(y)) + (s - Rc(y)) P.
    """
    events = np.asarray(events, dtype=np.int64)
    height = len(events)
    rc = clamped_reach(reach, height)
    period = line_period(events)
    lag = lag_target(period, width, num_disp)
    ev = events[rc]
    cone = floors(events, rc, period, width, num_disp) - ev
    advance = np.zeros(height, dtype=bool)
    advance[1:] = np.diff(rc) == 1
    ahead = look_ahead(width)
    rows = np.arange(height)

    def seen(i):
        return np.where(rc[i] <= rc, ev[i], ev + (rc[i] - rc) * period)

    # Every row's recursion runs at once, step k taking row i = n - k of each look-ahead.
    last = np.minimum(rows + ahead - 1, height - 1)
    upper = seen(last) + lag
    lower = seen(last) + cone[last]
    for k in range(1, ahead):
        i = last - k
        active = i >= rows
        i = np.where(active, i, 0)
        here, below = seen(i), seen(i + 1)
        next_upper = np.minimum(here + lag, upper - width)
        next_lower = here + cone[i]
        one = advance[i + 1]
        next_upper = np.where(one, np.minimum(next_upper, upper - below + here + LAG_STEP), next_upper)
        next_lower = np.where(one, np.maximum(next_lower, lower - below + here - LAG_STEP), next_lower)
        upper = np.where(active, next_upper, upper)
        lower = np.where(active, next_lower, lower)
    return upper, lower


def targets(events, reach, width, num_disp):
    """target(y) = max(U(y), Lo(y))."""
    return np.maximum(*schedules(events, reach, width, num_disp))


def frame_event(events, period, row):
    """E(row) of a frame, past H - 1 the virtual event E(H - 1) + (row - H + 1) P."""
    height = len(events)
    return int(events[min(row, height - 1)]) + max(row - height + 1, 0) * period


def pair_starts(events, reach, width, previous_start=None):
    """S(p) of every pair of a frame, the cycle by which pair p starts at the latest.

    Pair p makes rectified rows 2p and 2p + 1. S(p) = max(G(p), S(p - 1) + 4W),
    with G(p) the event of its newest census row, E(Rc(2p + 4)), or past the
    frame the virtual event E(max(Rc(2p) + 4, H - 1)). Rows 0 to 4 cost the
    rectifier W each before pair 0. previous_start is S of the frame before's
    last pair, None after reset.
    """
    events = np.asarray(events, dtype=np.int64)
    height = len(events)
    rc = clamped_reach(reach, height)
    period = line_period(events)
    pairs = -(-height // 2)
    start = np.zeros(pairs, dtype=np.int64)
    before = None if previous_start is None else int(previous_start)
    for pair in range(pairs):
        if pair == 0:
            ready = max(frame_event(events, period, int(rc[k])) + (EDGE_ROWS - k) * width
                        for k in range(min(EDGE_ROWS, height - 1) + 1))
        else:
            ready = frame_event(events, period, newest_source(reach, pair))
        start[pair] = ready if before is None else max(ready, before + 4 * width)
        before = int(start[pair])
    return start


def run_starts(frames, width, previous_start=None):
    """Pair starts of consecutive frames, each frame's chain going on from the last pair before it.

    frames holds (events, reach) of each frame in order.
    """
    starts = []
    for events, reach in frames:
        starts.append(pair_starts(events, reach, width, previous_start))
        previous_start = int(starts[-1][-1])
    return starts


def newest_source(reach, pair):
    """s of pair p, Rc(2p + 4), or past the frame the virtual row max(Rc(2p) + 4, H - 1)."""
    height = len(reach)
    rc = clamped_reach(reach, height)
    if 2 * pair + EDGE_ROWS <= height - 1:
        return int(rc[2 * pair + EDGE_ROWS])
    return max(int(rc[2 * pair]) + EDGE_ROWS, height - 1)


def start_floors(events, reach, width):
    """A(p) = max(E(s - 3) + 6W, E(0) + 4W(p + 1)) - 4 of every pair of a frame, from its own events.

    The E(s - 3) term is left out where s < 3, and s - 3 past H - 1 takes the
    virtual event E(H - 1) + (s - 3 - H + 1) P.
    """
    events = np.asarray(events, dtype=np.int64)
    height = len(events)
    period = line_period(events)
    bound = np.zeros(-(-height // 2), dtype=np.int64)
    for pair in range(len(bound)):
        value = int(events[0]) + 4 * width * (pair + 1)
        row = newest_source(reach, pair) - 3
        if row >= 0:
            value = max(value, frame_event(events, period, row) + 6 * width)
        bound[pair] = value - 4
    return bound


def room_bounds(frames, starts, index, width):
    """N(y) = max(S(p - 2) + 4W, A(p) - W) of every row of frame index, p the pair of rectified row y + 20.

    frames holds (events, reach) of every frame of the run from reset and
    starts their pair starts (run_starts). Past the frame's last row, rectified
    row y + 20 lies in the next frame, and pair p - 2 may lie in the frame
    before p. S(p - 2) before the run's first pair is minus infinity. A row
    whose pair lies in no frame of the run, or past the next frame (frames of
    fewer than 21 rows), has no bound (NO_BOUND).
    """
    offsets = np.cumsum([0] + [len(chain) for chain in starts])
    flat = np.concatenate([np.asarray(chain, dtype=np.int64) for chain in starts])
    floors_by_frame = {}
    height = len(frames[index][0])
    room = np.full(height, NO_BOUND, dtype=np.int64)
    for y in range(height):
        frame, row = index, y + ROOM_ROWS
        while frame < len(frames) and row > len(frames[frame][0]) - 1:
            row -= len(frames[frame][0])
            frame += 1
        # Past the next frame: at most two frames are in flight, so no pair there can need the room
        if frame >= len(frames) or frame > index + 1:
            continue
        if frame not in floors_by_frame:
            floors_by_frame[frame] = start_floors(*frames[frame], width)
        pair = row // 2
        value = int(floors_by_frame[frame][pair]) - width
        earlier = int(offsets[frame]) + pair - 2
        if earlier >= 0:
            value = max(value, int(flat[earlier]) + 4 * width)
        room[y] = value
    return room


def words_ready(events, reach, width, num_disp, previous_start=None, whole_rows=False):
    """R(y), the cycle by which the words of each row are ready, and S of the frame's last pair.

    Pair p votes output rows 2p - 8 and 2p - 7 and starts by S(p) (pair_starts).
    The second row of a pair is ready 2W after the first, and the tail jobs
    after the last pair q give two rows a job. previous_start is S of the frame
    before's last pair, None after reset. whole_rows is set for a map whose
    rows read their newest source row right to left, which can't stream, so
    their words come W later.
    """
    height = len(events)
    start = pair_starts(events, reach, width, previous_start)
    pairs = len(start)
    floor = pace_floor(width, num_disp) + (width if whole_rows else 0)
    ready = np.zeros(height, dtype=np.int64)
    last = pairs - 1
    for y in range(height):
        pair = (y + 8) // 2
        if pair < last or (pair == last and y <= 2 * last - 7):
            ready[y] = start[pair] + floor + 2 * width * ((y + 8) % 2)
        else:
            ready[y] = start[last] + floor + 2 * width * (y - (2 * last - 6) + 1)
    return ready, int(start[last])


def late_bound(ready, leave, width, first, previous=None):
    """X(y), the cycle by which the words of a row behind an output hold are ready.

    After the hold the pairs run back to back until they are back on S, so from
    row first on X(y) = max(R(y), min(X(y - 2), leave(y - 2)) + 4W), with
    X(y - 2) left out where row y - 2 came before first. Rows 0 and 1 take rows
    H - 2 and H - 1 of the frame before and 20W, because pairs 0 to 3 vote no
    row. previous holds (leave, X) of those two rows, X None where it is left
    out, and is None after reset. Returns X, zero before first, and the row
    after the first two rows in a row on which X is R again, or the height.
    """
    ready = np.asarray(ready, dtype=np.int64)
    leave = np.asarray(leave, dtype=np.int64)
    height = len(ready)
    above = [(None, None), (None, None)] if previous is None else list(previous)
    rows = above + [(int(leave[y]), None) for y in range(height)]
    ready_by = np.zeros(height, dtype=np.int64)
    for y in range(first, height):
        left, x = rows[y]
        step = (5 if y < 2 else 1) * 4 * width
        value = int(ready[y])
        if left is not None:
            value = max(value, (left if x is None else min(left, x)) + step)
        ready_by[y] = value
        rows[y + 2] = (rows[y + 2][0], value)
        if y > first and value == ready[y] and ready_by[y - 1] == ready[y - 1]:
            return ready_by, y + 1
    return ready_by, height


def deadlines(events, reach, width, num_disp, leave=None, previous_leave=None, plan=None, room=None):
    """deadline(y) = max(min(max(target(y), K(y)), N(y)), leave(y - 1) + W).

    leave holds the cycles the rows actually left; without it every row leaves
    on its deadline. previous_leave is the cycle the last row of the frame
    before left, None for the first frame after reset. plan holds U and Lo from
    schedules, to be reused over calls. room holds N(y) from room_bounds; None
    leaves every row without it.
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

        # K: after a late row the lag falls by at most 64 cycles a row, down to U16
        if y > 0 and rc[y] == rc[y - 1] + 1:
            value = max(value, min(int(left[y - 1]) - int(ev[y - 1]) + int(ev[y]) - LAG_STEP,
                                   int(cap[y])))

        if room is not None:
            value = min(value, int(room[y]))
        if before is not None:
            value = max(value, int(before) + width)
        due[y] = value
    return due
