#!/usr/bin/env python3
"""Stimulus and expected output words for the gsn_refine unit test.

The expected words follow the Refinement section of the interface
specification, with the horizontal vote as the final vote.
"""

import argparse
import os

import numpy as np

REACH = 15
INVALID = 0xFFFF


def arm(luma, y, x, step, width, thr):
    reach = 0
    for k in range(1, REACH + 1):
        col = x + step * k
        if col < 0 or col >= width:
            break
        if abs(int(luma[y, col]) - int(luma[y, x])) > thr:
            break
        reach = k
    return reach


def horizontal_vote(luma, ok, index, y, x, thr):
    width = luma.shape[1]
    left = arm(luma, y, x, -1, width, thr)
    right = arm(luma, y, x, 1, width, thr)
    counts = {}
    for col in range(x - left, x + right + 1):
        if ok[y, col]:
            counts[int(index[y, col])] = counts.get(int(index[y, col]), 0) + 1
    if not counts:
        return None
    best = max(counts.values())
    return min(value for value, count in counts.items() if count == best)


def refine_frame(frame, cfg):
    luma, conf, disp, ok, index = (frame[name] for name in ("luma", "conf", "disp", "ok", "index"))
    height, width = luma.shape
    words = np.zeros((height, width), dtype=np.uint64)
    for y in range(height):
        for x in range(width):
            out = int(disp[y, x])
            if cfg["refine_en"]:
                vote = horizontal_vote(luma, ok, index, y, x, cfg["arm_thr"])
                if vote is not None:
                    target = (cfg["offset"] + vote) * 16
                    if not (ok[y, x] and abs(out - target) <= 16):
                        out = target
            words[y, x] = (int(luma[y, x]) << 24) | (int(conf[y, x]) << 16) | out
    return words


def make_luma(rng, height, width, style):
    if style == "random":
        return rng.integers(0, 256, size=(height, width))
    if style == "flat":
        return np.full((height, width), rng.integers(0, 256))
    # Piecewise flat runs with small noise and steps of every size
    luma = np.zeros((height, width), dtype=np.int64)
    for y in range(height):
        x = 0
        level = int(rng.integers(0, 256))
        while x < width:
            run = int(rng.integers(1, 24))
            noise = rng.integers(-3, 4, size=min(run, width - x))
            luma[y, x : x + run] = np.clip(level + noise, 0, 255)
            x += run
            level = int(np.clip(level + rng.integers(-60, 61), 0, 255))
    return luma


def make_index(rng, height, width, num_disp, style):
    if style in ("random", "ties"):
        top = num_disp if style == "random" else min(num_disp, 3)
        return rng.integers(0, top, size=(height, width))
    index = np.zeros((height, width), dtype=np.int64)
    for y in range(height):
        x = 0
        value = int(rng.integers(0, num_disp))
        while x < width:
            run = int(rng.integers(2, 30))
            index[y, x : x + run] = value
            x += run
            value = int(np.clip(value + rng.integers(-3, 4), 0, num_disp - 1))
        # Outliers
        hits = rng.random(width) < 0.15
        index[y, hits] = rng.integers(0, num_disp, size=int(hits.sum()))
    return index


def make_frame(rng, height, width, num_disp, cfg, style):
    luma_style = {"random": "random", "flat": "flat", "ties": "flat"}.get(style, "steps")
    luma = make_luma(rng, height, width, luma_style)
    index = make_index(rng, height, width, num_disp, style)
    valid_rate = {"sparse": 0.15, "invalid": 0.0}.get(style, 0.8)
    ok = rng.random((height, width)) < valid_rate
    # A fraction needs both neighbouring candidates, as the subpixel fit does
    frac = rng.integers(-8, 9, size=(height, width))
    inner = (index >= 1) & (index <= num_disp - 2)
    frac = np.where(inner, frac, 0)
    disp = (cfg["offset"] + index) * 16 + frac
    conf = rng.integers(0, 256, size=(height, width))
    disp = np.where(ok, disp, INVALID)
    conf = np.where(ok, conf, 0)
    # The index of an invalid pixel means nothing, so it is made random
    index = np.where(ok, index, rng.integers(0, num_disp, size=(height, width)))
    return {"luma": luma, "conf": conf, "disp": disp, "ok": ok, "index": index}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--height", type=int, required=True)
    parser.add_argument("--disp", type=int, required=True)
    parser.add_argument("--frames", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    styles = ["steps", "random", "ties", "sparse", "flat", "steps", "invalid", "random"]
    thresholds = [20, 0, 255, 8, 40]
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "cfg.hex"), "w") as cfg_file, open(
        os.path.join(args.out, "stim.hex"), "w"
    ) as stim_file, open(os.path.join(args.out, "expect.hex"), "w") as expect_file:
        for number in range(args.frames):
            cfg = {
                "refine_en": number % 5 != 3,
                "arm_thr": thresholds[number % len(thresholds)] if number < 10 else int(rng.integers(0, 64)),
                "offset": int(rng.choice([0, int(rng.integers(0, 4096 - args.disp)), 4095 - args.disp])),
            }
            style = styles[number % len(styles)]
            frame = make_frame(rng, args.height, args.width, args.disp, cfg, style)
            words = refine_frame(frame, cfg)
            cfg_file.write(f"{(int(cfg['refine_en']) << 20) | (cfg['arm_thr'] << 12) | cfg['offset']:06x}\n")
            for y in range(args.height):
                for x in range(args.width):
                    packed = (
                        (int(frame["ok"][y, x]) << 40)
                        | (int(frame["index"][y, x]) << 32)
                        | (int(frame["luma"][y, x]) << 24)
                        | (int(frame["conf"][y, x]) << 16)
                        | int(frame["disp"][y, x])
                    )
                    stim_file.write(f"{packed:011x}\n")
                    expect_file.write(f"{int(words[y, x]):08x}\n")


if __name__ == "__main__":
    main()
