#!/usr/bin/env python3
"""Top-level cases that need testbench settings beyond the reference model's."""

import argparse
import os
import re
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "tests", "cases"))

import numpy as np  # noqa: E402

from caselib import LEAD, Case, drop_lines, drop_tuser, join, lines_of  # noqa: E402
from check_case import beat_times, read_config, read_times  # noqa: E402
from cases import GRID_BASE_L, GRID_BASE_R, builder, grids, random_scene, steps_scene, today  # noqa: E402
from model import gsn_input, gsn_model, gsn_out, gsn_pace, gsn_rect, gsn_refine  # noqa: E402
from model.gsn_regs import ADDRESS, enable_word, load_bank, reset_values  # noqa: E402
from scenes.gsn_scene import quantize  # noqa: E402

MAP_A = 0x00100000
MAP_B = 0x00140000
MAP_C = 0x00180000
MAP_ENABLE = enable_word(path_en=0xF, map_en=True)
AXI_READ = 1 << 10
AXI_WRITE = 1 << 11
MAP_DROP = 1 << 12
RECT_ENABLE = enable_word(path_en=0xF, rect=True)
GRID_IDS = 0b0110
PREV_ID = 0b1000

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


def set_status(outdir, name, value):
    path = os.path.join(outdir, "expected_status.txt")
    with open(path) as source:
        lines = [line.split() for line in source if line.strip()]
    for fields in lines:
        if int(fields[1], 16) == ADDRESS[name]:
            fields[2] = f"{value & int(fields[3], 16):08x}"
    with open(path, "w") as out:
        out.write("".join(" ".join(fields) + "\n" for fields in lines))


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


def hold_first_line(cycles):
    """A pause after a frame's first beat, so reads started at its acceptance are in before row 0."""
    def edit(items):
        return [items[0], ("gap", cycles)] + list(items[1:])
    return edit


# Grid reads start at a frame's acceptance, which is its first beat. Held this long
# after it, row 0 completes when every grid burst of a small frame is in, even at
# read latency 400 under AR and R backpressure.
GRID_WAIT = 4000
GRID_WAIT_EDITS = (hold_first_line(GRID_WAIT), hold_first_line(GRID_WAIT))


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
    # The output must be slower than the pacer's two cycles a pixel, or the
    # four-row output buffer takes the last row without holding refinement
    ready_pct = 25
    c = Case("backpressure_odd", f"H = 25 under {ready_pct}% output ready: the last pair has an odd row "
             "and stalls.", height=25, out_ready_pct=ready_pct, out_ready_seed=seed + 11, check_lag=0,
             frame_blank=5600)
    c.done_slack = int(c.width * c.height * 2 * 100 / ready_pct) + 500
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


@case("tall_port_events")
def tall_port_events(seed, outdir):
    # At one pixel per cycle the source cache fills and the rectifier holds the input, so the
    # last beat of every row waits in the framer's FIFO for up to 512 beats. MAX_ROW_LAG must
    # still count from the cycle that beat was taken at the ports, as the testbench does.
    c = Case("tall_port_events", "160 rows at one pixel per cycle without blanking, the inputs held "
             "back at the source cache: MAX_ROW_LAG equals the largest lag measured from the ports.",
             pixel_gap=1, line_blank=0, frame_blank=0, check_tready=0, **TALL)
    c.done_slack = 50000
    today(c)
    for k in range(2):
        c.add_scene(random_scene(c, seed + k))
    info = c.build(outdir)
    add_config(outdir, expect_input_stall=1, lag_register_slack=0, check_lag_limit=0, check_lag_step=0,
               check_lag_rule=0, check_events=1)
    return info


def rect_case(name, description, **cfg):
    """Identity grids in memory and RECT_EN: the output is the unrectified one."""
    c = Case(name, description, future=True, **cfg)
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
        c.add_scene(random_scene(c, seed + k), edits=GRID_WAIT_EDITS)
    info = c.build(outdir)
    add_config(outdir, lag_register_slack=0, min_read_bursts=2 * grid_bursts(c), axi_ar_ready_pct=50,
               axi_r_gap_pct=30)
    return info


# The right eye 2.5 to 4 rows low and its grid that corrects it
MISALIGN = np.array([2.5, 3.25, 4.0])
GRID_BASE_SHIFT_L = 0x00202000
GRID_BASE_SHIFT_R = 0x00203000


def misaligned_case(name, description, **cfg):
    c = Case(name, description, future=True, **cfg)
    # MISALIGN spread over the node columns of any width
    columns = gsn_rect.grid_shape(c.width, c.height)[0]
    c.shift = grids(c, np.linspace(MISALIGN[0], MISALIGN[-1], columns))
    today(c, ENABLE=RECT_ENABLE, GRID_BASE_L=GRID_BASE_L, GRID_BASE_R=GRID_BASE_R)
    return c


def add_misaligned(c, seed, edits=GRID_WAIT_EDITS):
    scene = builder(c, seed)
    scene.plane(4.0, slope_x=0.05).step(12, 20, 40, 4, 20)
    c.add_scene(scene.build(right_shift=c.shift), edits=edits)


@case("rect_rresp_error_future")
def rect_rresp_error_future(seed, outdir):
    c = misaligned_case("rect_rresp_error_future", "The first grid read gets SLVERR; its data is used as "
                        "returned, so the right grid still corrects the misalignment (needs the grid "
                        "reads).")
    add_misaligned(c, seed)
    info = c.build(outdir)
    add_config(outdir, axi_rresp_error=0, min_read_bursts=grid_bursts(c))
    edit_status(outdir, {"ERROR_STATUS": (AXI_READ, 0xFFFF), "IRQ_STATUS": (2, 0x3)})
    return info


# Frame 0 leaves about 16 line periods after its last source row, and frame 1 must come after that.
LATE_HELD = dict(width=1920, height=72, num_disp=128, frame_blank=20 * 3968)


def late_grid_case(seed, outdir, name, size):
    c = misaligned_case(name, f"The memory holds every grid read until frame 0 has left: its rows take the "
                        f"identity map, flagged, and count {2 * size.get('height', 24)} underruns "
                        f"({size.get('height', 24)} on each eye) without a stall; frame 1 is rectified as "
                        f"usual (needs the rectifier).", **dict(dict(frame_blank=12000), **size))
    c.options.grid_identity_rows = {0: tuple(range(c.height))}
    add_misaligned(c, seed, edits=(None, None))
    add_misaligned(c, seed + 1)
    # Holding the reads until the frame's last row has left makes every row late for certain.
    frames = c.simulate().output_frames()
    hold = int(frames[0].deadline[-1]) + 200
    if hold > frames[1].accept_time - 1000:
        raise RuntimeError("frame 1 is accepted before the held grid reads return")
    info = c.build(outdir)
    # Rows with late grid rows are offered to the pacer only once their source row is in, so
    # the specification makes no lag promise for this frame.
    add_config(outdir, axi_rd_hold_ids=GRID_IDS, axi_rd_hold_until=hold, min_read_bursts=2 * grid_bursts(c),
               check_lag_limit=0, check_lag_step=0, check_lag_rule=0)
    return info


@case("rect_late_grid_gate")
def rect_late_grid_gate(seed, outdir):
    # At one pixel a cycle the input gains about half a row on the rows being read with every
    # row, so on 160-row frames it reaches the write gate in the last rows of frame 0, every row
    # of which is an underrun on the identity map. The model does not time the rows at this
    # rate, so the grid reads are held 4WH + 20,000 cycles past the frame's nominal end, twice
    # what the pairs take at 2W a row, and frame 1 follows after them. The eyes may be held
    # apart, so the case runs twice.
    c = misaligned_case("rect_late_grid_gate", "Misaligned grids on 160-row frames at one pixel per "
                        "cycle without blanking, with every grid read held until well after frame 0 has "
                        f"left: its rows take the identity map, flagged, GRID_UNDERRUNS counts "
                        f"{2 * TALL['height']}, the input waits at the write gate and every refused beat "
                        "is held to the hold rule; frame 1 is rectified as usual" + PAIRED_AT_PORTS + ".",
                        **GATE_FAST)
    c.done_slack = 50000
    c.options.grid_identity_rows = {0: tuple(range(c.height))}
    add_misaligned(c, seed, edits=(None, None))
    hold = c.frame_start(1) + 4 * c.width * c.height + 20000
    c.idle(4 * c.width * c.height + 40000)
    add_misaligned(c, seed + 1)
    info = c.build(outdir)
    add_config(outdir, axi_rd_hold_ids=GRID_IDS, axi_rd_hold_until=hold, min_read_bursts=2 * grid_bursts(c),
               expect_input_stall=1)
    return info


@case("rect_reset_mid_read_future")
def rect_reset_mid_read_future(seed, outdir):
    c = misaligned_case("rect_reset_mid_read_future", "Grid reads of frame 0 are held and start to return "
                        "just before a reset between frames; an APB access and input beats come in the "
                        "first cycle after it, and frames 1 and 2 are rectified as usual (needs the grid "
                        "reads).", axi_rd_latency=400, axi_r_gap_pct=80)
    c.options.grid_identity_rows = {0: tuple(range(c.height))}
    add_misaligned(c, seed)
    c.idle(20000)
    c.wait_frame(1)
    c.wait(300)
    c.reset(16)
    for name in ("FRAME_COUNT", "ENABLE", "GRID_BASE_R", "STATUS", "ERROR_STATUS", "GRID_UNDERRUNS"):
        c.read(name)
    today(c, ENABLE=RECT_ENABLE, GRID_BASE_L=GRID_BASE_L, GRID_BASE_R=GRID_BASE_R)
    add_misaligned(c, seed + 1)
    add_misaligned(c, seed + 2)
    # The reset follows the last word of frame 0 by 300 cycles; the reads start 20 cycles before.
    frames = c.simulate().output_frames()
    hold = int(frames[0].deadline[-1]) + 280
    info = c.build(outdir)
    # No lag promise for the frame with late grid rows, as in rect_late_grid_future. The grids
    # hold at most 3 reads together, so frame 0 may have sent only 3 of its grid reads when the
    # reset comes.
    add_config(outdir, axi_rd_hold_ids=GRID_IDS, axi_rd_hold_until=hold, min_read_bursts=2 * grid_bursts(c) + 3,
               check_lag_limit=0, check_lag_step=0, check_lag_rule=0)
    return info


@case("rect_zoom_roll_future")
def rect_zoom_roll_future(seed, outdir):
    c = Case("rect_zoom_roll_future", "5% magnification with a roll of 0.01 rows per column on 160-row "
             "frames that wrap the source cache: one word per input pair, flags and words as the model "
             "gives them, tready high. The lag is not checked, as the map is outside the envelope "
             "(needs the rectifier).", future=True, check_lag=0, **TALL)
    grid = map_grid(c, scale=1 / 1.05, roll=0.01)
    set_grids(c, grid, grid)
    for k in range(2):
        c.add_scene(random_scene(c, seed + k))
    return c.build(outdir)


@case("out_hold_release")
def out_hold_release(seed, outdir):
    # The write gate lets the input run up to 63 rows past the rows being read, and the
    # input FIFO and the census ring take about 32 more, so the hold must outlast about 95
    # line periods before the inputs are held back.
    c = Case("out_hold_release", "m_axis_out_tready low for 120 line periods from the middle of row 10, "
             "then high: the source cache wraps, the inputs are held back, and every word is bit-exact.",
             check_lag=0, check_tready=0, frame_blank=40000, **TALL)
    c.done_slack = 120 * c.line_period + 20000
    today(c)
    for k in range(2):
        c.add_scene(random_scene(c, seed + k))
    start = int(c.simulate().output_frames()[0].deadline[10]) - c.width
    info = c.build(outdir)
    add_config(outdir, out_hold_start=start, out_hold_cycles=120 * c.line_period, expect_input_stall=1)
    return info


