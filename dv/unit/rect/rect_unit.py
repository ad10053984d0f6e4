#!/usr/bin/env python3
"""Stimulus and checks for the gsn_rect unit testbench."""

import argparse
import random
import sys

from rect_model import ONE, sample_exact, span_floor


def generate(args):
    rng = random.Random(args.seed)
    width, height, frames = args.width, args.height, args.frames
    with open(args.source, "w") as handle:
        for _ in range(frames * height * width):
            handle.write(f"{rng.randrange(4096):03x}\n")
    with open(args.coords, "w") as handle:
        for _ in range(frames):
            for y in range(height):
                for x in range(width):
                    if args.kind == "mirror":
                        value = mirror_coords(rng, x, y, width)
                    else:
                        value = pick_coords(rng, x, y, width)
                    handle.write(f"{value:016x}\n")
    return 0


def pick_coords(rng, x, y, width):
    """Source coordinates of output pixel (x, y) that never pass its reach, row y."""
    kind = rng.randrange(10)
    if kind < 5:
        u = x * ONE + rng.randint(-2 * ONE, 2 * ONE)
    elif kind < 7:
        u = rng.randint(-3 * ONE, (width + 2) * ONE)
    elif kind == 7:
        u = x * ONE
    else:
        u = rng.choice((-(1 << 26), (1 << 26) - 1, 0, (width - 1) * ONE))
    kind = rng.randrange(10)
    if kind < 5:
        v = y * ONE - rng.randint(0, 3 * ONE)
    elif kind < 8:
        v = y * ONE - rng.randint(0, 70 * ONE)
    elif kind == 8:
        v = y * ONE
    else:
        v = rng.choice((-(1 << 26), -1, (y - 62) * ONE, (y - 63) * ONE + ONE - 1))
    return ((u & 0xFFFFFFFF) << 32) | (v & 0xFFFFFFFF)


def mirror_coords(rng, x, y, width):
    """Row y read right to left, on row y or between rows y - 1 and y."""
    u = (width - 1 - x) * ONE - rng.randint(0, ONE - 1)
    v = y * ONE - rng.choice((0, 0, rng.randint(1, ONE - 1)))
    return ((u & 0xFFFFFFFF) << 32) | (v & 0xFFFFFFFF)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def check(args):
    width, height, frames = args.width, args.height, args.frames
    with open(args.source) as handle:
        source = [int(line, 16) for line in handle if line.strip()]
    coords = None
    if args.coords:
        with open(args.coords) as handle:
            coords = [int(line, 16) for line in handle if line.strip()]

    def pixel_of(frame):
        base = frame * height * width
        return lambda col, row: source[base + row * width + col]

    failures = []
    bad = 0
    seen = set()
    restart = 0
    clamped = 0
    checked = 0
    with open(args.results) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "reset":
                restart = int(fields[1])
                continue
            frame, row, col = int(fields[0]), int(fields[1]), int(fields[2])
            luma, clamp = int(fields[3], 16), int(fields[4])
            key = (frame, row, col)
            if key in seen:
                failures.append(f"pixel {key} came out twice")
                bad += 1
            seen.add(key)
            index = (frame * height + row) * width + col
            if coords is None:
                expected = (source[index], 0)
            else:
                u = signed(coords[index] >> 32, 32)
                v = signed(coords[index], 32)
                value, flag = sample_exact(
                    pixel_of(frame), u, v, span_floor(row, height), width, height
                )
                expected = (value, int(flag))
            checked += 1
            clamped += clamp
            if (luma, clamp) != expected:
                failures.append(f"pixel {key}: luma {luma} clamp {clamp}, expected {expected}")
                bad += 1

    missing = [
        (frame, row, col)
        for frame in range(restart, frames)
        for row in range(height)
        for col in range(width)
        if (frame, row, col) not in seen
    ]
    if missing:
        failures.append(f"{len(missing)} pixels never came out, first {missing[0]}")

    for line in failures[:20]:
        print(line)
    print(f"rect unit: {checked} pixels checked, {clamped} clamped, frames {restart}..{frames - 1} complete")
    print(f"{checked - bad} passed, {bad + len(missing)} failed")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("command", choices=("generate", "check"))
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--height", type=int, required=True)
    parser.add_argument("--frames", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--kind", choices=("random", "mirror"), default="random")
    parser.add_argument("--source", required=True)
    parser.add_argument("--coords")
    parser.add_argument("--results")
    args = parser.parse_args()
    if args.command == "generate":
        return generate(args)
    return check(args)


if __name__ == "__main__":
    sys.exit(main())
