#!/usr/bin/env python3
"""Disparity quality of the reference model on the requirement scenes at full size."""

import argparse
import json
import os
import sys
import time
from concurrent.futures import ProcessPoolExecutor

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import gsn_input, gsn_match, gsn_out, gsn_rect, gsn_refine  # noqa: E402
from model.gsn_regs import REGISTERS, default_bank  # noqa: E402
from scenes import gsn_quality, gsn_scene  # noqa: E402

GOOD_SHARE_TARGET = 0.95
RMS_TARGET = 0.25
RMS_SCENES = ("slanted",)
STRIP_ROWS = 64
TUNED = ("P1", "P2", "EDGE_THRESHOLD", "UNIQUENESS", "LRC_TOLERANCE", "ARM_THRESHOLD")


def _path_strip(cost, edges, path, bank, above):
    """Lr of one path over a strip of rows, continuing from the row above the strip.

    The row above is put in front of the strip as row 0, where the model's own
    recurrence takes it unchanged as the first row, and dropped afterwards.
    """
    if above is None or path == gsn_match.PATH_LEFT:
        return gsn_match.path_cost(cost, edges, path, bank.p1, bank.p2)
    cost = np.concatenate([above[None], cost])
    edges = np.concatenate([edges[:, :1], edges], axis=1)
    return gsn_match.path_cost(cost, edges, path, bank.p1, bank.p2)[1:]


def process_frame_strips(left_raw, right_raw, bank, num_disp, grids=None, vertical_vote=True,
                         strip_rows=STRIP_ROWS):
    """The words of process_frame, with the cost volume held one strip of rows at a time.

    Census, edges, rectification and refinement work on the whole frame as in
    the model. Only the costs, the paths, selection and the checks go strip by
    strip, so the memory is that of strip_rows rows of the volume.
    """
    height, width = left_raw.shape
    left = gsn_input.align(left_raw, bank.input_bits)
    right = gsn_input.align(right_raw, bank.input_bits)

    # rectification
    if bank.rect_en:
        left, right, flags, _ = gsn_rect.rectify_pair(left, right, grids[0], grids[1])
    else:
        flags = np.zeros((height, width), dtype=bool)
    luma8 = left >> 4

    # matching, strip by strip
    left_sig = gsn_match.census(left)
    right_sig = gsn_match.census(right)
    edges = gsn_match.edge_flags(left, bank.edge_threshold)
    disparity = np.zeros((height, width), dtype=np.int32)
    valid = np.zeros((height, width), dtype=bool)
    dstar = np.zeros((height, width), dtype=np.int32)
    confidence = np.zeros((height, width), dtype=np.int32)
    last_rows = {}
    for top in range(0, height, strip_rows):
        rows = slice(top, min(top + strip_rows, height))
        cost = gsn_match.costs(left_sig[rows], right_sig[rows], num_disp, bank.search_offset)
        total = np.zeros_like(cost)
        for path in range(4):
            if bank.path_en >> path & 1:
                path_cost = _path_strip(cost, edges[:, rows], path, bank, last_rows.get(path))
                last_rows[path] = path_cost[-1].copy()
                total += path_cost
        selection = gsn_match.select(total, bank)
        d_right = gsn_match.right_view(total, bank.search_offset)
        checked = gsn_match.check_and_confidence(selection, d_right, flags[rows], bank)
        disparity[rows], valid[rows], dstar[rows], confidence[rows] = checked

    # refinement
    overflows = 0
    if bank.refine_en:
        disparity, overflows, _ = gsn_refine.refine(disparity, valid, dstar, luma8, bank, num_disp,
                                                    vertical=vertical_vote)
    return gsn_out.output_words(disparity, confidence, luma8), overflows


def scene_inputs(kind, misaligned, width, height, num_disp, seed, input_bits=8):
    scene, grids = gsn_scene.requirement_scene(kind, width, height, num_disp, seed, misaligned)
    left = gsn_scene.quantize(scene.left, input_bits)
    right = gsn_scene.quantize(scene.right, input_bits)
    return scene, grids, left, right


