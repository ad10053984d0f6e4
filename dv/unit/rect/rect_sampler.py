#!/usr/bin/env python3
"""Vectors and checks for the sampler testbench."""

import argparse
import random
import sys

from rect_model import ONE, limit, sample_exact, sample_float

COORD_W = 27
COORD_MIN = -(1 << (COORD_W - 1))
COORD_MAX = (1 << (COORD_W - 1)) - 1


def pick_coord(rng, size, low=0):
    """A coordinate on one axis, mostly inside the image, often on its edges."""
    top = (size - 1) * ONE
    low = min(low, size - 1) * ONE
    kind = rng.randrange(20)
    if kind < 13:
        return rng.randint(low, top)
    if kind == 5:
        return rng.randint(0, size - 1) * ONE
    if kind == 6:
        return rng.randint(0, size - 1) * ONE + rng.choice((1, ONE - 1, ONE // 2))
    if kind == 7:
        return rng.choice((0, top, top - 1, 1))
    if kind == 8:
        return rng.randint(-4 * ONE, -1)
    if kind == 9:
        return rng.randint(top + 1, top + 4 * ONE)
    if kind == 10:
        return rng.choice((COORD_MIN, COORD_MAX, -1, top + 1))
    return rng.randint(COORD_MIN, COORD_MAX)


def pick_floor(rng, height):
    kind = rng.randrange(10)
    if kind < 5:
        return 0
    if kind == 3:
        return height
    if kind == 4:
        return height - 1
    return rng.randint(0, height)


def generate(args):
    rng = random.Random(args.seed)
    width, height = args.width, args.height
    cache = []
    for slot in range(64):
        row = []
        for col in range(width):
            kind = rng.randrange(10)
            if kind == 0:
                row.append(0)
            elif kind == 1:
                row.append(4095)
            else:
                row.append(rng.randrange(4096))
        cache.append(row)

    with open(args.cache, "w") as handle:
        for row in cache:
            for value in row:
                handle.write(f"{value:03x}\n")

    with open(args.vectors, "w") as handle:
        for _ in range(args.count):
            slot = rng.randrange(64)
            floor = pick_floor(rng, height)
            u = pick_coord(rng, width)
            v = pick_coord(rng, height, floor)
            if rng.randrange(6) == 0:
                # Around the floor, where the span rule starts to bite
                v = min(floor, height - 1) * ONE + rng.randint(-2 * ONE, 2 * ONE)
            word = (
                (slot << 80)
                | (floor << 64)
                | ((u & 0xFFFFFFFF) << 32)
                | (v & 0xFFFFFFFF)
            )
            handle.write(f"{word:024x}\n")
    return 0


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def expected_banks(u, v, floor, slot, width, height):
    """Banks a sample reads, bit {row parity, column parity}: no bank for a zero weight."""
    u, v, _ = limit(u, v, floor, width, height)
    u0, fu = divmod(u, ONE)
    v0, fv = divmod(v, ONE)
    mask = 0
    for col, col_weight in ((u0, ONE - fu), (u0 + 1, fu)):
        for row, row_weight in ((v0, ONE - fv), (v0 + 1, fv)):
            if col_weight and row_weight:
                mask |= 1 << (((slot + row) % 2) * 2 + col % 2)
    return mask


def check(args):
    width, height = args.width, args.height
    with open(args.cache) as handle:
        flat = [int(line, 16) for line in handle if line.strip()]
    cache = [flat[slot * width : (slot + 1) * width] for slot in range(64)]
    with open(args.vectors) as handle:
        vectors = [int(line, 16) for line in handle if line.strip()]
    with open(args.results) as handle:
        results = [line.split() for line in handle if line.strip()]
    reads = {}
    with open(args.reads) as handle:
        for line in handle:
            if line.strip():
                index, mask = (int(field) for field in line.split())
                # A sample reads its banks in one cycle from one copy, copy 0
                # for even samples, so a second entry or a mixed mask is a fault
                low, high = mask & 0xF, mask >> 4
                if index in reads or (low and high) or bool(high) != bool(index % 2):
                    reads[index] = -1
                else:
                    reads[index] = low | high

    failures = []
    failed = set()
    if len(results) != len(vectors):
        failures.append(f"{len(results)} samples out, {len(vectors)} in")
        failed.update(range(len(results), len(vectors)))

    worst = 0.0
    clamped = 0
    fractional = 0
    for index, (word, result) in enumerate(zip(vectors, results)):
        slot = (word >> 80) & 0x3F
        floor = (word >> 64) & 0x1FFF
        u = signed(word >> 32, 32)
        v = signed(word, 32)

        def pixel(col, row, slot=slot):
            return cache[(slot + row) % 64][col]

        luma, clamp = sample_exact(pixel, u, v, floor, width, height)
        value, _ = sample_float(pixel, u, v, floor, width, height)
        got_luma = int(result[0], 16)
        got_clamp = int(result[1], 16)
        got_index = int(result[2], 16)
        error = abs(got_luma - value)
        worst = max(worst, error)
        clamped += clamp
        fractional += (u % ONE != 0) or (v % ONE != 0)
        before = len(failures)
        if got_index != index % 4096:
            failures.append(f"sample {index}: out of order, tag {got_index}")
        if got_luma != luma or got_clamp != int(clamp):
            failures.append(
                f"sample {index}: u={u} v={v} floor={floor} slot={slot}: "
                f"luma {got_luma} clamp {got_clamp}, expected {luma} {int(clamp)}"
            )
        if error > 1.0:
            failures.append(f"sample {index}: luma {got_luma} is {error:.3f} from {value:.3f}")
        banks = expected_banks(u, v, floor, slot, width, height)
        if reads.get(index) != banks:
            failures.append(f"sample {index}: read banks {reads.get(index)}, expected {banks}")
        if len(failures) > before:
            failed.add(index)

    for line in failures[:20]:
        print(line)
    print(
        f"sampler {width}x{height}: {len(vectors)} samples, {clamped} clamped, "
        f"{fractional} fractional, largest error against floating point {worst:.3f} LSB"
    )
    print(f"{len(vectors) - len(failed)} passed, {len(failed)} failed")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("command", choices=("generate", "check"))
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--height", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=20000)
    parser.add_argument("--cache", required=True)
    parser.add_argument("--vectors", required=True)
    parser.add_argument("--results")
    parser.add_argument("--reads")
    args = parser.parse_args()
    if args.command == "generate":
        return generate(args)
    return check(args)


if __name__ == "__main__":
    sys.exit(main())
