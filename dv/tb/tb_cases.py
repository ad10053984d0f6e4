#!/usr/bin/env python3
"""Top-level cases that need testbench settings beyond the reference model's."""

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "cases"))

from caselib import Case  # noqa: E402
from cases import GRID_BASE_L, GRID_BASE_R, grids, random_scene, steps_scene, today  # noqa: E402
from model.gsn_regs import ADDRESS, enable_word  # noqa: E402

MAP_A = 0x00100000
MAP_B = 0x00140000
MAP_C = 0x00180000
MAP_ENABLE = enable_word(path_en=0xF, map_en=True)
AXI_READ = 1 << 10
AXI_WRITE = 1 << 11
MAP_DROP = 1 << 12

CASES = {}


def case(name):
    def register(function):
        CASES[name] = function
        return function
    return register


# edits of a written case
def add_config(outdir, **values):
    with open(os.path.join(outdir, "case.cfg"), "a") as out:
        for key, value in values.items():
            out.write(f"{key} {int(value)}\n")


def edit_status(outdir, changes):
    """changes: register name -> (set bits, mask) or None to drop the check."""
    path = os.path.join(outdir, "expected_status.txt")
    with open(path) as source:
        lines = source.read().split("\n")
    by_address = {ADDRESS[name]: name for name in changes}
    kept = []
    for line in lines:
        fields = line.split()
        if not fields:
            continue
        address = int(fields[1], 16)
        if address in by_address:
            change = changes[by_address[address]]
            if change is None:
                continue
            bits, mask = change
            fields[2] = f"{int(fields[2], 16) | bits:08x}"
            fields[3] = f"{mask:08x}"
        kept.append(" ".join(fields))
    with open(path, "w") as out:
        out.write("\n".join(kept) + "\n")


def split_map(outdir, low, high):
    """Words in [low, high) may be missing, because a reset cuts the frame that writes them."""
    path = os.path.join(outdir, "expected_map.txt")
    with open(path) as source:
        rows = [line.split() for line in source if line.strip()]
    full = [row for row in rows if not low <= int(row[0], 16) < high]
    part = [row for row in rows if low <= int(row[0], 16) < high]
    with open(path, "w") as out:
        out.write("".join(f"{a} {w}\n" for a, w in full))
    with open(os.path.join(outdir, "expected_map_partial.txt"), "w") as out:
        out.write("".join(f"{a} {w}\n" for a, w in part))


def move_reset(outdir, earlier):
    """The RESET comes earlier, and the frame it cuts never completes."""
    path = os.path.join(outdir, "apb.txt")
    with open(path) as source:
        lines = source.read().split("\n")
    reset = next(k for k, line in enumerate(lines) if line.startswith("RESET"))
    fields = lines[reset - 1].split()
    if fields[0] != "WAIT" or int(fields[1]) <= earlier:
        raise RuntimeError("no WAIT long enough before the RESET")
    lines[reset - 1] = f"WAIT {int(fields[1]) - earlier}"
    for k in range(reset + 1, len(lines)):
        fields = lines[k].split()
        if fields and fields[0] == "WAITFRAME":
            lines[k] = f"WAITFRAME {int(fields[1]) - 1}"
    with open(path, "w") as out:
        out.write("\n".join(lines))


# cases
@case("shadow_split")
def shadow_split(seed, outdir):
    c = Case("shadow_split", "ENABLE is written before the start of frame 1 and P1, P2 after it; "
             "frame 1 keeps the set committed first, and the GO after the second write gives frame 2 "
             "both.")
    today(c)
    c.wait_until(c.frame_start(1) - 1000)
    c.write("ENABLE", enable_word(path_en=0xF, subpix=False))
    c.wait_until(c.frame_start(1) + 1000)
    c.configure(P1=40, P2=60)
    c.go()
    for k in range(3):
        c.add_scene(random_scene(c, seed + k))
    return c.build(outdir)


