#!/usr/bin/env python3
"""Stimulus and check of the cost unit tests with the temporal bonus."""

import argparse
import os
import sys
from types import SimpleNamespace

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", ".."))
from dv.model import gsn_match  # noqa: E402
from cost_log import parse_cost_line  # noqa: E402

# Bank vector fields, as in rtl/gsn_defs.vh
CFG_W = 217
CFG_TEMPORAL_EN = (1, 1)
CFG_OFFSET = (43, 12)
CFG_TEMPORAL_BONUS = (67, 6)
CFG_TEMPORAL_LUMA_THR = (73, 8)
CFG_PREV_MAP_BASE = (185, 32)

SIG_BITS = 62
INVALID_DISP = 0xFFFF
SKEW = 8
MAP_REGION = 0x10000
MAP_FIRST = 0x100000

# Frame kinds
NORMAL, CANCELLED = 0, 1

# What a frame's underruns must look like
EXPECT_NONE, EXPECT_ALL, EXPECT_SOME, EXPECT_ANY = 0, 1, 2, 3


def frame_spec(**changes):
    spec = dict(kind=NORMAL, temporal=True, offset=0, bonus=8, threshold=4, latency=200,
                stall_row=0, stall_rows=0, stall_extra=0, lead=1500, overlap=0,
                cancel_after=0, reset_pair=-1, drain=0, freeze=12, gap=6,
                underruns=EXPECT_NONE)
    spec.update(changes)
    return spec


def scenario(name, width, height, disp, rng):
    """The frames of one test, in order."""
    pairs = (height + 1) // 2
    if name == "mixed":
        return [
            frame_spec(offset=0, bonus=63, threshold=255, latency=1),
            frame_spec(offset=3, bonus=5, threshold=4, latency=400, overlap=2, lead=600),
            frame_spec(temporal=False, offset=1, overlap=1),
            frame_spec(offset=0, bonus=20, threshold=10, latency=int(rng.integers(1, 400)),
                       overlap=2),
            frame_spec(kind=CANCELLED, offset=2, latency=30, overlap=2, cancel_after=300),
            frame_spec(offset=2, bonus=0, threshold=0, latency=250, lead=400),
            frame_spec(kind=CANCELLED, offset=0, latency=500, overlap=1, cancel_after=40),
            frame_spec(offset=4095 - disp, bonus=9, latency=120, overlap=1),
            frame_spec(offset=5, bonus=40, threshold=30, latency=400, overlap=pairs - 1,
                       freeze=30, gap=2),
        ]
    if name == "cancel":
        # A cancelled frame whose words arrived, then a frame whose first
        # requests wait, so it reaches ring slots it has not reserved yet
        # and must not find the cancelled frame's words there. Then a
        # cancelled frame whose words are still in flight when the next
        # frame starts to take words.
        return [
            frame_spec(offset=0, bonus=30, threshold=255, latency=100),
            frame_spec(kind=CANCELLED, offset=0, latency=20, overlap=1, cancel_after=900),
            frame_spec(offset=0, bonus=30, threshold=255, latency=100, stall_row=0,
                       stall_rows=4, stall_extra=3000, lead=300, underruns=EXPECT_ANY),
            frame_spec(offset=1, bonus=30, threshold=255, latency=100, drain=1),
            frame_spec(kind=CANCELLED, offset=0, latency=3000, overlap=1, cancel_after=6),
            frame_spec(offset=0, bonus=30, threshold=255, latency=100, lead=2950,
                       underruns=EXPECT_ANY),
            frame_spec(offset=2, bonus=30, threshold=255, latency=100, drain=1),
        ]
    if name == "race":
        # Slow beats behind a stalled row: the slots pass the stalled bursts
        # and the cursor skips ahead, so it reserves ring slots whose old
        # bursts are still on the way. Their beats must not land there.
        return [frame_spec(offset=0, bonus=30, threshold=255, latency=100, stall_row=4,
                           stall_rows=2, stall_extra=extra, freeze=0, gap=1, lead=3000,
                           drain=1, underruns=EXPECT_ANY)
                for extra in (2000, 2200, 2400, 2600, 2800)]
    if name == "rate":
        return [frame_spec(offset=0, bonus=10, threshold=8, latency=400, freeze=0, gap=1,
                           lead=2000, overlap=1) for _ in range(3)]
    if name == "underrun":
        return [
            frame_spec(offset=0, bonus=12, latency=300),
            frame_spec(offset=1, bonus=12, latency=60000, overlap=1, freeze=0,
                       underruns=EXPECT_ALL),
            frame_spec(offset=0, bonus=12, latency=200, drain=1),
            frame_spec(offset=2, bonus=12, latency=200, stall_row=6, stall_rows=2,
                       stall_extra=4000, freeze=0, overlap=1, underruns=EXPECT_SOME),
            frame_spec(offset=0, bonus=12, latency=350, overlap=1),
        ]
    if name == "reset":
        return [
            frame_spec(offset=0, bonus=12, latency=380),
            frame_spec(offset=1, bonus=12, latency=400, overlap=1, reset_pair=2),
            frame_spec(offset=0, bonus=12, latency=300),
            frame_spec(offset=3, bonus=12, latency=400, overlap=2, reset_pair=0, lead=250),
            frame_spec(offset=1, bonus=12, latency=200),
            frame_spec(temporal=False, offset=0, latency=200, overlap=1),
        ]
    raise KeyError(f"unknown scenario {name}")


