#!/usr/bin/env python3
"""Stimulus and golden model for the census and cost unit test."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cost"))
from cost_log import parse_cost_line  # noqa: E402

CFG_W = 217
CFG_OFFSET = (43, 12)
CFG_EDGE_THR = (31, 12)
SIG_BITS = 62
COST_MAX = 62


def make_frames(width, height, disp, seed):
    """Random frames with the search offsets and thresholds the test covers."""
    rng = np.random.default_rng(seed)
    offsets = [0, width // 2 - 3, width, 4095 - disp, 5, 1, 3 * width // 4]
    thresholds = [256, 0, 1000, 4095, 100, int(rng.integers(0, 600)), 40]
    frames = []
    for index, (offset, threshold) in enumerate(zip(offsets, thresholds)):
        kind = index % 3
        if kind == 0:
            left = rng.integers(0, 4096, size=(height, width))
        elif kind == 1:
            # A handful of levels, so many window pixels tie with the centre
            levels = rng.choice(4096, size=5, replace=False)
            left = levels[rng.integers(0, 5, size=(height, width))]
        else:
            ramp = np.add.outer(np.arange(height) * 37, np.arange(width) * 53)
            left = (ramp + rng.integers(-60, 60, size=(height, width))) % 4096
        shift = int(rng.integers(0, 8))
        right = np.roll(left, -shift, axis=1) + rng.integers(-20, 20, size=(height, width))
        right = np.clip(right, 0, 4095)
        clamp = rng.integers(0, 2, size=(height, width))
        cfg = int.from_bytes(rng.bytes(28), "little") & ((1 << CFG_W) - 1)
        for (lsb, bits), value in ((CFG_OFFSET, offset), (CFG_EDGE_THR, threshold)):
            cfg &= ~(((1 << bits) - 1) << lsb)
            cfg |= value << lsb
        frames.append(
            {
                "left": left.astype(np.int64),
                "right": right.astype(np.int64),
                "clamp": clamp.astype(np.int64),
                "offset": offset,
                "threshold": threshold,
                "cfg": cfg,
            }
        )
    return frames


def census(image):
    """62-bit census signatures, borders replicating the nearest pixel."""
    height, width = image.shape
    padded = np.pad(image, ((3, 3), (4, 4)), mode="edge")
    signature = np.zeros((height, width), dtype=np.uint64)
    bit = 0
    for dy in range(-3, 4):
        for dx in range(-4, 5):
            if dy == 0 and dx == 0:
                continue
            window = padded[3 + dy : 3 + dy + height, 4 + dx : 4 + dx + width]
            signature |= (window < image).astype(np.uint64) << np.uint64(bit)
            bit += 1
    assert bit == SIG_BITS
    return signature


def edge_flags(image, threshold):
    """Left, upper-left, upper and upper-right flags, bits 0 to 3."""
    height, width = image.shape
    flags = np.zeros((height, width), dtype=np.int64)
    for y in range(height):
        for x in range(width):
            centre = image[y, x]
            preds = [
                (x > 0, y, x - 1),
                (x > 0 and y > 0, y - 1, x - 1),
                (y > 0, y - 1, x),
                (y > 0 and x < width - 1, y - 1, x + 1),
            ]
            for path, (exists, qy, qx) in enumerate(preds):
                if exists and abs(int(centre) - int(image[qy, qx])) > threshold:
                    flags[y, x] |= 1 << path
    return flags


def costs(left_sig, right_sig, offset, disp):
    """Cost words and invalid masks, candidate d at bits 6d and d."""
    height, width = left_sig.shape
    words = {}
    for y in range(height):
        for x in range(width):
            word = 0
            invalid = 0
            for d in range(disp):
                xr = x - offset - d
                if xr >= 0:
                    value = bin(int(left_sig[y, x]) ^ int(right_sig[y, xr])).count("1")
                else:
                    value = COST_MAX
                    invalid |= 1 << d
                word |= value << (6 * d)
            words[(y, x)] = (word, invalid)
    return words


def write_stimulus(args):
    frames = make_frames(args.width, args.height, args.disp, args.seed)[: args.frames]
    with open(args.pixels, "w", encoding="ascii") as out:
        for frame in frames:
            for y in range(args.height):
                for x in range(args.width):
                    word = (
                        (int(frame["right"][y, x]) << 13)
                        | (int(frame["clamp"][y, x]) << 12)
                        | int(frame["left"][y, x])
                    )
                    out.write(f"{word:07x}\n")
    with open(args.cfg, "w", encoding="ascii") as out:
        for frame in frames:
            out.write(f"{frame['cfg']:055x}\n")
    return 0


def check_log(args):
    frames = make_frames(args.width, args.height, args.disp, args.seed)[: args.frames]
    width, height, disp = args.width, args.height, args.disp
    expected = []
    for frame in frames:
        left_sig = census(frame["left"])
        right_sig = census(frame["right"])
        expected.append(
            {
                "left_sig": left_sig,
                "right_sig": right_sig,
                "edge": edge_flags(frame["left"], frame["threshold"]),
                "cost": costs(left_sig, right_sig, frame["offset"], disp),
            }
        )

    passed = 0
    failed = 0
    reported = 0
    seen = {"C": set(), "K": set()}
    last_col = {}
    ended = False

    def fail(message):
        nonlocal failed, reported
        failed += 1
        if reported < 20:
            print(f"FAIL {message}")
            reported += 1

    with open(args.log, encoding="ascii") as log:
        for number, line in enumerate(log, 1):
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "END":
                ended = True
                continue
            kind = fields[0]
            if kind not in ("C", "K"):
                fail(f"line {number}: cannot parse '{line.strip()}'")
                continue
            try:
                frame_index, y, x = (int(value) for value in fields[1:4])
            except ValueError:
                fail(f"line {number}: cannot parse '{line.strip()}'")
                continue
            where = f"{kind} frame {frame_index} row {y} column {x}"
            if not (0 <= frame_index < len(frames) and 0 <= y < height and 0 <= x < width):
                fail(f"line {number}: {where} outside the test")
                continue
            key = (frame_index, y, x)
            if key in seen[kind]:
                fail(f"{where} emitted twice")
                continue
            seen[kind].add(key)
            frame = frames[frame_index]
            golden = expected[frame_index]
            errors = []

            if kind == "C":
                if len(fields) != 15:
                    fail(f"line {number}: cannot parse '{line.strip()}'")
                    continue
                slot_b, tag, first, last, last_row, luma8, clamp = (int(v) for v in fields[4:11])
                left_sig = int(fields[11], 16)
                right_sig = int(fields[12], 16)
                right_valid = int(fields[13])
                edge = int(fields[14])
                if tag != frame_index % 2:
                    errors.append(f"tag {tag}")
                want_right_valid = int(x - frame["offset"] >= 0)
                if right_valid != want_right_valid:
                    errors.append(f"right_valid {right_valid}, expected {want_right_valid}")
                if left_sig != int(golden["left_sig"][y, x]):
                    errors.append(f"left sig {left_sig:016x}, expected {int(golden['left_sig'][y, x]):016x}")
                if want_right_valid:
                    want = int(golden["right_sig"][y, x - frame["offset"]])
                    if right_sig != want:
                        errors.append(f"right sig {right_sig:016x}, expected {want:016x}")
                if edge != int(golden["edge"][y, x]):
                    errors.append(f"edge {edge:x}, expected {int(golden['edge'][y, x]):x}")
            else:
                cost = parse_cost_line(fields)
                if cost is None:
                    fail(f"line {number}: cannot parse '{line.strip()}'")
                    continue
                slot_b, first, last, last_row = cost.slot_b, cost.first, cost.last, cost.last_row
                clamp, luma8, edge = cost.clamp, cost.luma8, cost.edge
                cost_word = cost.costs
                invalid = cost.invalid
                want_word, want_invalid = golden["cost"][(y, x)]
                if cost_word != want_word:
                    for d in range(disp):
                        got_cost = (cost_word >> (6 * d)) & 63
                        want_cost = (want_word >> (6 * d)) & 63
                        if got_cost != want_cost:
                            errors.append(f"cost d={d} {got_cost}, expected {want_cost}")
                            break
                if invalid != want_invalid:
                    errors.append(f"invalid {invalid:x}, expected {want_invalid:x}")
                if edge != int(golden["edge"][y, x]):
                    errors.append(f"edge {edge:x}, expected {int(golden['edge'][y, x]):x}")
                stream = (kind, frame_index, y)
                if last_col.get(stream, -1) >= x:
                    errors.append(f"after column {last_col[stream]}")
                last_col[stream] = x

            if slot_b != y % 2:
                errors.append(f"slot_b {slot_b}")
            if (first, last, last_row) != (int(x == 0), int(x == width - 1), int(y == height - 1)):
                errors.append(f"first/last/last_row {first}{last}{last_row}")
            if luma8 != int(frame["left"][y, x]) >> 4:
                errors.append(f"luma8 {luma8}, expected {int(frame['left'][y, x]) >> 4}")
            if clamp != int(frame["clamp"][y, x]):
                errors.append(f"clamp {clamp}")
            if errors:
                fail(f"{where}: " + "; ".join(errors))
            else:
                passed += 1

    for kind in ("C", "K"):
        missing = len(frames) * width * height - len(seen[kind])
        if missing:
            fail(f"{kind}: {missing} pixels never emitted")
    if not ended:
        fail("the simulation log has no END line")

    print(f"census: {passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("command", choices=["stimulus", "check"])
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--height", type=int, required=True)
    parser.add_argument("--disp", type=int, required=True)
    parser.add_argument("--frames", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--pixels")
    parser.add_argument("--cfg")
    parser.add_argument("--log")
    args = parser.parse_args()
    if args.command == "stimulus":
        return write_stimulus(args)
    return check_log(args)


if __name__ == "__main__":
    sys.exit(main())
