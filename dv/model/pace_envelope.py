#!/usr/bin/env python3
"""Row lag of the pacing rule over the map envelope at full size, from the model alone."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import gsn_pace, gsn_rect  # noqa: E402

WIDTH, HEIGHT, DISP = 1920, 1200, 128


def scaled_reach(scale, offset=0.0):
    """Reach of a grid with v = scale * y + offset rows, rounded to 1/16 at the nodes."""
    grid = gsn_rect.identity_grid(WIDTH, HEIGHT)
    rows = 32 * np.arange(grid.shape[0])
    grid[..., 1] = np.round(16 * (scale * rows + offset)).astype(np.int64)[:, None]
    return gsn_rect.eye_reach(grid, WIDTH, HEIGHT)


def stall_reach(every, first=30):
    """Reach that repeats one row every `every` rows and advances by one elsewhere."""
    step = np.ones(HEIGHT, dtype=np.int64)
    step[0] = 0
    step[first::every] = 0
    return np.cumsum(step)


def band_step_reach(band, offset):
    """Reach of a grid at v = y down to node row band and v = y + offset from the next one on."""
    grid = gsn_rect.identity_grid(WIDTH, HEIGHT)
    grid[band + 1:, :, 1] += int(16 * offset)
    return gsn_rect.eye_reach(grid, WIDTH, HEIGHT)


def double_step_reach(rows):
    """Reach from y - 4 that steps by two at each of rows."""
    step = np.ones(HEIGHT, dtype=np.int64)
    step[0] = 0
    step[list(rows)] = 2
    return np.cumsum(step) - 4


MAPS = {
    "identity": lambda: np.arange(HEIGHT),
    "v = y - 4": lambda: np.arange(HEIGHT) - 4,
    "v = y + 4": lambda: np.arange(HEIGHT) + 4,
    "left y - 2, right y + 2": lambda: np.arange(HEIGHT) + 2,
    "one stall in 31 rows": lambda: stall_reach(31),
    "y - y // 31": lambda: np.arange(HEIGHT) - np.arange(HEIGHT) // 31,
    "v = y to v = y - 4 over rows 608 to 640": lambda: band_step_reach(19, -4.0),
    "1% magnification": lambda: scaled_reach(1 / 1.01, 6.0),
    "3% magnification": lambda: scaled_reach(0.97, 18.0),
    "four double steps from y - 4": lambda: double_step_reach((200, 400, 600, 800)),
}


def measure(reach, period, blank_rows=None, first=None):
    """Lag of every row of one frame, or of the second frame of a seam after `first`."""
    events = 1000 + period * np.arange(HEIGHT)
    previous = None
    if first is not None:
        previous = int(gsn_pace.deadlines(events, first, WIDTH, DISP)[-1])
        events = events + period * (HEIGHT + blank_rows)
    deadline = gsn_pace.deadlines(events, reach, WIDTH, DISP, previous_leave=previous)
    lag = gsn_pace.port_lags(events, deadline, reach)
    rc = gsn_pace.clamped_reach(reach, HEIGHT)
    advance = np.diff(rc) == 1
    step = np.abs(np.diff(lag))[advance]
    return dict(lag=int(lag.max()), low=int(lag.min()), step=int(step.max()) if step.size else 0,
                limit=16 * period, worst=int(lag.argmax()), steps=int((step > gsn_pace.LAG_STEP).sum()))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--periods", type=int, nargs="+", default=[3968, 6600])
    args = parser.parse_args()
    print(f"W {WIDTH}, H {HEIGHT}, D {DISP}, PACE_CONST {gsn_pace.pace_const(WIDTH, DISP)}")
    print(f"{'map':34} {'P':>5} {'L':>7} {'largest':>7} {'least':>7} {'16P':>7} {'margin':>7} "
          f"{'step':>5} {'rows':>4} {'worst':>5}  within")
    rows = [(name, make(), None, None) for name, make in MAPS.items()]
    for blank in (4, 0):
        rows.append((f"seam identity to v = y - 4, {blank}P", np.arange(HEIGHT) - 4, blank,
                     np.arange(HEIGHT)))
    rows.append(("seam v = y + 4 to v = y - 4, 4P", np.arange(HEIGHT) - 4, 4, np.arange(HEIGHT) + 4))
    for period in args.periods:
        target = gsn_pace.lag_target(period, WIDTH, DISP)
        for name, reach, blank, first in rows:
            result = measure(reach, period, blank, first)
            within = "yes" if result["lag"] <= result["limit"] else "NO"
            print(f"{name:34} {period:5} {target:7} {result['lag']:7} {result['low']:7} "
                  f"{result['limit']:7} {result['limit'] - result['lag']:7} {result['step']:5} {result['steps']:4} "
                  f"{result['worst']:5}  {within}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
