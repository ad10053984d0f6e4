#!/usr/bin/env python3
"""Named testbench cases; run to write every case under one folder."""

import argparse
import fnmatch
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import caselib  # noqa: E402
from caselib import TODAY_ENABLE, Case  # noqa: E402
from model import gsn_rect  # noqa: E402
from model.gsn_regs import enable_word  # noqa: E402
from scenes.gsn_scene import SceneBuilder, misalignment  # noqa: E402
from cases_quality import QUALITY_CASES  # noqa: E402

CASES = {}

FUTURE_ENABLE = enable_word(path_en=0xF)
MAP_BASE = 0x00100000
MAP_BASE_B = 0x00180000
GRID_BASE_L = 0x00200000
GRID_BASE_R = 0x00201000


def named(name):
    def register(function):
        CASES[name] = function
        return function
    return register


# scenes
def builder(case, seed, offset=0, **kwargs):
    return SceneBuilder(case.width, case.height, seed=seed,
                        max_disparity=offset + case.num_disp + 16, **kwargs)


def random_scene(case, seed, offset=0):
    """A slanted background with a nearer block over part of it."""
    width, height, disp = case.width, case.height, case.num_disp
    low = offset + 1 + 0.2 * disp
    slope = 0.25 * disp / width
    scene = builder(case, seed, offset).plane(low, slope_x=slope)
    scene.step(offset + disp - 2, width // 3, width // 3 + max(width // 4, 12), height // 5,
               height - height // 5)
    return scene.build()


def plane_scene(case, seed, disparity, offset=0):
    return builder(case, seed, offset).plane(disparity).build()


def steps_scene(case, seed, offset=0):
    width, height, disp = case.width, case.height, case.num_disp
    scene = builder(case, seed, offset).plane(offset + 2)
    scene.step(offset + disp // 2, width // 6, width // 2, 2, height - 2)
    scene.step(offset + disp - 2, width // 2, width - width // 6, height // 3, height)
    return scene.build()


def slanted_scene(case, seed, offset=0):
    width, height, disp = case.width, case.height, case.num_disp
    return builder(case, seed, offset).plane(offset + 1.5, slope_x=(disp - 4) / width,
                                              slope_y=0.5 / height).build()


def flat_scene(case, level=0.5):
    return builder(case, 0).plane(3, flat=level).build()


def today(case, **registers):
    values = dict(ENABLE=TODAY_ENABLE)
    values.update(registers)
    case.configure(**values)
    case.go()


# registers
@named("regs")
def regs_case(seed):
    case = Case("regs", "Reset values, read-only and unmapped addresses, strobes, masks, W1C and counter "
                "clears; no frames.")
    case.wait(4)
    for name in ("ID", "SIZE", "DISP", "ENABLE", "INPUT_BITS", "GRID_BASE_L", "GRID_BASE_R", "MAP_BASE",
                 "PREV_MAP_BASE", "P1", "P2", "EDGE_THRESHOLD", "SEARCH_OFFSET", "UNIQUENESS",
                 "LRC_TOLERANCE", "TEMPORAL_BONUS", "TEMPORAL_LUMA_THRESHOLD", "ARM_THRESHOLD",
                 "IRQ_STATUS", "IRQ_ENABLE", "ERROR_STATUS", "STATUS", "FRAME_COUNT", "MAX_ROW_LAG",
                 "GRID_UNDERRUNS", "PREV_UNDERRUNS", "RUN_OVERFLOWS", "MAP_DROPS"):
        case.read(name)
    for address in (0x00C, 0x01C, 0x054, 0x05C, 0x06C, 0x08C, 0x0FC, 0xFFC):
        case.read(address)
        case.write(address, 0xFFFFFFFF)
    case.write("ID", 0)
    case.write("SIZE", 0)
    case.write("STATUS", 0xF)
    case.read("ID")
    case.read("SIZE")
    case.read(0x016)
    case.write("ENABLE", 0x00000500, 0b0010)
    case.read("ENABLE")
    case.write("ENABLE", 0xFFFFFFFF, 0b0001)
    case.read("ENABLE")
    case.write("ENABLE", 0xFFFFFFFF, 0b1100)
    case.read("ENABLE")
    case.write("MAP_BASE", 0x123456FF)
    case.read("MAP_BASE")
    case.write("GRID_BASE_R", 0xFFFFFFFF, 0b0001)
    case.read("GRID_BASE_R")
    case.write("TEMPORAL_BONUS", 0xFF)
    case.read("TEMPORAL_BONUS")
    case.write("P1", 0x1FF)
    case.read("P1")
    case.write("SEARCH_OFFSET", 0xFFFF)
    case.read("SEARCH_OFFSET")
    case.write("INPUT_BITS", 0xFF)
    case.read("INPUT_BITS")
    case.write("IRQ_ENABLE", 0xFFFFFFFF)
    case.read("IRQ_ENABLE")
    case.write("ERROR_STATUS", 0xFFFFFFFF)
    case.read("ERROR_STATUS")
    for name in ("FRAME_COUNT", "MAX_ROW_LAG", "GRID_UNDERRUNS", "PREV_UNDERRUNS", "RUN_OVERFLOWS",
                 "MAP_DROPS"):
        case.write(name, 0x12345678, 0)
        case.read(name)
    case.go()
    case.read("STATUS")
    case.stop()
    case.read("STATUS")
    case.write("IRQ_ENABLE", 0)
    return case


# scenes and features
@named("random_texture")
def random_texture(seed):
    case = Case("random_texture", "Random texture over a slanted plane with a nearer block, default "
                "settings of today's features.")
    today(case)
    for k in range(2):
        case.add_scene(random_scene(case, seed + k))
    return case


@named("planes")
def planes(seed):
    case = Case("planes", "Fronto-parallel planes at disparity 2, 7 and 13, one per frame.")
    today(case)
    for k, disparity in enumerate((2, 7, 13)):
        case.add_scene(plane_scene(case, seed + k, disparity))
    return case


@named("steps")
def steps(seed):
    case = Case("steps", "Two occluding steps in front of a plane.")
    today(case)
    case.add_scene(steps_scene(case, seed))
    case.add_scene(steps_scene(case, seed + 1))
    return case


@named("slanted")
def slanted(seed):
    case = Case("slanted", "One plane slanted in x and y, disparity 1.5 to 13.5.")
    today(case)
    case.add_scene(slanted_scene(case, seed))
    return case


@named("offset_mid")
def offset_mid(seed):
    case = Case("offset_mid", "SEARCH_OFFSET 24 with the scene at disparity 25 to 38.")
    today(case, SEARCH_OFFSET=24)
    case.add_scene(random_scene(case, seed, offset=24))
    case.add_scene(plane_scene(case, seed + 1, 31, offset=24))
    return case


@named("offset_width")
def offset_width(seed):
    case = Case("offset_width", "SEARCH_OFFSET equal to W: no candidate is valid, every word is invalid.")
    today(case, SEARCH_OFFSET=64)
    case.add_scene(random_scene(case, seed))
    return case


@named("offset_clamp")
def offset_clamp(seed):
    case = Case("offset_clamp", "SEARCH_OFFSET 0xFFF clamps to 4095 - D; every word is invalid. "
                "The shadow register keeps 0xFFF.")
    today(case, SEARCH_OFFSET=0xFFF)
    case.read("SEARCH_OFFSET")
    case.add_scene(random_scene(case, seed))
    return case


@named("textureless")
def textureless(seed):
    case = Case("textureless", "Flat images: every cost is 0 and the lowest valid disparity wins.")
    today(case)
    case.add_scene(flat_scene(case, 0.5))
    case.add_scene(flat_scene(case, 0.2))
    return case


@named("no_paths")
def no_paths(seed):
    case = Case("no_paths", "PATH_EN = 0: every sum is 0, all candidates tie and the lowest valid wins.")
    today(case, ENABLE=enable_word(path_en=0))
    case.add_scene(random_scene(case, seed))
    return case


@named("odd_height")
def odd_height(seed):
    case = Case("odd_height", "H = 25.", height=25)
    today(case)
    case.add_scene(random_scene(case, seed))
    case.add_scene(steps_scene(case, seed + 1))
    return case


def feature_case(name, description, enable=None, **registers):
    @named(name)
    def make(seed):
        case = Case(name, description)
        values = dict(registers)
        if enable is not None:
            values["ENABLE"] = enable
        today(case, **values)
        case.add_scene(random_scene(case, seed))
        case.add_scene(steps_scene(case, seed + 1))
        return case
    return make


feature_case("uniq_off", "Uniqueness check off.", enable_word(path_en=0xF, uniq=False))
feature_case("uniq_strict", "UNIQUENESS 96 invalidates many pixels.", UNIQUENESS=96)
feature_case("lrc_off", "Left-right check off.", enable_word(path_en=0xF, lrc=False))
feature_case("lrc_tolerance0", "LRC_TOLERANCE 0.", LRC_TOLERANCE=0)
feature_case("subpix_off", "Subpixel fit off.", enable_word(path_en=0xF, subpix=False))
feature_case("refine_off", "Refinement off.", enable_word(path_en=0xF, refine=False))
feature_case("checks_off", "Uniqueness, left-right check, refinement and subpixel fit all off.",
             enable_word(path_en=0xF, uniq=False, lrc=False, refine=False, subpix=False))
feature_case("p1_above_p2", "P1 200 and P2 100: P1 clamps to 100.", P1=200, P2=100)
feature_case("penalty_max", "P1 = P2 = 255: both clamp to 193.", P1=255, P2=255)
feature_case("penalty_zero", "P1 = P2 = 0.", P1=0, P2=0)
feature_case("edge_low", "EDGE_THRESHOLD 64 lowers P2 at most pixels.", EDGE_THRESHOLD=64)
feature_case("arm_wide", "ARM_THRESHOLD 255 gives full arms.", ARM_THRESHOLD=255)
feature_case("arm_zero", "ARM_THRESHOLD 0.", ARM_THRESHOLD=0)


def bits_case(name, description, written, bits):
    @named(name)
    def make(seed):
        case = Case(name, description)
        today(case, INPUT_BITS=written)
        case.add_scene(random_scene(case, seed), bits=bits, garbage=True, seed=seed)
        case.add_scene(steps_scene(case, seed + 1), bits=bits, garbage=True, seed=seed + 1)
        return case
    return make


bits_case("input_bits_10", "10-bit input with noise in tdata bits 15:10.", 10, 10)
bits_case("input_bits_12", "12-bit input with noise in tdata bits 15:12.", 12, 12)
bits_case("input_bits_9", "9-bit input with noise in tdata bits 15:9.", 9, 9)
bits_case("input_bits_11", "11-bit input with noise in tdata bits 15:11.", 11, 11)
bits_case("input_bits_8_noise", "8-bit input with noise in tdata bits 15:8.", 8, 8)
bits_case("input_bits_low", "INPUT_BITS 3 clamps to 8.", 3, 8)
bits_case("input_bits_high", "INPUT_BITS 15 clamps to 12.", 15, 12)


# frames and settings
@named("shadow_mid_frame")
def shadow_mid_frame(seed):
    case = Case("shadow_mid_frame", "Shadow writes during frame 0 without GO leave frame 1 alone; "
                "GO during frame 1 commits them for frame 2.")
    today(case)
    half = case.frame_period // 2
    case.wait_until(case.frame_start(0) + half)
    case.configure(ENABLE=enable_word(path_en=0xF, subpix=False), P1=40, P2=60, UNIQUENESS=64)
    case.wait_until(case.frame_start(1) + half)
    case.go()
    for k in range(3):
        case.add_scene(random_scene(case, seed))
    return case


@named("commit_during_drain")
def commit_during_drain(seed):
    case = Case("commit_during_drain", "Back-to-back frames; GO commits new settings just after frame 2 "
                "is accepted, while frame 1 still drains: frames 1 and 2 keep the old set, frame 3 takes "
                "the new one.", frame_blank=0)
    today(case)
    case.wait_until(case.frame_start(2) + 300)
    case.configure(ENABLE=enable_word(path_en=0xF, refine=False), P1=30, P2=90, SEARCH_OFFSET=2)
    case.go()
    for k in range(4):
        case.add_scene(random_scene(case, seed + k))
    return case


@named("go_late")
def go_late(seed):
    case = Case("go_late", "GO is first set during frame 0: frame 0 is discarded, frames 1 and 2 run.")
    case.configure(ENABLE=TODAY_ENABLE)
    case.wait_until(case.frame_start(0) + case.frame_period // 2)
    case.go()
    for k in range(3):
        case.add_scene(random_scene(case, seed + k))
    return case


@named("go_clear")
def go_clear(seed):
    case = Case("go_clear", "GO is cleared during frame 1: frame 1 still completes, frame 2 is discarded.")
    today(case)
    case.wait_until(case.frame_start(1) + case.frame_period // 2)
    case.stop()
    for k in range(3):
        case.add_scene(random_scene(case, seed + k))
    return case


@named("back_to_back")
def back_to_back(seed):
    case = Case("back_to_back", "Four frames with no vertical blanking.", frame_blank=0)
    today(case)
    for k in range(4):
        case.add_scene(random_scene(case, seed + k))
    return case


@named("rate_max")
def rate_max(seed):
    case = Case("rate_max", "Input at one pair every 2 cycles with 128 cycles of line blanking and no "
                "frame blanking; tready must stay high.", line_blank=128, frame_blank=0)
    today(case)
    for k in range(3):
        case.add_scene(random_scene(case, seed + k))
    return case


def backpressure_case(name, percent, frame_blank, check_tready):
    @named(name)
    def make(seed):
        case = Case(name, f"m_axis_out_tready high {percent}% of cycles.", out_ready_pct=percent,
                    out_ready_seed=seed + 7, check_lag=0, check_tready=check_tready,
                    check_hold=1, frame_blank=frame_blank)
        case.done_slack = int(case.width * case.height * 2 * 100 / percent) + 500
        today(case)
        for k in range(3):
            case.add_scene(random_scene(case, seed + k))
        return case
    return make


backpressure_case("backpressure", 50, 2000, 1)
backpressure_case("backpressure_heavy", 15, 12000, 0)


@named("right_skew")
def right_skew(seed):
    case = Case("right_skew", "The right eye lags by 600 cycles.", right_skew=600)
    today(case)
    for k in range(2):
        case.add_scene(random_scene(case, seed + k))
    return case


@named("frame_skipped")
def frame_skipped(seed):
    case = Case("frame_skipped", "H = 8 frames back to back arrive faster than they finish: frames "
                "that find two in flight are skipped.", height=8, line_blank=128, frame_blank=0)
    today(case)
    for k in range(8):
        case.add_scene(random_scene(case, seed + k))
    return case


@named("map")
def map_case(seed):
    case = Case("map", "Map writes at MAP_BASE.", map_base=MAP_BASE)
    today(case, ENABLE=enable_word(path_en=0xF, map_en=True), MAP_BASE=MAP_BASE)
    for k in range(2):
        case.add_scene(random_scene(case, seed + k))
    return case


@named("map_double_buffer")
def map_double_buffer(seed):
    case = Case("map_double_buffer", "A frame loop alternating MAP_BASE between two buffers, committed "
                "during the previous frame; write ready 60%.", map_base=MAP_BASE, axi_wr_ready_pct=60,
                axi_seed=seed + 3)
    today(case, ENABLE=enable_word(path_en=0xF, map_en=True), MAP_BASE=MAP_BASE)
    for k in range(3):
        case.wait_until(case.frame_start(k) + case.frame_period // 2)
        case.write("MAP_BASE", MAP_BASE_B if k % 2 == 0 else MAP_BASE)
        case.go()
    for k in range(4):
        case.add_scene(random_scene(case, seed + k))
    return case


@named("reset_between_frames")
def reset_between_frames(seed):
    case = Case("reset_between_frames", "One frame, a reset, new settings and two more frames.")
    today(case, IRQ_ENABLE=1)
    case.add_scene(random_scene(case, seed))
    case.idle(12000)
    case.wait_frame(1)
    case.wait(300)
    case.read("FRAME_COUNT")
    case.reset(16)
    for name in ("FRAME_COUNT", "ENABLE", "P1", "IRQ_STATUS", "IRQ_ENABLE", "STATUS"):
        case.read(name)
    case.configure(ENABLE=enable_word(path_en=0xF, subpix=False), P1=20)
    case.go()
    case.add_scene(random_scene(case, seed + 1))
    case.add_scene(random_scene(case, seed + 2))
    return case


@named("irq")
def irq(seed):
    case = Case("irq", "Both interrupt lines, W1C clears, and an error in frame 2.", check_tready=0)
    today(case, IRQ_ENABLE=3)
    case.wait_irq("done")
    case.read("IRQ_STATUS")
    case.write("IRQ_STATUS", 1)
    case.read("IRQ_STATUS")
    case.wait_irq("error")
    case.read("ERROR_STATUS")
    case.write("ERROR_STATUS", 1)
    case.read("ERROR_STATUS")
    case.read("IRQ_STATUS")
    case.write("IRQ_STATUS", 2)
    case.read("IRQ_STATUS")
    case.wait_irq("done")
    case.read("IRQ_STATUS")
    for k in range(3):
        edits = (caselib.short_line(2, 50), None) if k == 2 else (None, None)
        # A textured scene overflows the run budget at 64 columns and raises
        # RUN_OVERFLOW in every frame, so the only error here is the short line.
        case.add_scene(flat_scene(case, 0.3 + 0.2 * k), edits=edits)
    return case


# framing errors
ERRORS = {
    "short_line": (lambda case: caselib.short_line(5, 40), "line 5 of frame 1 has 40 pixels"),
    "first_line_short": (lambda case: caselib.short_line(0, 1), "line 0 of frame 1 has one pixel"),
    "long_line": (lambda case: caselib.long_line(7, 9), "line 7 of frame 1 has 9 extra pixels"),
    "short_frame": (lambda case: caselib.drop_lines(2), "frame 1 has 2 lines less"),
    "long_frame": (lambda case: caselib.extra_lines(1), "frame 1 has an extra line"),
    "last_line_no_tlast": (lambda case: caselib.drop_tlast(case.height - 1), "the last line of frame 1 "
                           "has no tlast"),
    "mid_line_no_tlast": (lambda case: caselib.drop_tlast(10), "line 10 of frame 1 has no tlast"),
    "sof_mid_line": (lambda case: caselib.truncate(12, 30), "frame 1 stops after 30 pixels of line 12"),
    "missing_tuser": (lambda case: caselib.drop_tuser(), "frame 1 has no tuser"),
}


def error_case(name, eye, key):
    make_edit, what = ERRORS[key]

    @named(name)
    def make(seed):
        pads = key in ("short_line", "first_line_short", "short_frame", "mid_line_no_tlast",
                       "sof_mid_line")
        case = Case(name, f"On the {('left', 'right')[eye]} eye {what}.", check_lag=0,
                    check_tready=0 if pads else 1)
        today(case)
        for k in range(3):
            edits = [None, None]
            if k == 1:
                edits[eye] = make_edit(case)
            case.add_scene(random_scene(case, seed + k), edits=tuple(edits))
        return case
    return make


for _eye, _side in enumerate("lr"):
    for _key in ERRORS:
        error_case(f"err_{_side}_{_key}", _eye, _key)


# full width
@named("full_width")
def full_width(seed):
    case = Case("full_width", "1920 x 32 with D = 128 at the full input rate.", width=1920, height=32,
                num_disp=128, frame_blank=0)
    today(case)
    case.add_scene(random_scene(case, seed))
    case.add_scene(steps_scene(case, seed + 1))
    return case


# features the RTL does not have yet
@named("paths_all_future")
def paths_all_future(seed):
    case = Case("paths_all_future", "All four aggregation paths (needs the three upper paths).",
                future=True)
    today(case, ENABLE=FUTURE_ENABLE)
    case.add_scene(random_scene(case, seed))
    case.add_scene(steps_scene(case, seed + 1))
    return case


@named("vertical_vote_future")
def vertical_vote_future(seed):
    case = Case("vertical_vote_future", "Refinement with the vertical vote and the run budget (needs the "
                "vertical pass).", future=True)
    today(case)
    case.add_scene(random_scene(case, seed))
    case.add_scene(steps_scene(case, seed + 1))
    case.add_scene(slanted_scene(case, seed + 2))
    return case


@named("vertical_vote_planes_future")
def vertical_vote_planes_future(seed):
    case = Case("vertical_vote_planes_future", "The vertical vote on plain planes, where most rows fit "
                "their run budget (needs the vertical pass).", future=True)
    today(case)
    for k, disparity in enumerate((3, 9)):
        case.add_scene(plane_scene(case, seed + k, disparity))
    return case


def grids(case, node_shift_rows):
    left, right, shift = misalignment(case.width, case.height, node_shift_rows)
    case.memory.update(gsn_rect.grid_memory(left, GRID_BASE_L, case.width))
    case.memory.update(gsn_rect.grid_memory(right, GRID_BASE_R, case.width))
    return shift


@named("rect_identity_future")
def rect_identity_future(seed):
    case = Case("rect_identity_future", "RECT_EN with identity grids in memory (needs the rectifier).",
                future=True)
    grids(case, 0.0)
    today(case, ENABLE=enable_word(path_en=0xF, rect=True), GRID_BASE_L=GRID_BASE_L,
          GRID_BASE_R=GRID_BASE_R)
    # The output alone cannot tell identity grids from no grids, so the grid reads are required too
    case.cfg["min_read_bursts"] = 2
    case.add_scene(random_scene(case, seed))
    return case


@named("rect_misaligned_future")
def rect_misaligned_future(seed):
    case = Case("rect_misaligned_future", "The right eye is 2.5 to 4 rows low; its grid corrects it "
                "(needs the rectifier).", future=True, check_lag=0)
    shift = grids(case, np.array([2.5, 3.25, 4.0]))
    today(case, ENABLE=enable_word(path_en=0xF, rect=True), GRID_BASE_L=GRID_BASE_L,
          GRID_BASE_R=GRID_BASE_R)
    for k in range(2):
        scene = builder(case, seed + k)
        scene.plane(4.0, slope_x=0.05).step(12, 20, 40, 4, 20)
        case.add_scene(scene.build(right_shift=shift))
    return case


@named("temporal_future")
def temporal_future(seed):
    case = Case("temporal_future", "Temporal bonus from the previous map, which is this map's own "
                "buffer (needs the temporal bonus and the previous-map reads).", future=True,
                map_base=MAP_BASE)
    for y in range(case.height):
        for x in range(case.width):
            case.memory[MAP_BASE + y * case.cfg["map_pitch"] + 4 * x] = 0x0000FFFF
    today(case, ENABLE=enable_word(path_en=0xF, temporal=True, map_en=True), MAP_BASE=MAP_BASE,
          PREV_MAP_BASE=MAP_BASE, TEMPORAL_BONUS=20)
    for k in range(3):
        case.add_scene(random_scene(case, seed), seed=seed + k, noise=1.5)
    return case


@named("full_width_future")
def full_width_future(seed):
    case = Case("full_width_future", "1920 x 32 with D = 128, all paths and the vertical vote.",
                width=1920, height=32, num_disp=128, frame_blank=0, future=True)
    today(case, ENABLE=FUTURE_ENABLE)
    case.add_scene(random_scene(case, seed))
    return case


CASES.update(QUALITY_CASES)


def names(pattern="*", future=True):
    return [name for name in CASES
            if fnmatch.fnmatch(name, pattern) and (future or not name.endswith("_future"))]


def make(name, outdir, seed=1):
    if name not in CASES:
        raise KeyError(f"unknown case {name}")
    return CASES[name](seed).build(outdir)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outroot", nargs="?", default="build/cases")
    parser.add_argument("--only", default="*", help="glob of case names")
    parser.add_argument("--no-future", action="store_true", help="leave out the *_future cases")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--list", action="store_true")
    args = parser.parse_args()
    selected = names(args.only, not args.no_future)
    if args.list:
        for name in selected:
            print(name)
        return 0
    if not selected:
        print(f"no case matches {args.only}", file=sys.stderr)
        return 1
    for name in selected:
        start = time.time()
        info = make(name, os.path.join(args.outroot, name), args.seed)
        print(f"{name}: {info['frames_in']} in, {info['frames_out']} out, "
              f"errors {','.join(info['errors']) or '-'} ({time.time() - start:.1f} s)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
