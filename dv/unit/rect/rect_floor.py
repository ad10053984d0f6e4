#!/usr/bin/env python3
"""Grids and checks of each row's node floor and the write bound of tb_rect_grid."""

import argparse
import math
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dv.model import gsn_rect as model  # noqa: E402
import rect_grid  # noqa: E402

BASE = 0x10000
SPAN_BACK = 62
KINDS = ("roll", "mirror", "vout", "fall")


def make_grid(kind, width, height, rng):
    """Node array (NY, NX, 2) in 1/16 pixel."""
    if kind == "roll":
        return rect_grid.make_grid("roll", width, height, rng)
    nx, ny = model.grid_shape(width, height)
    i, j = np.meshgrid(np.arange(nx), np.arange(ny))
    x = 32.0 * i
    y = 32.0 * j
    u = x
    if kind == "mirror":
        v = (height - 1) - y
    elif kind == "vout":
        # Above the image at the top, below it at the bottom, tilted along the row
        v = 1.25 * y - 12 + 0.05 * x
    elif kind == "fall":
        # Node column 1 of grid rows 3 and 5 looks 60 rows up, so over rows 64
        # to 95 and 128 to 159 the floor falls while the reach keeps rising.
        v = np.where((i == 1) & (j % 2 == 1) & (j > 1), y - 60, y)
    else:
        raise ValueError(kind)
    grid = np.stack([np.round(16 * u), np.round(16 * v)], axis=-1).astype(np.int64)
    return np.clip(grid, -32768, 32767)


def row_bounds(grid, width, height, row, top, bottom):
    """Reach and node floor of one row from grid rows top and bottom, by the specification."""
    b = row % 32
    reach = None
    low = None
    for node in range((width - 1) // 32 + 2):
        vn = 32 * ((32 - b) * int(grid[top, node, 1]) + b * int(grid[bottom, node, 1]))
        up = -((-vn) // 16384)
        down = vn // 16384
        reach = up if reach is None else max(reach, up)
        low = down if low is None else min(low, down)
    return reach, min(max(low, 0), height - 1)


def row_lead(grid, width, top, bottom):
    """Columns right of its own that a row's samples may read, from the larger u of each node
    over its two grid rows, in whole pixels and one more for the right neighbour."""
    last_node = (width - 1) // 32 + 1
    lead = 0
    for n in range(last_node + 1):
        high = max(int(grid[top, n, 0]), int(grid[bottom, n, 0]))
        lead = max(lead, min(max((high - 512 * n + 31) // 16, 0), width - 1))
    return lead


def span_floor(reach, height):
    return max(min(max(reach, 0), height - 1) - SPAN_BACK, 0)


def generate(args):
    grid = make_grid(args.kind, args.width, args.height, random.Random(args.seed))
    memory = model.grid_memory(grid, BASE, args.width)
    with open(args.memory, "w") as handle:
        for addr in sorted(memory):
            handle.write(f"{addr:08x} {memory[addr]:08x}\n")
    np.save(args.grid, grid)
    return 0


def read_events(path):
    starts = {}
    floors = {}
    grids = []
    rests = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            values = list(map(int, fields[1:]))
            if fields[0] == "start":
                cycle, frame, row, reach, underrun = values
                starts[(frame, row)] = (cycle, reach, underrun)
            elif fields[0] == "floor":
                cycle, frame, row, floor, identity, lead = values
                floors[(frame, row)] = (floor, identity, lead)
            elif fields[0] == "grid":
                grids.append(tuple(values))
            elif fields[0] == "rest":
                rests.append(tuple(values))
    return starts, floors, grids, rests


def check(args):
    width, height, frames = args.width, args.height, args.frames
    grid = np.load(args.grid)
    starts, floors, grids, rests = read_events(args.events)
    failures = []
    counts = {"grid": 0, "identity": 0, "newest": 0}

    # Row by row: reach and floor as started
    bound = {}
    for frame in range(frames):
        for row in range(height):
            key = (frame, row)
            if key not in starts or key not in floors:
                failures.append(f"frame {frame} row {row} never started")
                continue
            cycle, reach, underrun = starts[key]
            floor, identity, lead = floors[key]
            j = row // 32
            if identity:
                expected = [(row, row, 0)]
                counts["identity"] += 1
            elif underrun:
                # The newest grid row of the frame that had arrived stands in
                arrived = [g for when, f, g in grids if f == frame and when <= cycle]
                newest = max(arrived, default=-1)
                expected = [row_bounds(grid, width, height, row, min(j, g), min(j + 1, g))
                            + (row_lead(grid, width, min(j, g), min(j + 1, g)),)
                            for g in range(newest + 1)]
                counts["newest"] += 1
            else:
                expected = [row_bounds(grid, width, height, row, j, j + 1)
                            + (row_lead(grid, width, j, j + 1),)]
                counts["grid"] += 1
            if (reach, floor, lead) not in expected:
                failures.append(f"frame {frame} row {row}: reach {reach} floor {floor} lead {lead}, "
                                f"specification {expected[:4]}")
            bound[key] = frame * height + max(span_floor(reach, height), floor)

    # Rows after a fall of the reach are the specification's exception
    order = []
    for frame in range(frames):
        fell = False
        previous = None
        for row in range(height):
            key = (frame, row)
            if key not in starts:
                continue
            reach = min(max(starts[key][1], 0), height - 1)
            if previous is not None and reach < previous:
                fell = True
            previous = reach
            order.append((starts[key][0], key, fell))

    # Every logged bound sits at or below every row not yet started
    order.sort()
    suffix = []
    low = None
    for cycle, key, fell in reversed(order):
        if not fell and key in bound:
            low = bound[key] if low is None else min(low, bound[key])
        suffix.append((cycle, low))
    suffix.reverse()
    cycles = [cycle for cycle, _ in suffix]
    checked = 0
    for when, value in rests:
        index = int(np.searchsorted(cycles, when, side="left"))
        if index >= len(suffix) or suffix[index][1] is None:
            continue
        checked += 1
        if value > suffix[index][1]:
            failures.append(f"cycle {when}: write bound {value} above row floor {suffix[index][1]}")

    for line in failures[:20]:
        print(line)
    print(f"rect floor {args.kind}: {frames * height} rows, {counts['grid']} from their grid rows, "
          f"{counts['newest']} underruns on the newest grid row, {counts['identity']} identity "
          f"rows; {checked} write bounds checked; {len(failures)} findings")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("command", choices=("generate", "check"))
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--height", type=int, required=True)
    parser.add_argument("--frames", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--kind", choices=KINDS, default="roll")
    parser.add_argument("--memory")
    parser.add_argument("--grid", required=True)
    parser.add_argument("--events")
    args = parser.parse_args()
    if args.command == "generate":
        return generate(args)
    return check(args)


if __name__ == "__main__":
    sys.exit(main())