def pack(fields):
    word = 0
    for (lsb, bits), value in fields:
        word |= (value & ((1 << bits) - 1)) << lsb
    return word


def make_frames(args):
    rng = np.random.default_rng(args.seed)
    width, height, disp = args.width, args.height, args.disp
    frames = []
    for index, spec in enumerate(scenario(args.scenario, width, height, disp, rng)):
        offset = spec["offset"]
        base = MAP_FIRST + index * MAP_REGION
        cfg = int.from_bytes(rng.bytes(28), "little") & ((1 << CFG_W) - 1)
        for field in (CFG_TEMPORAL_EN, CFG_OFFSET, CFG_TEMPORAL_BONUS, CFG_TEMPORAL_LUMA_THR,
                      CFG_PREV_MAP_BASE):
            cfg &= ~(((1 << field[1]) - 1) << field[0])
        cfg |= pack([(CFG_TEMPORAL_EN, int(spec["temporal"])), (CFG_OFFSET, offset),
                     (CFG_TEMPORAL_BONUS, spec["bonus"]),
                     (CFG_TEMPORAL_LUMA_THR, spec["threshold"]), (CFG_PREV_MAP_BASE, base)])

        # Right signatures, and left ones that match them at a true disparity
        # with a few flipped bits, so some costs are small enough to saturate.
        right = rng.integers(0, 1 << SIG_BITS, size=(height, width), dtype=np.uint64)
        left = rng.integers(0, 1 << SIG_BITS, size=(height, width), dtype=np.uint64)
        true_k = rng.integers(0, disp, size=(height, width))
        for y in range(height):
            for x in range(width):
                xr = x - offset - int(true_k[y, x])
                if xr >= 0 and rng.random() < 0.8:
                    flips = 0
                    for bit in rng.choice(SIG_BITS, size=int(rng.integers(0, 7)), replace=False):
                        flips |= 1 << int(bit)
                    left[y, x] = np.uint64(int(right[y, xr]) ^ flips)
        luma8 = rng.integers(0, 256, size=(height, width))
        edge = rng.integers(0, 16, size=(height, width))
        clamp = rng.integers(0, 2, size=(height, width))

        # Previous map: the disparity points at chosen candidates, the edges
        # of the range and past them.
        threshold = spec["threshold"]
        prev = np.zeros((height, width), dtype=np.int64)
        for y in range(height):
            for x in range(width):
                pick = rng.random()
                if pick < 0.45:
                    k = int(true_k[y, x])
                elif pick < 0.55:
                    k = 0
                elif pick < 0.65:
                    k = disp - 1
                elif pick < 0.70:
                    k = -1
                elif pick < 0.75:
                    k = disp
                elif pick < 0.80:
                    k = x - offset + 1
                else:
                    k = None
                if k is None:
                    value = INVALID_DISP if rng.random() < 0.3 else int(rng.integers(0, INVALID_DISP))
                else:
                    value = (offset + k) * 16 + int(rng.integers(-8, 8))
                    if value < 0 or value >= INVALID_DISP:
                        value = int(rng.integers(0, 16))
                step = int(rng.choice([0, threshold, threshold + 1, -threshold, -threshold - 1,
                                       int(rng.integers(-255, 256))]))
                prev_luma = min(max(int(luma8[y, x]) + step, 0), 255)
                prev[y, x] = (prev_luma << 24) | (int(rng.integers(0, 256)) << 16) | value
        frames.append(dict(spec=spec, cfg=cfg, base=base, left=left, right=right, luma8=luma8,
                           edge=edge, clamp=clamp, prev=prev))
    return frames


def pitch(width):
    return (width + 15) // 16 * 64