@case("reset_mid_frame")
def reset_mid_frame(seed, outdir):
    c = Case("reset_mid_frame", "A reset in the middle of frame 1, while its rows leave and its map "
             "bursts are in flight under write backpressure; frames 2 and 3 run with a new set.",
             map_base=MAP_A, axi_wr_ready_pct=20, axi_seed=seed + 5, check_lag=0, check_tready=0)
    today(c, ENABLE=MAP_ENABLE, MAP_BASE=MAP_A)
    c.wait_until(c.frame_start(0) + c.frame_period // 2)
    c.write("MAP_BASE", MAP_B)
    c.go()
    safe = c.frame_start(2) + 12000 - 3000
    c.wait_until(safe)
    c.reset(16)
    for name in ("FRAME_COUNT", "ENABLE", "MAP_BASE", "STATUS", "ERROR_STATUS"):
        c.read(name)
    c.configure(ENABLE=MAP_ENABLE, MAP_BASE=MAP_C, P1=20)
    c.go()
    c.add_scene(random_scene(c, seed))
    c.add_scene(steps_scene(c, seed + 1))
    c.idle(12000)
    c.add_scene(random_scene(c, seed + 2))
    c.add_scene(steps_scene(c, seed + 3))

    # Place the reset a few words after the first map burst of row 6 of frame 1 has filled,
    # while that burst is still crossing AXI under backpressure.
    frame = c.simulate().output_frames()[1]
    cut = int(frame.deadline[6]) - 2 * (c.width - 1 - 20)
    info = c.build(outdir)
    move_reset(outdir, safe - cut)
    split_map(outdir, MAP_B, MAP_C)
    add_config(outdir, reset_cuts_frame=1)
    return info


@case("map_bresp_error")
def map_bresp_error(seed, outdir):
    c = Case("map_bresp_error", "Write burst 5 of the map gets SLVERR.", map_base=MAP_A)
    today(c, ENABLE=MAP_ENABLE, MAP_BASE=MAP_A)
    for k in range(2):
        c.add_scene(random_scene(c, seed + k))
    info = c.build(outdir)
    add_config(outdir, axi_bresp_error=5)
    edit_status(outdir, {"ERROR_STATUS": (AXI_WRITE, 0xFFFF), "IRQ_STATUS": (2, 0x3)})
    return info


@case("map_drop")
def map_drop(seed, outdir):
    c = Case("map_drop", "Write ready 3% of cycles overflows the write buffer: words are dropped and "
             "counted.", map_base=MAP_A, axi_wr_ready_pct=3, axi_seed=seed + 9)
    c.done_slack = 20000
    today(c, ENABLE=MAP_ENABLE, MAP_BASE=MAP_A)
    c.add_scene(random_scene(c, seed))
    info = c.build(outdir)
    add_config(outdir, map_drops_expected=1)
    edit_status(outdir, {"ERROR_STATUS": (MAP_DROP, 0xFFFF), "IRQ_STATUS": (2, 0x3), "MAP_DROPS": None})
    return info


@case("backpressure_odd")
def backpressure_odd(seed, outdir):
    c = Case("backpressure_odd", "H = 25 under 40% output ready: the last pair has an odd row and "
             "stalls.", height=25, out_ready_pct=40, out_ready_seed=seed + 11, check_lag=0,
             frame_blank=6000)
    c.done_slack = int(c.width * c.height * 2 * 100 / 40) + 500
    today(c)
    for k in range(3):
        c.add_scene(random_scene(c, seed + k))
    return c.build(outdir)


@case("lag_latency400")
def lag_latency400(seed, outdir):
    c = Case("lag_latency400", "Row lag with the output always ready, AXI read latency 400 and the map "
             "on; MAX_ROW_LAG must equal the measured lag.", map_base=MAP_A, axi_rd_latency=400)
    today(c, ENABLE=MAP_ENABLE, MAP_BASE=MAP_A)
    for k in range(3):
        c.add_scene(random_scene(c, seed + k))
    info = c.build(outdir)
    add_config(outdir, lag_register_slack=0)
    return info


@case("burst_full_rate")
def burst_full_rate(seed, outdir):
    c = Case("burst_full_rate", "Lines arrive at one pixel per cycle with W + 128 cycles of blanking, the "
             "same line period as two cycles a pixel; tready must stay high.", pixel_gap=1,
             line_blank=64 + 128, frame_blank=0)
    today(c)
    for k in range(3):
        c.add_scene(random_scene(c, seed + k))
    return c.build(outdir)


@case("no_blanking")
def no_blanking(seed, outdir):
    c = Case("no_blanking", "One pixel per cycle without line or frame blanking, faster than the engine: "
             "the inputs are held back and nothing is lost.", pixel_gap=1, line_blank=0, frame_blank=0,
             check_lag=0, check_tready=0)
    c.done_slack = 20000
    today(c)
    for k in range(2):
        c.add_scene(random_scene(c, seed + k))
    return c.build(outdir)


# A frame of 160 rows wraps the 64-row source cache.
TALL = dict(width=32, height=160, num_disp=8)


@case("tall_rate_max")
def tall_rate_max(seed, outdir):
    c = Case("tall_rate_max", "160 rows at one pair every 2 cycles with 128 cycles of line blanking and "
             "none between frames; tready must stay high.", line_blank=128, frame_blank=0, **TALL)
    today(c)
    for k in range(2):
        c.add_scene(random_scene(c, seed + k))
    return c.build(outdir)


@case("tall_no_blanking")
def tall_no_blanking(seed, outdir):
    c = Case("tall_no_blanking", "160 rows at one pixel per cycle without blanking: the source cache fills "
             "and the inputs are held back.", pixel_gap=1, line_blank=0, frame_blank=0, check_lag=0,
             check_tready=0, **TALL)
    c.done_slack = 50000
    today(c)
    for k in range(2):
        c.add_scene(random_scene(c, seed + k))
    info = c.build(outdir)
    add_config(outdir, expect_input_stall=1)
    return info


def rect_case(name, description, **cfg):
    """Identity grids in memory and RECT_EN: the output is the unrectified one."""
    c = Case(name, description, future=True, vertical_vote=False, **cfg)
    grids(c, 0.0)
    today(c, ENABLE=enable_word(path_en=0xF, rect=True), GRID_BASE_L=GRID_BASE_L, GRID_BASE_R=GRID_BASE_R)
    return c


def grid_bursts(c):
    """Read bursts of one frame: every grid row of both eyes at least once."""
    rows = -(-c.height // 32) + 1
    bursts_per_row = -(-4 * (-(-c.width // 32) + 1) // 64)
    return 2 * rows * bursts_per_row


@case("rect_latency400_future")
def rect_latency400_future(seed, outdir):
    c = rect_case("rect_latency400_future", "Identity grids read at AXI read latency 400 with backpressure "
                  "on AR and R; MAX_ROW_LAG must equal the measured lag (needs the grid reads).",
                  axi_rd_latency=400)
    for k in range(2):
        c.add_scene(random_scene(c, seed + k))
    info = c.build(outdir)
    add_config(outdir, lag_register_slack=0, min_read_bursts=2 * grid_bursts(c), axi_ar_ready_pct=50,
               axi_r_gap_pct=30)
    return info


@case("rect_rresp_error_future")
def rect_rresp_error_future(seed, outdir):
    c = rect_case("rect_rresp_error_future", "The first grid read gets SLVERR; its data is used as returned "
                  "(needs the grid reads).")
    c.add_scene(random_scene(c, seed))
    info = c.build(outdir)
    add_config(outdir, axi_rresp_error=0, min_read_bursts=grid_bursts(c))
    edit_status(outdir, {"ERROR_STATUS": (AXI_READ, 0xFFFF), "IRQ_STATUS": (2, 0x3)})
    return info


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("name", nargs="?")
    parser.add_argument("outdir", nargs="?")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--list", action="store_true")
    args = parser.parse_args()
    if args.list:
        print("\n".join(CASES))
        return 0
    if args.name not in CASES or not args.outdir:
        parser.error(f"NAME is one of {', '.join(CASES)}, and OUTDIR is required")
    info = CASES[args.name](args.seed, args.outdir)
    print(f"{args.name}: {info['frames_in']} frames in, {info['frames_out']} out, errors "
          f"{','.join(info['errors']) or 'none'} -> {args.outdir}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
