"""Map envelope bounds and row lag at the ports, for the lag cases."""

import numpy as np

from . import gsn_out

LAG_LINES = 16
EDGE_ROWS = 4
CONE_ROWS = 12
PAIR_FILL = 240
STALL_ROWS = 60
LAG_STEP = gsn_out.LAG_STEP


def floor_latency(width, num_disp):
    """Cycles from the newest source row of a row's cone to its last word, for a streaming map."""
    return 2 * width + 4 * num_disp + PAIR_FILL


def envelope(reach, period, width, num_disp):
    """Where a frame's map stands against the envelope bounds.

    The backlog grows by 2W less P times the reach advance on every row and
    never falls below zero. It must stay below 4P - 2W - 4D - 240. Rows whose
    reach lies above the image or at or past its last row are left out, as the
    ramps of the pacer take the groups at the top and the bottom. The cone of
    row y, (Rc(y + 12) - Rc(y)) P + 2W + 4D + 240, must stay within 16P.
    """
    reach = np.asarray(reach, dtype=np.int64)
    height = len(reach)
    rc = gsn_out.clamped_reach(reach, height)
    inner = (reach >= 0) & (reach < height - 1)
    margin = 4 * period - 2 * width - 4 * num_disp - PAIR_FILL
    backlog = np.zeros(height, dtype=np.int64)
    for y in range(1, height):
        if inner[y] and inner[y - 1]:
            backlog[y] = max(0, backlog[y - 1] + 2 * width - period * int(rc[y] - rc[y - 1]))
    ahead = rc[np.minimum(np.arange(height) + CONE_ROWS, height - 1)]
    cone = (ahead - rc) * period + floor_latency(width, num_disp)
    # The groups at the top and the bottom, whose reach is clamped, are no stalls.
    stalls = np.flatnonzero((np.diff(rc) == 0) & inner[1:] & inner[:-1]) + 1
    reasons = []
    if reach[0] < -EDGE_ROWS:
        reasons.append(f"row 0 reaches {reach[0]}, more than {EDGE_ROWS} rows above the image")
    if reach[-1] > height - 1 + EDGE_ROWS:
        reasons.append(f"row {height - 1} reaches {reach[-1]}, more than {EDGE_ROWS} rows below the image")
    if backlog.max() >= margin:
        row = int(backlog.argmax())
        reasons.append(f"backlog {int(backlog.max())} cycles at row {row}, margin {margin}")
    if cone.max() > LAG_LINES * period:
        row = int(cone.argmax())
        reasons.append(f"cone of row {row} {int(cone.max())} cycles, over {LAG_LINES * period}")
    gaps = np.diff(stalls)
    return dict(inside=not reasons, reasons=reasons, margin=margin, backlog=int(backlog.max()),
                backlog_row=int(backlog.argmax()), cone=int(cone.max()), cone_row=int(cone.argmax()),
                stalls=stalls.tolist(), stall_gap=int(gaps.min()) if gaps.size else None,
                steps_of_two=(np.flatnonzero(np.diff(rc) == 2) + 1).tolist())


def sparse_stalls(report):
    """The 64-cycle promise needs reach stalls at most once in 60 rows."""
    return report["stall_gap"] is None or report["stall_gap"] > STALL_ROWS


def row_events(left, right):
    """E(s), the later of the two eyes' cycles that complete source row s."""
    return np.maximum(np.asarray(left, dtype=np.int64), np.asarray(right, dtype=np.int64))


def port_lags(events, leave, reach):
    """Lag of every row, its last pixel's cycle minus E(Rc(y))."""
    events = np.asarray(events, dtype=np.int64)
    rc = gsn_out.clamped_reach(reach, len(events))
    return np.asarray(leave, dtype=np.int64) - events[rc]
