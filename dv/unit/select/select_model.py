#!/usr/bin/env python3
"""Stimulus and expected results for the gsn_select and gsn_lrc unit test.

The model follows the Selection, Right view and Left-right check sections of
the interface specification and knows nothing of the RTL's structure.
"""

import argparse
import os
import sys
from fractions import Fraction

import numpy as np

SUM_MAX = 1023


def spec_invalid(height, width, disp, offset):
    x = np.arange(width).reshape(1, width, 1)
    d = np.arange(disp).reshape(1, 1, disp)
    return np.broadcast_to(x - offset - d < 0, (height, width, disp)).copy()


def select_pixel(sums, invalid, cfg):
    """Winner, second best, uniqueness, fraction and margin of one pixel."""
    disp = len(sums)
    valid = [d for d in range(disp) if not invalid[d]]
    if not valid:
        return None
    best = min(valid, key=lambda d: (sums[d], d))
    others = [sums[d] for d in valid if abs(d - best) > 1]
    second = min(others) if others else SUM_MAX
    unique = True
    if cfg["uniq_en"]:
        unique = sums[best] * 256 <= second * (256 - cfg["uniqueness"])
    frac = 0
    if (cfg["subpix_en"] and best >= 1 and best + 1 < disp
            and not invalid[best - 1] and not invalid[best + 1]):
        c0, c1, c2 = int(sums[best - 1]), int(sums[best]), int(sums[best + 1])
        n = abs(c0 - c2)
        m = max(c0, c2) - c1
        assert m >= 1
        q = (16 * n + m) // (2 * m)
        # The same fit as an exact fraction, rounded half up.
        exact = Fraction(8 * n, m) + Fraction(1, 2)
        assert q == exact.numerator // exact.denominator and 0 <= q <= 8
        frac = q if c0 > c2 else (-q if c2 > c0 else 0)
    return {
        "best": best,
        "second": second,
        "unique": unique,
        "frac": frac,
        "gap": second - int(sums[best]),
        "margin": min(second - int(sums[best]), 255),
    }


def right_view(row_sums, offset):
    """Right disparity of every right column of one row (None past the end)."""
    width, disp = row_sums.shape
    right = [None] * width
    for xr in range(width):
        best = None
        for d in range(disp):
            x = xr + offset + d
            if x > width - 1:
                break
            if best is None or row_sums[x, d] < row_sums[xr + offset + best, best]:
                best = d
        right[xr] = best
    return right


def golden_frame(sums, invalid, clamp, cfg, stats):
    height, width, _ = sums.shape
    offset = cfg["offset"]
    results = []
    for y in range(height):
        right = right_view(sums[y], offset)
        for x in range(width):
            sel = select_pixel(sums[y, x], invalid[y, x], cfg)
            record = {"sel": sel, "ok": False, "disp": 0xFFFF, "conf": 0, "index": 0}
            if sel is None:
                stats["no_candidate"] += 1
            else:
                ok = sel["unique"]
                if not ok:
                    stats["not_unique"] += 1
                error = 0
                if ok and cfg["lrc_en"]:
                    xr = x - offset - sel["best"]
                    assert xr >= 0 and right[xr] is not None
                    error = abs(sel["best"] - right[xr])
                    if error > cfg["tolerance"]:
                        ok = False
                        stats["inconsistent"] += 1
                    elif error:
                        stats["tolerated"] += 1
                if ok:
                    conf = max(min(4 * sel["gap"], 255) - 32 * error, 0)
                    if clamp[y, x]:
                        conf = 0
                        stats["clamped"] += 1
                    record.update(
                        ok=True,
                        disp=(offset + sel["best"]) * 16 + sel["frac"],
                        conf=conf,
                        index=sel["best"],
                    )
                    stats["valid"] += 1
                    stats["frac_%+d" % sel["frac"]] += 1
            results.append(record)
    return results


def subpix_cases(max_m):
    cases = []
    for m in range(1, max_m + 1):
        for n in range(0, m + 1):
            cases.append((n, m, False))
            if n < m:
                cases.append((n, m, True))
    return cases