def write_stimulus(args, frames):
    width, height = args.width, args.height
    with open(args.script, "w", encoding="ascii") as out:
        for frame in frames:
            spec = frame["spec"]
            out.write(" ".join(str(int(value)) for value in (
                spec["kind"], frame["base"], height * pitch(width), spec["latency"],
                spec["stall_row"], spec["stall_rows"], spec["stall_extra"], spec["lead"],
                spec["overlap"], spec["cancel_after"], spec["reset_pair"], spec["drain"],
                spec["freeze"], spec["gap"])))
            out.write(f" {frame['cfg']:055x}\n")
    with open(args.pixels, "w", encoding="ascii") as out:
        for frame in frames:
            offset = frame["spec"]["offset"]
            for y in range(height):
                for x in range(width):
                    xr = x - offset
                    right = int(frame["right"][y, xr]) if xr >= 0 else 0x2AAAAAAAAAAAAAAA
                    word = ((int(frame["left"][y, x]) << 76) | (right << 14)
                            | (int(xr >= 0) << 13) | (int(frame["luma8"][y, x]) << 5)
                            | (int(frame["edge"][y, x]) << 1) | int(frame["clamp"][y, x]))
                    out.write(f"{word:035x}\n")
    rng = np.random.default_rng(args.seed + 1)
    with open(args.memory, "w", encoding="ascii") as out:
        for frame in frames:
            for y in range(height):
                for slot in range(pitch(width) // 4):
                    word = int(frame["prev"][y, slot]) if slot < width else int(
                        rng.integers(0, 1 << 32))
                    out.write(f"{frame['base'] + y * pitch(width) + 4 * slot:08x} {word:08x}\n")


def expected_costs(args, frame):
    spec = frame["spec"]
    plain = gsn_match.costs(frame["left"], frame["right"], args.disp, spec["offset"])
    bank = SimpleNamespace(search_offset=spec["offset"], temporal_bonus=spec["bonus"],
                           temporal_luma_threshold=spec["threshold"])
    bonus = gsn_match.temporal_bonus(plain, frame["prev"], frame["luma8"], bank)
    if not spec["temporal"]:
        bonus = plain
    return plain, bonus


def request_order(args, frame):
    width, height = args.width, args.height
    order = []
    for pair in range((height + 1) // 2):
        for burst in range((width + 15) // 16):
            for row in (2 * pair, 2 * pair + 1):
                if row < height:
                    order.append(frame["base"] + row * pitch(width) + 64 * burst)
    return order


def check_log(args, frames):
    width, height, disp = args.width, args.height, args.disp
    errors = []
    seen = [dict() for _ in frames]
    flagged = [set() for _ in frames]
    requests = []
    pulses = None
    finished = False
    with open(args.log, encoding="ascii") as log:
        for line in log:
            parts = line.split()
            if not parts:
                continue
            if parts[0] == "K":
                cost = parse_cost_line(parts)
                if cost is None:
                    errors.append(f"cannot parse '{line.strip()}'")
                    continue
                index = cost.frame
                sideband = (cost.first, cost.last, cost.last_row, cost.clamp, cost.luma8, cost.edge)
                key = (cost.row, cost.col)
                if key in seen[index]:
                    errors.append(f"frame {index} pixel {key} twice")
                seen[index][key] = (cost.slot_b, cost.costs, cost.invalid, sideband)
            elif parts[0] == "U":
                index, row, col = (int(value) for value in parts[1:4])
                flagged[index].add((row, col))
            elif parts[0] == "R":
                requests.append(int(parts[2], 16))
            elif parts[0] == "END":
                pulses = int(parts[2])
                finished = True
    if not finished:
        errors.append("log has no END line")

    summary = dict(pixels=0, bonus=0, saturated=0, first=0, last=0, outside=0, underruns=0)
    for index, frame in enumerate(frames):
        spec = frame["spec"]
        plain, bonus = expected_costs(args, frame)
        valid = gsn_match.candidate_valid(width, disp, spec["offset"])
        if spec["kind"] == CANCELLED:
            if seen[index]:
                errors.append(f"cancelled frame {index} has {len(seen[index])} pixels")
            continue
        if spec["reset_pair"] < 0 and len(seen[index]) != width * height:
            errors.append(f"frame {index}: {len(seen[index])} of {width * height} pixels")
        prev_disp = frame["prev"] & 0xFFFF
        prev_luma = (frame["prev"] >> 24) & 0xFF
        near = (prev_disp != INVALID_DISP) & (np.abs(prev_luma - frame["luma8"])
                                              <= spec["threshold"])
        prev_k = ((prev_disp + 8) >> 4) - spec["offset"]
        for (row, col), (slot_b, data, invalid, sideband) in seen[index].items():
            summary["pixels"] += 1
            want_sideband = (int(col == 0), int(col == width - 1), int(row == height - 1),
                             int(frame["clamp"][row, col]), int(frame["luma8"][row, col]),
                             int(frame["edge"][row, col]))
            if sideband != want_sideband:
                errors.append(f"frame {index} ({row}, {col}): first, last, last row, clamp, luma8 "
                              f"and edge {sideband}, expected {want_sideband}")
            k = int(prev_k[row, col])
            if spec["temporal"] and near[row, col] and not 0 <= k <= min(disp - 1,
                                                                          col - spec["offset"]):
                summary["outside"] += 1
            under = (row, col) in flagged[index]
            if under and not spec["temporal"]:
                errors.append(f"frame {index} ({row}, {col}): underrun without TEMPORAL_EN")
            want = plain[row, col] if under else bonus[row, col]
            got = [(data >> (6 * d)) & 0x3F for d in range(disp)]
            want_invalid = sum(1 << d for d in range(disp) if not valid[col, d])
            if slot_b != row % 2:
                errors.append(f"frame {index} ({row}, {col}): slot_b {slot_b}")
            if invalid != want_invalid:
                errors.append(f"frame {index} ({row}, {col}): invalid {invalid:x}, "
                              f"expected {want_invalid:x}")
            if got != list(want):
                bad = [d for d in range(disp) if got[d] != want[d]]
                errors.append(f"frame {index} ({row}, {col}) underrun {int(under)}: candidates "
                              f"{bad[:4]} are {[got[d] for d in bad[:4]]}, expected "
                              f"{[int(want[d]) for d in bad[:4]]}")
            changed = [d for d in range(disp) if bonus[row, col, d] != plain[row, col, d]]
            if changed and not under:
                summary["bonus"] += 1
                summary["saturated"] += int(bonus[row, col, changed[0]] == 0)
                summary["first"] += int(changed[0] == 0)
                summary["last"] += int(changed[0] == disp - 1)
        count = len(flagged[index])
        summary["underruns"] += count
        if spec["underruns"] == EXPECT_NONE and count:
            errors.append(f"frame {index}: {count} underruns where none may occur")
        if spec["underruns"] == EXPECT_ALL and count != width * height:
            errors.append(f"frame {index}: {count} underruns, expected every pixel")
        if spec["underruns"] == EXPECT_SOME:
            tail = [key for key in flagged[index] if key[0] >= height - 2]
            if count == 0 or tail:
                errors.append(f"frame {index}: {count} underruns, {len(tail)} in the last pair; "
                              "expected some, none in the last pair")

    # Requests, split by the frame whose region they fall in
    by_frame = [[] for _ in frames]
    for address in requests:
        index = (address - MAP_FIRST) // MAP_REGION
        if address % 64 or not 0 <= index < len(frames):
            errors.append(f"request {address:08x} outside every previous map")
            continue
        by_frame[index].append(address)
    for index, frame in enumerate(frames):
        spec = frame["spec"]
        order = request_order(args, frame)
        got = by_frame[index]
        if not spec["temporal"]:
            if got:
                errors.append(f"frame {index} without TEMPORAL_EN made {len(got)} requests")
        elif spec["kind"] == CANCELLED or spec["reset_pair"] >= 0:
            if got != order[: len(got)]:
                errors.append(f"frame {index}: requests are not a prefix of the burst order")
        elif spec["underruns"] == EXPECT_NONE:
            if got != order:
                errors.append(f"frame {index}: {len(got)} requests differ from the "
                              f"{len(order)} of the burst order")
        else:
            position = 0
            for address in got:
                while position < len(order) and order[position] != address:
                    position += 1
                position += 1
            if position > len(order):
                errors.append(f"frame {index}: requests out of burst order")

    if pulses is not None and pulses != summary["underruns"]:
        errors.append(f"{pulses} underrun pulses, {summary['underruns']} pixels flagged")
    wanted = {key for key in ("bonus", "saturated", "first", "last", "outside")
              if summary[key] == 0 and args.scenario == "mixed"}
    for key in sorted(wanted):
        errors.append(f"no pixel exercised the bonus case '{key}'")

    print("cost %s: %d pixels, %d with a bonus (%d saturated, %d at candidate 0, %d at %d), "
          "%d with a candidate outside the valid ones, %d underruns, %d requests" % (
              args.scenario, summary["pixels"], summary["bonus"], summary["saturated"],
              summary["first"], summary["last"], disp - 1, summary["outside"],
              summary["underruns"], len(requests)))
    for error in errors[:30]:
        print("ERROR", error)
    if errors:
        print(f"FAIL cost {args.scenario}: {len(errors)} errors")
        return 1
    print(f"PASS cost {args.scenario}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("command", choices=["stimulus", "check"])
    parser.add_argument("--scenario", required=True)
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--height", type=int, required=True)
    parser.add_argument("--disp", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--script")
    parser.add_argument("--pixels")
    parser.add_argument("--memory")
    parser.add_argument("--log")
    args = parser.parse_args()
    frames = make_frames(args)
    if args.command == "stimulus":
        write_stimulus(args, frames)
        return 0
    return check_log(args, frames)


if __name__ == "__main__":
    sys.exit(main())