def score(words, scene, bank, num_disp):
    mask = gsn_quality.evaluation_mask(scene.truth, scene.occluded, bank.search_offset, num_disp)
    result = gsn_quality.quality(words, scene.truth, mask)
    result["occluded_share"] = float(scene.occluded.mean())
    return result


def run_scene(job):
    """One scene: (name, kind, misaligned, size, registers, seed, vertical, strip) -> result dict."""
    name, kind, misaligned, (width, height, num_disp), registers, seed, vertical, strip = job
    start = time.time()
    scene, grids, left, right = scene_inputs(kind, misaligned, width, height, num_disp, seed)
    if misaligned:
        registers = dict(registers, ENABLE=REGISTERS["ENABLE"][3] | 1)
    bank = default_bank(width, height, num_disp, **registers)
    words, overflows = process_frame_strips(left, right, bank, num_disp, grids, vertical, strip)
    result = score(words, scene, bank, num_disp)
    result.update(name=name, kind=kind, misaligned=misaligned, run_overflows=overflows,
                  seconds=round(time.time() - start, 1))
    return result


def targets_met(result):
    met = result["good_share"] >= GOOD_SHARE_TARGET
    if result["kind"] in RMS_SCENES:
        met &= result["rms"] <= RMS_TARGET
    return met


def table(results):
    lines = ["| Scene | Pixels scored | Within 1 | Invalid | RMS (pixel) | Run overflows | Targets |",
             "|---|---|---|---|---|---|---|"]
    for result in results:
        rms_target = f" (at most {RMS_TARGET})" if result["kind"] in RMS_SCENES else ""
        lines.append(f"| {result['name']} | {result['pixels']} | {100 * result['good_share']:.2f}% | "
                     f"{100 * result['invalid_share']:.2f}% | {result['rms']:.3f}{rms_target} | "
                     f"{result['run_overflows']} | {'met' if targets_met(result) else 'MISSED'} |")
    return "\n".join(lines)


def parse_registers(pairs):
    registers = {}
    for pair in pairs:
        name, _, value = pair.partition("=")
        if name not in TUNED:
            raise SystemExit(f"--set takes one of {', '.join(TUNED)}, not {name}")
        registers[name] = int(value, 0)
    return registers


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir", help="folder for results.json and table.txt")
    parser.add_argument("--size", default="1920x1200x128", help="W x H x D")
    parser.add_argument("--scenes", default=",".join(gsn_scene.REQUIREMENT_SCENES))
    parser.add_argument("--aligned-only", action="store_true")
    parser.add_argument("--set", action="append", default=[], metavar="NAME=VALUE",
                        help="register value other than its reset value")
    parser.add_argument("--horizontal-only", action="store_true",
                        help="final vote is the horizontal vote")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--strip", type=int, default=STRIP_ROWS)
    args = parser.parse_args()

    size = tuple(int(part) for part in args.size.split("x"))
    registers = parse_registers(args.set)
    jobs = []
    for kind in args.scenes.split(","):
        for misaligned in (False,) if args.aligned_only else (False, True):
            name = kind + ("_misaligned" if misaligned else "")
            jobs.append((name, kind, misaligned, size, registers, args.seed,
                         not args.horizontal_only, args.strip))
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(run_scene, jobs))

    os.makedirs(args.outdir, exist_ok=True)
    summary = dict(size=size, registers=registers, vertical_vote=not args.horizontal_only,
                   seed=args.seed, results=results)
    with open(os.path.join(args.outdir, "results.json"), "w") as out:
        json.dump(summary, out, indent=1)
    text = table(results)
    with open(os.path.join(args.outdir, "table.txt"), "w") as out:
        out.write(text + "\n")
    print(f"W x H x D = {' x '.join(map(str, size))}, vertical vote "
          f"{'off' if args.horizontal_only else 'on'}, registers other than reset: "
          f"{registers or 'none'}")
    print(text)
    missed = [result["name"] for result in results if not targets_met(result)]
    print(f"missed: {', '.join(missed)}" if missed else "every target met")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