def make_volume(kind, height, width, disp, offset, rng, cases):
    invalid = spec_invalid(height, width, disp, offset)
    if kind == "random":
        sums = rng.integers(0, SUM_MAX + 1, (height, width, disp))
    elif kind == "lowrange":
        sums = rng.integers(0, 6, (height, width, disp))
    elif kind == "high":
        sums = rng.integers(990, SUM_MAX + 1, (height, width, disp))
    elif kind == "equal":
        level = rng.integers(0, SUM_MAX + 1, (height, width, 1))
        level[rng.random((height, width, 1)) < 0.2] = 0
        sums = np.broadcast_to(level, (height, width, disp)).copy()
    elif kind == "smooth":
        sums = np.zeros((height, width, disp), dtype=np.int64)
        d = np.arange(disp)
        for y in range(height):
            x = 0
            while x < width:
                run = int(rng.integers(3, 16))
                true_disp = int(rng.integers(0, disp))
                for xx in range(x, min(x + run, width)):
                    slope = int(rng.integers(1, 9))
                    base = int(rng.integers(0, 200))
                    noise = rng.integers(0, 12, disp)
                    sums[y, xx] = np.clip(base + slope * (d - true_disp) ** 2 // 4 + noise, 0,
                                          SUM_MAX)
                x += run
    elif kind == "random_invalid":
        sums = rng.integers(0, SUM_MAX + 1, (height, width, disp))
        invalid = invalid | (rng.random((height, width, disp)) < 0.4)
        invalid[rng.random((height, width)) < 0.1] = True
    elif kind == "subpix":
        sums = np.zeros((height, width, disp), dtype=np.int64)
        for y in range(height):
            for x in range(width):
                room = x - offset - 1
                if room < 1 or disp < 3:
                    sums[y, x] = rng.integers(0, SUM_MAX + 1, disp)
                    continue
                n, m, lower_side = cases.pop(0) if cases else (
                    int(rng.integers(0, 1000)), 1000, bool(rng.integers(0, 2)))
                n = min(n, m if not lower_side else m - 1)
                best = int(rng.integers(1, min(disp - 2, room) + 1))
                c1 = int(rng.integers(0, 300)) if m < 700 else int(rng.integers(0, 20))
                high = c1 + m
                low = high - n
                row = rng.integers(c1 + 1, SUM_MAX + 1, disp)
                row[best] = c1
                row[best - 1], row[best + 1] = (low, high) if lower_side else (high, low)
                sums[y, x] = row
    else:
        raise ValueError(kind)
    return sums.astype(np.int64), invalid


def scenarios(width, height, disp):
    on = dict(uniq_en=1, subpix_en=1, lrc_en=1)
    plan = [
        dict(kind="random", offset=0, uniqueness=16, tolerance=1, clamp=0.1, **on),
        dict(kind="smooth", offset=3, uniqueness=16, tolerance=1, clamp=0.1, **on),
        dict(kind="smooth", offset=0, uniqueness=0, tolerance=0, clamp=0.0, **on),
        dict(kind="equal", offset=0, uniqueness=0, tolerance=1, clamp=0.0, **on),
        dict(kind="equal", offset=2, uniqueness=16, tolerance=1, clamp=0.0, **on),
        dict(kind="lowrange", offset=1, uniqueness=16, tolerance=2, clamp=0.0,
             uniq_en=0, subpix_en=1, lrc_en=1),
        dict(kind="subpix", offset=0, uniqueness=16, tolerance=1, clamp=0.0,
             uniq_en=0, subpix_en=1, lrc_en=0),
        dict(kind="subpix", offset=1, uniqueness=16, tolerance=1, clamp=0.0,
             uniq_en=0, subpix_en=1, lrc_en=0),
        dict(kind="subpix", offset=0, uniqueness=255, tolerance=15, clamp=0.0,
             uniq_en=1, subpix_en=0, lrc_en=1),
        dict(kind="random", offset=7, uniqueness=16, tolerance=1, clamp=0.0,
             uniq_en=0, subpix_en=0, lrc_en=0),
        dict(kind="smooth", offset=width + 5, uniqueness=16, tolerance=1, clamp=0.0, **on),
        dict(kind="random", offset=4095 - disp, uniqueness=16, tolerance=1, clamp=0.0, **on),
        dict(kind="random_invalid", offset=2, uniqueness=40, tolerance=1, clamp=0.0,
             uniq_en=1, subpix_en=1, lrc_en=0),
        dict(kind="smooth", offset=width - 3, uniqueness=255, tolerance=15, clamp=0.2, **on),
        dict(kind="random", offset=1, uniqueness=200, tolerance=3, clamp=0.0, **on),
        dict(kind="high", offset=0, uniqueness=8, tolerance=1, clamp=0.0, **on),
        dict(kind="lowrange", offset=0, uniqueness=16, tolerance=0, clamp=0.0, **on),
        dict(kind="smooth", offset=0, uniqueness=16, tolerance=2, clamp=0.0, **on),
    ]
    return plan