# Frame seams: an identity frame followed by a v = y - 4 frame
def seam_case(c, seed):
    identity = map_grid(c)
    up = map_grid(c, offset=-4.0)
    c.memory.update(gsn_rect.grid_memory(identity, GRID_BASE_L, c.width))
    c.memory.update(gsn_rect.grid_memory(identity, GRID_BASE_R, c.width))
    c.memory.update(gsn_rect.grid_memory(up, GRID_BASE_SHIFT_L, c.width))
    c.memory.update(gsn_rect.grid_memory(up, GRID_BASE_SHIFT_R, c.width))
    today(c, ENABLE=RECT_ENABLE, GRID_BASE_L=GRID_BASE_L, GRID_BASE_R=GRID_BASE_R)
    c.wait_until(c.frame_start(0) + c.frame_period // 2)
    c.configure(GRID_BASE_L=GRID_BASE_SHIFT_L, GRID_BASE_R=GRID_BASE_SHIFT_R)
    c.go()
    for k in range(2):
        c.add_scene(random_scene(c, seed + k))


@case("seam_future")
def seam_future(seed, outdir):
    # 4 line periods of blanking, more than the specification's seam table asks at P = 3968
    c = Case("seam_future", "An identity frame, then a v = y - 4 frame after 4 line periods of vertical "
             "blanking, at full width with AXI read latency 400 (needs the rectifier).", future=True,
             axi_rd_latency=400, frame_blank=4 * 3968, **LAG)
    seam_case(c, seed)
    info = c.build(outdir)
    add_config(outdir, lag_register_slack=0, min_read_bursts=2 * grid_bursts(c), check_events=1, **LAG_AXI)
    return info


@case("seam_no_blank_future")
def seam_no_blank_future(seed, outdir):
    c = Case("seam_no_blank_future", "An identity frame, then a v = y - 4 frame with no vertical "
             "blanking: bit-exact with tready high, lag not promised (needs the rectifier).", future=True,
             line_blank=128, frame_blank=0, check_lag=0)
    seam_case(c, seed)
    return c.build(outdir)


# Temporal bonus
def previous_words(c, seed):
    """A valid previous map: the frame's own words without the bonus."""
    scene = random_scene(c, seed)
    left = quantize(scene.left, 8)
    right = quantize(scene.right, 8)
    regs = reset_values(c.width, c.height, c.num_disp)
    regs["ENABLE"] = enable_word(path_en=0xF)
    bank = load_bank(regs, c.num_disp)
    return gsn_model.process_frame(left, right, bank, c.num_disp,
                                   options=gsn_model.ModelOptions(vertical_vote=False)).words


def fill_map(c, base, words):
    pitch = gsn_out.map_pitch(c.width)
    for y in range(c.height):
        for x in range(c.width):
            c.memory[base + y * pitch + 4 * x] = int(words[y, x])


TEMPORAL = dict(TEMPORAL_BONUS=20, TEMPORAL_LUMA_THRESHOLD=8)


@case("temporal_latency400_future")
def temporal_latency400_future(seed, outdir):
    c = misaligned_case("temporal_latency400_future", "Temporal bonus with the map as its own previous map, "
                        "grid rectification, AXI read latency 400, arready 40%, 60% of due read beats "
                        "held back and beats of the grid and previous-map bursts interleaved: no "
                        "previous-map word may be late (needs the grid and previous-map "
                        "reads).", map_base=MAP_A, axi_rd_latency=400, axi_seed=seed + 3)
    fill_map(c, MAP_A, previous_words(c, seed))
    today(c, ENABLE=enable_word(path_en=0xF, rect=True, temporal=True, map_en=True), MAP_BASE=MAP_A,
          PREV_MAP_BASE=MAP_A, GRID_BASE_L=GRID_BASE_L, GRID_BASE_R=GRID_BASE_R, **TEMPORAL)
    for k in range(3):
        add_misaligned(c, seed)
    info = c.build(outdir)
    add_config(outdir, axi_ar_ready_pct=40, axi_r_gap_pct=60, axi_r_interleave=1,
               min_read_bursts=3 * grid_bursts(c))
    return info


@case("temporal_prev_late_future")
def temporal_prev_late_future(seed, outdir):
    c = Case("temporal_prev_late_future", "The memory holds the previous-map reads of frame 0 until it has "
             "left: no bonus on frame 0 and all 1536 pixels count in PREV_UNDERRUNS; frame 1 gets its "
             "bonus from frame 0's map (needs the previous-map reads).", future=True,
             map_base=MAP_A, frame_blank=12000)
    fill_map(c, MAP_A, previous_words(c, seed))
    today(c, ENABLE=enable_word(path_en=0xF, temporal=True, map_en=True), MAP_BASE=MAP_A,
          PREV_MAP_BASE=MAP_A, **TEMPORAL)
    c.options.prev_late_frames = (0,)
    for k in range(2):
        c.add_scene(random_scene(c, seed), seed=seed + k, noise=1.5)
    # Held until frame 0 has left, the words are late for certain; frame 1 is accepted later.
    frames = c.simulate().output_frames()
    hold = int(frames[0].deadline[-1]) + 200
    if hold > frames[1].accept_time - 1000:
        raise RuntimeError("frame 1 is accepted before the held previous-map reads return")
    info = c.build(outdir)
    add_config(outdir, axi_rd_hold_ids=PREV_ID, axi_rd_hold_until=hold)
    return info


@case("temporal_moving_future")
def temporal_moving_future(seed, outdir):
    c = Case("temporal_moving_future", "A block moving 2 pixels a frame over a plane, three frames with "
             "the temporal bonus and the same three without (needs the previous-map reads).", future=True,
             map_base=MAP_A)
    today(c, ENABLE=enable_word(path_en=0xF, temporal=True, map_en=True), MAP_BASE=MAP_A,
          PREV_MAP_BASE=MAP_A, **TEMPORAL)
    fill_map(c, MAP_A, np.full((c.height, c.width), 0xFFFF))
    c.wait_until(c.frame_start(2) + c.frame_period // 2)
    c.write("ENABLE", enable_word(path_en=0xF, map_en=True))
    c.go()
    for k in range(6):
        scene = builder(c, seed)
        scene.plane(3.0, slope_x=0.04).step(11, 10 + 2 * (k % 3), 30 + 2 * (k % 3), 5, 19)
        c.add_scene(scene.build(), seed=seed + k, noise=1.0)
    return c.build(outdir)


# grid maps
def map_grid(c, scale=1.0, offset=0.0, roll=0.0):
    """Grid of v = scale * (y - H/2) + H/2 + offset + roll * (x - W/2), u scaled alike about W/2."""
    nx, ny = gsn_rect.grid_shape(c.width, c.height)
    i, j = np.meshgrid(np.arange(nx), np.arange(ny))
    x, y = 32.0 * i, 32.0 * j
    u = c.width / 2 + scale * (x - c.width / 2)
    v = c.height / 2 + scale * (y - c.height / 2) + offset + roll * (x - c.width / 2)
    return np.stack([np.rint(16 * u), np.rint(16 * v)], axis=-1).astype(np.int64)


def shift_grid(c, rows):
    return map_grid(c, offset=rows)


def place_grid(c, grid, base):
    """Write a grid at base, refusing one that would overwrite memory the case already holds."""
    words = gsn_rect.grid_memory(grid, base, c.width)
    taken = sorted(set(words) & set(c.memory))
    if taken:
        raise ValueError(f"{c.name}: the grid at {base:#x} overlaps memory at {taken[0]:#x}")
    c.memory.update(words)


def right_grid_base(c):
    """GRID_BASE_R, or the first 4 KB boundary past the left grid where that grid runs beyond it."""
    rows = gsn_rect.grid_shape(c.width, c.height)[1]
    end = GRID_BASE_L + rows * gsn_rect.grid_pitch(c.width)
    return max(GRID_BASE_R, -(-end // 0x1000) * 0x1000)


def set_grids(c, left, right, enable=RECT_ENABLE, **registers):
    # At 640 x 1200 the left grid takes 39 rows of 128 bytes, more than the 4 KB below GRID_BASE_R.
    base_r = right_grid_base(c)
    place_grid(c, left, GRID_BASE_L)
    place_grid(c, right, base_r)
    today(c, ENABLE=enable, GRID_BASE_L=GRID_BASE_L, GRID_BASE_R=base_r, **registers)


def model_reach(c, left, right):
    return np.maximum(gsn_rect.eye_reach(left, c.width, c.height), gsn_rect.eye_reach(right, c.width, c.height))


# Row lag at full width: one 72-row frame, AXI read latency 400 with AR and R backpressure
LAG = dict(width=1920, height=72, num_disp=128)
LAG_AXI = dict(axi_ar_ready_pct=50, axi_r_gap_pct=30)


def lag_case(seed, outdir, name, description, left_rows, right_rows, line_blank=128, future=True,
             scale=1.0):
    c = Case(name, description, future=future, line_blank=line_blank,
             axi_rd_latency=400, **LAG)
    left = map_grid(c, scale=scale, offset=left_rows)
    right = map_grid(c, scale=scale, offset=right_rows)
    set_grids(c, left, right)
    c.add_scene(random_scene(c, seed))
    info = c.build(outdir)
    add_config(outdir, lag_register_slack=0, check_events=1, **LAG_AXI)
    return info


@case("lag_identity")
def lag_identity(seed, outdir):
    info = lag_case(seed, outdir, "lag_identity", "Identity grids at line period 3968: every row leaves "
                    "at the lag target. The identity needs no grid read, so the case passes without "
                    "the grid reads too.", 0.0, 0.0, future=False)
    add_config(outdir, check_pace=1)
    return info


@case("lag_identity_slow")
def lag_identity_slow(seed, outdir):
    info = lag_case(seed, outdir, "lag_identity_slow", "Identity grids at line period 6600 (2760 cycles "
                    "of line blanking).", 0.0, 0.0, line_blank=2760, future=False)
    add_config(outdir, check_pace=1)
    return info


@case("lag_shift_up_future")
def lag_shift_up_future(seed, outdir):
    return lag_case(seed, outdir, "lag_shift_up_future", "Both eyes at v = y - 4: rows 0 to 4 wait for "
                    "source row 0 (needs the rectifier).", -4.0, -4.0)


@case("lag_shift_down_future")
def lag_shift_down_future(seed, outdir):
    return lag_case(seed, outdir, "lag_shift_down_future", "Both eyes at v = y + 4: the last five rows "
                    "share source row H - 1 (needs the rectifier).", 4.0, 4.0)


@case("lag_split_future")
def lag_split_future(seed, outdir):
    return lag_case(seed, outdir, "lag_split_future", "Left eye at v = y - 2, right eye at v = y + 2 "
                    "(needs the rectifier).", -2.0, 2.0)


@case("lag_stall_future")
def lag_stall_future(seed, outdir):
    # A 1.25% magnification about the centre makes the reach repeat once, at row 37.
    return lag_case(seed, outdir, "lag_stall_future", "About 1% magnification: the reach stalls once "
                    "(needs the rectifier).", 0.0, 0.0, scale=1 / 1.0125)


# Open findings of the look-ahead pacing review
@case("seam_short_blank_future")
def seam_short_blank_future(seed, outdir):
    # The seam table asks for 14,656 cycles of vertical blanking at P = 3968, and the case
    # gives one line period. No lag limit is promised there, so each row is held to the
    # pacing rule alone.
    c = Case("seam_short_blank_future", "An identity frame, then a v = y - 4 frame after one line period "
             "of vertical blanking, at full width with AXI read latency 400: bit-exact, tready high and "
             "every row between its deadline and the bound on late rows (needs the rectifier).", future=True,
             axi_rd_latency=400, frame_blank=3968, **LAG)
    seam_case(c, seed)
    info = c.build(outdir)
    # The late rows are held to the specification's bound on rows whose words are late, at the ports.
    add_config(outdir, lag_register_slack=0, check_lag_limit=0, check_lag_step=0, check_lag_rule=0,
               check_pace=1, check_pace_limit=0, check_pace_step=0,
               min_read_bursts=2 * grid_bursts(c), **LAG_AXI)
    return info


# 128 rows, so that the reach of a map that loses 4 rows still advances by 2W/P on average
BAND = dict(width=1920, height=128, num_disp=128)


@case("lag_band_step_future")
def lag_band_step_future(seed, outdir):
    # The reach goes from 0 to 123 over 127 rows, but its four stalls 8 rows apart build a
    # backlog of 12,672 cycles against the envelope's 4P - PACE_FLOOR = 7,296, so the map is
    # outside the envelope and neither the 16P limit nor the 64-cycle change is promised.
    c = Case("lag_band_step_future", "Both eyes at v = y down to row 64 and at v = y - 4 from row 96, "
             "at full width with AXI read latency 400, outside the map envelope by its backlog: "
             "bit-exact, tready high and no row before its deadline; the lag is recorded (needs the "
             "rectifier).", future=True, axi_rd_latency=400, **BAND)
    grid = map_grid(c)
    grid[3:, :, 1] -= 4 * 16
    set_grids(c, grid, grid)
    c.add_scene(random_scene(c, seed))
    return pace_case(c, outdir, inside=False)


def delay_line(row, cycles):
    """A pause before the first beat of one line, which lengthens that line period alone."""
    def edit(items):
        lines = lines_of(items)
        return join(lines[:row]) + [("gap", cycles)] + join(lines[row:])
    return edit


@case("lag_line1_gap")
def lag_line1_gap(seed, outdir):
    c = Case("lag_line1_gap", "Identity grids at line period 3968 with 49 more cycles before line 1: "
             "E(1) - E(0) is 4017 and every other line period 3968, and each row must still leave "
             "within 16 periods of 3968.", axi_rd_latency=400, **LAG)
    grid = map_grid(c)
    set_grids(c, grid, grid)
    c.add_scene(random_scene(c, seed), edits=(delay_line(1, 49), delay_line(1, 49)))
    info = c.build(outdir)
    add_config(outdir, lag_register_slack=0, **LAG_AXI)
    return info


@case("temporal_seam_future")
def temporal_seam_future(seed, outdir):
    # Identity grids keep the reach free of stalls, so the seam asks nothing of the rectifier's
    # catch-up and only the read clients are under test.
    c = Case("temporal_seam_future", "Two frames at full width without vertical blanking, each with the "
             "temporal bonus from the map as its own previous map and identity grids read at AXI read "
             "latency 400: frame 1's grid fetch at its acceptance meets frame 0's last previous-map "
             "reads, yet PREV_UNDERRUNS stays 0 and every word has the bonus (needs the grid and "
             "previous-map reads).", future=True, map_base=MAP_A, axi_rd_latency=400, frame_blank=0,
             check_lag=0, axi_seed=seed + 3, **LAG)
    grid = map_grid(c)
    set_grids(c, grid, grid, enable=enable_word(path_en=0xF, rect=True, temporal=True, map_en=True),
              MAP_BASE=MAP_A, PREV_MAP_BASE=MAP_A, **TEMPORAL)
    fill_map(c, MAP_A, previous_words(c, seed))
    for k in range(2):
        c.add_scene(random_scene(c, seed), edits=GRID_WAIT_EDITS)
    info = c.build(outdir)
    add_config(outdir, min_read_bursts=2 * grid_bursts(c), **LAG_AXI)
    return info



# Row lag at the layout and proof sizes. At the sensors' fastest line,
# P = 2W + 128, the lag target is 64 cycles inside 16 line periods there.
LAYOUT = dict(width=640, height=1200, num_disp=32)
PROOF = dict(width=12, height=8, num_disp=8)


@case("lag_layout_identity")
def lag_layout_identity(seed, outdir):
    c = Case("lag_layout_identity", "640 x 1200 x 32 at line period 1408 with RECT_EN clear: every row "
             "leaves at the lag target, within 16 line periods (22,528 cycles).", line_blank=128,
             **LAYOUT)
    today(c)
    c.add_scene(random_scene(c, seed))
    info = c.build(outdir)
    add_config(outdir, check_events=1)
    return info


@case("lag_layout_shift_up_future")
def lag_layout_shift_up_future(seed, outdir):
    c = Case("lag_layout_shift_up_future", "640 x 1200 x 32 at line period 1408, both eyes at v = y - 4 "
             "with AXI read latency 400: rows 0 to 4 wait for source row 0, and every row leaves within "
             "16 line periods (needs the rectifier).", future=True, line_blank=128, axi_rd_latency=400,
             **LAYOUT)
    grid = map_grid(c, offset=-4.0)
    set_grids(c, grid, grid)
    c.add_scene(random_scene(c, seed))
    info = c.build(outdir)
    add_config(outdir, lag_register_slack=0, min_read_bursts=grid_bursts(c), **LAG_AXI)
    return info


@case("lag_layout_stall_future")
def lag_layout_stall_future(seed, outdir):
    # A 1.25% magnification about the centre makes the reach repeat about every 81 rows.
    c = Case("lag_layout_stall_future", "640 x 1200 x 32 at line period 1408, about 1% magnification "
             "with AXI read latency 400: the rows ahead of each reach stall leave up to 2W early and "
             "every row leaves within 16 line periods (needs the rectifier).", future=True,
             line_blank=128, axi_rd_latency=400, **LAYOUT)
    grid = map_grid(c, scale=1 / 1.0125)
    set_grids(c, grid, grid)
    c.add_scene(random_scene(c, seed))
    info = c.build(outdir)
    add_config(outdir, lag_register_slack=0, min_read_bursts=grid_bursts(c), **LAG_AXI)
    return info


@case("lag_layout_left_fall_future")
def lag_layout_left_fall_future(seed, outdir):
    # The left grid's rows 32 to 38 repeat rows 0 to 6, so the left reach falls by about 31 rows a row
    # from row 992 and restarts near row 0 at row 1024, while the pair's reach, the right eye's, rises.
    c = Case("lag_layout_left_fall_future", "640 x 1200 x 32 at line period 1408 with AXI read latency 400, "
             "the right eye at v = y - 4 and the left eye alike up to row 991 and then far above it: the "
             "left write gate holds the input no more than the pair's span floors need, and every row "
             "leaves within 16 line periods (needs the rectifier).", future=True, line_blank=128,
             axi_rd_latency=400, **LAYOUT)
    right = map_grid(c, offset=-4.0)
    left = right.copy()
    left[32:] = right[:left.shape[0] - 32]
    set_grids(c, left, right)
    c.add_scene(random_scene(c, seed))
    info = c.build(outdir)
    add_config(outdir, lag_register_slack=0, min_read_bursts=grid_bursts(c), **LAG_AXI)
    return info


@case("lag_proof_identity")
def lag_proof_identity(seed, outdir):
    # Every row of an 8-row frame waits for virtual row events past the frame.
    c = Case("lag_proof_identity", "Three 12 x 8 x 8 frames at line period 152 with RECT_EN clear: every "
             "row leaves at the lag target, within 16 line periods (2,432 cycles).", line_blank=128,
             **PROOF)
    today(c)
    for k in range(3):
        c.add_scene(random_scene(c, seed + k))
    info = c.build(outdir)
    add_config(outdir, check_pace=1)
    return info



# Review of the rate and look-ahead change
def every_line_later(cycles, height):
    """A pause before every line but the first, which lengthens the frame's line period."""
    def edit(items):
        lines = lines_of(items)
        out = join(lines[:1])
        for row in range(1, height):
            out += [("gap", cycles)] + join(lines[row:row + 1])
        return out
    return edit


def shifted_pair(c, seed, rows, frames=2):
    grid = map_grid(c, offset=rows)
    set_grids(c, grid, grid)
    for k in range(frames):
        c.add_scene(random_scene(c, seed + k))


@case("seam_down4_no_blank")
def seam_down4_no_blank(seed, outdir):
    # The last five rows of frame 0 all reach source row H - 1, so the next frame's first
    # rows land in cache rows still inside their span and the input may be held. Beyond
    # the envelope nothing is promised about the lag, so only the words and tready count.
    c = Case("seam_down4_no_blank", "Two frames at v = y + 4 on both eyes, line period 3968 and no "
             "vertical blanking, at full width with AXI read latency 400: bit-exact and tready never "
             "low.", axi_rd_latency=400, frame_blank=0, check_lag=0, **LAG)
    shifted_pair(c, seed, 4.0)
    info = c.build(outdir)
    add_config(outdir, min_read_bursts=2 * grid_bursts(c), **LAG_AXI)
    return info


@case("seam_down5_p6666")
def seam_down5_p6666(seed, outdir):
    # At 60 frames per second and P = 6666 the seam table leaves 800 cycles of vertical
    # blanking, which frame_blank gives exactly. The last row reaches five rows below the
    # image, outside the map envelope, so the 16P limit is not checked.
    c = Case("seam_down5_p6666", "Two frames at v = y + 5 on both eyes, line period 6666 and 800 "
             "cycles of vertical blanking, at full width with AXI read latency 400: bit-exact and "
             "tready never low.", axi_rd_latency=400, line_blank=6666 - 2 * 1920, frame_blank=800,
             check_lag=0, **LAG)
    shifted_pair(c, seed, 5.0)
    info = c.build(outdir)
    add_config(outdir, min_read_bursts=2 * grid_bursts(c), **LAG_AXI)
    return info


def eye_grid_late(seed, outdir, name, description, hold_ids):
    c = misaligned_case(name, description, axi_rd_latency=400)
    hold = c.frame_start(0) + 3000
    for k in range(2):
        add_misaligned(c, seed + k)
    info = c.build(outdir)
    add_config(outdir, axi_rd_hold_ids=hold_ids, axi_rd_hold_until=hold, min_read_bursts=2 * grid_bursts(c))
    return info


@case("rect_left_grid_late")
def rect_left_grid_late(seed, outdir):
    # Frame 0's left grid bursts return about 2,600 cycles after the right ones, still before
    # source row 0 is complete, so no row is an underrun and the words do not depend on timing.
    return eye_grid_late(seed, outdir, "rect_left_grid_late", "Misaligned grids with the left grid's reads of "
                         "frame 0 held about 3000 cycles past its acceptance and the right grid's answered "
                         "at latency 400: the eyes get their reach in different cycles, yet every word is "
                         "bit-exact and GRID_UNDERRUNS stays 0.", 0b0010)


@case("rect_right_grid_late")
def rect_right_grid_late(seed, outdir):
    # The right grid carries the larger reach (its eye is 2.5 to 4 rows low), so holding it
    # is what tells a sequencer that waits for both answers from one that takes the first.
    return eye_grid_late(seed, outdir, "rect_right_grid_late", "Misaligned grids with the right grid's reads "
                         "of frame 0 held about 3000 cycles past its acceptance and the left grid's answered "
                         "at latency 400: the eye with the larger reach answers last, yet every word is "
                         "bit-exact and GRID_UNDERRUNS stays 0.", 0b0100)


@case("rect_seam_grid_late")
def rect_seam_grid_late(seed, outdir):
    # Frame 0 runs unrectified, so the only grid reads are frame 1's, issued at its acceptance
    # while frame 0's last rows still run. The right grid is held 3000 cycles past that, short
    # of frame 1's source row 0 after the pause, so no row is an underrun.
    c = Case("rect_seam_grid_late", "Frame 0 unrectified, then frame 1 with misaligned grids whose "
             "right grid reads are held about 3000 cycles past its acceptance while the left ones "
             "answer at latency 400: the eyes get frame 1's reach in different cycles, yet every word "
             "is bit-exact and GRID_UNDERRUNS stays 0.", future=True, axi_rd_latency=400)
    c.shift = grids(c, MISALIGN)
    today(c, ENABLE=enable_word(path_en=0xF), GRID_BASE_L=GRID_BASE_L, GRID_BASE_R=GRID_BASE_R)
    c.wait_until(c.frame_start(0) + c.frame_period // 2)
    c.write("ENABLE", RECT_ENABLE)
    c.go()
    c.add_scene(random_scene(c, seed))
    hold = c.frame_start(1) + 3000
    add_misaligned(c, seed + 1)
    info = c.build(outdir)
    add_config(outdir, axi_rd_hold_ids=0b0100, axi_rd_hold_until=hold, min_read_bursts=grid_bursts(c))
    return info


@case("lag_reach_step2")
def lag_reach_step2(seed, outdir):
    # Raising grid rows 2 and 3 by one row each makes the reach step by two at rows 33 and
    # 65. The last row reaches 73, two rows below the image, so the map is in the envelope.
    c = Case("lag_reach_step2", "Both eyes at v = y to row 32, then one row lower per grid row, so "
             "the reach steps by two at rows 33 and 65, at full width, P = 3968 and AXI read latency "
             "400: bit-exact, tready high, every row at the lag of the pacing rule and within 16 line "
             "periods.", axi_rd_latency=400, **LAG)
    grid = map_grid(c)
    grid[2:, :, 1] += 16
    grid[3:, :, 1] += 16
    set_grids(c, grid, grid)
    c.add_scene(random_scene(c, seed))
    info = c.build(outdir)
    add_config(outdir, lag_register_slack=0, min_read_bursts=grid_bursts(c), **LAG_AXI)
    return info


@case("seam_period_change")
def seam_period_change(seed, outdir):
    # The specification makes its lag promise for one line period within a frame, and its
    # seam table does not say which period the blanking is measured with when the two frames
    # differ. We take frame 0's, from E(H-1) + 6666, and give the 14,656 cycles the table
    # asks for at P = 3968. Nothing is promised for frame 1, so each row is held to the
    # pacing rule alone, without the 16P limit or the 64-cycle step.
    slow = 6666
    fast = 3968
    blank = 14656 + slow - fast
    c = Case("seam_period_change", "Identity grids, frame 0 at line period 6666 and frame 1 at 3968 "
             "after 14,656 cycles of vertical blanking counted from E(H-1) + 6666, at full width with "
             "AXI read latency 400: bit-exact, tready high and every row at the lag of the pacing "
             "rule.", axi_rd_latency=400, frame_blank=blank, **LAG)
    grid = map_grid(c)
    set_grids(c, grid, grid)
    slower = every_line_later(slow - fast, c.height)
    c.add_scene(random_scene(c, seed), edits=(slower, slower))
    c.add_scene(random_scene(c, seed + 1))
    info = c.build(outdir)
    add_config(outdir, lag_register_slack=0, check_lag_limit=0, check_lag_step=0,
               min_read_bursts=2 * grid_bursts(c), **LAG_AXI)
    return info

def left_underrun_case(seed, outdir, name, size):
    # The left grid (v = y - 4) is held until frame 0 has left, so every left row of frame 0
    # is an underrun and answers the reach query only once source row y is in. The right
    # grid is the identity and answers as soon as it is asked, with the same reach y, so the
    # model's identity rows give frame 0 exactly. Frame 1 has both grids in time.
    c = Case(name, "Left grid at v = y - 4 with its reads of frame 0 held until the frame has left, right "
             "grid the identity in time: every left row of frame 0 is an underrun that answers the reach "
             "query later than the right eye, the words are bit-exact, GRID_UNDERRUNS counts "
             f"{size.get('height', 24)} and frame 1 is rectified as usual.",
             **dict(dict(frame_blank=12000), **size))
    set_grids(c, shift_grid(c, -4.0), map_grid(c))
    c.options.grid_identity_rows = {0: tuple(range(c.height))}
    for k in range(2):
        c.add_scene(random_scene(c, seed + k), edits=GRID_WAIT_EDITS)
    frames = c.simulate().output_frames()
    hold = int(frames[0].deadline[-1]) + 200
    if hold > frames[1].accept_time - 1000:
        raise RuntimeError("frame 1 is accepted before the held grid reads return")
    info = c.build(outdir)
    # Only the left eye is late, so the count is one per row and not the model's two.
    set_status(outdir, "GRID_UNDERRUNS", c.height)
    # No lag promise for a frame with late grid rows
    add_config(outdir, axi_rd_hold_ids=0b0010, axi_rd_hold_until=hold, min_read_bursts=2 * grid_bursts(c),
               check_lag_limit=0, check_lag_step=0, check_lag_rule=0)
    return info


# At 64 x 24 and at 1920 x 72. At 1920 columns the look-ahead covers the whole frame, so the
# first row waits for the last row's reach, and a late row gives it only once its source row is
# in. The input then runs far ahead of the rows being read, and each refused beat is held to the
# hold rule.
for _name, _build, _size in (("rect_late_grid_future", late_grid_case, {}),
                             ("rect_late_grid_held_future", late_grid_case, LATE_HELD),
                             ("rect_left_grid_underrun", left_underrun_case, {}),
                             ("rect_left_grid_underrun_held", left_underrun_case, LATE_HELD)):
    CASES[_name] = (lambda seed, outdir, name=_name, build=_build, size=_size:
                    build(seed, outdir, name, size))


@case("rect_left_grid_row1")
def rect_left_grid_row1(seed, outdir):
    # At read latency 200 both grids of frame 0 come after source row 0, so row 0 is an
    # underrun on both eyes. The grids hold at most 3 reads together, so after L, R, L the
    # right grid's second read waits for its first and the right grid is in about 400 cycles
    # after acceptance. The left one is held to 500, while source row 1 is complete only
    # after 574. So the right eye answers the query for row 1 (reach -3) about 100 cycles
    # before the left eye, and row 1 is an underrun on neither.
    c = Case("rect_left_grid_row1", "Both eyes at v = y - 4 at read latency 200, with the left "
             "grid reads of frame 0 held 500 cycles past its acceptance: row 0 is an underrun on "
             "both eyes, the right eye answers for row 1 before the left one, every word is bit-exact "
             "and GRID_UNDERRUNS counts 2.", axi_rd_latency=200)
    grid = shift_grid(c, -4.0)
    set_grids(c, grid, grid)
    c.options.grid_identity_rows = {0: (0,)}
    c.add_scene(random_scene(c, seed), edits=(None, None))
    c.add_scene(random_scene(c, seed + 1), edits=GRID_WAIT_EDITS)
    frames = c.simulate().output_frames()
    hold = int(frames[0].accept_time) + 500
    info = c.build(outdir)
    add_config(outdir, axi_rd_hold_ids=0b0010, axi_rd_hold_until=hold, min_read_bursts=2 * grid_bursts(c),
               check_lag_limit=0, check_lag_step=0, check_lag_rule=0)
    return info

# Read limits per client under held reads, at full width and the fastest pixel rate, where the
# previous map needs 12.5 reads in flight at read latency 400. Frame 0 reads a previous map of
# invalid words, so its words are the same whether a word is late or not, and frame 1 reads a
# valid one with every read answered at latency 400, where no word may be late.
PREV_INVALID = 0x00400000
PREV_VALID = 0x00500000
READ_LIMIT_ENABLE = enable_word(path_en=0xF, rect=True, temporal=True, map_en=True)

# With a late grid the first row waits for the whole frame's reach through the look-ahead, so frame
# 0 is costed and leaves about a frame later than the model's nominal times. The held reads are
# therefore answered only shortly before frame 1, 100 line periods after frame 0's input.
READ_LIMIT_SIZE = dict(LATE_HELD, frame_blank=100 * 3968)
READ_HOLD_MARGIN = 20000


def read_limit_case(name, description, seed):
    c = Case(name, description, map_base=MAP_A, axi_rd_latency=400, **READ_LIMIT_SIZE)
    set_grids(c, shift_grid(c, -4.0), map_grid(c), enable=READ_LIMIT_ENABLE, MAP_BASE=MAP_A,
              PREV_MAP_BASE=PREV_INVALID, **TEMPORAL)
    fill_map(c, PREV_INVALID, np.full((c.height, c.width), 0xFFFF))
    fill_map(c, PREV_VALID, previous_words(c, seed + 1))
    return c


def held_reads_case(seed, outdir, name, description, hold_ids):
    c = read_limit_case(name, description, seed)
    c.options.grid_identity_rows = {0: tuple(range(c.height))}
    c.wait_until(c.frame_start(0) + c.frame_period // 2)
    c.write("PREV_MAP_BASE", PREV_VALID)
    c.go()
    c.add_scene(random_scene(c, seed), edits=GRID_WAIT_EDITS)
    hold = c.frame_start(1) - READ_HOLD_MARGIN
    c.add_scene(random_scene(c, seed + 1), edits=GRID_WAIT_EDITS)
    info = c.build(outdir)
    if hold_ids == 0b0010:
        # The right grid is the identity and in time, so its rows equal the model's identity rows
        # but are not underruns.
        set_status(outdir, "GRID_UNDERRUNS", c.height)
    add_config(outdir, axi_rd_hold_ids=hold_ids, axi_rd_hold_until=hold, min_read_bursts=2 * grid_bursts(c),
               check_lag_limit=0, check_lag_step=0, check_lag_rule=0, axi_read_log=1)
    return info


# Both cases rest on the 4,000-cycle pause after each first beat. The previous map reads at most
# 256 pixels of each row parity ahead, 512 words, and then waits for the costs to start. The
# held grids stop at their cap of 2 each and 3 together, so the previous map keeps 13 reads
# against the 12.5 it needs, and no word of either frame may be late.
@case("read_left_held_prev")
def read_left_held_prev(seed, outdir):
    return held_reads_case(seed, outdir, "read_left_held_prev", "Left grid at v = y - 4 with its reads of "
                           "frame 0 held until the frame has left, right grid the identity, temporal bonus "
                           "on a previous map of invalid words, AXI read latency 400 at the fastest pixel "
                           "rate: the left grid stops at its cap of 2 and the previous map keeps 13 reads, "
                           "so PREV_UNDERRUNS stays 0. Words bit-exact, GRID_UNDERRUNS counts 72, and "
                           "frame 1 gets its bonus from a valid previous map with no late word.", 0b0010)


@case("read_grids_held_prev")
def read_grids_held_prev(seed, outdir):
    return held_reads_case(seed, outdir, "read_grids_held_prev", "Both grids with their reads of frame 0 "
                           "held until the frame has left, temporal bonus on a previous map of invalid "
                           "words, AXI read latency 400: the grids stop at their cap of 3 together, so the "
                           "previous map keeps 13 reads and PREV_UNDERRUNS stays 0. Words bit-exact, "
                           "GRID_UNDERRUNS counts 144, and frame 1 gets its bonus from a valid previous "
                           "map with no late word.", GRID_IDS)


@case("read_reset_at_limits")
def read_reset_at_limits(seed, outdir):
    # The left grid and previous-map reads of frame 0 are held past a reset between the frames.
    # The previous map fills its 14 and the grids the other 2, so all 16 reads are open when the
    # reset comes, and the memory drops them with it. Any count kept across the reset would keep
    # a client at its limit, and frame 1 would lose grid rows and bonus words.
    c = read_limit_case("read_reset_at_limits", "Left grid and previous-map reads of frame 0 held past "
                        "a reset between frames, with 16 reads open when it comes: frame 1, set up "
                        "again after the reset, is rectified and gets its bonus from a valid previous "
                        "map at AXI read latency 400 with no grid row or word late.", seed)
    c.options.grid_identity_rows = {0: tuple(range(c.height))}
    c.options.prev_late_frames = (0,)
    c.add_scene(random_scene(c, seed), edits=GRID_WAIT_EDITS)
    hold = c.frame_start(1) - READ_HOLD_MARGIN
    c.wait_frame(1)
    c.wait(300)
    c.reset(16)
    for register in ("FRAME_COUNT", "ENABLE", "GRID_UNDERRUNS", "PREV_UNDERRUNS", "ERROR_STATUS"):
        c.read(register)
    today(c, ENABLE=READ_LIMIT_ENABLE, MAP_BASE=MAP_A, PREV_MAP_BASE=PREV_VALID, GRID_BASE_L=GRID_BASE_L,
          GRID_BASE_R=right_grid_base(c), **TEMPORAL)
    c.add_scene(random_scene(c, seed + 1), edits=GRID_WAIT_EDITS)
    info = c.build(outdir)
    add_config(outdir, axi_rd_hold_ids=0b1010, axi_rd_hold_until=hold, min_read_bursts=2 * grid_bursts(c),
               check_lag_limit=0, check_lag_step=0, check_lag_rule=0, axi_read_log=1)
    return info


@case("read_order_start")
def read_order_start(seed, outdir):
    # Frame 0 needs 16 bursts of each grid and, through its read-ahead, 32 previous-map bursts
    # from its acceptance on, so all three clients ask when the first reads go out, and no read
    # completes within 400 cycles.
    c = Case("read_order_start", "Identity grids and the temporal bonus from a valid previous map at "
             "AXI read latency 400, one 1920 x 72 frame at the fastest pixel rate: the ARIDs of the "
             "first 16 reads are 1, 2, 1 and then 3 as in the specification's example, no "
             "previous-map word is late and every word is bit-exact.", map_base=MAP_A,
             axi_rd_latency=400, **LATE_HELD)
    set_grids(c, map_grid(c), map_grid(c), enable=READ_LIMIT_ENABLE, MAP_BASE=MAP_A,
              PREV_MAP_BASE=PREV_VALID, **TEMPORAL)
    fill_map(c, PREV_VALID, previous_words(c, seed))
    c.add_scene(random_scene(c, seed), edits=GRID_WAIT_EDITS)
    info = c.build(outdir)
    add_config(outdir, min_read_bursts=grid_bursts(c), axi_read_log=1, check_read_order=1)
    return info



# Grid cap at a seam out of the temporal bonus, at full width and the fastest pixel rate without
# vertical blanking. Frame 0 reads its previous map and frame 1 does not. At frame 1's acceptance
# frame 0 still reads the previous map for its last rows. At read latency 8 its read-ahead is full
# most of the time and no ARID 3 read is outstanding, so nothing but the cap itself keeps frame 1's
# grids to 2 reads each and 3 together.
SEAM_CAP_ENABLE = enable_word(path_en=0xF, rect=True, temporal=True)


def seam_cap_case(seed, name, description):
    c = Case(name, description, future=True, frame_blank=0, check_lag=0, **LAG)
    grid = map_grid(c)
    set_grids(c, grid, grid, enable=SEAM_CAP_ENABLE, PREV_MAP_BASE=PREV_VALID, **TEMPORAL)
    fill_map(c, PREV_VALID, previous_words(c, seed + 1))
    c.wait_until(c.frame_start(0) + c.frame_period // 2)
    c.write("ENABLE", RECT_ENABLE)
    c.go()
    for k in range(2):
        c.add_scene(random_scene(c, seed + k))
    return c


@case("read_seam_cap")
def read_seam_cap(seed, outdir):
    c = seam_cap_case(seed, "read_seam_cap", "Frame 0 with the temporal bonus and identity grids, frame 1 "
                      "with the grids alone, back to back at 1920 x 72 and read latency 8: frame 1 is "
                      "accepted while frame 0 still reads its previous map, so frame 1's grid reads keep "
                      "to the cap of 2 per ARID and 3 together until frame 0's last previous-map read is "
                      "on AR. Words bit-exact.")
    info = c.build(outdir)
    add_config(outdir, axi_read_log=1, check_read_cap=1, min_read_bursts=grid_bursts(c))
    return info


@case("read_seam_cap_grids_held")
def read_seam_cap_grids_held(seed, outdir):
    # Frame 0 reads 16 bursts of each grid, and the memory holds every later grid read until
    # frame 1 has left. The previous map answers at latency 8, so it has no read outstanding
    # for most of the seam, and the grid cap alone keeps 13 reads for it.
    c = seam_cap_case(seed, "read_seam_cap_grids_held", "As read_seam_cap, with frame 1's grid reads "
                      "held by the memory until frame 1 has left: the grids stop at 3 reads together, "
                      "frame 0's previous map keeps 13 and PREV_UNDERRUNS stays 0. Frame 1's rows take "
                      "the identity map, flagged, and count 144 underruns. Words bit-exact.")
    c.options.grid_identity_rows = {1: tuple(range(c.height))}
    frames = c.simulate().output_frames()
    hold = int(frames[1].deadline[-1]) + 200
    info = c.build(outdir)
    add_config(outdir, axi_read_log=1, check_read_cap=1, axi_rd_hold_ids=GRID_IDS,
               axi_rd_hold_from=grid_bursts(c) // 2, axi_rd_hold_until=hold, min_read_bursts=grid_bursts(c),
               check_lag_limit=0, check_lag_step=0, check_lag_rule=0)
    return info


# Grid reads held from a frame without the temporal bonus into one with it. The memory holds frame
# 0's left grid reads until frame 1 has left, and frame 1 turns the bonus on. The held reads must
# never keep the right grid off the bus.
@case("read_cap_left_held_into_temporal")
def read_cap_left_held_into_temporal(seed, outdir):
    c = Case("read_cap_left_held_into_temporal", "Identity grids on 160-row frames, frame 0 without the "
             "temporal bonus and its left grid reads held by the memory until frame 1 has left, frame 1 "
             "with the bonus at read latency 8: the left grid's held reads must not keep the right grid "
             "off the bus, so every left row counts an underrun (320) and no right row does. Words "
             "bit-exact.", future=True, **TALL)
    grid = map_grid(c)
    set_grids(c, grid, grid, PREV_MAP_BASE=PREV_VALID, **TEMPORAL)
    fill_map(c, PREV_VALID, previous_words(c, seed + 1))
    c.options.grid_identity_rows = {0: tuple(range(c.height)), 1: tuple(range(c.height))}
    c.wait_until(c.frame_start(0) + c.frame_period // 2)
    c.write("ENABLE", SEAM_CAP_ENABLE)
    c.go()
    for k in range(2):
        c.add_scene(random_scene(c, seed + k))
    frames = c.simulate().output_frames()
    hold = int(frames[1].deadline[-1]) + 200
    info = c.build(outdir)
    # Identity grids make a right row taken late give the same words, so the count alone
    # tells whether the right grid was kept off the bus.
    set_status(outdir, "GRID_UNDERRUNS", 2 * c.height)
    add_config(outdir, axi_rd_hold_ids=0b0010, axi_rd_hold_until=hold, min_read_bursts=grid_bursts(c),
               check_lag_limit=0, check_lag_step=0, check_lag_rule=0, axi_read_log=1)
    return info


@case("read_prev_rresp_error")
def read_prev_rresp_error(seed, outdir):
    # Frame 0 reads only its previous map, so burst 5 has ARID 3.
    c = Case("read_prev_rresp_error", "Frame 0 with the temporal bonus alone and its sixth previous-map "
             "read answered with SLVERR, frame 1 with identity grids alone: AXI_READ is raised, the "
             "data is used as returned, every word is bit-exact and frame 1's grid rows are in time.",
             future=True)
    grid = map_grid(c)
    set_grids(c, grid, grid, enable=enable_word(path_en=0xF, temporal=True), PREV_MAP_BASE=PREV_VALID,
              **TEMPORAL)
    fill_map(c, PREV_VALID, previous_words(c, seed + 1))
    c.wait_until(c.frame_start(0) + c.frame_period // 2)
    c.write("ENABLE", RECT_ENABLE)
    c.go()
    for k in range(2):
        c.add_scene(random_scene(c, seed + k))
    info = c.build(outdir)
    add_config(outdir, axi_rresp_error=5, axi_read_log=1, check_read_cap=1, min_read_bursts=grid_bursts(c) // 2)
    edit_status(outdir, {"ERROR_STATUS": (AXI_READ, 0xFFFF), "IRQ_STATUS": (2, 0x3)})
    return info


# Under the earlier previous-map limit of 14 the left grid's cap of 2 filled all 16 reads (review
# R10). The memory holds the left grid and previous-map reads until frame 1 has left, and the right
# grid, answered at latency 8, has fetched frame 0's six grid rows before the previous map reaches
# its limit.
@case("read_cap_prev_left_held")
def read_cap_prev_left_held(seed, outdir):
    c = Case("read_cap_prev_left_held", "Identity grids and the temporal bonus on two 160-row frames, "
             "the left grid and previous-map reads held by the memory until frame 1 has left, the right "
             "grid answered at latency 8: the held reads must not keep the right grid off the bus when "
             "frame 1 starts, so every left row counts an underrun (320) and no right row does, and "
             "every previous-map word is late. Words bit-exact.", future=True, **TALL)
    grid = map_grid(c)
    set_grids(c, grid, grid, enable=SEAM_CAP_ENABLE, PREV_MAP_BASE=PREV_VALID, **TEMPORAL)
    fill_map(c, PREV_VALID, previous_words(c, seed + 1))
    c.options.grid_identity_rows = {0: tuple(range(c.height)), 1: tuple(range(c.height))}
    c.options.prev_late_frames = (0, 1)
    for k in range(2):
        c.add_scene(random_scene(c, seed + k))
    frames = c.simulate().output_frames()
    hold = int(frames[1].deadline[-1]) + 200
    info = c.build(outdir)
    set_status(outdir, "GRID_UNDERRUNS", 2 * c.height)
    add_config(outdir, axi_rd_hold_ids=0b1010, axi_rd_hold_until=hold, min_read_bursts=grid_bursts(c),
               check_lag_limit=0, check_lag_step=0, check_lag_rule=0, axi_read_log=1)
    return info


# A frame with the temporal bonus cancelled while its first reads are open. Frame 1's right eye has
# no tuser, so the pairing window closes 1,024 cycles after its left start of frame, and at read
# latency 400 its previous-map reads are still open then.
@case("read_cancel_temporal")
def read_cancel_temporal(seed, outdir):
    c = Case("read_cancel_temporal", "Three frames with the temporal bonus at read latency 400, frame 1 "
             "cancelled for a missing right tuser with 13 previous-map reads open: frame 2 gets its "
             "bonus from its own previous map with no word late, and every word is bit-exact.",
             future=True, axi_rd_latency=400, check_lag=0, check_tready=0)
    today(c, ENABLE=enable_word(path_en=0xF, temporal=True), PREV_MAP_BASE=PREV_VALID, **TEMPORAL)
    fill_map(c, PREV_VALID, previous_words(c, seed + 1))
    for k in range(3):
        c.add_scene(random_scene(c, seed + k), edits=(None, drop_tuser()) if k == 1 else (None, None))
    info = c.build(outdir)
    add_config(outdir, axi_read_log=1)
    return info


# The cap from the first beat on. Without the pause after the first beat, both eyes' grid rows 0 and
# 1 (16 bursts) must arrive on 3 reads in flight before source row 0 is complete, 3,840 cycles
# after the acceptance, also at the seam where frame 0's previous map still reads.
@case("read_cap_row0_latency400")
def read_cap_row0_latency400(seed, outdir):
    c = Case("read_cap_row0_latency400", "Identity grids and the temporal bonus on two back-to-back "
             "1920 x 72 frames at the fastest pixel rate, read latency 400 with arready high half the "
             "time and 30% of due beats held back, no pause after the first beat: the grids' first two "
             "rows arrive on their cap of 3 reads before source row 0 is complete, so GRID_UNDERRUNS "
             "and PREV_UNDERRUNS stay 0. Words bit-exact.", future=True, axi_rd_latency=400,
             frame_blank=0, check_lag=0, axi_seed=seed + 3, **LAG)
    grid = map_grid(c)
    set_grids(c, grid, grid, enable=SEAM_CAP_ENABLE, PREV_MAP_BASE=PREV_VALID, **TEMPORAL)
    fill_map(c, PREV_VALID, previous_words(c, seed + 1))
    for k in range(2):
        c.add_scene(random_scene(c, seed + k))
    info = c.build(outdir)
    add_config(outdir, axi_read_log=1, min_read_bursts=2 * grid_bursts(c), **LAG_AXI)
    return info


# A cancelled frame with the temporal bonus leaves the grids their full cap. Frame 1 is cancelled
# with previous-map bursts it will never read, and frame 2 runs without the bonus. Both grids then
# have frame 2's six grid rows to fetch at read latency 150 and must reach 2 reads each.
@case("read_cap_end_after_cancel")
def read_cap_end_after_cancel(seed, outdir):
    c = Case("read_cap_end_after_cancel", "Identity grids on 160-row frames, frame 0 with the temporal "
             "bonus, frame 1 with it and cancelled for a missing right tuser, frame 2 without it, read "
             "latency 150: each grid reaches its 2 reads open while it fetches frame 2's grid rows, and "
             "no read is ever over its limit. Row 0 of frames 0 and 2 is an underrun on both eyes. "
             "Words bit-exact.", future=True, axi_rd_latency=150, check_lag=0, check_tready=0, **TALL)
    grid = map_grid(c)
    set_grids(c, grid, grid, enable=SEAM_CAP_ENABLE, PREV_MAP_BASE=PREV_VALID, **TEMPORAL)
    fill_map(c, PREV_VALID, previous_words(c, seed + 1))
    c.options.grid_identity_rows = {0: (0,), 2: (0,)}
    c.wait_until(c.frame_start(0) + c.frame_period + c.frame_period // 2)
    c.write("ENABLE", RECT_ENABLE)
    c.go()
    for k, edits in enumerate(((None, None), (None, drop_tuser()), (None, None))):
        c.add_scene(random_scene(c, seed + k), edits=edits)
    info = c.build(outdir)
    add_config(outdir, axi_read_log=1, check_read_cap=1, min_grid_open=2, min_read_bursts=grid_bursts(c),
               check_lag_limit=0, check_lag_step=0, check_lag_rule=0)
    return info

# Randomized grid rectification against the model
STRESS_SIZES = dict(small=dict(width=64, height=24, num_disp=16), mid=dict(width=96, height=40, num_disp=32),
                    wide=dict(width=160, height=48, num_disp=32))
STRESS_GRID_BASE = 0x00300000
STRESS_NAME = re.compile(r"rect_stress_(small|mid|wide)_([0-9]+)$")
STRESS_SEEDS = dict(small=(6, 12, 17, 19, 22, 27, 33, 40), mid=(2, 4, 9, 13, 28), wide=(3, 5, 8, 9, 12))
ENVELOPE_ROWS = 4
STALL_SPACING = 61
# Cycles from a source row's last beat at the port to a safe end of the grid hold,
# and from the end of the trailing grid read's latency to the next row's last beat
# (its first beat to wait for, four beats with gaps, the path to the reach unit and a
# margin)
HOLD_AFTER_ROW = 24
TRAILING_READ_SLACK = 80


def stress_grid(c, rng, outside, base=None):
    """A smooth random map: magnification and shift about the centre, roll, mirrored u and node jitter.

    base, when given, is the other eye's draw, which the map keeps apart from its own shift and roll.
    """
    nx, ny = gsn_rect.grid_shape(c.width, c.height)
    i, j = np.meshgrid(np.arange(nx), np.arange(ny))
    x, y = 32.0 * i, 32.0 * j
    centre_x, centre_y = (c.width - 1) / 2, (c.height - 1) / 2
    if base is None:
        draw = dict(scale_u=rng.uniform(0.9, 1.1), scale_v=rng.uniform(0.9, 1.0),
                    mirror=rng.random() < 0.25, shift_u=rng.uniform(-4, 4), shift_v=rng.uniform(-3, 3),
                    roll=rng.uniform(-1, 1) * min(0.03, 1.5 / c.width))
        if outside:
            kind = rng.choice(["shift", "shrink", "roll"])
            if kind == "shift":
                draw["shift_v"] = rng.choice([-1, 1]) * rng.uniform(5, 9)
            elif kind == "shrink":
                draw["scale_v"] = rng.uniform(1.15, 1.35)
            else:
                draw["roll"] = rng.choice([-1, 1]) * 12.0 / c.width
    else:
        draw = dict(base)
        draw["shift_v"] += rng.uniform(-2.5, 2.5)
        draw["roll"] += rng.uniform(-1, 1) * min(0.02, 1.0 / c.width)
    direction = -1.0 if draw["mirror"] else 1.0
    u = centre_x + direction * draw["scale_u"] * (x - centre_x) + draw["shift_u"]
    v = centre_y + draw["scale_v"] * (y - centre_y) + draw["shift_v"] + draw["roll"] * (x - centre_x)
    grid = np.stack([np.rint(16 * u), np.rint(16 * v)], axis=-1).astype(np.int64)
    grid[..., 0] += rng.integers(-8, 9, grid.shape[:2])
    grid[..., 1] += rng.integers(-2, 3, grid.shape[:2])
    return grid, draw


def in_envelope(c, left, right):
    """The specification's map envelope: reach of the first and last rows and its mean advance."""
    reach = model_reach(c, left, right)
    advance = (reach[-1] - reach[0]) / (c.height - 1)
    return (reach[0] >= -ENVELOPE_ROWS and reach[-1] <= c.height - 1 + ENVELOPE_ROWS
            and advance >= 2 * c.width / c.line_period)


def reach_steps(c, left, right):
    """Whether the clamped reach ever steps by two or more, and whether its stalls are 61 rows apart."""
    reach = np.clip(model_reach(c, left, right), 0, c.height - 1)
    stalls = np.flatnonzero(np.diff(reach) == 0)
    return bool(np.any(np.diff(reach) > 1)), bool(np.all(np.diff(stalls) >= STALL_SPACING))


def both_grids_hold(events, held_rows, latency):
    """End of the hold and read latency where every grid read of both eyes is held.

    The grids share 3 reads, so the right eye's second grid row is asked for only
    once a held read has completed, and it arrives a whole read latency after the
    hold ends. Both eyes must have their grid rows between the same two source rows,
    so the hold ends just after source row held_rows - 1 and the latency leaves room
    for the trailing read before the next source row. At 64 columns a latency near
    400 cycles leaves no such room, and it is cut to what fits.
    """
    first = int(events[held_rows - 1]) + HOLD_AFTER_ROW
    last = int(events[held_rows]) - TRAILING_READ_SLACK
    latency = min(latency, last - first)
    return first + (last - first - latency) // 2, latency


def stress_case(size, number, outdir):
    """One seed of the family: maps, frames, AXI timing, backpressure, underruns and RRESP are drawn."""
    size_index = list(STRESS_SIZES).index(size)
    rng = np.random.default_rng([number, 7, size_index])
    sizes = STRESS_SIZES[size]
    frames = int(rng.integers(2, 4))
    out_ready = int(rng.choice([100, 100, 100, 85, 60, 35]))
    late_eyes = str(rng.choice(["none", "none", "none", "none", "both", "both", "left", "right"]))
    axi = dict(axi_rd_latency=int(rng.integers(8, 401)), axi_seed=number, out_ready_seed=number + 17)
    late_config = dict(axi_ar_ready_pct=int(rng.integers(30, 101)), axi_r_gap_pct=int(rng.integers(0, 61)),
                       axi_r_interleave=int(rng.integers(0, 2)))
    map_en = bool(rng.random() < 0.5)

    # maps of each frame, some outside the envelope and some with the eyes apart
    c = Case(f"rect_stress_{size}_{number}", "", map_base=MAP_A if map_en else 0, out_ready_pct=out_ready,
             **axi, **sizes)
    maps, inside, steps, spaced = [], True, False, True
    for frame in range(frames):
        if frame and rng.random() < 0.3:
            maps.append(maps[-1])
            continue
        outside = bool(rng.random() < 0.3)
        left, draw = stress_grid(c, rng, outside)
        right = stress_grid(c, rng, outside, draw)[0] if rng.random() < 0.5 else left.copy()
        rect = frame == 0 or rng.random() < 0.85
        maps.append((left, right, rect, draw, in_envelope(c, left, right)))
    bases = []
    for frame, (left, right, rect, _, envelope) in enumerate(maps):
        base = STRESS_GRID_BASE + 0x2000 * frame
        c.memory.update(gsn_rect.grid_memory(left, base, c.width))
        c.memory.update(gsn_rect.grid_memory(right, base + 0x1000, c.width))
        bases.append(base)
        if rect:
            step, apart = reach_steps(c, left, right)
            inside &= envelope
            steps |= step
            spaced &= apart

    # registers of frame k are committed in the middle of frame k - 1
    def registers(frame):
        left, right, rect, _, _ = maps[frame]
        enable = enable_word(path_en=0xF, rect=rect, map_en=map_en)
        values = dict(ENABLE=enable, GRID_BASE_L=bases[frame], GRID_BASE_R=bases[frame] + 0x1000)
        if map_en:
            values["MAP_BASE"] = MAP_A
        return values

    today(c, **registers(0))
    period = c.frame_period + GRID_WAIT
    for frame in range(1, frames):
        c.wait_until(LEAD + (frame - 1) * period + period // 2)
        c.configure(**registers(frame))
        c.go()
    if out_ready < 100:
        c.done_slack = int(c.width * c.height * 2 * 100 / out_ready) + 500
    for frame in range(frames):
        c.add_scene(random_scene(c, number * 10 + frame), edits=GRID_WAIT_EDITS)

    # Grid reads of the late eyes are held into a line of frame 0, so the rows whose source
    # row is in by then are underruns for certain and the later ones are not. One late eye
    # and the newest-row seeds have every held read issued before the hold ends and are held
    # to the middle of the line. With all grid reads of both eyes held, one read trails the
    # hold by a read latency (see both_grids_hold).
    config = dict(late_config)
    held_rows = 0
    newest = False
    if late_eyes != "none" and maps[0][2]:
        events = c.simulate().output_frames()[0].row_complete_times
        held_rows = int(rng.integers(1, c.height // 2 + 1))
        rows = tuple(range(held_rows))
        config["axi_rd_hold_until"] = int(events[held_rows - 1]) + c.line_period // 2
        config["axi_rd_hold_ids"] = dict(both=GRID_IDS, left=0b0010, right=0b0100)[late_eyes]
        # Half of the seeds with both eyes late let grid row 0 through, so the late rows
        # take grid row 0 as the newest one in place of the identity. A separate draw keeps
        # the other draws of a seed as they were.
        newest = late_eyes == "both" and np.random.default_rng([number, 11, size_index]).random() < 0.5
        if late_eyes == "both" and not newest:
            hold, latency = both_grids_hold(events, held_rows, axi["axi_rd_latency"])
            config["axi_rd_hold_until"] = hold
            if latency != axi["axi_rd_latency"]:
                axi["axi_rd_latency"] = c.cfg["axi_rd_latency"] = latency
        if newest:
            config["axi_rd_hold_from"] = -(-4 * gsn_rect.grid_shape(c.width, c.height)[0] // 64)
            c.options.grid_newest_rows = {0: ({row: 0 for row in rows}, {row: 0 for row in rows})}
        elif late_eyes == "both":
            c.options.grid_identity_rows = {0: rows}
        else:
            c.options.grid_identity_eye_rows = {0: (rows, ()) if late_eyes == "left" else ((), rows)}
    else:
        late_eyes = "none"

    rresp = bool(rng.random() < 0.3)
    reads = sum(grid_bursts(c) for frame in maps if frame[2])
    if rresp:
        config["axi_rresp_error"] = int(rng.integers(0, reads))

    # What the specification promises decides the checks. Rows ahead of a reach step of two
    # find their data late (review S9, a known issue), and at these heights the envelope's
    # four rows above and below admit a reach that steps by two every few rows, so the lag
    # is held to the pacing rule only for maps without such steps.
    ready = out_ready == 100
    lag = ready and inside and not steps and late_eyes == "none"
    c.cfg["check_lag"] = int(ready)
    c.cfg["check_tready"] = int(ready)
    config["min_read_bursts"] = reads
    if ready:
        config["check_lag_limit"] = int(lag)
        config["check_lag_rule"] = int(lag)
        config["check_lag_step"] = int(lag and spaced)
    kinds = "; ".join(f"frame {frame} " + ("inside" if envelope else "outside") + " the envelope"
                      + (", mirrored u" if draw["mirror"] else "") + ("" if rect else ", RECT_EN clear")
                      for frame, (_, _, rect, draw, envelope) in enumerate(maps))
    late = "no grid read late" if late_eyes == "none" else (
        f"grid reads of frame 0{' after grid row 0' if newest else ''} late on "
        f"{'both eyes' if late_eyes == 'both' else 'the ' + late_eyes + ' eye'} for rows 0 to {held_rows - 1}")
    checks = ("tready and the lag checked" if lag else "tready checked, reach steps of two" if ready and steps
              else "tready checked" if ready else "tready not checked")
    c.description = (f"Seed {number} of the random grid maps at {c.width} x {c.height}, {frames} frames ({kinds}), "
                     f"read latency {axi['axi_rd_latency']}, arready {late_config['axi_ar_ready_pct']}%, "
                     f"{late_config['axi_r_gap_pct']}% of read beats held back, output ready {out_ready}%, "
                     f"{late}, RRESP error {'on' if rresp else 'off'}, map {'on' if map_en else 'off'}: words, "
                     f"flags, counters and map against the model, {checks}.")
    info = c.build(outdir)
    add_config(outdir, **config)
    if rresp:
        edit_status(outdir, {"ERROR_STATUS": (AXI_READ, 0xFFFF), "IRQ_STATUS": (2, 0x3)})
    return info


def register_stress():
    for size, seeds in STRESS_SEEDS.items():
        for number in seeds:
            CASES[f"rect_stress_{size}_{number}"] = (
                lambda seed, outdir, size=size, number=number: stress_case(size, number, outdir))


register_stress()


def lookup(name):
    """A registered case, or any seed of the random families by its name."""
    if name in CASES:
        return CASES[name]
    match = STRESS_NAME.match(name or "")
    if match:
        return lambda seed, outdir: stress_case(match.group(1), int(match.group(2)), outdir)
    match = PACE_STRESS_NAME.match(name or "")
    if match:
        return lambda seed, outdir: pace_stress_case(int(match.group(1)), outdir)
    match = RESET_SWEEP_NAME.match(name or "")
    if match:
        return lambda seed, outdir: reset_sweep_case(int(match.group(1)), outdir)
    match = PACE_SWEEP_NAME.match(name or "")
    if match:
        return lambda seed, outdir: pace_sweep_case(int(match.group(1)), outdir)
    match = WAIT_SWEEP_NAME.match(name or "")
    if match:
        return lambda seed, outdir: wait_sweep_case(match.group(1), int(match.group(2)), outdir)
    return None


# Review S7: a mirrored map whose first samples read the last pixel of the newest source row
MIRROR_SIZES = dict(small=dict(width=64, height=24, num_disp=16), tall=TALL, mid=STRESS_SIZES["mid"],
                    wide=STRESS_SIZES["wide"])


def mirror_newest_grids(c):
    """Left u = W - 1 - x/2 at v = y, right u = W - 1 - 3x/4 at v = y - 1/4: both reach row y."""
    nx, ny = gsn_rect.grid_shape(c.width, c.height)
    i, j = np.meshgrid(np.arange(nx), np.arange(ny))
    left = np.stack([16 * (c.width - 1) - 256 * i, 512 * j], axis=-1).astype(np.int64)
    right = np.stack([16 * (c.width - 1) - 384 * i, 512 * j - 4], axis=-1).astype(np.int64)
    return left, right


def mirror_newest_case(size, outdir):
    # Row y starts once source row y is complete, and its first sample (x = 0) reads column
    # W - 1 of that row, the beat that completed it. On the left eye the second sample reads
    # it too, so the first two samples, which take the two cache copies in turn, both need
    # the newest pixel.
    c = Case(f"rect_mirror_newest_{size}", "Both eyes mirrored in u with the reach at the newest source "
             "row (left u = W - 1 - x/2 at v = y, right u = W - 1 - 3x/4 at v = y - 1/4): each row starts "
             "when its source row is complete, and its first two samples read that row's last pixel from "
             "both cache copies. Words, flags, tready and the lag against the model.", future=True,
             **MIRROR_SIZES[size])
    left, right = mirror_newest_grids(c)
    set_grids(c, left, right)
    reach = model_reach(c, left, right)
    if reach.tolist() != list(range(c.height)):
        raise RuntimeError("the mirrored maps do not reach row y")
    for k in range(2):
        c.add_scene(random_scene(c, 40 + k), edits=GRID_WAIT_EDITS)
    info = c.build(outdir)
    add_config(outdir, min_read_bursts=2 * grid_bursts(c))
    return info


for _size in MIRROR_SIZES:
    CASES[f"rect_mirror_newest_{_size}"] = (lambda seed, outdir, size=_size: mirror_newest_case(size, outdir))


# Review S4: lines 1 to 4 all late
@case("lag_lines1to4_gap")
def lag_lines1to4_gap(seed, outdir):
    # P is the shortest of the first four line periods, so with all four at 4017 the lag
    # target is 12 x 4017 + PACE_CONST = 63,500, over 16 of the later periods of 3968. The
    # specification makes the 16P promise and the 64-cycle promise only for a constant line
    # period, so neither is checked. The pacing rule itself holds for every frame, so each
    # row is compared with it, and MAX_ROW_LAG with the measured lag.
    c = Case("lag_lines1to4_gap", "Identity grids at line period 3968 with 49 more cycles before each "
             "of lines 1 to 4: P is 4017 and L = 63,500. Words and tready are checked, and each row "
             "against the pacing rule. The 16P limit and the 64-cycle step are promised only for a "
             "constant line period, so they are not checked.", axi_rd_latency=400, **LAG)
    grid = map_grid(c)
    set_grids(c, grid, grid)

    def edit(items):
        lines = lines_of(items)
        out = join(lines[:1])
        for row in range(1, 5):
            out += [("gap", 49)] + lines[row]
        return out + join(lines[5:])

    c.add_scene(random_scene(c, seed), edits=(edit, edit))
    info = c.build(outdir)
    add_config(outdir, lag_register_slack=0, check_lag_limit=0, check_lag_step=0, min_read_bursts=grid_bursts(c),
               **LAG_AXI)
    return info


# Review of the true-span write gate
def floor_drop_grid(c):
    """Node column 1 pulled up by 60 rows on grid rows 2 and 4: the reach stays y, while the
    lowest source row a row reads climbs to 32 at row 32 and falls to 4 at row 64 (96 to 68
    over rows 96 to 127)."""
    grid = gsn_rect.identity_grid(c.width, c.height)
    grid[2, 1, 1] -= 60 * 16
    grid[4, 1, 1] -= 60 * 16
    return grid


@case("gate_floor_drop")
def gate_floor_drop(seed, outdir):
    # At one pixel per cycle without blanking the input always waits at the write gate. When
    # row 32 is the next row to start, a gate on the true floors of the rows it holds lets the
    # input run to source row 95, while rows 33 to 64, not yet asked for, read rows 30 down to
    # 5. The reach never falls, so none of them is the exception of the specification and
    # every sample must read its own source row.
    c = Case("gate_floor_drop", "A map whose lowest source row falls by 28 rows over 32 rows while "
             "the reach advances by one a row, both eyes, 160-row frames at one pixel per cycle "
             "without blanking: the input is held back and every word and flag is as the sample "
             "rule gives it.", pixel_gap=1, line_blank=0, frame_blank=0, check_lag=0,
             check_tready=0, **TALL)
    c.done_slack = 50000
    grid = floor_drop_grid(c)
    set_grids(c, grid, grid)
    for k in range(2):
        c.add_scene(random_scene(c, seed + k), edits=GRID_WAIT_EDITS)
    info = c.build(outdir)
    add_config(outdir, expect_input_stall=1, min_read_bursts=2 * grid_bursts(c))
    return info


def full_span_seam(c, seed, outdir, offset=8.0, pull=322):
    grid = map_grid(c, offset=offset)
    grid[3, 0, 1] -= pull * 16
    set_grids(c, grid, grid)
    for k in range(2):
        c.add_scene(random_scene(c, seed + k))
    info = c.build(outdir)
    add_config(outdir, min_read_bursts=2 * grid_bursts(c), **LAG_AXI)
    return info


@case("gate_seam_full_span")
def gate_seam_full_span(seed, outdir):
    # Every node is at v = y + 8 except node column 0 of grid row 3, 322 rows higher, so rows
    # 63 to 71 all reach source row 71 while the columns left of x = 32 read up to row 9
    # (row 71 at x = 0 is clamped to its span floor, row 9). These rows can only be read after
    # E(71), and the next frame's row 1 starts to overwrite row 9 one line period later, so a
    # cache of 64 rows must hold that input until row 71 has been read.
    c = Case("gate_seam_full_span", "Two frames back to back at line period 3968 and AXI read "
             "latency 400, both eyes at v = y + 8 with the first 32 columns of rows 65 to 71 "
             "reaching up to 62 rows above: bit-exact and tready never low.", axi_rd_latency=400,
             frame_blank=0, check_lag=0, **LAG)
    return full_span_seam(c, seed, outdir)


@case("gate_seam_full_span_words")
def gate_seam_full_span_words(seed, outdir):
    # The words of the case above alone, so that a gate which lets row 9 go instead of holding
    # the input fails here even while the hold itself is a known issue.
    c = Case("gate_seam_full_span_words", "The frames of gate_seam_full_span with tready not "
             "checked: every word and flag of row 71 comes from source rows 9 to 71 of frame 0.",
             axi_rd_latency=400, frame_blank=0, check_lag=0, check_tready=0, **LAG)
    return full_span_seam(c, seed, outdir)

@case("gate_seam_full_span_down4")
def gate_seam_full_span_down4(seed, outdir):
    # The same inside the map envelope: v = y + 4 with node column 0 of grid row 3 raised by
    # 300 rows, so rows 67 to 71 share source row 71 and row 71 again reads row 9.
    c = Case("gate_seam_full_span_down4", "Two frames back to back at line period 3968 and AXI read "
             "latency 400, both eyes at v = y + 4 with the first 32 columns of rows 65 to 71 "
             "reaching up to 62 rows above: bit-exact and tready never low.", axi_rd_latency=400,
             frame_blank=0, check_lag=0, **LAG)
    return full_span_seam(c, seed, outdir, offset=4.0, pull=300)


@case("gate_hold_lag")
def gate_hold_lag(seed, outdir):
    # The hold is long enough for the input to run the full 63 rows ahead to the gate.
    # While the output is held the input runs ahead of the rows being read, up to the write
    # gate, and each row's lag is still counted from its own source row event. Nothing limits
    # the lag here, so only the measured rows and MAX_ROW_LAG are compared.
    c = Case("gate_hold_lag", "Identity grids on 160-row frames, m_axis_out_tready low for 120 line "
             "periods from the middle of row 10: every word is bit-exact, every row has its lag and "
             "MAX_ROW_LAG equals the largest one measured.", frame_blank=40000, check_tready=0, **TALL)
    c.done_slack = 120 * c.line_period + 20000
    grid = map_grid(c)
    set_grids(c, grid, grid)
    for k in range(2):
        c.add_scene(random_scene(c, seed + k), edits=GRID_WAIT_EDITS)
    start = int(c.simulate().output_frames()[0].deadline[10]) - c.width
    info = c.build(outdir)
    add_config(outdir, out_hold_start=start, out_hold_cycles=120 * c.line_period, expect_input_stall=1,
               check_lag_limit=0, check_lag_step=0, check_lag_rule=0, check_events=1)
    return info


@case("gate_floor_drop_backpressure")
def gate_floor_drop_backpressure(seed, outdir):
    # The same map at the sensors' rate. With the output ready 5% of cycles a row leaves about
    # every 640 cycles against a line period of 384, so the input again waits at the gate.
    c = Case("gate_floor_drop_backpressure", "The map of gate_floor_drop at one pair every 2 cycles "
             "with 320 cycles of line blanking and m_axis_out_tready high 5% of cycles: every word "
             "and flag is as the sample rule gives it.", out_ready_pct=5, out_ready_seed=seed + 7,
             check_lag=0, check_tready=0, **TALL)
    c.done_slack = c.width * c.height * 2 * 20 + 500
    grid = floor_drop_grid(c)
    set_grids(c, grid, grid)
    for k in range(2):
        c.add_scene(random_scene(c, seed + k), edits=GRID_WAIT_EDITS)
    info = c.build(outdir)
    add_config(outdir, expect_input_stall=1, min_read_bursts=2 * grid_bursts(c))
    return info


@case("gate_mirror_release")
def gate_mirror_release(seed, outdir):
    # Mirrored with the right end 30 rows higher, so the last sample of row y reads source
    # column 0 of row y - 20, the row's lowest. A gate on true floors frees that row as soon
    # as row y is done, and the input waiting at the gate then writes column 0 of row y + 44
    # into the same cache slot. The release must come after that last read on both copies.
    c = Case("gate_mirror_release", "A horizontally mirrored map whose rows fall by 30 source rows "
             "from left to right, 160-row frames at one pixel per cycle without blanking: every word "
             "and flag is as the sample rule gives it.", pixel_gap=1, line_blank=0, frame_blank=0,
             check_lag=0, check_tready=0, **TALL)
    c.done_slack = 50000
    grid = gsn_rect.identity_grid(c.width, c.height)
    grid[:, 0, 0] = (c.width - 1) * 16
    grid[:, 1, 0] = (c.width - 1 - 32) * 16
    grid[:, 0, 1] += 10 * 16
    grid[:, 1, 1] -= 20 * 16
    set_grids(c, grid, grid)
    for k in range(2):
        c.add_scene(random_scene(c, seed + k), edits=GRID_WAIT_EDITS)
    info = c.build(outdir)
    add_config(outdir, expect_input_stall=1, min_read_bursts=2 * grid_bursts(c))
    return info


# Write gate windows at the top level, each refused beat held to the specification's rule
def fold_grid(c, ahead, fall, up=0):
    """v = y + ahead, with grid row 4 lowered by fall rows and node column 0 reading up rows higher.

    The reach falls from row 96 to row 127 and climbs back from row 128. Every row reads at or
    below the span floor of the rows before it, so no row is the exception of the
    specification and every word is fixed by the sample rule alone.
    """
    grid = map_grid(c, offset=ahead)
    grid[4, :, 1] -= int(fall * 16)
    grid[:, 0, 1] -= int(up * 16)
    return grid


def gate_window_case(c, seed, outdir, left, right, frames=2, edits=GRID_WAIT_EDITS, held=(0, 1), align=None):
    c.done_slack = 50000
    set_grids(c, left, right)
    for k in range(frames):
        c.add_scene(random_scene(c, seed + k), edits=edits[k] if isinstance(edits, list) else edits)
    if align is not None:
        c.align_start(align)
    info = c.build(outdir)
    if align is not None and c.align_times is not None and not c.probe and info["frames_out"] != frames:
        raise RuntimeError(f"{info['frames_out']} of {frames} frames paired after the alignment")
    if held == (0, 1):
        add_config(outdir, expect_input_stall=1, min_read_bursts=2 * grid_bursts(c))
    else:
        add_config(outdir, expect_hold_eyes=sum(1 << eye for eye in held), min_read_bursts=2 * grid_bursts(c))
    return info


# One pixel a cycle without blanking, so the input always waits at the write gate
GATE_FAST = dict(pixel_gap=1, line_blank=0, frame_blank=0, check_lag=0, check_tready=0, **TALL)

# With one eye far from the other the write gate holds one eye far longer, so the second start
# of frame can come more than SOF_WINDOW after the first. These cases run more than once, and
# the model pairs the frames at the cycles in which the run before the checked one took each beat.
PAIRED_AT_PORTS = ("; frames are paired at the cycles in which the ports took their starts of frame, "
                   "and a frame whose second start comes past SOF_WINDOW is discarded")


@case("gate_fold")
def gate_fold(seed, outdir):
    # The window after a drop of the pair reach (design review G3): both eyes fall by 12 rows
    # over rows 96 to 127, while the rows after them wait to be decided.
    c = Case("gate_fold", "Both eyes at v = y + 6 with node column 0 reading 48 rows higher and the "
             "reach falling by 12 rows over rows 96 to 127, 160-row frames at one pixel per cycle "
             "without blanking: every word as the model gives it and every refused beat within the "
             "hold rule.", **GATE_FAST)
    grid = fold_grid(c, 6.0, 44.0, up=48.0)
    return gate_window_case(c, seed, outdir, grid, grid)


@case("gate_pair_fold")
def gate_pair_fold(seed, outdir):
    # The left eye alone reads 40 rows low and falls by 36 rows over rows 96 to 127, so the
    # pair reach, the larger of the two, falls from 136 to about 115 and then follows the
    # right eye's identity. The right start of frame 1 comes about 3,900 cycles early, so it is
    # delayed by the lead a first run measured, and frame 1 pairs across the seam.
    c = Case("gate_pair_fold", "Left eye at v = y + 40 falling by 36 rows over rows 96 to 127, right eye "
             "the identity, 160-row frames at one pixel per cycle without blanking, the leading start of "
             "frame 1 delayed by the lead a first run measured: both frames paired, every word as the "
             "model gives it and every refused beat within the hold rule" + PAIRED_AT_PORTS + ".",
             **GATE_FAST)
    return gate_window_case(c, seed, outdir, fold_grid(c, 40.0, 68.0), map_grid(c), align=1)


@case("gate_pair_far")
def gate_pair_far(seed, outdir):
    # The left eye reads 70 rows up, so every left sample is clamped to the pair's span floor
    # y - 62 and the left eye's own bound lies far below the pair's. Each frame starts with
    # rows whose own reach is above the image, before the first row is asked for. The right
    # eye's rows are read about as they come in, so only the left eye has to be held.
    c = Case("gate_pair_far", "Left eye at v = y - 70, right eye the identity, 160-row frames at one "
             "pixel per cycle without blanking: the left words come from the span floor of the pair, "
             "every word as the model gives it and every refused beat within the hold rule"
             + PAIRED_AT_PORTS + ".", **GATE_FAST)
    return gate_window_case(c, seed, outdir, map_grid(c, offset=-70.0), map_grid(c), frames=3, held=(0,))


@case("gate_pair_far_seam")
def gate_pair_far_seam(seed, outdir):
    # The maps of gate_pair_far on two frames back to back. The left eye is held about 3,500
    # cycles longer than the right one in frame 0, so a first run measures that lead, and the
    # right start of frame 1 is delayed by it. Frame 1 then pairs, and its left rows come in
    # while the last rows of frame 0 are still read from the cache they overwrite.
    c = Case("gate_pair_far_seam", "The maps of gate_pair_far on two frames back to back at one pixel "
             "per cycle, the right start of frame 1 delayed by as many cycles as the left eye was held "
             "longer in a first run: both frames paired, every word as the model gives it and every "
             "refused beat within the hold rule" + PAIRED_AT_PORTS + ".", **GATE_FAST)
    c.done_slack = 50000
    set_grids(c, map_grid(c, offset=-70.0), map_grid(c))
    for k in range(2):
        c.add_scene(random_scene(c, seed + k), edits=GRID_WAIT_EDITS)
    c.align_start(1)
    info = c.build(outdir)
    if c.align_times is not None and not c.probe and info["frames_out"] != 2:
        raise RuntimeError(f"{info['frames_out']} frames paired after the alignment, the case needs both")
    add_config(outdir, expect_hold_eyes=1, min_read_bursts=2 * grid_bursts(c))
    return info


CANCEL_HOLD_LINES = 260


@case("gate_pair_cancel")
def gate_pair_cancel(seed, outdir):
    # Frame 1's right start of frame comes 1,500 cycles before its left one, so it is cancelled
    # after the pairing window, while the output hold keeps the rectifiers well behind frame 0's
    # input. The left eye is held behind the hold and the right eye drops frame 1, so the right
    # start of frame 2 leads by many line periods. A first run measures that lead, and the right
    # start of frame 2 is delayed by it, so that frame 2 pairs.
    c = Case("gate_pair_cancel", "The maps of gate_pair_far at sensor rate, m_axis_out_tready low for "
             "260 line periods from row 100 of frame 0, frame 1 cancelled by an unpaired start of frame "
             "and the right start of frame 2 delayed by the lead a first run measured: frames 0 and 2 "
             "bit-exact, SOF_UNPAIRED raised and every refused beat within the hold rule"
             + PAIRED_AT_PORTS + ".", check_lag=0, check_tready=0, **TALL)
    c.done_slack = CANCEL_HOLD_LINES * c.line_period + 50000
    late = 1500
    early = [("gap", late)]
    edits = [GRID_WAIT_EDITS, (lambda items: early + list(items), hold_first_line(late)), GRID_WAIT_EDITS]
    set_grids(c, map_grid(c, offset=-70.0), map_grid(c))
    for k in range(3):
        c.add_scene(random_scene(c, seed + k), edits=edits[k])
    # From the stream timing, so that every run holds the output alike
    start = int(c.simulate(nominal=True).output_frames()[0].deadline[100]) - c.width
    c.align_start(2)
    info = c.build(outdir)
    if c.align_times is not None and not c.probe and info["frames_out"] != 2:
        raise RuntimeError(f"{info['frames_out']} frames paired after the alignment, the case needs frames 0 and 2")
    add_config(outdir, out_hold_start=start, out_hold_cycles=CANCEL_HOLD_LINES * c.line_period,
               min_read_bursts=2 * grid_bursts(c))
    return info


# Output-side catch-up: lag cases checked at the ports against the model's reach and envelope
PACE_CHECKS = dict(check_pace=1, lag_register_slack=0, check_lag_rule=0)


def pace_case(c, outdir, inside=True, reads=1, **cfg):
    info = c.build(outdir)
    values = dict(PACE_CHECKS, min_read_bursts=reads * grid_bursts(c), **LAG_AXI)
    if not inside:
        values.update(pace_inside=0, check_lag_limit=0, check_lag_step=0)
    values.update(cfg)
    add_config(outdir, **values)
    return info


def node_rows(c):
    return 32 * np.arange(gsn_rect.grid_shape(c.width, c.height)[1])


def profile_grid(c, offset_rows):
    """Identity grid with every node of grid row j moved down by offset_rows[j] rows (1/16 row)."""
    grid = map_grid(c)
    grid[..., 1] += np.rint(16 * np.asarray(offset_rows, dtype=float)).astype(np.int64)[:, None]
    return grid


@case("lag_layout_shift_down_future")
def lag_layout_shift_down_future(seed, outdir):
    c = Case("lag_layout_shift_down_future", "640 x 1200 x 32 at line period 1408, both eyes at v = y + 4 "
             "with AXI read latency 400: the last five rows share source row H - 1, yet every row leaves "
             "within 16 line periods, the lag moves by at most 64 cycles where the reach advances by one "
             "and tready stays high (needs the output-side catch-up).", future=True, line_blank=128,
             axi_rd_latency=400, **LAYOUT)
    grid = map_grid(c, offset=4.0)
    set_grids(c, grid, grid)
    c.add_scene(random_scene(c, seed))
    return pace_case(c, outdir)


@case("lag_layout_bottom_steps_future")
def lag_layout_bottom_steps_future(seed, outdir):
    # v = y + (y - 1024) / 44 below row 1024: steps of two every 44 rows over the last 177 rows,
    # ending at v = y + 4 on the last row, the map of the full-size review at the layout size.
    c = Case("lag_layout_bottom_steps_future", "640 x 1200 x 32 at line period 1408, both eyes at v = y "
             "down to row 1024 and then one row lower every 44 rows, reaching v = y + 4 on the last row: "
             "the reach steps by two three times above the bottom group, and every row leaves within 16 "
             "line periods with the lag moving by at most 64 cycles where the reach advances by one "
             "(needs the output-side catch-up).", future=True, line_blank=128, axi_rd_latency=400,
             **LAYOUT)
    grid = profile_grid(c, np.maximum(node_rows(c) - 1024, 0) / 44)
    set_grids(c, grid, grid)
    c.add_scene(random_scene(c, seed))
    return pace_case(c, outdir)


@case("seam_p6666_future")
def seam_p6666_future(seed, outdir):
    # 60 frames per second at P = 6666 leave 800 cycles of vertical blanking. Rows 0 to 4 of the
    # second frame wait for its source row 0 behind the first frame's last rows.
    c = Case("seam_p6666_future", "An identity frame, then a v = y - 4 frame after 800 cycles of "
             "vertical blanking at line period 6666, at full width with AXI read latency 400: every row "
             "of both frames within 16 line periods, the lag moving by at most 64 cycles where the reach "
             "advances by one, tready high (needs the output-side catch-up).", future=True,
             axi_rd_latency=400, line_blank=6666 - 2 * 1920, frame_blank=800, **LAG)
    seam_case(c, seed)
    return pace_case(c, outdir, reads=2)


@case("lag_layout_magnify3_future")
def lag_layout_magnify3_future(seed, outdir):
    c = Case("lag_layout_magnify3_future", "640 x 1200 x 32 at line period 1408, both eyes magnified by "
             "about 3% with AXI read latency 400: the reach stalls about every 33 rows, and every row "
             "leaves within 16 line periods with tready high (needs the output-side catch-up).",
             future=True, line_blank=128, axi_rd_latency=400, **LAYOUT)
    grid = map_grid(c, scale=0.97)
    set_grids(c, grid, grid)
    c.add_scene(random_scene(c, seed))
    return pace_case(c, outdir)


@case("lag_layout_stall31_future")
def lag_layout_stall31_future(seed, outdir):
    # v = 30y / 31, so the reach stalls every 31 rows, the closest the envelope's backlog bound
    # allows at full size. The nodes round to 1/16 row, which puts some stalls 30 or 32 apart.
    c = Case("lag_layout_stall31_future", "640 x 1200 x 32 at line period 1408, both eyes at v = 30y / 31 "
             "with AXI read latency 400: the reach stalls every 30 to 32 rows, and every row leaves "
             "within 16 line periods with tready high (needs the output-side catch-up).", future=True,
             line_blank=128, axi_rd_latency=400, **LAYOUT)
    rows = node_rows(c)
    grid = profile_grid(c, -rows / 31.0)
    set_grids(c, grid, grid)
    c.add_scene(random_scene(c, seed))
    # Stalls 30 rows apart: the 64-cycle change is not promised.
    return pace_case(c, outdir, check_lag_step=0)


def back_to_back(seed, outdir, name, period):
    c = Case(name, f"Two frames with identity grids at line period {period} without vertical blanking, "
             "at full width with AXI read latency 400: the fast tail of the first frame never freezes "
             "the pipeline with the output ready, so tready stays high, and every row of both frames "
             "leaves within 16 line periods.", axi_rd_latency=400, line_blank=period - 2 * 1920,
             frame_blank=0, **LAG)
    grid = map_grid(c)
    set_grids(c, grid, grid)
    for k in range(2):
        c.add_scene(random_scene(c, seed + k))
    return pace_case(c, outdir, reads=2)


@case("lag_back_to_back")
def lag_back_to_back(seed, outdir):
    return back_to_back(seed, outdir, "lag_back_to_back", 3968)


@case("lag_back_to_back_slow")
def lag_back_to_back_slow(seed, outdir):
    return back_to_back(seed, outdir, "lag_back_to_back_slow", 6666)


# A source line paused part way (design review K17 and K21). The rows whose pairs wait for the
# paused row find their words late, and each must end by max(deadline(y), R(y) + 16), R taken
# from the port events. A paused line breaks the constant line period of the lag promise, so the
# 16P limit and the 64-cycle change are left out.
PAUSE_ROW = 40
PAUSE_CYCLES = 10000


def pause_lag_case(seed, outdir, name, description, grid_of):
    c = Case(name, description, future=True, axi_rd_latency=400, **LAG)
    grid = grid_of(c)
    set_grids(c, grid, grid)
    pause = pause_lines((PAUSE_ROW,), PAUSE_CYCLES)
    c.add_scene(random_scene(c, seed), edits=(pause, pause))
    return pace_case(c, outdir, check_pace_limit=0, check_pace_step=0, check_lag_limit=0, check_lag_step=0)


def mirror_grid(c):
    """u = W - 1 - x at v = y: every row reads its newest source row right to left."""
    grid = map_grid(c)
    grid[..., 0] = 16 * (c.width - 1) - grid[..., 0]
    return grid


@case("lag_line_pause")
def lag_line_pause(seed, outdir):
    return pause_lag_case(seed, outdir, "lag_line_pause", f"Identity grids at line period 3968, both eyes "
                          f"pausing {PAUSE_CYCLES:,} cycles after beat W/2 of source row {PAUSE_ROW}: every "
                          "word bit-exact, tready high, and every row ends on its deadline or, where its words "
                          "are late, by R(y) + 16.", map_grid)


@case("lag_line_pause_mirror")
def lag_line_pause_mirror(seed, outdir):
    return pause_lag_case(seed, outdir, "lag_line_pause_mirror", "Both eyes mirrored (u = W - 1 - x at v = y), "
                          f"so no row streams, at line period 3968 with a pause of {PAUSE_CYCLES:,} cycles "
                          f"after beat W/2 of source row {PAUSE_ROW}: every word bit-exact, tready high, and "
                          "every row ends on its deadline or, where its words are late, by R(y) + 16 with "
                          "R taking PACE_FLOOR + W.", mirror_grid)


@case("rect_row0_latency400_future")
def rect_row0_latency400_future(seed, outdir):
    # No pause after the first beat: the grid rows of each frame come back while its source
    # row 0 arrives, and a row may start streaming only once its own grid rows are in.
    c = Case("rect_row0_latency400_future", "Two frames with a grid map (v = y + 1.5 with a roll of 0.001 "
             "rows per column and 1% magnification) read at AXI read latency 400 under AR and R "
             "backpressure, with no pause after the first beat: GRID_UNDERRUNS stays 0, row 0 of every "
             "frame is within 1 LSB of the floating-point sampler, and every row within 16 line periods "
             "(needs the grid reads and the streaming rectifier).", future=True, axi_rd_latency=400,
             frame_blank=4 * 3968, **LAG)
    grid = map_grid(c, scale=0.99, offset=1.5, roll=0.001)
    set_grids(c, grid, grid)
    for k in range(2):
        c.add_scene(random_scene(c, seed + k))
    return pace_case(c, outdir, reads=2)


OUT_HOLD_ROW = 300
OUT_HOLD_LINES = 20


def out_hold_case(c, seed, outdir, grid, row, ahead=0):
    """m_axis_out_tready low for OUT_HOLD_LINES line periods from the first line time of row.

    The row is due at E(row + ahead) + L on a map that reads ahead rows below, and the hold
    starts 2W before, as its first pixels leave. The limit is checked only from the row the
    model says the rows are back within it.
    """
    set_grids(c, grid, grid)
    c.done_slack = OUT_HOLD_LINES * c.line_period + 20000
    source_row = c.frame_start(0) + (row + ahead) * c.line_period + 2 * (c.width - 1)
    start = source_row + gsn_pace.lag_target(c.line_period, c.width, c.num_disp) - 2 * c.width
    c.add_scene(random_scene(c, seed))
    return pace_case(c, outdir, out_hold_start=start, out_hold_cycles=OUT_HOLD_LINES * c.line_period,
                     check_lag_limit=0, check_lag_step=0, pace_hold_row=row)


@case("out_hold_shift_down_future")
def out_hold_shift_down_future(seed, outdir):
    # Row 300 is far from the ramp of the bottom group.
    c = Case("out_hold_shift_down_future", "640 x 1200 x 32 at line period 1408, both eyes at v = y + 4, "
             f"m_axis_out_tready low for {OUT_HOLD_LINES} line periods from row {OUT_HOLD_ROW} and then "
             "high: every word bit-exact, input holds as the specification's rule allows, and the rows "
             "after the release back within 16 line periods (needs the output-side catch-up).",
             future=True, line_blank=128, axi_rd_latency=400, check_tready=0, **LAYOUT)
    return out_hold_case(c, seed, outdir, map_grid(c, offset=4.0), OUT_HOLD_ROW, ahead=4)


SLOW_HOLD_ROW = 12
SLOW_PERIOD = 6666


@case("out_hold_p6666")
def out_hold_p6666(seed, outdir):
    # At P = 6,666 the rows after the late ones wait for K up to about 4P - PACE_FLOOR, more
    # than the four-row output buffer holds, so their words wait in refinement's record ring.
    # The frame ends before the lag is back at L.
    c = Case("out_hold_p6666", "Identity grids at 1920 x 72 and line period 6666, m_axis_out_tready low "
             f"for {OUT_HOLD_LINES} line periods from row {SLOW_HOLD_ROW} and then high: every word "
             "bit-exact, no input beat refused, and the rows after the release within the bound on late "
             "rows and back on their deadlines once it is no later.", line_blank=SLOW_PERIOD - 2 * 1920,
             axi_rd_latency=400, check_tready=0, **LAG)
    return out_hold_case(c, seed, outdir, map_grid(c), SLOW_HOLD_ROW)


@case("lag_layout_crowded_steps_future")
def lag_layout_crowded_steps_future(seed, outdir):
    # One node column falls 5 rows behind at grid row 18 and runs 3 rows ahead from grid row 19
    # on, so the reach steps by two at rows 597, 601 and 605. Row 593 then depends on source
    # row 608, past the envelope's cone bound of 16 line periods.
    c = Case("lag_layout_crowded_steps_future", "640 x 1200 x 32 at line period 1408, v = y but for one "
             "node column that makes the reach step by two at rows 597, 601 and 605, outside the map "
             "envelope's cone bound: every word bit-exact, nothing lost and tready high; the lag is "
             "recorded, without the 16-line limit (needs the output-side catch-up).", future=True,
             line_blank=128, axi_rd_latency=400, **LAYOUT)
    grid = map_grid(c)
    grid[18, 10, 1] -= 5 * 16
    grid[19:, 10, 1] += 3 * 16
    set_grids(c, grid, grid)
    c.add_scene(random_scene(c, seed))
    return pace_case(c, outdir, inside=False)



# Slow and paused input lines
# A line may arrive slower than the census reads it, one column every 4 cycles, or pause
# part way. The census then waits inside a row, and the units behind it must count its
# steps rather than its slots. A pause or a slow line has no constant line period, so the
# lag is not checked.
SLOW_ROWS = (3, 4, 9, 14, 15, 21)


def pause_lines(rows, cycles):
    """A pause of cycles after beat W/2 of each of rows."""
    def edit(items):
        lines = lines_of(items)
        for row in rows:
            half = len(lines[row]) // 2
            lines[row] = lines[row][:half] + [("gap", cycles)] + lines[row][half:]
        return join(lines)
    return edit


def slow_lines(rows, extra):
    """Beats of rows extra cycles further apart than the case's pixel gap."""
    def edit(items):
        lines = lines_of(items)
        for row in rows:
            spaced = [lines[row][0]]
            for item in lines[row][1:]:
                spaced += [("gap", extra), item]
            lines[row] = spaced
        return join(lines)
    return edit


def then(first, second):
    return lambda items: second(first(items))


def slow_line_case(seed, outdir, name, description, edit, grid, size):
    c = Case(name, description, future=grid is not None, check_lag=0, **STRESS_SIZES[size])
    left = map_grid(c) if grid is None else grid(c)
    set_grids(c, left, left if grid is None else map_grid(c, offset=1.0))
    edits = (edit, edit)
    if grid is not None:
        edits = tuple(then(edit, hold) for hold in GRID_WAIT_EDITS)
    for k in range(2):
        c.add_scene(random_scene(c, seed + k), edits=edits)
    return c.build(outdir)


def roll_grid(c):
    return map_grid(c, scale=1.01, offset=-1.5, roll=0.02)


SLOW_LINE_CASES = dict(
    pause_identity=("Identity grids, and rows 3, 4, 9, 14, 15 and 21 of both eyes pause 3,000 cycles "
                    "after beat W/2.", pause_lines(SLOW_ROWS, 3000), None),
    pause_grid=("Left grid scaled by 1.01 and rolled at v = y - 1.5, right v = y + 1, and rows 3, 4, 9, "
                "14, 15 and 21 of both eyes pause 3,000 cycles after beat W/2.",
                pause_lines(SLOW_ROWS, 3000), roll_grid),
    slow_identity=("Identity grids, and rows 3, 4, 9, 14, 15 and 21 of both eyes at one beat every 6 "
                   "cycles.", slow_lines(SLOW_ROWS, 4), None),
    slow_grid=("Left grid scaled by 1.01 and rolled at v = y - 1.5, right v = y + 1, and rows 3, 4, 9, "
               "14, 15 and 21 of both eyes at one beat every 6 cycles.", slow_lines(SLOW_ROWS, 4), roll_grid),
)

for _size in ("small", "mid"):
    for _kind, (_text, _edit, _grid) in SLOW_LINE_CASES.items():
        _name = f"line_{_kind}_{_size}"
        CASES[_name] = (lambda seed, outdir, name=_name, text=_text, edit=_edit, grid=_grid, size=_size:
                        slow_line_case(seed, outdir, name, text + " Words, flags and tready against the model.",
                                       edit, grid, size))

# Late-row term around the previous row's last beat
# Source row 8 of both eyes pauses, so the rows before it find their words late and K holds the
# lag of the rows after them. The held variants drop tready for one cycle exactly in the cycle of
# a row's last beat, or in the cycle after it, taken from the run of the case without the hold.
LATE_PAUSE_ROW = 8
LATE_PAUSE_CYCLES = 3000
LATE_HOLD_ROW = 9
# Run whose row_times.txt places the hold (--after)
late_after_run = None


def late_hold(name, cfg, frame, row, offset):
    """One cycle of output hold at offset cycles from the last beat of row in the run without it."""
    if offset is None:
        return
    if late_after_run is None:
        raise RuntimeError(f"{name} needs --after with the run of the case without the hold")
    _, leave = read_times(os.path.join(late_after_run, "row_times.txt"))
    cfg.update(out_hold_start=leave[frame][row] + offset, out_hold_cycles=1)


def late_row_case(seed, outdir, name, description, offset=None):
    c = Case(name, description, future=True, **STRESS_SIZES["small"])
    grid = map_grid(c)
    set_grids(c, grid, grid)
    pause = pause_lines((LATE_PAUSE_ROW,), LATE_PAUSE_CYCLES)
    c.add_scene(random_scene(c, seed), edits=tuple(then(pause, hold) for hold in GRID_WAIT_EDITS))
    cfg = dict(check_pace_limit=0, check_pace_step=0, check_lag_limit=0, check_lag_step=0, check_first_pixel=1)
    late_hold(name, cfg, 0, LATE_HOLD_ROW, offset)
    return pace_case(c, outdir, **cfg)


# Source row 20 of frame 0 pauses, so the rows after it are still on K at the frame seam. Frame 1
# follows without blanking, and its row 0 has no late-row term, so it is due W after the last row
# of frame 0 and no later.
@case("late_seam_pause_small")
def late_seam_pause_small(seed, outdir):
    c = Case("late_seam_pause_small", f"Identity grids at 64 columns, two frames without frame blanking, "
             f"both eyes pausing {LATE_PAUSE_CYCLES:,} cycles in source row 20 of frame 0: row 0 of frame 1 "
             "ends on its deadline without K.", future=True, frame_blank=0, **STRESS_SIZES["small"])
    grid = map_grid(c)
    set_grids(c, grid, grid)
    pause = pause_lines((20,), LATE_PAUSE_CYCLES)
    for k in range(2):
        edits = tuple(then(pause, hold) if k == 0 else hold for hold in GRID_WAIT_EDITS)
        c.add_scene(random_scene(c, seed + k), edits=edits)
    return pace_case(c, outdir, reads=2, check_pace_limit=0, check_pace_step=0, check_lag_limit=0,
                     check_lag_step=0, check_first_pixel=1)


# Lines of 160 cycles after four of 448, so P is 448 and the gap between source rows from row 5
# on is 160, less than 2W + 64. Source row 8 pauses for longer than the lag's slack over the
# fast lines, and the rows after it are held by K at
# leave(y - 1) + 96, so each row's first pixel is due in the cycle after the row before ends.
FAST_PAUSE_CYCLES = 6000


def slow_head_pause(items):
    lines = lines_of(items)
    half = len(lines[LATE_PAUSE_ROW]) // 2
    lines[LATE_PAUSE_ROW] = (lines[LATE_PAUSE_ROW][:half] + [("gap", FAST_PAUSE_CYCLES)]
                             + lines[LATE_PAUSE_ROW][half:])
    for row in range(1, 5):
        lines[row] = [("gap", 288)] + lines[row]
    return join(lines)


def late_fast_case(seed, outdir, name, description, offset=None):
    c = Case(name, description, future=True, line_blank=32, **STRESS_SIZES["small"])
    grid = map_grid(c)
    set_grids(c, grid, grid)
    edits = tuple(then(slow_head_pause, hold) for hold in GRID_WAIT_EDITS)
    c.add_scene(random_scene(c, seed), edits=edits)
    cfg = dict(check_pace_limit=0, check_pace_step=0, check_lag_limit=0, check_lag_step=0, check_first_pixel=1)
    late_hold(name, cfg, 0, LATE_HOLD_ROW, offset)
    return pace_case(c, outdir, **cfg)


@case("late_row_fast_lines")
def late_row_fast_lines(seed, outdir):
    return late_fast_case(seed, outdir, "late_row_fast_lines", "Identity grids at 64 columns, lines 1 to 4 at "
                          f"448 cycles and the rest at 160, both eyes pausing {FAST_PAUSE_CYCLES:,} cycles in "
                          f"source row {LATE_PAUSE_ROW}: the rows after it follow K at 96 cycles a row, each "
                          "first pixel in the cycle after the row before ends.")


@case("late_fast_hold_last_beat")
def late_fast_hold_last_beat(seed, outdir):
    return late_fast_case(seed, outdir, "late_fast_hold_last_beat", "As late_row_fast_lines, with tready low "
                          f"for one cycle in the cycle of row {LATE_HOLD_ROW}'s last beat: row "
                          f"{LATE_HOLD_ROW + 1}'s first pixel leaves in the cycle after the beat actually "
                          "left.", offset=0)


# Frame 1 of the left eye ends two lines early, so rows 22 and 23 share one E and row 23's first
# pixel is due in the cycle after row 22's last beat.
def late_short_case(seed, outdir, name, description, offset=None, dropped=2):
    c = Case(name, description, check_lag=0, check_tready=0)
    today(c)
    for k in range(3):
        c.add_scene(random_scene(c, seed + k), edits=(drop_lines(dropped) if k == 1 else None, None))
    info = c.build(outdir)
    # The pace checks take no padded rows, so the first-pixel checker and the word checks judge it.
    cfg = {}
    late_hold(name, cfg, 1, c.height - dropped, offset)
    if cfg:
        add_config(outdir, **cfg)
    return info


@case("late_short_small")
def late_short_small(seed, outdir):
    return late_short_case(seed, outdir, "late_short_small", "Frame 1 of the left eye two lines short: rows "
                           "22 and 23 share one E, and row 23 ends on its deadline W after row 22.")


@case("late_short4_small")
def late_short4_small(seed, outdir):
    return late_short_case(seed, outdir, "late_short4_small", "Frame 1 of the left eye four lines short: rows "
                           "20 to 23 share one E, and each ends W after the row before.", dropped=4)


@case("late_short4_hold_last_beat")
def late_short4_hold_last_beat(seed, outdir):
    return late_short_case(seed, outdir, "late_short4_hold_last_beat", "As late_short4_small, with tready low "
                           "for one cycle in the cycle of row 20's last beat of frame 1.", offset=0, dropped=4)


@case("late_short_hold_last_beat")
def late_short_hold_last_beat(seed, outdir):
    return late_short_case(seed, outdir, "late_short_hold_last_beat", "As late_short_small, with tready low "
                           "for one cycle in the cycle of row 22's last beat of frame 1: row 23 is due "
                           "in the cycle after the beat actually left.", offset=0)


@case("late_short_hold_after_beat")
def late_short_hold_after_beat(seed, outdir):
    return late_short_case(seed, outdir, "late_short_hold_after_beat", "As late_short_small, with tready "
                           "low for one cycle just after row 22's last beat of frame 1, when row 23's first "
                           "pixel is due.", offset=1)


@case("late_row_pause_small")
def late_row_pause_small(seed, outdir):
    return late_row_case(seed, outdir, "late_row_pause_small", f"Identity grids at 64 columns, both eyes "
                         f"pausing {LATE_PAUSE_CYCLES:,} cycles in source row {LATE_PAUSE_ROW}: every word "
                         "bit-exact, and every row ends on its deadline with K taken from the row before, "
                         "or by R(y) + 16 where its words are late.")


@case("late_row_hold_last_beat")
def late_row_hold_last_beat(seed, outdir):
    return late_row_case(seed, outdir, "late_row_hold_last_beat", "As late_row_pause_small, with tready low "
                         f"for one cycle in the cycle of row {LATE_HOLD_ROW}'s last beat: row "
                         f"{LATE_HOLD_ROW + 1} takes K from the cycle the beat actually left.", offset=0)


@case("late_row_hold_after_beat")
def late_row_hold_after_beat(seed, outdir):
    return late_row_case(seed, outdir, "late_row_hold_after_beat", "As late_row_pause_small, with tready low "
                         f"for one cycle just after row {LATE_HOLD_ROW}'s last beat, as row "
                         f"{LATE_HOLD_ROW + 1}'s first pixel may be offered.", offset=1)


# Samples of the newest source row, pair starts past the frame and tail rows at 12 x 8
# Reads answer in the cycle after their address, so every grid row is in before source row 0
# ends and no row is an underrun.
FAST_READS = dict(axi_rd_latency=1, axi_ar_ready_pct=100, axi_r_gap_pct=0)
PAIR_GRID_L = 0x00204000
PAIR_GRID_R = 0x00205000


def rotated_grid(c, angle):
    """Grid of a roll by angle (radians) about the image centre."""
    nx, ny = gsn_rect.grid_shape(c.width, c.height)
    i, j = np.meshgrid(np.arange(nx), np.arange(ny))
    x, y = 32.0 * i - (c.width - 1) / 2, 32.0 * j - (c.height - 1) / 2
    u = (c.width - 1) / 2 + np.cos(angle) * x - np.sin(angle) * y
    v = (c.height - 1) / 2 + np.sin(angle) * x + np.cos(angle) * y
    return np.stack([np.rint(16 * u), np.rint(16 * v)], axis=-1).astype(np.int64)


def flipped_grid(c, offset=0):
    """Rows upside down, node row j at v = H - 1 - 32j, moved down by offset sixteenths."""
    grid = map_grid(c)
    grid[..., 1] = 16 * (c.height - 1) - grid[..., 1] + offset
    return grid


def pause_at(row, column, cycles):
    """A pause of cycles after the beat of column in row."""
    def edit(items):
        lines = lines_of(items)
        lines[row] = lines[row][:column + 1] + [("gap", cycles)] + lines[row][column + 1:]
        return join(lines)
    return edit


def longer_lines(extra, blank=0):
    """Every line extra cycles longer, the last one too, and blank more cycles after the last line."""
    def edit(items):
        lines = lines_of(items)
        return join(line + [("gap", extra + (blank if row == len(lines) - 1 else 0))]
                    for row, line in enumerate(lines))
    return edit


def pair_checks(c, outdir, inside=1, reads=1, **cfg):
    info = c.build(outdir)
    values = dict(check_pace=1, check_lag_rule=0, check_first_pixel=1, pace_inside=inside,
                  min_read_bursts=reads * grid_bursts(c))
    values.update(cfg)
    add_config(outdir, **values)
    return info


# The left grid rolls by 0.013 rad about the centre, so v grows by 0.35 rows from node column 0
# to node column 1 and r(y) = y + 1. Sample (5, y) has U = 5.0625 and reads columns 5 and 6 of
# source row y + 1 while that row arrives, and the cache word that holds column 5 also holds
# column 7, so it is written only once column 7 is in.
NEWEST_ROLL = 0.013


def newest_column_case(seed, outdir, name, description, pixel_gap, edits=(None, None), **cfg):
    c = Case(name, description, future=True, pixel_gap=pixel_gap, line_blank=128, **FAST_READS, **PROOF,
             **cfg)
    set_grids(c, rotated_grid(c, NEWEST_ROLL), map_grid(c))
    for k in range(2):
        c.add_scene(random_scene(c, seed + k), edits=edits)
    return c.build(outdir)


@case("rect_wait_slow_line")
def rect_wait_slow_line(seed, outdir):
    return newest_column_case(seed, outdir, "rect_wait_slow_line", "Left grid rolled by 0.013 rad (r(y) = y + 1), "
                              "right grid the identity, both eyes at one pixel every 6 cycles in the same "
                              "cycles: sample (5, y) waits for column 7 of source row y + 1, and every word "
                              "and rectified luma matches the model.", 6)


@case("rect_wait_line_pause")
def rect_wait_line_pause(seed, outdir):
    pause = pause_at(1, 6, 60)
    return newest_column_case(seed, outdir, "rect_wait_line_pause", "As rect_wait_slow_line at one pixel every 2 "
                              "cycles, both eyes pausing 60 cycles after column 6 of source row 1: sample (5, 0) "
                              "waits out the pause for column 7.", 2, edits=(pause, pause))


# Random waits on the newest source row: rolled, magnified and mirrored maps with a fractional u,
# lines at 2 to 8 cycles a pixel, one eye a few pixels behind the other and lines paused at the
# columns that samples of the newest row read.
WAIT_SWEEP_NAME = re.compile(r"rect_wait_sweep_(proof|tall)_([0-9]+)$")
WAIT_SWEEP_SIZES = dict(proof=PROOF, tall=TALL)
WAIT_SWEEP_SEEDS = dict(proof=(2, 8, 16, 45), tall=(1, 2, 9, 26, 35))
WAIT_SWEEP_GRID_PAUSE = 100


def wait_sweep_grid(c, rng):
    nx, ny = gsn_rect.grid_shape(c.width, c.height)
    i, j = np.meshgrid(np.arange(nx), np.arange(ny))
    x, y = 32.0 * i - (c.width - 1) / 2, 32.0 * j - (c.height - 1) / 2
    angle = rng.uniform(-1, 1) * min(0.04, 1.2 / c.width)
    scale = rng.uniform(0.85, 1.15)
    mirror = rng.random() < 0.25
    shift_u, shift_v = rng.uniform(-3, 3), rng.uniform(-1.5, 2.5)
    u = scale * (np.cos(angle) * x - np.sin(angle) * y) * (-1.0 if mirror else 1.0)
    v = scale * (np.sin(angle) * x + np.cos(angle) * y)
    u = (c.width - 1) / 2 + u + shift_u
    v = (c.height - 1) / 2 + v + shift_v
    grid = np.stack([np.rint(16 * u), np.rint(16 * v)], axis=-1).astype(np.int64)
    text = (f"roll {angle:+.4f} rad, scale {scale:.3f}, u {shift_u:+.2f}, v {shift_v:+.2f}"
            + (", mirrored" if mirror else ""))
    return grid, text


def newest_reads(c, grids):
    """Samples of either eye with a nonzero horizontal fraction, u0 odd and a weight on the newest row."""
    reach = np.clip(model_reach(c, *grids), 0, c.height - 1)
    count = 0
    for grid in grids:
        u, v = gsn_rect.source_coordinates(grid, c.width, c.height)
        u, v, _ = gsn_rect.limit_coordinates(u, v, reach, c.width, c.height)
        u0, fu, v0, fv = u // gsn_rect.ONE, u % gsn_rect.ONE, v // gsn_rect.ONE, v % gsn_rect.ONE
        newest = ((v0 == reach[:, None]) | ((v0 + 1 == reach[:, None]) & (fv > 0)))
        count += int(((u0 % 2 == 1) & (fu > 0) & newest).sum())
    return count


def wait_sweep_case(size, number, outdir):
    rng = np.random.default_rng([number, 41, list(WAIT_SWEEP_SIZES).index(size)])
    gap = int(rng.choice([1, 2, 3, 3, 4, 5, 6, 7, 8]))
    blank = int(rng.choice([0, 0, 2000]))
    c = Case(f"rect_wait_sweep_{size}_{number}", "", future=True, pixel_gap=gap, line_blank=128,
             frame_blank=blank, check_lag=0, check_tready=0, **FAST_READS, **WAIT_SWEEP_SIZES[size])
    left, left_text = wait_sweep_grid(c, rng)
    kind = rng.choice(["same", "identity", "own"])
    if kind == "same":
        right, right_text = left, "the left grid"
    elif kind == "identity":
        right, right_text = map_grid(c), "the identity"
    else:
        right, right_text = wait_sweep_grid(c, rng)
    set_grids(c, left, right)

    # One eye behind the other by a few pixels, and pauses at the columns samples read
    behind = int(rng.integers(0, 2))
    lead = int(rng.integers(0, 7)) * gap + int(rng.integers(0, gap))
    pauses = []
    for _ in range(int(rng.integers(0, 4))):
        pauses.append((int(rng.integers(0, c.height)), int(rng.integers(0, c.width - 1)),
                       int(rng.integers(1, 200)), int(rng.integers(0, 3))))

    def eye_edit(eye):
        def edit(items):
            items = list(items)
            for row, column, cycles, eyes in sorted(pauses, reverse=True):
                if eyes == 2 or eyes == eye:
                    place = row * c.width + column + 1
                    items[place:place] = [("gap", cycles)]
            # Grid rows arrive in the pause after the first beat, so no row is an underrun.
            return hold_first_line(WAIT_SWEEP_GRID_PAUSE + (lead if eye == behind else 0))(items)
        return edit

    frames = int(rng.integers(2, 4))
    for k in range(frames):
        c.add_scene(random_scene(c, number * 10 + k), edits=(eye_edit(0), eye_edit(1)))
    reads = newest_reads(c, (left, right))
    paused = "; ".join(f"{('left', 'right', 'both')[eyes]} paused {cycles} cycles after column {column} of row {row}"
                       for row, column, cycles, eyes in pauses) or "no pauses"
    c.description = (f"Seed {number} of the newest-row waits at {c.width} x {c.height}: left grid {left_text}, "
                     f"right grid {right_text}, {frames} frames at one pixel every {gap} cycles"
                     + (f" with {blank} cycles of vertical blanking" if blank else " back to back")
                     + f", the {('left', 'right')[behind]} eye {lead} cycles behind, {paused}; {reads} samples a "
                     "frame read an odd column with a fractional u on their newest source row. Words, "
                     "rectified luma and the input hold against the model.")
    info = c.build(outdir)
    add_config(outdir, check_hold=1)
    return info


def register_wait_sweep():
    for size, seeds in WAIT_SWEEP_SEEDS.items():
        for number in seeds:
            CASES[f"rect_wait_sweep_{size}_{number}"] = (
                lambda seed, outdir, size=size, number=number: wait_sweep_case(size, number, outdir))


register_wait_sweep()


# Pairs past the frame. Frame A's last rows reach below the image, so its pairs 2 and 3 wait
# for virtual events, while frame B's rows start in the rectifier with no vertical blanking.
def pair_seam_case(seed, outdir, name, description, first_rows, second_rows, first_extra=0):
    c = Case(name, description, future=True, pixel_gap=3, line_blank=128, frame_blank=0, **FAST_READS, **PROOF)
    first = map_grid(c, offset=first_rows)
    set_grids(c, first, first)
    second = map_grid(c, offset=second_rows)
    place_grid(c, second, PAIR_GRID_L)
    place_grid(c, second, PAIR_GRID_R)
    c.wait_until(c.frame_start(0) + 4 * (c.line_period + first_extra))
    c.configure(GRID_BASE_L=PAIR_GRID_L, GRID_BASE_R=PAIR_GRID_R)
    c.go()
    slow = longer_lines(first_extra)
    c.add_scene(random_scene(c, seed), edits=(slow, slow))
    c.add_scene(random_scene(c, seed + 1))
    # The seam without vertical blanking has no lag promise.
    return pair_checks(c, outdir, reads=2, check_pace_limit=0, check_pace_step=0, check_lag_limit=0,
                       check_lag_step=0, pace_deadline_frames=1)


@case("pair_tail_seam_down4")
def pair_tail_seam_down4(seed, outdir):
    return pair_seam_case(seed, outdir, "pair_tail_seam_down4", "Frame A at v = y + 4 on both eyes, then frame B "
                          "at v = y - 1 without vertical blanking, lines of 12 pixels at P = 164: pair 3 of A "
                          "starts by S(2) + 4W past the frame, every row of A ends on its deadline, and every "
                          "row of both frames by max(deadline(y), R(y) + 16).", 4.0, -1.0)


@case("pair_tail_seam_slow")
def pair_tail_seam_slow(seed, outdir):
    return pair_seam_case(seed, outdir, "pair_tail_seam_slow", "Frame A at v = y + 2 on both eyes with P = 397, "
                          "then frame B on the identity map at P = 164 right after it: every row of A ends on "
                          "its deadline, and every row of both frames by max(deadline(y), R(y) + 16).",
                          2.0, 0.0, first_extra=397 - 164)


@case("pair_flip_first_frame")
def pair_flip_first_frame(seed, outdir):
    # Rc = 7, 7, 7, 7, 6, 5, 4, 3, so pair 2 waits for the virtual event of source row 10 and
    # pair 3 only for E(H - 1), fewer line periods past the frame than the pair before it.
    # Row 0's deadline lies 5P - 76 cycles after R(0). The lines are slower than the sensors'
    # fastest so that a pair 3 held several line periods past S(2) + 4W shows at the port.
    c = Case("pair_flip_first_frame", "First frame after reset with the left grid upside down and the right grid "
             "the same 35 sixteenths lower, lines of 12 pixels at P = 424 with a pause of 40 cycles after the "
             "first pixel: pair 3 starts by S(2) + 4W, and every row ends exactly on its deadline.", future=True,
             pixel_gap=2, line_blank=400, **FAST_READS, **PROOF)
    set_grids(c, flipped_grid(c), flipped_grid(c, 35))
    pause = hold_first_line(40)
    c.add_scene(random_scene(c, seed), edits=(pause, pause))
    return pair_checks(c, outdir, pace_deadline_frames=1)


# Seams without vertical blanking at 32 and 64 columns. The earlier frame's last rows reach below
# the image, so its last pairs wait for virtual events, and the later frame's first rows share
# source row 0 and are due W apart behind the earlier frame's last row. Unlike at 12 x 8, where
# tail jobs vote every row, the later frame's first rows are voted by its own pairs.
SEAM_GROUP_SIZES = dict(small=STRESS_SIZES["small"], tall=TALL)


def seam_group_case(seed, outdir, name, description, size, first_rows, second_rows, inside):
    c = Case(name, description, future=True, pixel_gap=2, line_blank=128, frame_blank=0, **FAST_READS,
             **SEAM_GROUP_SIZES[size])
    first = map_grid(c, offset=first_rows)
    set_grids(c, first, first)
    second = map_grid(c, offset=second_rows)
    place_grid(c, second, PAIR_GRID_L)
    place_grid(c, second, PAIR_GRID_R)
    c.wait_until(c.frame_start(0) + c.frame_period // 2)
    c.configure(GRID_BASE_L=PAIR_GRID_L, GRID_BASE_R=PAIR_GRID_R)
    c.go()
    c.add_scene(random_scene(c, seed))
    c.add_scene(random_scene(c, seed + 1))
    # The seam without vertical blanking has no lag promise, but the bound on late rows holds.
    return pair_checks(c, outdir, inside=inside, reads=2, check_pace_limit=0, check_pace_step=0, check_lag_limit=0,
                       check_lag_step=0)


@case("seam_group_down4_up4_small")
def seam_group_down4_up4_small(seed, outdir):
    return seam_group_case(seed, outdir, "seam_group_down4_up4_small", "64 x 24 x 16, frame A at v = y + 4 on both "
                           "eyes, then frame B at v = y - 4 without vertical blanking, lines at P = 256: both maps "
                           "inside the envelope, and every row of both frames ends by max(deadline(y), R(y) + 16).",
                           "small", 4.0, -4.0, 1)


@case("seam_group_down4_up6_tall")
def seam_group_down4_up6_tall(seed, outdir):
    return seam_group_case(seed, outdir, "seam_group_down4_up6_tall", "32 x 160 x 8, frame A at v = y + 4 on both "
                           "eyes, then frame B at v = y - 6 without vertical blanking, lines at P = 192: rows 0 to "
                           "6 of B share source row 0, and every row of both frames ends by max(deadline(y), "
                           "R(y) + 16).", "tall", 4.0, -6.0, -1)


@case("seam_group_down8_up6_tall")
def seam_group_down8_up6_tall(seed, outdir):
    return seam_group_case(seed, outdir, "seam_group_down8_up6_tall", "32 x 160 x 8, frame A at v = y + 8 on both "
                           "eyes, then frame B at v = y - 6 without vertical blanking, lines at P = 192: both maps "
                           "outside the envelope, and every row of both frames ends by max(deadline(y), "
                           "R(y) + 16).", "tall", 8.0, -6.0, 0)


# A flat band at the top of a 32 x 160 frame. Rows 0 to 32 all read source row 8, so their pairs
# run back to back from E(8) while the rows are due W apart from about E(8) + L - 31W. The words
# of the first rows are ready long before their deadlines and wait in refinement, and the last
# rows of the band are due by R(y) + 16.
def flat_top_grid(c, row, rows):
    """Grid of v = row down to output row rows and v = y - rows + row below it, at u = x."""
    grid = map_grid(c)
    grid[..., 1] = np.rint(16 * np.maximum(row, node_rows(c) - rows + row))[:, None]
    return grid


@case("flat_band_top_tall")
def flat_band_top_tall(seed, outdir):
    c = Case("flat_band_top_tall", "32 x 160 x 8, both eyes at v = 8 down to row 32 and v = y - 24 below, lines "
             "at P = 192 with reads answered after one cycle: rows 0 to 32 share source row 8, and every row "
             "ends by max(deadline(y), R(y) + 16) with tready high.", future=True, pixel_gap=2, line_blank=128,
             **FAST_READS, **TALL)
    grid = flat_top_grid(c, 8, 32)
    set_grids(c, grid, grid)
    c.add_scene(random_scene(c, seed))
    return pair_checks(c, outdir, inside=-1, check_pace_limit=0, check_pace_step=0, check_lag_limit=0,
                       check_lag_step=0)


# Groups of rows on one source row at the top of a 32 x 160 frame, sent twice back to back. Grid
# row 0 lies at v = 2 and grid row 1 at v = 4.1875, with the rows below 32 rows apart, so the reach
# is 2 on row 0, 3 on rows 1 to 14, 4 on rows 15 to 29, 5 on rows 30 to 32 and y - 27 below. The
# pairs run back to back from E(3) while the groups' rows wait in refinement, so N sets the
# deadlines of rows 0 to 25 of each frame, up to 928 cycles before their targets, and row 32 would
# otherwise leave past 16P. The frames are not named in pace_deadline_frames. S bounds the pairs of
# the last rows by E(H - 1), 27 source rows after the rows they vote, so rows 148 to 159 have
# R(y) + 16 past their deadlines, by up to 4,848 cycles.
BAND_GROUP_ROWS = (2.0,) + (67 / 16 - 32,) * 5


@case("band_groups_top_tall")
def band_groups_top_tall(seed, outdir):
    c = Case("band_groups_top_tall", "32 x 160 x 8, both eyes at v = 2 on grid row 0 and v = 4.1875 + 32(j - 1) "
             "on grid row j below, two frames back to back at P = 192 with reads answered after one cycle: rows "
             "1 to 14 share source row 3 and rows 15 to 29 source row 4, N sets the deadlines of rows 0 to 25 "
             "of each frame, and every row of both frames ends by max(deadline(y), R(y) + 16), on its deadline "
             "wherever its words are ready by it, within 16P and with tready high.",
             future=True, pixel_gap=2, line_blank=128, frame_blank=0, **FAST_READS, **TALL)
    grid = profile_grid(c, BAND_GROUP_ROWS)
    set_grids(c, grid, grid)
    for k in range(2):
        c.add_scene(random_scene(c, seed + k))
    return pair_checks(c, outdir, check_lag_step=0)


# A group of 13 rows on source row H - 1 at the bottom of a 32 x 160 frame, followed by an identity
# frame after 4 line periods of blanking. The grid is v = y + 12, so r(H - 1) = H + 11, but the
# reach a row is judged on can only bend at a grid row and r(y) = min(y + 12, H + 3) bends at row
# 151. Both maps have the same Rc on every row and clamp the same samples, so the ports can't tell
# them apart, and we judge the envelope with the reach limited to H + 3. That map is inside and
# the 64-cycle step is promised. The pairs of B, though, run close behind A's last rows, and N
# sets the deadlines of A's rows 135 to 147 up to 672 cycles before their targets, which moves
# the lag by up to 316 cycles a row there. The step checks are therefore off.
@case("bottom_group13_tall")
def bottom_group13_tall(seed, outdir):
    c = Case("bottom_group13_tall", "32 x 160 x 8, frame A with both eyes at v = y + 12, then frame B on the "
             "identity map after 4 line periods of vertical blanking, lines at P = 192 with reads answered after "
             "one cycle: rows 147 to 159 of A share source row H - 1, the envelope is judged with the reach "
             "limited to H + 3, N sets the deadlines of A's rows 135 to 147, and every row of both frames ends "
             "by max(deadline(y), R(y) + 16), on its deadline wherever its words are ready by it, within 16P "
             "and with tready high.", future=True, pixel_gap=2, line_blank=128, **FAST_READS, **TALL)
    c.cfg["frame_blank"] = 4 * c.line_period
    group = map_grid(c, offset=12.0)
    set_grids(c, group, group)
    identity = map_grid(c)
    place_grid(c, identity, PAIR_GRID_L)
    place_grid(c, identity, PAIR_GRID_R)
    c.wait_until(c.frame_start(0) + c.frame_period // 2)
    c.configure(GRID_BASE_L=PAIR_GRID_L, GRID_BASE_R=PAIR_GRID_R)
    c.go()
    for k in range(2):
        c.add_scene(random_scene(c, seed + k))
    return pair_checks(c, outdir, reads=2, pace_reach_cap=gsn_pace.EDGE_ROWS, check_pace_step=0, check_lag_step=0)


# The flat band of flat_band_top_tall at 12 and 24 columns, where 2W is small against P. N then
# lies before the words of the band's first rows are ready, so they leave as their words come,
# and the band may still fill refinement's record ring. The map is inside the envelope, with the
# reach stalls of the band too close for the 64-cycle step.
def flat_band_case(seed, outdir, name, size):
    c = Case(name, "", future=True, pixel_gap=2, line_blank=128, **FAST_READS, **FLAT_BAND_SIZES[size])
    c.description = (f"{c.width} x {c.height} x {c.num_disp}, both eyes at v = 8 down to row 32 and v = y - 24 "
                     f"below, lines at P = {c.line_period} with reads answered after one cycle: rows 0 to 32 "
                     "share source row 8, N sets the deadlines of rows 0 to 25, and every row ends by "
                     "max(deadline(y), R(y) + 16), within 16P and with tready high.")
    grid = flat_top_grid(c, 8, 32)
    set_grids(c, grid, grid)
    c.add_scene(random_scene(c, seed))
    return pair_checks(c, outdir, check_lag_step=0)


FLAT_BAND_SIZES = dict(narrow12=dict(width=12, height=80, num_disp=8), narrow24=dict(width=24, height=80, num_disp=8))


@case("flat_band_w12")
def flat_band_w12(seed, outdir):
    return flat_band_case(seed, outdir, "flat_band_w12", "narrow12")


@case("flat_band_w24")
def flat_band_w24(seed, outdir):
    return flat_band_case(seed, outdir, "flat_band_w24", "narrow24")


# Output hold across a seam of two 25-row frames without vertical blanking. The hold lasts 30
# line periods from the first pixel of one of frame A's rows. From row 7 on, A's last pairs have
# passed, and the jobs of A's last rows, its single-row tail job the last of them, take all eight
# vote slots while B's pairs are held. From row 3 on, A's last pairs are held as well, and after the
# release B's row 0 waits for A's remaining pairs, A's tail and B's pairs 0 to 4.
SEAM_HOLD_LINES = 30


def seam_hold_frames(seed, name, description, row):
    """Frames A and B of a seam hold, and the cycle the hold starts, 2W before row's deadline."""
    c = Case(name, description, height=25, line_blank=128, frame_blank=0, check_lag=0, check_tready=0)
    c.done_slack = SEAM_HOLD_LINES * c.line_period + 20000
    today(c)
    for k in range(2):
        c.add_scene(random_scene(c, seed + k))
    return c, int(c.simulate().output_frames()[0].deadline[row]) - 2 * c.width


def seam_hold_case(seed, outdir, name, row):
    c, start = seam_hold_frames(
        seed, name, f"64 x 25 x 16, two identity frames without vertical blanking at P = 256, m_axis_out_tready "
        f"low for {SEAM_HOLD_LINES} line periods from the first pixel of frame A's row {row}: every word "
        "bit-exact, no input beat refused, and every row after the release within the bound on late rows.", row)
    info = c.build(outdir)
    add_config(outdir, out_hold_start=start, out_hold_cycles=SEAM_HOLD_LINES * c.line_period, check_pace=1,
               check_lag_rule=0, check_lag_limit=0, check_lag_step=0, check_pace_limit=0, check_pace_step=0,
               pace_inside=-1)
    return info


@case("seam_hold_odd_row7")
def seam_hold_odd_row7(seed, outdir):
    return seam_hold_case(seed, outdir, "seam_hold_odd_row7", 7)


@case("seam_hold_odd_row3")
def seam_hold_odd_row3(seed, outdir):
    return seam_hold_case(seed, outdir, "seam_hold_odd_row3", 3)


# Output holds at 32 x 160 with frames back to back, from the first pixel of frame A's row 136. A
# hold of 26 line periods ends among A's last rows, and B's row 0 then waits for B's pairs 0 to 3
# after A's last pair. A hold of 6 line periods ends while A's rows are still due W apart.
TALL_HOLD_ROW = 136


def tall_hold_case(seed, outdir, name, lines):
    c = Case(name, f"32 x 160 x 8, two identity frames without vertical blanking at P = 192, reads answered "
             f"after one cycle, m_axis_out_tready low for {lines} line periods from the first pixel of frame A's "
             f"row {TALL_HOLD_ROW}: every word bit-exact, no input beat refused, and every row after the release "
             "within the bound on late rows.", line_blank=128, frame_blank=0, check_lag=0, check_tready=0,
             **FAST_READS, **TALL)
    c.done_slack = lines * c.line_period + 20000
    today(c)
    for k in range(2):
        c.add_scene(random_scene(c, seed + k))
    start = int(c.simulate().output_frames()[0].deadline[TALL_HOLD_ROW]) - 2 * c.width
    info = c.build(outdir)
    add_config(outdir, out_hold_start=start, out_hold_cycles=lines * c.line_period, check_pace=1,
               check_lag_rule=0, check_lag_limit=0, check_lag_step=0, check_pace_limit=0, check_pace_step=0,
               pace_inside=-1)
    return info


@case("seam_hold_tall")
def seam_hold_tall(seed, outdir):
    return tall_hold_case(seed, outdir, "seam_hold_tall", 26)


@case("out_hold_short_tall")
def out_hold_short_tall(seed, outdir):
    return tall_hold_case(seed, outdir, "out_hold_short_tall", 6)


# The same hold from row 7, cut by a reset while A's last jobs hold all eight vote slots and A's
# tail is unfinished. A probe of refinement found that stretch at cycles 8,973 to 9,035 of the
# run. The reset lands in source row 6 of frame B, whose beats the design drops from then on, so
# the streams offer none of them after it. A beat refused in the reset would delay every later
# beat of its eye, frame C's included, by a few cycles the model does not know of.
SEAM_RESET_CYCLE = 9010
SEAM_RESET_LENGTH = 2
SEAM_RESET_PAUSE = 34000
SEAM_RESET_READS = ("FRAME_COUNT", "ERROR_STATUS", "IRQ_STATUS", "MAX_ROW_LAG", "GRID_UNDERRUNS", "PREV_UNDERRUNS",
                    "MAP_DROPS")


def stop_streams(outdir, c, cycle):
    """Replace every beat offered from cycle on up to the next start of frame by a pause."""
    gap, blank = c.cfg["pixel_gap"], c.cfg["line_blank"]
    for name in ("left.txt", "right.txt"):
        path = os.path.join(outdir, name)
        with open(path) as source:
            lines = [line for line in source.read().split("\n") if line]
        now, cut, kept = 0, None, []
        for line in lines:
            fields = line.split()
            if fields[0] == "GAP":
                now += int(fields[1])
                if cut is None or cut < 0:
                    kept.append(line)
                continue
            user = int(fields[1], 16)
            if user and now:
                now += c.cfg["frame_blank"]
            if user and cut is not None and now > cut:
                kept.append(f"GAP {now - cut}")
                cut = -1
            if cut is None and now >= cycle:
                cut = now
            if cut is None or cut < 0:
                kept.append(line)
            now += gap + (blank if int(fields[2], 16) else 0)
        if cut is None or cut >= 0:
            raise RuntimeError(f"{name}: no beat from cycle {cycle} on, or no start of frame after it")
        with open(path, "w") as out:
            out.write("\n".join(kept) + "\n")


@case("seam_hold_odd_reset")
def seam_hold_odd_reset(seed, outdir):
    c, start = seam_hold_frames(
        seed, "seam_hold_odd_reset", f"64 x 25 x 16, two identity frames A and B without vertical blanking at "
        f"P = 256, m_axis_out_tready low for {SEAM_HOLD_LINES} line periods from the first pixel of A's row 7, "
        f"a reset of {SEAM_RESET_LENGTH} cycles at cycle {SEAM_RESET_CYCLE} while A's last jobs hold all eight "
        "vote slots and A's tail is unfinished, then frame C: every word of A before the reset and every word "
        "of C bit-exact, and every counter read 0 after the reset.", 7)
    c.idle(SEAM_RESET_PAUSE)
    c.wait_until(c.frame_start(2) - 1000)
    c.reset(SEAM_RESET_LENGTH)
    for register in SEAM_RESET_READS:
        c.read(register)
    today(c)
    c.wait_until(c.frame_start(2) - 500)
    c.add_scene(random_scene(c, seed + 2))
    info = c.build(outdir)
    if start >= SEAM_RESET_CYCLE:
        raise RuntimeError(f"the output hold starts at {start}, after the reset")
    add_config(outdir, out_hold_start=start, out_hold_cycles=SEAM_HOLD_LINES * c.line_period)
    move_resets(outdir, [SEAM_RESET_CYCLE], cuts_frames=False)
    set_waitframe(outdir, 1)
    drop_frames(outdir, {1}, c.width * c.height)
    stop_streams(outdir, c, SEAM_RESET_CYCLE - 1)
    return info


# Tail rows after a slow frame. Frame 2's rows follow frame 1's last row, so each is due W after
# the row before it, and their words are ready long before.
def slow_frame_case(seed, outdir, name, description, first_rows, first_enable):
    c = Case(name, description, future=True, pixel_gap=2, line_blank=128, frame_blank=0, **FAST_READS, **PROOF)
    slow = longer_lines(1024 - c.line_period)
    set_grids(c, map_grid(c, offset=first_rows), map_grid(c), enable=first_enable)
    place_grid(c, map_grid(c, offset=3.0), PAIR_GRID_L)
    c.wait_until(c.frame_start(0) + 4 * 1024)
    c.configure(ENABLE=RECT_ENABLE, GRID_BASE_L=PAIR_GRID_L)
    c.go()
    c.add_scene(random_scene(c, seed), edits=(slow, slow))
    c.add_scene(random_scene(c, seed + 1))
    # The lag promise needs one line period in both frames.
    reads = 2 if first_enable == RECT_ENABLE else 1
    return pair_checks(c, outdir, reads=reads, check_pace_limit=0, check_pace_step=0, check_lag_limit=0,
                       check_lag_step=0, pace_deadline_frames=3)


@case("tail_rows_after_slow_frame")
def tail_rows_after_slow_frame(seed, outdir):
    return slow_frame_case(seed, outdir, "tail_rows_after_slow_frame", "Two frames with RECT_EN, the left grid at "
                           "v = y + 3 (rows 4 to 7 share source row 7) and the right one the identity, frame 1 at "
                           "P = 1,024 and frame 2 right after it at P = 152: every row of frame 2 leaves W after "
                           "the row before, its first pixel in the cycle after that row ends, and ends exactly "
                           "on its deadline.", 3.0, RECT_ENABLE)


@case("tail_rows_after_slow_identity")
def tail_rows_after_slow_identity(seed, outdir):
    return slow_frame_case(seed, outdir, "tail_rows_after_slow_identity", "As tail_rows_after_slow_frame with "
                           "frame 1 on the identity map and RECT_EN clear: every row of frame 2 ends exactly on "
                           "its deadline.", 0.0, enable_word(path_en=0xF))


# Pace stress at 12 x 8: eight frames a run, each with its own map, line period and seam drawn
# from the seed. At 8 rows the lag is longer than a frame, so a frame that comes while the two
# before it are in flight is skipped. A late row delays its frame's end, and with it the
# acceptance of the frame two later, so every start of frame is kept either before the end of
# that frame, where the frame is skipped whatever the rows do, or STRESS_END_MARGIN after it.
PACE_STRESS_NAME = re.compile(r"pace_stress_proof_([0-9]+)$")
PACE_STRESS_RUNS = 24
PACE_STRESS_FRAMES = 8
PACE_STRESS_BASE = 0x00400000
STRESS_END_MARGIN = 2000


def pace_stress_draw(c, rng):
    """Map, line period and blanking after it of every frame."""
    frames = []
    for _ in range(PACE_STRESS_FRAMES):
        period = int(rng.integers(152, 629))
        blank = 0 if rng.random() < 0.5 else int(rng.integers(1, 3 * period + 1))
        if rng.random() < 0.3:
            offsets = rng.integers(-16, 49, 2)
            left, right = flipped_grid(c, int(offsets[0])), flipped_grid(c, int(offsets[1]))
            kind = f"upside down, the left grid {offsets[0] / 16:g} and the right {offsets[1] / 16:g} rows lower"
        else:
            rows = rng.uniform(-6, 6, 2)
            if rng.random() < 0.5:
                rows[1] = rows[0]
            left, right = map_grid(c, offset=rows[0]), map_grid(c, offset=rows[1])
            kind = f"left v = y {rows[0]:+.2f}, right v = y {rows[1]:+.2f}"
        frames.append(dict(period=period, blank=blank, left=left, right=right, kind=kind))
    return frames


def commit_frame_grids(c, frames, starts):
    """Registers of frame k committed half way through frame k - 1."""
    today(c, ENABLE=RECT_ENABLE, GRID_BASE_L=frames[0]["base"], GRID_BASE_R=frames[0]["base"] + 0x1000)
    for index in range(1, len(frames)):
        c.wait_until(starts[index - 1] + 4 * frames[index - 1]["period"])
        c.configure(GRID_BASE_L=frames[index]["base"], GRID_BASE_R=frames[index]["base"] + 0x1000)
        c.go()


def frames_clear_of_ends(c, starts):
    """The accepted frames, or None where a draw puts a start of frame next to a frame end."""
    try:
        accepted = c.simulate(nominal=True).output_frames()
    except gsn_model.TimingMarginError:
        return None
    ends = [frame.done[0] for frame in accepted]
    if all(not 0 <= start - end < STRESS_END_MARGIN for start in starts for end in ends):
        return accepted
    return None


def build_paced(c, outdir):
    """Case files with every row held to the late-row bound and the pixel rule."""
    info = c.build(outdir)
    add_config(outdir, check_pace=1, check_lag_rule=0, check_lag_limit=0, check_lag_step=0, check_pace_limit=0,
               check_pace_step=0, check_first_pixel=1, pace_inside=-1)
    return info


def pace_stress_case(number, outdir):
    rng = np.random.default_rng([number, 12, 8])
    for _ in range(100):
        c = Case(f"pace_stress_proof_{number}", "", future=True, pixel_gap=2, line_blank=128, frame_blank=0,
                 **FAST_READS, **PROOF)
        frames = pace_stress_draw(c, rng)
        starts = [LEAD]
        for frame in frames[:-1]:
            starts.append(starts[-1] + PACE_STRESS_FRAMES * frame["period"] + frame["blank"])
        for index, frame in enumerate(frames):
            base = PACE_STRESS_BASE + 0x2000 * index
            c.memory.update(gsn_rect.grid_memory(frame["left"], base, c.width))
            c.memory.update(gsn_rect.grid_memory(frame["right"], base + 0x1000, c.width))
            frame["base"] = base

        commit_frame_grids(c, frames, starts)
        for index, frame in enumerate(frames):
            lines = longer_lines(frame["period"] - c.line_period, frame["blank"])
            c.add_scene(random_scene(c, number * 10 + index), edits=(lines, lines))

        accepted = frames_clear_of_ends(c, starts)
        if accepted is not None:
            break
    else:
        raise RuntimeError(f"pace_stress_proof_{number}: no draw keeps the starts of frame clear of the frame ends")

    seams = "; ".join(f"input frame {index} {frame['kind']} at P = {frame['period']}"
                      + (f" with {frame['blank']} cycles of blanking after it" if frame["blank"] else "")
                      for index, frame in enumerate(frames))
    taken = ", ".join(str(starts.index(frame.accept_time)) for frame in accepted)
    c.description = (f"Seed {number} of the pace stress at 12 x 8: {seams}; input frames {taken} accepted and "
                     "the others skipped. Every word against the model, tready "
                     "high, and every row ends by max(deadline(y), R(y) + 16), exactly on its deadline where "
                     "that bound is not later, with its first pixel on the pixel rule.")
    return build_paced(c, outdir)


def register_pace_stress():
    for number in range(1, PACE_STRESS_RUNS + 1):
        CASES[f"pace_stress_proof_{number}"] = (lambda seed, outdir, number=number: pace_stress_case(number, outdir))


register_pace_stress()


# Pace sweep at 12 x 8: the pace stress with slower pixels, one eye behind the other, linear maps
# whose reach may fall at the bottom, and four to eight frames a run
PACE_SWEEP_NAME = re.compile(r"pace_sweep_proof_([0-9]+)$")
PACE_SWEEP_SEEDS = (1, 2, 3, 4, 70)


def linear_grid(c, top, slope):
    """Grid of v = top + slope * y at u = x."""
    grid = map_grid(c)
    grid[..., 1] = np.rint(16 * (top + slope * node_rows(c)))[:, None]
    return grid


def pace_sweep_map(c, rng):
    kind = rng.choice(["shift", "shift", "flip", "slope"])
    if kind == "shift":
        top, slope = rng.uniform(-6, 6), 1.0
    elif kind == "flip":
        top, slope = c.height - 1 + rng.uniform(-1, 3), -1.0
    else:
        slope = float(rng.choice([-0.5, 0.5, 0.75, 1.25]))
        top = rng.uniform(-2, 2) + (c.height - 1 if slope < 0 else 0)
    return top, slope


def frame_timing(pixel_extra, line_extra, last_blank, hold, end_gap):
    """Beats pixel_extra cycles further apart, lines line_extra longer, a hold after the first beat
    and end_gap plus last_blank more cycles after the last line."""
    def edit(items):
        lines = lines_of(items)
        timed = []
        for row, line in enumerate(lines):
            for item in line:
                timed.append(item)
                extra = pixel_extra + (line_extra if item[3] else 0)
                if item[3] and row == len(lines) - 1:
                    extra += last_blank + end_gap
                if extra:
                    timed.append(("gap", extra))
        if hold:
            timed.insert(1, ("gap", hold))
        return timed
    return edit


def pace_sweep_case(number, outdir):
    rng = np.random.default_rng([number, 12, 8, 3])
    count = int(rng.integers(4, 9))
    for _ in range(100):
        c = Case(f"pace_sweep_proof_{number}", "", future=True, pixel_gap=2, line_blank=128, frame_blank=0,
                 **FAST_READS, **PROOF)
        frames = []
        for _ in range(count):
            pixel_extra = int(rng.choice([0, 0, 1, 2]))
            least = c.width * (2 + pixel_extra) + 128
            period = int(rng.integers(least, max(least, 628) + 1))
            blank = 0 if rng.random() < 0.5 else int(rng.integers(1, 3 * period + 1))
            skew = int(rng.integers(0, 4)) * (2 + pixel_extra) if rng.random() < 0.5 else 0
            behind = int(rng.integers(0, 2))
            maps = [pace_sweep_map(c, rng)]
            maps.append(maps[0] if rng.random() < 0.5 else pace_sweep_map(c, rng))
            frames.append(dict(pixel_extra=pixel_extra, period=period, blank=blank, skew=skew, behind=behind,
                               maps=maps))
        starts = [LEAD]
        for frame in frames[:-1]:
            starts.append(starts[-1] + c.height * frame["period"] + frame["blank"] + frame["skew"])
        for index, frame in enumerate(frames):
            base = PACE_STRESS_BASE + 0x2000 * index
            for eye, (top, slope) in enumerate(frame["maps"]):
                c.memory.update(gsn_rect.grid_memory(linear_grid(c, top, slope), base + 0x1000 * eye, c.width))
            frame["base"] = base

        commit_frame_grids(c, frames, starts)
        for index, frame in enumerate(frames):
            line_extra = frame["period"] - c.width * (2 + frame["pixel_extra"]) - 128
            edits = [frame_timing(frame["pixel_extra"], line_extra, frame["blank"],
                                  frame["skew"] if eye == frame["behind"] else 0,
                                  0 if eye == frame["behind"] else frame["skew"]) for eye in range(2)]
            c.add_scene(random_scene(c, number * 10 + index), edits=edits)

        accepted = frames_clear_of_ends(c, starts)
        if accepted is not None:
            break
    else:
        raise RuntimeError(f"pace_sweep_proof_{number}: no draw keeps the starts of frame clear of the frame ends")

    def map_text(top, slope):
        return f"v = {top:+.2f} {slope:+g}y"

    seams = "; ".join(f"input frame {index} left {map_text(*frame['maps'][0])}, right {map_text(*frame['maps'][1])} "
                      f"at P = {frame['period']}, one pixel every {2 + frame['pixel_extra']} cycles"
                      + (f", the {('left', 'right')[frame['behind']]} eye {frame['skew']} cycles behind"
                         if frame["skew"] else "")
                      + (f", {frame['blank']} cycles of blanking after it" if frame["blank"] else "")
                      for index, frame in enumerate(frames))
    taken = ", ".join(str(starts.index(frame.accept_time)) for frame in accepted)
    c.description = (f"Seed {number} of the pace sweep at 12 x 8: {seams}; input frames {taken} accepted and the "
                     "others skipped. Every word against the model, tready high, and every row ends by "
                     "max(deadline(y), R(y) + 16), exactly on its deadline where that bound is not later, with "
                     "its first pixel on the pixel rule.")
    return build_paced(c, outdir)


def register_pace_sweep():
    for number in PACE_SWEEP_SEEDS:
        CASES[f"pace_sweep_proof_{number}"] = (lambda seed, outdir, number=number: pace_sweep_case(number, outdir))


register_pace_sweep()


# Bound checkers at short resets and cancels


# The model refuses a reset with a frame in flight, so each reset is written after its frame and
# then moved to the cycle it must cut. The wait before it is shortened and the wait after its
# block lengthened by as much, so every later access keeps its cycle.
def move_resets(outdir, cycles, cuts_frames=True):
    """Place the k-th RESET of apb.txt at cycles[k], each earlier than the model has it.

    With cuts_frames, each reset cuts a frame of the model, which then never completes.
    """
    path = os.path.join(outdir, "apb.txt")
    with open(path) as source:
        lines = source.read().split("\n")
    now, k = 0, 0
    for index, line in enumerate(lines):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "RESET":
            earlier = now - cycles[k]
            wait = lines[index - 1].split()
            after = next(later for later in range(index + 1, len(lines)) if lines[later].startswith("WAIT "))
            if wait[0] != "WAIT" or int(wait[1]) < earlier or earlier < 0:
                raise RuntimeError(f"RESET {k} at {now} can't move to {cycles[k]}")
            lines[index - 1] = f"WAIT {int(wait[1]) - earlier}"
            lines[after] = f"WAIT {int(lines[after].split()[1]) + earlier}"
            now = cycles[k] + int(fields[1])
            k += 1
        elif fields[0] == "WAIT":
            now += int(fields[1])
        elif fields[0] == "WAITFRAME" and cuts_frames:
            lines[index] = f"WAITFRAME {int(fields[1]) - k}"
        elif fields[0] in ("W", "R"):
            now += 3
    if k != len(cycles):
        raise RuntimeError(f"{k} RESET lines for {len(cycles)} cycles")
    with open(path, "w") as out:
        out.write("\n".join(lines))


def drop_frames(outdir, frames, words):
    """Output frames that a reset cuts before their first word leave none."""
    path = os.path.join(outdir, "expected_out.txt")
    with open(path) as source:
        lines = source.readlines()
    with open(path, "w") as out:
        out.write("".join(line for number, line in enumerate(lines) if number // words not in frames))


# Offset from row 0's first output slot and length of each reset, one cut frame each. Every
# fifth cycle is cut, each length in turn.
SLOT_RESETS = tuple((offset, 1 + (offset + 40) // 5 % 3) for offset in range(-40, 61, 5))


@case("reset_near_first_slot")
def reset_near_first_slot(seed, outdir, resets=SLOT_RESETS):
    c = Case("reset_near_first_slot", f"{len(resets)} identity frames with MAP_EN at 12 x 8 x 8, each cut by a "
             "reset of 1 to 3 cycles from 40 cycles before row 0's first output slot to 60 after it, then a "
             "whole frame: every word that left before a reset and every word of the last frame bit-exact.",
             map_base=MAP_A, line_blank=128, frame_blank=3800, check_lag=0, **PROOF)
    today(c, ENABLE=MAP_ENABLE, MAP_BASE=MAP_A)
    for k, (_, length) in enumerate(resets):
        c.add_scene(random_scene(c, seed + k))
        c.wait_until(c.frame_start(k + 1) - 1000)
        c.reset(length)
        c.configure(ENABLE=MAP_ENABLE, MAP_BASE=MAP_A)
        c.go()
        c.wait_until(c.frame_start(k + 1) - 900)
    c.add_scene(random_scene(c, seed + len(resets)))
    frames = c.simulate().output_frames()
    slots = [int(frame.deadline[0]) - 2 * (c.width - 1) for frame in frames]
    info = c.build(outdir)
    move_resets(outdir, [slots[k] + offset for k, (offset, _) in enumerate(resets)])
    # A row on its deadline leaves a pixel every 2 cycles from its first slot on.
    drop_frames(outdir, {k for k, (offset, _) in enumerate(resets) if offset <= 0}, c.width * c.height)
    return info


# Frames cut while they come in. The model never sees them: each goes into a pause of both
# streams, and its reset into the quiet time after it, where the model has it.
CUT_PAUSE = 1000
CUT_START = 300
CUT_RESET = 700
CUT_ENABLE = enable_word(path_en=0xF, rect=True, temporal=True, map_en=True)


def insert_cut_frames(outdir, c, places, cuts, beats):
    """Write the first beats of a frame into the pause at each place, up to the cycle of its reset."""
    gap, blank = c.cfg["pixel_gap"], c.cfg["line_blank"]
    for eye, name in enumerate(("left.txt", "right.txt")):
        path = os.path.join(outdir, name)
        with open(path) as source:
            lines = source.read().split("\n")
        for (lines_before, stream_time), (start, reset) in reversed(list(zip(places, cuts))):
            if lines[lines_before[eye]] != f"GAP {CUT_PAUSE}":
                raise RuntimeError(f"{name}:{lines_before[eye] + 1} is not the pause of a cut frame")
            written, now = [f"GAP {start - stream_time}"], start
            for item in beats[eye]:
                if now >= reset:
                    break
                written.append(f"{item[1]:04x} {item[2]:x} {item[3]:x}")
                now += gap + (blank if item[3] else 0)
            written.append(f"GAP {stream_time + CUT_PAUSE - now}")
            lines[lines_before[eye]:lines_before[eye] + 1] = written
        with open(path, "w") as out:
            out.write("\n".join(lines))


def cut_input_case(seed, outdir, name, description, resets, rectified):
    c = Case(name, description, future=rectified, map_base=MAP_A, line_blank=128, frame_blank=0, **PROOF)
    if rectified:
        grid = map_grid(c)
        set_grids(c, grid, grid, enable=CUT_ENABLE, MAP_BASE=MAP_A, PREV_MAP_BASE=PREV_VALID, **TEMPORAL)
        fill_map(c, PREV_VALID, previous_words(c, seed + 1))
        registers = dict(ENABLE=CUT_ENABLE, MAP_BASE=MAP_A, PREV_MAP_BASE=PREV_VALID, GRID_BASE_L=GRID_BASE_L,
                         GRID_BASE_R=right_grid_base(c), **TEMPORAL)
    else:
        registers = dict(ENABLE=MAP_ENABLE, MAP_BASE=MAP_A)
        today(c, **registers)
    places, cuts = [], []
    for after, length in resets:
        start = c.stream_time[0] + CUT_START
        places.append(((len(c.items[0]), len(c.items[1])), c.stream_time[0]))
        cuts.append((start, start + after))
        c.wait_until(c.stream_time[0] + CUT_RESET)
        c.reset(length)
        c.configure(**registers)
        c.go()
        c.idle(CUT_PAUSE)
    c.idle(CUT_PAUSE)
    scene = random_scene(c, seed)
    c.add_scene(scene, edits=(hold_first_line(400), hold_first_line(400)))
    info = c.build(outdir)
    move_resets(outdir, [reset for _, reset in cuts], cuts_frames=False)
    beats = [gsn_input.frame_beats(quantize(image, 8)) for image in (scene.left, scene.right)]
    insert_cut_frames(outdir, c, places, cuts, beats)
    return info


# Cycle of each reset after its start of frame, and its length
START_RESETS = tuple((after, 1 + (40 - after) // 2 % 3) for after in range(6, 41, 2))
ROW_RESETS = tuple((after, 1) for after in range(152, 166)) + ((156, 2), (156, 3), (160, 2), (160, 3))


@case("reset_after_start")
def reset_after_start(seed, outdir, resets=START_RESETS):
    return cut_input_case(seed, outdir, "reset_after_start", f"{len(resets)} frames with RECT_EN, TEMPORAL_EN and "
                          "MAP_EN at 12 x 8 x 8, each cut by a reset of 1 to 3 cycles 6 to 40 cycles after its "
                          "start of frame, while its grid and previous-map reads are asked for, then a whole "
                          "frame bit-exact.", resets, rectified=True)


@case("reset_in_rows")
def reset_in_rows(seed, outdir, resets=ROW_RESETS):
    return cut_input_case(seed, outdir, "reset_in_rows", f"{len(resets)} identity frames with MAP_EN at "
                          "12 x 8 x 8, each cut by a reset of 1 to 3 cycles 152 to 165 cycles after its start "
                          "of frame, while source row 1 comes in and the rectifiers read row 0, then a whole "
                          "frame bit-exact.", resets, rectified=False)


# Reset sweep at 12 x 8: six frames, each cut by a reset of 1 to 3 cycles a few cycles around an
# event of its own, then a whole frame. The events are the acceptance, a source row's last beat,
# a pair's latest start S(p), a row's first output slot, the last word, the map writes after it and any
# cycle in between, all from the model. A reset before the first word leaves none of the frame.
RESET_SWEEP_NAME = re.compile(r"reset_sweep_proof_([0-9]+)$")
RESET_SWEEP_SEEDS = (1, 2, 3, 8)
RESET_SWEEP_FRAMES = 6
RESET_EVENTS = ("acceptance", "source row", "pair start", "first slot", "row slot", "last word", "map end", "any")


def pair_starts(c, events, reach):
    """S(p) of the first frame after reset, from the row events and the reach."""
    rc = gsn_pace.clamped_reach(reach, c.height)
    period = gsn_pace.line_period(events)

    def event(row):
        return int(events[min(row, c.height - 1)]) + max(row - c.height + 1, 0) * period

    starts = []
    for pair in range(-(-c.height // 2)):
        if pair == 0:
            ready = max(event(int(rc[k])) + (4 - k) * c.width for k in range(5))
        elif 2 * pair + 4 <= c.height - 1:
            ready = event(int(rc[2 * pair + 4]))
        else:
            ready = event(max(int(rc[2 * pair]) + 4, c.height - 1))
        starts.append(ready if not starts else max(ready, starts[-1] + 4 * c.width))
    return starts


def set_waitframe(outdir, count):
    path = os.path.join(outdir, "apb.txt")
    with open(path) as source:
        lines = source.read().split("\n")
    waits = [k for k, line in enumerate(lines) if line.startswith("WAITFRAME")]
    if len(waits) != 1:
        raise RuntimeError("the script has no single WAITFRAME")
    lines[waits[0]] = f"WAITFRAME {count}"
    with open(path, "w") as out:
        out.write("\n".join(lines))


def reset_sweep_case(number, outdir):
    rng = np.random.default_rng([number, 4, 12])
    rectified = bool(rng.random() < 0.6)
    c = Case(f"reset_sweep_proof_{number}", "", future=rectified, map_base=MAP_A, line_blank=128, frame_blank=5000,
             check_lag=0, **PROOF)
    if rectified:
        rows = float(rng.choice([0.0, 0.0, 2.0, 3.5, -1.5]))
        grid = map_grid(c, offset=rows)
        set_grids(c, grid, grid, enable=CUT_ENABLE, MAP_BASE=MAP_A, PREV_MAP_BASE=PREV_VALID, **TEMPORAL)
        fill_map(c, PREV_VALID, previous_words(c, number + 1))
        registers = dict(ENABLE=CUT_ENABLE, MAP_BASE=MAP_A, PREV_MAP_BASE=PREV_VALID, GRID_BASE_L=GRID_BASE_L,
                         GRID_BASE_R=right_grid_base(c), **TEMPORAL)
        # Grid and previous-map reads are in before row 0 completes.
        hold = 400
        kind = f"RECT_EN, TEMPORAL_EN and MAP_EN at v = y {rows:+g}"
    else:
        registers = dict(ENABLE=MAP_ENABLE, MAP_BASE=MAP_A)
        today(c, **registers)
        hold = 0
        kind = "identity frames with MAP_EN"
    edits = (hold_first_line(hold), hold_first_line(hold)) if hold else (None, None)
    lengths = [int(length) for length in rng.integers(1, 4, RESET_SWEEP_FRAMES)]
    for k, length in enumerate(lengths):
        c.add_scene(random_scene(c, number * 10 + k), edits=edits)
        c.frame_origin += hold
        c.wait_until(c.frame_start(k + 1) - 1000)
        c.reset(length)
        c.configure(**registers)
        c.go()
        c.wait_until(c.frame_start(k + 1) - 900)
    c.add_scene(random_scene(c, number * 10 + RESET_SWEEP_FRAMES), edits=edits)

    engine = c.simulate()
    frames = engine.output_frames()
    cuts, dropped, complete, text = [], set(), 1, []
    for k, frame in enumerate(frames[:RESET_SWEEP_FRAMES]):
        events = frame.row_complete_times
        reach = engine.result(frame).reach
        # A row leaves from its slot, or as its words come, by max(deadline, R + 16) at the latest.
        ready, _ = gsn_pace.words_ready(events, reach, c.width, c.num_disp)
        latest = np.maximum(frame.deadline, ready + gsn_pace.PIPE_CYCLES)
        first = (int(frame.deadline[0]) - 2 * (c.width - 1), int(latest[0]) - (c.width - 1))
        last = (int(frame.deadline[-1]), int(latest[-1]))
        for _ in range(100):
            kind_of = str(rng.choice(RESET_EVENTS))
            offset = int(rng.integers(-12, 13))
            if kind_of == "acceptance":
                # A reset before the first beat leaves GO set again by the start of frame.
                anchor, offset = int(frame.accept_time), abs(offset)
            elif kind_of == "source row":
                row = int(rng.integers(0, c.height))
                anchor, kind_of = int(events[row]), f"source row {row}"
            elif kind_of == "pair start":
                pair = int(rng.integers(0, -(-c.height // 2)))
                anchor, kind_of = pair_starts(c, events, reach)[pair], f"S({pair})"
            elif kind_of == "first slot":
                anchor = first[0]
            elif kind_of == "row slot":
                row = int(rng.integers(1, c.height))
                anchor, kind_of = int(frame.deadline[row]) - 2 * (c.width - 1), f"row {row} slot"
            elif kind_of == "last word":
                anchor = last[0]
            elif kind_of == "map end":
                # The map's last bursts and their B responses follow the last word.
                anchor = last[1] + 40
            else:
                anchor = int(rng.integers(int(frame.accept_time), last[1] + 60))
            cut = anchor + offset
            # Only cycles where the model tells whether the frame's first and last words left. A
            # reset that lands on an input beat delays that eye's later beats by up to 4 cycles,
            # which the model, whose resets come between frames, does not see.
            shift = 4 * k + 8
            if not (first[0] - shift < cut <= first[1] + shift or last[0] - shift < cut <= last[1] + shift):
                break
        else:
            raise RuntimeError(f"reset_sweep_proof_{number}: no reset cycle clear of the first and last words")
        cuts.append(cut)
        if cut <= first[0]:
            dropped.add(k)
        elif cut > last[1]:
            complete += 1
        text.append(f"{kind_of} {offset:+d} ({lengths[k]} cycles)")
    c.description = (f"Seed {number} of the reset sweep at 12 x 8: {RESET_SWEEP_FRAMES} {kind}, each cut by a reset "
                     f"at {'; '.join(text)}, then a whole frame: every word that left before a reset and every "
                     "word of the last frame bit-exact, and no checker fires.")
    info = c.build(outdir)
    move_resets(outdir, cuts, cuts_frames=False)
    set_waitframe(outdir, complete)
    drop_frames(outdir, dropped, c.width * c.height)
    # Frames cut before or while they are rectified have no rectified rows to compare.
    if os.path.exists(os.path.join(outdir, "rect_float.txt")):
        os.remove(os.path.join(outdir, "rect_float.txt"))
    return info


def register_reset_sweep():
    for number in RESET_SWEEP_SEEDS:
        CASES[f"reset_sweep_proof_{number}"] = (lambda seed, outdir, number=number: reset_sweep_case(number, outdir))


register_reset_sweep()



# Counters across short resets at 12 x 8
# The memory holds every grid and previous-map read until the last frame has left, so every row of
# both eyes is a grid underrun, every pixel a previous-map underrun, and with a budget of one run at
# 12 columns most rows overflow. Each frame but the last is cut by a reset of 1 to 3 cycles while
# it counts. The model has each reset after its frame, and move_resets places it, with the reads
# that follow it, from the first cycle after the reset on.
COUNT_ENABLE = enable_word(path_en=0xF, rect=True, temporal=True)
COUNT_REGISTERS = ("GRID_UNDERRUNS", "PREV_UNDERRUNS", "RUN_OVERFLOWS", "ERROR_STATUS", "IRQ_STATUS",
                   "FRAME_COUNT", "MAP_DROPS", "MAX_ROW_LAG")
COUNT_EVENTS = COUNT_REGISTERS[:4]


def read_before_resets(outdir, minimums):
    """Read the event counters just before each RESET, at least minimums[k][name] before reset k."""
    path = os.path.join(outdir, "apb.txt")
    with open(path) as source:
        lines = source.read().split("\n")
    written, k = [], 0
    for line in lines:
        fields = line.split()
        if fields and fields[0] == "RESET":
            reads = [f"RMIN {ADDRESS[name]:03x} {minimums[k].get(name, 0)}" for name in COUNT_EVENTS[:3]]
            wait = written.pop().split()
            if wait[0] != "WAIT" or int(wait[1]) < 3 * len(reads) + 1:
                raise RuntimeError(f"no room for the reads before RESET {k}")
            written.append(f"WAIT {int(wait[1]) - 3 * len(reads)}")
            written.extend(reads)
            k += 1
        written.append(line)
    if k != len(minimums):
        raise RuntimeError(f"{k} RESET lines for {len(minimums)} reads")
    with open(path, "w") as out:
        out.write("\n".join(written))


def count_reset_case(seed, outdir, name, description, cuts, overflow_rows=()):
    """cuts: (anchor, offset, length) per cut frame, the anchor taking the model's engine and frame.

    Every cut frame has the same scene, so each counts at the same cycles, and overflow_rows must
    overflow their runs in it.
    """
    # The model takes 2 to 4 cycles for an access where the testbench takes 3. Over 36 cuts of
    # 27 accesses each, this frame blanking keeps every reset after its frame's end in the model
    # and every CTRL write clear of the next start of frame.
    if len(cuts) > 36:
        raise ValueError(f"{name}: {len(cuts)} cuts, at most 36")
    c = Case(name, description, future=True, line_blank=128, frame_blank=5000, check_lag=0, **PROOF)
    grid = map_grid(c)
    set_grids(c, grid, grid, enable=COUNT_ENABLE, PREV_MAP_BASE=PREV_VALID, **TEMPORAL)
    fill_map(c, PREV_VALID, previous_words(c, seed + 1))
    registers = dict(ENABLE=COUNT_ENABLE, PREV_MAP_BASE=PREV_VALID, GRID_BASE_L=GRID_BASE_L,
                     GRID_BASE_R=right_grid_base(c), **TEMPORAL)
    frames = len(cuts) + 1
    c.options.grid_identity_rows = {tag: tuple(range(c.height)) for tag in range(frames)}
    c.options.prev_late_frames = tuple(range(frames))
    scene = random_scene(c, seed)
    for k, (_, _, length) in enumerate(cuts):
        c.add_scene(scene)
        c.wait_until(c.frame_start(k + 1) - 1400)
        c.reset(length)

        # First cycle after the reset, each event counter in turn
        first = COUNT_EVENTS[k % 4:] + COUNT_EVENTS[:k % 4]
        for register in first + COUNT_REGISTERS[4:] + COUNT_EVENTS:
            c.read(register)
        c.wait(100)
        for register in COUNT_REGISTERS:
            c.read(register)
        c.configure(**registers)
        c.go()
        c.wait_until(c.frame_start(k + 1) - 1000)
    c.add_scene(random_scene(c, seed + 1))

    engine = c.simulate()
    frames_out = engine.output_frames()
    overflows = gsn_refine.run_overflow_columns(engine.result(frames_out[0]).detail["h"]).any(axis=1)
    if not all(overflows[row] for row in overflow_rows):
        raise RuntimeError(f"{name}: rows {list(overflow_rows)} do not all overflow their runs")
    beats = np.concatenate([np.asarray(times) for times in engine.stream_times])
    resets, minimums = [], []
    for frame, (anchor, offset, length) in zip(frames_out, cuts):
        cut = anchor(c, engine, frame) + offset
        # A beat offered in a reset waits, and the eye keeps its spacing from then on, so every
        # reset lies in the line blanking, where both streams keep the model's cycles.
        if np.any((beats >= cut - 2) & (beats <= cut + length + 2)):
            raise RuntimeError(f"{name}: the reset at {cut} meets an input beat")
        resets.append(cut)
        # Each row counts on both eyes within 24 cycles of its source row, and the reads take
        # the 9 cycles before the reset.
        rows = int(np.sum(frame.row_complete_times + 24 <= cut - 9))
        minimums.append(dict(GRID_UNDERRUNS=2 * rows))
    hold = int(frames_out[-1].deadline[-1]) + 200
    info = c.build(outdir)
    move_resets(outdir, resets)
    read_before_resets(outdir, minimums)
    drop_frames(outdir, set(range(len(cuts))), c.width * c.height)
    # Frames cut while they are rectified have no rectified rows to compare.
    os.remove(os.path.join(outdir, "rect_float.txt"))
    add_config(outdir, axi_rd_hold_ids=GRID_IDS | PREV_ID, axi_rd_hold_until=hold)
    return info


def source_row(row):
    return lambda c, engine, frame: int(frame.row_complete_times[row])


def pair_start(pair):
    def anchor(c, engine, frame):
        return pair_starts(c, frame.row_complete_times, engine.result(frame).reach)[pair]
    return anchor


# Each window covers, with every reset length, the cycles in which the counters of a probe run
# stepped and the cycles before them: both eyes' grid underruns 17 and 18 cycles after the row's
# source row, previous-map underruns from 89 cycles after a pair's start S(p) every 2 to 4 cycles,
# and the run overflows of rows 0 and 1 257 and 260 cycles after S(0).
COUNT_LENGTHS = (1, 2, 3)
GRID_COUNT_CUTS = tuple((source_row(1 + k % 6), offset, length)
                        for k, (offset, length) in enumerate((offset, length) for offset in range(10, 21)
                                                             for length in COUNT_LENGTHS))
PREV_COUNT_CUTS = tuple((pair_start(k % 2), offset, length)
                        for k, (offset, length) in enumerate((offset, length) for offset in range(95, 101)
                                                             for length in COUNT_LENGTHS))
RUN_COUNT_CUTS = tuple((pair_start(0), offset, length) for offset in range(250, 262) for length in COUNT_LENGTHS)
COUNT_TEXT = ("at 12 x 8 with RECT_EN and TEMPORAL_EN and every grid and previous-map read held, so every row "
              "of both eyes is a grid underrun, every pixel a previous-map underrun and most rows overflow "
              "their runs: each of {count} frames is cut by a reset of 1, 2 or 3 cycles {where}, every counter, "
              "ERROR_STATUS and IRQ_STATUS read 0 from the first cycle after it and again 100 cycles later, and a "
              "last whole frame counts exactly its own 16 grid underruns, 96 previous-map underruns and the "
              "model's run overflows.")


@case("reset_count_grid")
def reset_count_grid(seed, outdir):
    return count_reset_case(seed, outdir, "reset_count_grid", "Grid underruns across short resets " + COUNT_TEXT.format(
        count=len(GRID_COUNT_CUTS), where="10 to 20 cycles after the source row of rows 1 to 6, where both "
        "rectifiers count"), GRID_COUNT_CUTS)


@case("reset_count_prev")
def reset_count_prev(seed, outdir):
    return count_reset_case(seed, outdir, "reset_count_prev", "Previous-map underruns across short resets " +
                            COUNT_TEXT.format(count=len(PREV_COUNT_CUTS), where="95 to 100 cycles after the start "
                                              "of pair 0 or 1, while their costs are formed"), PREV_COUNT_CUTS)


@case("reset_count_run")
def reset_count_run(seed, outdir):
    return count_reset_case(seed, outdir, "reset_count_run", "Run overflows across short resets " + COUNT_TEXT.format(
        count=len(RUN_COUNT_CUTS), where="250 to 261 cycles after the start of pair 0, while refinement counts "
        "the first overflows"), RUN_COUNT_CUTS, overflow_rows=(0, 1))


# A reset while refinement holds the pipeline behind an output held back
@case("reset_in_output_hold")
def reset_in_output_hold(seed, outdir):
    c = Case("reset_in_output_hold", "m_axis_out_tready low for 30 line periods from the middle of row 10 of "
             "frame 0, which a reset of one cycle cuts 4,000 cycles into the hold while refinement holds the "
             "pipeline; frame 1 is bit-exact.", map_base=MAP_A, check_lag=0, frame_blank=40000, **TALL)
    c.done_slack = 30 * c.line_period + 20000
    today(c, ENABLE=MAP_ENABLE, MAP_BASE=MAP_A)
    c.add_scene(random_scene(c, seed))
    c.wait_until(c.frame_start(1) - 2000)
    c.reset(1)
    c.configure(ENABLE=MAP_ENABLE, MAP_BASE=MAP_A)
    c.go()
    c.wait_until(c.frame_start(1) - 1500)
    c.add_scene(random_scene(c, seed + 1))
    start = int(c.simulate().output_frames()[0].deadline[10]) - c.width
    info = c.build(outdir)
    add_config(outdir, out_hold_start=start, out_hold_cycles=30 * c.line_period)
    move_resets(outdir, [start + 4000])
    return info


# A look-ahead offer taken back by a cancel: the left eye alone sends three rows of a frame, so its
# pairing window closes in source row 0 while the left grid unit shows an offer not taken.
FULL = dict(width=1920, height=32, num_disp=128)


@case("lone_eye_cancel_full")
def lone_eye_cancel_full(seed, outdir, latency=100):
    c = Case("lone_eye_cancel_full", f"Identity grids and the temporal bonus at 1920 x 32, read latency {latency}: "
             "the left eye alone sends three rows of frame 0, which is cancelled when its pairing window closes "
             "in source row 0, and frame 1 is bit-exact.", future=True, axi_rd_latency=latency, **FULL)
    grid = map_grid(c)
    set_grids(c, grid, grid, enable=SEAM_CAP_ENABLE, PREV_MAP_BASE=PREV_VALID, **TEMPORAL)
    fill_map(c, PREV_VALID, previous_words(c, seed + 1))
    lone = gsn_input.frame_beats(quantize(random_scene(c, seed).left, 8))[:3 * c.width]
    c._append(0, [("gap", c.frame_start(0) - c.stream_time[0])] + lone)
    c.frame_origin = c.stream_time[0] + c.line_period
    c.add_scene(random_scene(c, seed + 1))
    return c.build(outdir)


# Cases whose input may be held: the refused beats are logged and held to the specification's rule.
HOLD_CASES = ("backpressure_odd", "out_hold_release", "gate_floor_drop", "gate_hold_lag",
              "gate_floor_drop_backpressure", "gate_mirror_release", "gate_seam_full_span",
              "gate_seam_full_span_words", "gate_seam_full_span_down4", "seam_future", "seam_no_blank_future",
              "seam_short_blank_future", "seam_down4_no_blank", "seam_down5_p6666", "seam_period_change",
              "temporal_seam_future", "rect_late_grid_future", "rect_left_grid_late", "rect_right_grid_late",
              "rect_seam_grid_late", "rect_left_grid_underrun", "rect_left_grid_row1",
              "out_hold_shift_down_future", "rect_late_grid_held_future", "rect_left_grid_underrun_held",
              "gate_fold", "gate_pair_fold", "gate_pair_far", "gate_pair_cancel", "rect_late_grid_gate",
              "gate_pair_far_seam")


def probe_times(rundir):
    """Cycles in which an earlier run of a case took every beat, from its log and holds."""
    with open(os.path.join(rundir, "run.log")) as source:
        found = re.findall(r"inputs: left (\d+) beats, \d+ refused; right (\d+) beats", source.read())
    if len(found) != 1:
        raise RuntimeError(f"{rundir}/run.log has no count of the beats taken")
    config = read_config(os.path.join(rundir, "case.cfg"))
    return beat_times(rundir, config, [int(count) for count in found[0]])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("name", nargs="?")
    parser.add_argument("outdir", nargs="?")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--list", action="store_true")
    parser.add_argument("--probe", action="store_true",
                        help="write a run that only measures when each beat is taken, whose script only waits")
    parser.add_argument("--port-times", metavar="RUN",
                        help="model the case at the cycles in which the run in RUN took every beat")
    parser.add_argument("--align", metavar="RUN",
                        help="align the starts of frame a case asks for by the cycles of the run in RUN")
    parser.add_argument("--after", metavar="RUN",
                        help="place an output hold by the row times of the run in RUN")
    args = parser.parse_args()
    if args.list:
        print("\n".join(CASES))
        return 0
    build = lookup(args.name)
    if build is None or not args.outdir:
        parser.error(f"NAME is one of {', '.join(CASES)}, rect_stress_SIZE_SEED or pace_stress_proof_SEED, and "
                     "OUTDIR is required")
    Case.probe = args.probe
    if args.port_times:
        Case.port_times = probe_times(args.port_times)
    if args.align:
        Case.align_times = probe_times(args.align)
    if args.after:
        global late_after_run
        late_after_run = args.after
    info = build(args.seed, args.outdir)
    # After the build, which writes case.cfg afresh
    if args.name in HOLD_CASES:
        add_config(args.outdir, check_hold=1)
    print(f"{args.name}: {info['frames_in']} frames in, {info['frames_out']} out, errors "
          f"{','.join(info['errors']) or 'none'} -> {args.outdir}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

