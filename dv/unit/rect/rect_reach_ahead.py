#!/usr/bin/env python3
"""Grid memory and look-ahead distance check for tb_rect_grid."""

import argparse
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dv.model import gsn_rect as model  # noqa: E402
import rect_grid  # noqa: E402

BASE = 0x10000
AHEAD_MAX = 320
# Rows the look-ahead must run past the pacer's window, and the rows at the
# start of a frame that may wait, with the time they may wait for.
MARGIN = 64
START_ROWS = 4
START_PERIODS = 4


def generate(args):
    grid = rect_grid.make_grid(args.kind, args.width, args.height, random.Random(args.seed))
    memory = model.grid_memory(grid, BASE, args.width)
    with open(args.memory, "w") as handle:
        for addr in sorted(memory):
            handle.write(f"{addr:08x} {memory[addr]:08x}\n")
    np.save(args.grid, grid)
    return 0


def check(args):
    width, height, frames = args.width, args.height, args.frames
    grid = np.load(args.grid)
    reach = model.eye_reach(grid, width, height)
    clamped = np.clip(reach, 0, height - 1)
    ahead = min(AHEAD_MAX, width)
    period = 2 * width + 128
    failures = []

    source = {}
    offers = {frame: [] for frame in range(frames)}
    accepts = []
    starts = {}
    with open(args.events) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            values = list(map(int, fields[1:]))
            if fields[0] == "accept":
                accepts.append(values[1])
            elif fields[0] == "source":
                source[(values[1], values[2])] = values[0]
            elif fields[0] == "ahead":
                cycle, tag, row, value = values
                # Offers of tag t belong to the newest accepted frame of that parity
                frame = max((f for f in accepts if f % 2 == tag), default=None)
                if frame is None:
                    failures.append(f"look-ahead row {row} before any acceptance")
                    continue
                offers[frame].append((cycle, row, value))
            elif fields[0] == "start":
                cycle, frame, row, value, underrun = values
                starts[(frame, row)] = (cycle, value, underrun)

    leads = []
    start_waits = []
    for frame in range(frames):
        rows = [row for _, row, _ in offers[frame]]
        if rows != list(range(height)):
            failures.append(f"frame {frame}: look-ahead rows not 0 to {height - 1} in order")
            continue
        for cycle, row, value in offers[frame]:
            if value != reach[row]:
                failures.append(f"frame {frame} row {row}: offered reach {value}, model {reach[row]}")
        for row in range(height):
            start = starts.get((frame, row))
            if start is None:
                failures.append(f"frame {frame} row {row} never started")
            elif start[1] != reach[row] or start[2]:
                failures.append(f"frame {frame} row {row}: started with reach {start[1]} and "
                                f"underrun {start[2]}, model reach {reach[row]}")

        # The pacer wants rows y to y + A - 1 once source row Rc(y) is in
        times = np.array([cycle for cycle, _, _ in offers[frame]])
        for row in range(height):
            need = source[(frame, int(clamped[row]))]
            want = min(row + ahead - 1 + MARGIN, height - 1)
            offered = int(np.searchsorted(times, need, side="right")) - 1
            if clamped[row] < START_ROWS:
                wait = int(times[want]) - need
                start_waits.append(wait)
                if wait > START_PERIODS * period:
                    failures.append(f"frame {frame} row {row}: rows up to {want} offered {wait} "
                                    f"cycles after source row {clamped[row]}")
                continue
            if offered < height - 1:
                leads.append(offered - row)
            if offered < want:
                failures.append(f"frame {frame} row {row}: rows up to {offered} offered when source "
                                f"row {clamped[row]} came in, {want} wanted")

    for line in failures[:20]:
        print(line)
    lead_text = f"{min(leads)} to {max(leads)}" if leads else "n/a"
    wait_text = f"{max(start_waits)} cycles" if start_waits else "none, as no row reaches there"
    print(f"rect reach ahead: A = {ahead}, rows offered past row y when source row Rc(y) came in "
          f"{lead_text} (at least {ahead - 1 + MARGIN} wanted), longest wait for the first source "
          f"rows of a frame {wait_text} (at most {START_PERIODS * period})")
    print(f"{frames * height} rows checked, {len(failures)} findings")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("command", choices=("generate", "check"))
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--height", type=int, required=True)
    parser.add_argument("--frames", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--kind", choices=rect_grid.KINDS, default="identity")
    parser.add_argument("--memory")
    parser.add_argument("--grid", required=True)
    parser.add_argument("--events")
    args = parser.parse_args()
    if args.command == "generate":
        return generate(args)
    return check(args)


if __name__ == "__main__":
    sys.exit(main())