def hex_vector(values, bits):
    word = 0
    for index, value in enumerate(values):
        word |= int(value) << (bits * index)
    digits = (bits * len(values) + 3) // 4
    return format(word, "0%dx" % digits)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--height", type=int, required=True)
    parser.add_argument("--disp", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True, help="seed of the size")
    parser.add_argument("--run-seed", type=int, default=1, help="seed of the test run")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    width, height, disp = args.width, args.height, args.disp
    rng = np.random.default_rng([args.seed, args.run_seed])
    # Take as many exhaustive cases as the subpixel frames have room for.
    room = 2 * height * (width - 3) + height * (width - 4)
    max_m = 1
    while max_m < 40 and (max_m + 1) * (max_m + 3) <= room:
        max_m += 1
    cases = subpix_cases(max_m)
    stats = {key: 0 for key in ("valid", "no_candidate", "not_unique", "inconsistent",
                                "tolerated", "clamped")}
    for frac in range(-8, 9):
        stats["frac_%+d" % frac] = 0

    os.makedirs(args.out, exist_ok=True)
    frames_path = os.path.join(args.out, "frames.txt")
    pixels_path = os.path.join(args.out, "pixels.txt")
    with open(frames_path, "w") as frames_file, open(pixels_path, "w") as pixels_file:
        plan = scenarios(width, height, disp)
        for number, cfg in enumerate(plan):
            sums, invalid = make_volume(cfg["kind"], height, width, disp, cfg["offset"], rng,
                                        cases)
            clamp = rng.random((height, width)) < cfg["clamp"]
            luma = rng.integers(0, 256, (height, width))
            results = golden_frame(sums, invalid, clamp, cfg, stats)
            frames_file.write("%d %d %d %d %d %d %d\n" % (
                number % 2, cfg["uniq_en"], cfg["subpix_en"], cfg["lrc_en"], cfg["offset"],
                cfg["uniqueness"], cfg["tolerance"]))
            for y in range(height):
                for x in range(width):
                    result = results[y * width + x]
                    sel = result["sel"]
                    fields = [
                        hex_vector(sums[y, x], 10),
                        hex_vector(invalid[y, x].astype(int), 1),
                        "%x" % int(clamp[y, x]),
                        "%x" % int(luma[y, x]),
                        "%x" % int(sel is not None),
                        "%x" % (sel["best"] if sel else 0),
                        "%x" % int(sel["unique"] if sel else 0),
                        "%x" % ((sel["frac"] & 0x1F) if sel else 0),
                        "%x" % (sel["margin"] if sel else 0),
                        "%x" % int(result["ok"]),
                        "%x" % result["disp"],
                        "%x" % result["conf"],
                        "%x" % result["index"],
                    ]
                    pixels_file.write(" ".join(fields) + "\n")
    if cases:
        print("select_model: %d subpixel cases left over" % len(cases), file=sys.stderr)
        return 1
    print("select_model: W=%d H=%d D=%d, %d frames, %d pixels" % (
        width, height, disp, len(plan), len(plan) * width * height))
    print("select_model: " + ", ".join("%s %d" % item for item in stats.items()))
    return 0


if __name__ == "__main__":
    sys.exit(main())
