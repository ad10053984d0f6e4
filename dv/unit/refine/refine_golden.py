#!/usr/bin/env python3
"""Stimulus and expected output words for the gsn_refine unit test.

The expected words and run overflow counts come from the reference model in
dv/model (gsn_refine.refine with the vertical vote).
"""

import argparse
import os
import sys
from types import SimpleNamespace

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))

from model import gsn_refine  # noqa: E402

INVALID = 0xFFFF


def refine_frame(frame, cfg, num_disp):
    luma, conf, disp, ok, index = (frame[name] for name in ("luma", "conf", "disp", "ok", "index"))
    out = disp.astype(np.int64)
    overflows = 0
    if cfg["refine_en"]:
        bank = SimpleNamespace(arm_threshold=cfg["arm_thr"], search_offset=cfg["offset"])
        refined, overflows, _ = gsn_refine.refine(disp, ok, index, luma, bank, num_disp, vertical=True)
        out = refined.astype(np.int64)
    words = (luma.astype(np.uint64) << 24) | (conf.astype(np.uint64) << 16) | out.astype(np.uint64)
    return words, overflows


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


def budget_rows(rng, height, width, num_disp):
    """Rows whose horizontal votes have a chosen number of runs.

    Luma is flat inside a run and steps by more than any threshold used here
    between runs, so every segment stays inside its run and h repeats the
    run's index. The run counts sit at and around the budget of W/8.
    """
    budget = width // 8
    luma = np.zeros((height, width), dtype=np.int64)
    index = np.zeros((height, width), dtype=np.int64)
    for y in range(height):
        runs = int(np.clip(budget + rng.choice([-2, -1, 0, 0, 1, 1, 2, 5]), 1, width))
        starts = np.sort(rng.choice(np.arange(1, width), size=runs - 1, replace=False))
        bounds = [0] + [int(v) for v in starts] + [width]
        value = int(rng.integers(0, num_disp))
        level = 0 if rng.random() < 0.5 else 255
        for k in range(runs):
            index[y, bounds[k] : bounds[k + 1]] = value
            luma[y, bounds[k] : bounds[k + 1]] = level
            value = (value + int(rng.integers(1, num_disp))) % num_disp
            level = 255 - level
    return luma, index


def make_frame(rng, height, width, num_disp, cfg, style):
    if style in ("budget", "columns"):
        luma, index = budget_rows(rng, height, width, num_disp)
        if style == "columns":
            # Rows share luma and indices in blocks, so vertical arms grow long
            repeat = rng.integers(0, 2, size=height).astype(bool)
            for y in range(1, height):
                if repeat[y]:
                    luma[y] = luma[y - 1]
                    index[y] = index[y - 1]
        ok = rng.random((height, width)) < 0.95
        cfg["arm_thr"] = int(rng.integers(0, 60))
        return finish_frame(rng, height, width, num_disp, cfg, luma, index, ok)
    luma_style = {"random": "random", "flat": "flat", "ties": "flat"}.get(style, "steps")
    luma = make_luma(rng, height, width, luma_style)
    index = make_index(rng, height, width, num_disp, style)
    valid_rate = {"sparse": 0.15, "invalid": 0.0}.get(style, 0.8)
    ok = rng.random((height, width)) < valid_rate
    return finish_frame(rng, height, width, num_disp, cfg, luma, index, ok)


def finish_frame(rng, height, width, num_disp, cfg, luma, index, ok):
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
    styles = ["steps", "budget", "ties", "columns", "flat", "budget", "invalid", "random", "columns",
              "sparse"]
    thresholds = [20, 0, 255, 8, 40]
    os.makedirs(args.out, exist_ok=True)
    overflow_total = 0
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
            words, overflows = refine_frame(frame, cfg, args.disp)
            overflow_total += overflows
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
    with open(os.path.join(args.out, "overflow.hex"), "w") as overflow_file:
        overflow_file.write(f"{overflow_total:08x}\n")


if __name__ == "__main__":
    main()
