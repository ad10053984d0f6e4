#!/usr/bin/env python3
"""Grids, grid memory and checks for the gsn_rect testbench with RECT_EN set."""

import argparse
import math
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))

from dv.model import gsn_rect as model  # noqa: E402

BASES = (0x10000, 0x20000)
CANCEL_BASE = 0x30000
KINDS = ("identity", "up4", "down4", "roll", "span", "uout", "jitter", "fold", "far", "right1")


def make_grid(kind, width, height, rng):
    """Node array (NY, NX, 2) in 1/16 pixel for one of the test maps."""
    nx, ny = model.grid_shape(width, height)
    i, j = np.meshgrid(np.arange(nx), np.arange(ny))
    x = 32.0 * i
    y = 32.0 * j
    if kind == "identity":
        u, v = x, y
    elif kind == "up4":
        u, v = x, y - 4
    elif kind == "down4":
        u, v = x, y + 4
    elif kind == "roll":
        # Half a degree of roll and 5% magnification about the centre
        cx, cy = (width - 1) / 2, (height - 1) / 2
        angle = math.radians(0.5)
        u = cx + 1.05 * (math.cos(angle) * (x - cx) - math.sin(angle) * (y - cy))
        v = cy + 1.05 * (math.sin(angle) * (x - cx) + math.cos(angle) * (y - cy))
    elif kind == "span":
        # The left half of every row looks 80 rows back, past the cache span
        u = x
        v = np.where(i < nx // 2, y - 80, y + 2)
    elif kind == "uout":
        u, v = 1.3 * x - 40, y - 1
    elif kind == "fold":
        # The reach climbs six rows ahead, falls by 14 rows over grid rows 4
        # to 5 and climbs back by grid row 6, while the left half of every
        # row reads past the span
        shift = np.where(j == 5, -40.0, 6.0)
        u = x
        v = y + shift + np.where(i < nx // 2, -80.0, 0.0)
    elif kind == "far":
        # Every row reads 70 rows up
        u, v = x, y - 70
    elif kind == "right1":
        # One column right and one row down, so the first sample of a row
        # reads column 1 of the newest source row and the lead is 2
        u, v = x + 1, y + 1
    elif kind == "jitter":
        u = x + np.array([[rng.uniform(-3, 3) for _ in range(nx)] for _ in range(ny)])
        v = y + np.array([[rng.uniform(-3, 1) for _ in range(nx)] for _ in range(ny)])
    else:
        raise ValueError(kind)
    grid = np.stack([np.round(16 * u), np.round(16 * v)], axis=-1).astype(np.int64)
    return np.clip(grid, -32768, 32767)


def generate(args):
    rng = random.Random(args.seed)
    width, height, frames = args.width, args.height, args.frames
    with open(args.source, "w") as handle:
        for _ in range(frames * height * width):
            handle.write(f"{rng.randrange(4096):03x}\n")
    grids = [make_grid(args.kind, width, height, rng) for _ in BASES]
    if args.kind in ("jitter",):
        grids[1] = make_grid(args.kind, width, height, rng)
    if args.plain_odd:
        # Frames with tag 1 run with RECT_EN clear, and the identity grid
        # stands for the identity map in the check.
        grids[1] = make_grid("identity", width, height, rng)
    # The cancelled frame's grid is far off, so any of its words used shows
    nx, ny = model.grid_shape(width, height)
    cancelled = np.stack([np.full((ny, nx), 16 * (width // 2)), np.full((ny, nx), -16 * 200)], axis=-1)
    memory = {}
    stored = [grids[0], cancelled if args.plain_odd else grids[1]]
    for base, grid in zip(BASES + (CANCEL_BASE,), stored + [cancelled]):
        memory.update(model.grid_memory(grid, base, width))
    with open(args.memory, "w") as handle:
        for addr in sorted(memory):
            handle.write(f"{addr:08x} {memory[addr]:08x}\n")
    np.save(args.grids, np.stack(grids))
    return 0


def read_events(path):
    events = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields:
                events.append(fields)
    return events


def grid_arrivals(events, width, height, restart_cycle):
    """Cycle at which each (frame, grid row) was complete, from the served bursts."""
    nx, ny = model.grid_shape(width, height)
    pitch = model.grid_pitch(width)
    bursts = pitch // 64
    accepts = {}
    order = {0: [], 1: []}
    for fields in events:
        if fields[0] == "accept" and len(fields) == 3 and int(fields[1]) >= restart_cycle:
            frame = int(fields[2])
            order[frame % 2].append(frame)
            accepts[frame] = int(fields[1])
    # Every frame's fetch begins with its first burst, and a frame evicted
    # from the grid unit may stop short of its last, so a frame is counted
    # at its first burst and not by the number served.
    index = {0: -1, 1: -1}
    arrival = {}
    for fields in events:
        if fields[0] != "grid" or int(fields[1]) < restart_cycle:
            continue
        cycle, addr = int(fields[1]), int(fields[2])
        for tag, base in enumerate(BASES):
            if base <= addr < base + ny * pitch:
                if addr == base:
                    index[tag] += 1
                if 0 <= index[tag] < len(order[tag]):
                    frame = order[tag][index[tag]]
                    row = (addr - base) // pitch
                    if (addr - base) % pitch == (bursts - 1) * 64:
                        arrival[(frame, row)] = cycle
    return arrival


def check(args):
    width, height, frames = args.width, args.height, args.frames
    with open(args.source) as handle:
        source = np.array([int(line, 16) for line in handle if line.strip()], dtype=np.int64)
    images = source.reshape(frames, height, width)
    grids = np.load(args.grids)
    peer_grids = np.load(args.peer_grids) if args.peer_grids else None
    events = read_events(args.events)
    nx, _ = model.grid_shape(width, height)
    failures = []

    restart = 0
    restart_cycle = 0
    for fields in events:
        if fields[0] == "reset":
            restart_cycle, restart = int(fields[1]), int(fields[2])

    # Row starts, underrun pulses and the cycles that bound an underrun
    starts = {}
    last_start = None
    underruns = set()
    source_done = {}
    query_cycle = {}
    for fields in events:
        kind = fields[0]
        if kind == "start":
            cycle, frame, row, reach, used = map(int, fields[1:6])
            if frame >= restart:
                starts[(frame, row)] = (cycle, reach, used)
                last_start = (frame, row)
        elif kind == "underrun" and last_start is not None:
            underruns.add(last_start)
        elif kind == "source":
            source_done[(int(fields[2]), int(fields[3]))] = int(fields[1])
        elif kind == "query":
            query_cycle[(int(fields[2]), int(fields[3]))] = int(fields[1])
    arrival = grid_arrivals(events, width, height, restart_cycle)

    worst_float = 0.0
    bad = 0
    checked = 0
    clamped = 0
    results = {}
    with open(args.results) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0] == "reset":
                continue
            frame, row, col = int(fields[0]), int(fields[1]), int(fields[2])
            if (frame, row, col) in results:
                failures.append(f"pixel {(frame, row, col)} came out twice")
            results[(frame, row, col)] = (int(fields[3], 16), int(fields[4]))

    def row_expect(frame, row, grid, identity):
        """Luma, flags and float samples of one row, and its reach."""
        if identity:
            u = np.arange(width)[None, :] * model.ONE
            v = np.full((1, width), row * model.ONE)
            reach = np.array([row])
        else:
            u, v = model.source_coordinates(grid, width, height)
            u, v = u[row:row + 1], v[row:row + 1]
            reach = model.eye_reach(grid, width, height)[row:row + 1]
        # The span counts back from the larger reach of the two eyes
        span_reach = reach
        if peer_grids is not None:
            peer = model.eye_reach(peer_grids[frame % 2], width, height)[row:row + 1]
            span_reach = np.maximum(reach, peer)
        lu, lv, flag = model.limit_coordinates(u, v, span_reach, width, height)
        image = images[frame]
        return (model.sample(image, lu, lv)[0], flag[0], model.sample_float(image, lu, lv)[0],
                int(reach[0]))

    def allowed_floors(grid):
        """Highest floor the write rule lets each row of a frame end up with.

        A row's own floor F(y) = max(Rc(y) - 62, m(y)). A row whose reach is
        below that of the row before may lose any row. Rows at and after one
        whose floor is lower than that of the row before may be taken at the
        span floor of the next row to start while they wait. A row waits from
        its decision, at most one reach ring (1.5 look-ahead rows rounded up to
        a power of two) ahead of the next row to start.
        """
        ahead = min(width, 320)
        ring = 1 << (ahead + ahead // 2 - 1).bit_length()
        reach = model.eye_reach(grid, width, height)
        if peer_grids is not None:
            reach = np.maximum(reach, model.eye_reach(peer_grids[frame % 2], width, height))
        newest = np.clip(reach, 0, height - 1)
        own = np.maximum(newest - model.SPAN, np.clip(model.eye_floor(grid, width, height), 0, height - 1))
        allowed = own.copy()
        fall = None
        for row in range(height):
            if row and own[row] < own[row - 1]:
                fall = row
            if row and newest[row] < newest[row - 1]:
                allowed[row] = newest[row]
            elif fall is not None:
                first = max(row - ring, 0)
                allowed[row] = max(own[row], int(np.max(newest[first:row + 1])) - model.SPAN)
        return own, allowed

    def raised_expect(frame, row, grid, floor):
        """Luma and flags of a row whose usable rows start at floor."""
        u, v = model.source_coordinates(grid, width, height)
        u, v = u[row], v[row]
        flag = (u < 0) | (u > (width - 1) * model.ONE) | (v < 0) | (v > (height - 1) * model.ONE)
        flag |= (v // model.ONE) < floor
        u = np.clip(u, 0, (width - 1) * model.ONE)
        v = np.clip(v, 0, (height - 1) * model.ONE)
        v = np.maximum(v, floor * model.ONE)
        return model.sample(images[frame], u[None, :], v[None, :])[0], flag

    raised_rows = 0
    raised_most = 0
    for frame in range(restart, frames):
        grid = grids[frame % 2]
        own_floor, allowed_floor = allowed_floors(grid) if args.write_rule else (None, None)
        for row in range(height):
            start = starts.get((frame, row))
            if start is None:
                failures.append(f"row {(frame, row)} never started")
                continue
            got_row = [results.get((frame, row, col)) for col in range(width)]
            if any(value is None for value in got_row):
                failures.append(f"row {(frame, row)} has pixels that never came out")
                bad += sum(value is None for value in got_row)
                continue
            candidates = []
            underrun = (frame, row) in underruns
            if not underrun:
                candidates.append(row_expect(frame, row, grid, False))
            else:
                # The grid rows that had arrived by the row's start bound what
                # the row may use: the identity map, or the newest of them.
                j = row // 32
                got = [arrival.get((frame, k)) for k in (j, j + 1)]
                # The row becomes an underrun once its own source row is in,
                # or once it is asked about while the input is held, so the
                # earlier of the two is the earliest decision.
                decided = min(query_cycle.get((frame, row), 0),
                              source_done.get((frame, row), 1 << 62))
                if all(c is not None and c + 2 * nx + 24 < decided for c in got):
                    failures.append(f"row {(frame, row)} underrun although its grid came in time")
                arrived = [k for k in range(grid.shape[0])
                           if arrival.get((frame, k)) is not None and arrival[(frame, k)] < start[0]]
                first = arrival.get((frame, 0))
                if first is None or first >= decided:
                    candidates.append(row_expect(frame, row, grid, True))
                for newest in range(len(arrived)):
                    if newest in arrived and newest < j + 1:
                        sub = grid.copy()
                        sub[j], sub[j + 1] = grid[min(j, newest)], grid[min(j + 1, newest)]
                        candidates.append(row_expect(frame, row, sub, False))
            match = None
            for luma, flag, floating, reach in candidates:
                flags = flag | underrun
                want = [(int(luma[col]), int(flags[col])) for col in range(width)]
                if reach == start[1] and want == got_row:
                    match = (want, floating)
                    break
            if match is None and args.write_rule and not underrun:
                # Rows the cache overwrote before the row started count as
                # outside its span, where the write rule allows it.
                for floor in range(int(own_floor[row]) + 1, height):
                    luma, flag = raised_expect(frame, row, grid, floor)
                    want = [(int(luma[col]), int(flag[col])) for col in range(width)]
                    if want == got_row:
                        if floor > allowed_floor[row]:
                            failures.append(f"row {(frame, row)} lost source rows to {floor - 1}, "
                                            f"the write rule keeps rows from {allowed_floor[row]}")
                        raised_rows += 1
                        raised_most = max(raised_most, floor - int(own_floor[row]))
                        match = (want, np.array([float(value) for value, _ in want]))
                        break
            checked += width
            clamped += sum(value[1] for value in got_row)
            if match is None:
                bad += width
                luma, flag, _, reach = candidates[0] if candidates else (None, None, None, None)
                failures.append(f"row {(frame, row)}: reach {start[1]} (model {reach}), first pixels "
                                f"{got_row[:3]}, model {None if luma is None else list(zip(luma[:3], flag[:3]))}")
                continue
            for col in range(width):
                distance = abs(got_row[col][0] - match[1][col])
                worst_float = max(worst_float, distance)
                if distance > 1.0:
                    failures.append(f"pixel {(frame, row, col)} more than 1 LSB off the float model")

    # Look-ahead: in row order per frame, with the reach the row then starts with
    cancels = [int(f[1]) for f in events if f[0] == "cancel"]
    accept_list = [(int(f[1]), int(f[2]), len(f) > 3) for f in events if f[0] == "accept"]
    offered = 0
    last_row = {}
    for fields in events:
        if fields[0] != "ahead":
            continue
        cycle, tag, row, reach = map(int, fields[1:5])
        if cycle < restart_cycle:
            continue
        owner = None
        for accept_cycle, frame, cancelled in accept_list:
            if accept_cycle <= cycle and frame % 2 == tag:
                owner = (frame, cancelled, accept_cycle)
        if owner is None:
            failures.append(f"look-ahead row {row} with tag {tag} before any acceptance")
            continue
        frame, cancelled, accept_cycle = owner
        if cancelled:
            if any(accept_cycle <= c < cycle for c in cancels):
                failures.append(f"look-ahead row {row} of a cancelled frame after its cancel")
            continue
        if row <= last_row.get(frame, -1):
            failures.append(f"look-ahead row {row} of frame {frame} out of order")
        last_row[frame] = row
        offered += 1
        start = starts.get((frame, row))
        if start is not None and start[1] != reach:
            failures.append(f"look-ahead reach {reach} of row {(frame, row)}, started with {start[1]}")

    if args.expect_underruns == 0 and underruns:
        failures.append(f"{len(underruns)} underrun rows where none were expected")
    if args.expect_underruns and not underruns:
        failures.append("no underrun although the grid was held back")

    leads = [used - 1 for (frame, row), (_, _, used) in starts.items() if 64 <= row < height - 64]
    lead_text = f"{min(leads)}..{max(leads)}" if leads else "n/a"
    for line in failures[:20]:
        print(line)
    print(f"rect grid: {checked} pixels checked, {clamped} flagged, {len(underruns)} underrun rows, "
          f"{offered} look-ahead rows, rows decided past the started row {lead_text}, "
          f"largest distance to the float model {worst_float:.3f}")
    if args.write_rule:
        print(f"rect grid: {raised_rows} rows started above their own floor, by up to {raised_most} rows")
    print(f"{checked - bad} passed, {bad} failed, {len(failures)} findings")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("command", choices=("generate", "check"))
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--height", type=int, required=True)
    parser.add_argument("--frames", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--kind", choices=KINDS, default="identity")
    parser.add_argument("--source", required=True)
    parser.add_argument("--memory")
    parser.add_argument("--grids", required=True)
    parser.add_argument("--results")
    parser.add_argument("--events")
    parser.add_argument("--expect-underruns", type=int)
    parser.add_argument("--plain-odd", action="store_true")
    parser.add_argument("--write-rule", action="store_true",
                        help="accept rows that lost source rows where the write rule allows it")
    parser.add_argument("--peer-grids", help="the other eye's grids, whose reach the span also follows")
    args = parser.parse_args()
    if args.command == "generate":
        return generate(args)
    return check(args)


if __name__ == "__main__":
    sys.exit(main())
