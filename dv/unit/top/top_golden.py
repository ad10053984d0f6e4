#!/usr/bin/env python3
"""Stimulus and expected output for the gsn_top framing and pacing test.

The input framing rules (padding, dropping, acceptance) are modelled here
from the interface specification, section Frames. With RECT_EN clear the
rectified image is the source image, so bits 31:24 of every output word must
be luma8 of the framed left pixel.
"""

import argparse
import random
from pathlib import Path

SOF_WINDOW = 1024
LINE_GAP = 128          # idle cycles after each line
PIXEL_GAP = 1           # idle cycles between pixels of a line

REG_CTRL = 0x010
REG_ENABLE = 0x014
REG_INPUT_BITS = 0x018
ENABLE_DEFAULT = 0xF3C
MAP_EN = 0x40
REFINE_EN = 0x10
# Random frames overflow the vertical vote's run budget and would raise
# RUN_OVERFLOW, which this test does not predict, so refinement is off.
ENABLE_UNIT = ENABLE_DEFAULT & ~REFINE_EN

ERR = {
    "L_SHORT_LINE": 0, "L_LONG_LINE": 1, "L_SHORT_FRAME": 2, "L_LONG_FRAME": 3,
    "R_SHORT_LINE": 4, "R_LONG_LINE": 5, "R_SHORT_FRAME": 6, "R_LONG_FRAME": 7,
    "SOF_UNPAIRED": 8, "FRAME_SKIPPED": 9,
}


class Eye:
    """Beats of one sensor: (cycle, data, user, last), cycles as sent."""

    def __init__(self):
        self.beats = []

    def line(self, start, pixels, user_first=False, last=True):
        cycle = start
        for index, value in enumerate(pixels):
            user = 1 if (user_first and index == 0) else 0
            tlast = 1 if (last and index == len(pixels) - 1) else 0
            self.beats.append((cycle, value, user, tlast))
            cycle += 1 + PIXEL_GAP
        return cycle + LINE_GAP


def frame_lines(rng, width, height, bits):
    top = (1 << bits) - 1
    return [[rng.randint(0, top) | (rng.randint(0, 15) << 12) for _ in range(width)]
            for _ in range(height)]


def send_frame(eye, start, lines):
    cycle = start
    for row, pixels in enumerate(lines):
        cycle = eye.line(cycle, pixels, user_first=(row == 0))
    return cycle


# Framing model of one eye, from the error table of the specification
def frame_eye(beats, accepted_at, width, height, bits, eye_name, errors):
    """Return the frames delivered for accepted SOF cycles, in order."""
    frames = []
    live = False
    rows = []
    line = []
    dropping_line = False
    long_line_seen = False
    long_frame_seen = False
    last_complete = None

    def pad_line():
        nonlocal line
        line = line + [line[-1]] * (width - len(line))

    def end_line():
        nonlocal line, last_complete
        rows.append(line)
        last_complete = line
        line = []

    def close_frame():
        nonlocal live
        if not live:
            return
        if line:
            errors.add(eye_name + "_SHORT_LINE")
            pad_line()
            end_line()
        if len(rows) < height:
            errors.add(eye_name + "_SHORT_FRAME")
            while len(rows) < height:
                rows.append(list(last_complete))
        frames.append(rows[:height])
        live = False

    mask = (1 << bits) - 1
    for cycle, data, user, last in beats:
        value = (data & mask) << (12 - bits)
        if user:
            close_frame()
            live = cycle in accepted_at
            rows = []
            line = []
            dropping_line = False
            long_line_seen = False
            long_frame_seen = False
            if not live:
                continue
        elif not live:
            continue
        if dropping_line:
            if not long_line_seen:
                errors.add(eye_name + "_LONG_LINE")
                long_line_seen = True
            if last:
                dropping_line = False
            continue
        if len(rows) == height:
            if not long_frame_seen:
                errors.add(eye_name + "_LONG_FRAME")
                long_frame_seen = True
            continue
        line.append(value)
        if len(line) == width:
            end_line()
            if not last:
                dropping_line = True
                long_line_seen = False
        elif last:
            errors.add(eye_name + "_SHORT_LINE")
            pad_line()
            end_line()
    close_frame()
    return frames


def decide(left, right, go_at, skipped, errors):
    """Pair SOFs and decide acceptance. Returns the accepted SOF cycles."""
    sofs = sorted([(b[0], "L") for b in left if b[2]] + [(b[0], "R") for b in right if b[2]])
    accepted = set()
    index = 0
    frame = 0
    while index < len(sofs):
        cycle, eye = sofs[index]
        partner = None
        if index + 1 < len(sofs):
            next_cycle, next_eye = sofs[index + 1]
            if next_eye != eye and next_cycle - cycle <= SOF_WINDOW:
                partner = next_cycle
        go = go_at(cycle)
        take = go and frame not in skipped
        if go and frame in skipped:
            errors.add("FRAME_SKIPPED")
        if partner is None:
            if take:
                errors.add("SOF_UNPAIRED")
            index += 1
        else:
            if take:
                accepted.add(cycle)
                accepted.add(partner)
            index += 2
        frame += 1
    return accepted


def pace_const(width, disp):
    return min(7 * width + 4 * disp + 1344, 8 * width + 448)


def scenario(name, width, height, disp, rng):
    bits = 10
    left, right = Eye(), Eye()
    line_period = 2 * width + LINE_GAP
    pace_delay = pace_const(width, disp)
    # A frame is done about 12 lines and PACE_CONST after its last row, and
    # frames must not pile up past two in flight unless a test wants that.
    period = max((height + 3) * line_period,
                 ((height + 12) * line_period + pace_delay) // 2 + 4 * line_period)
    apb = [(20, REG_INPUT_BITS, bits), (21, REG_ENABLE, ENABLE_UNIT), (22, REG_CTRL, 1)]
    skipped = set()
    block = None
    go_changes = [(22, True)]
    pace_check = 0
    start = 200
    frames = 3

    def slot(k):
        return start + k * period

    if name in ("clean", "map"):
        pace_check = 1 if name == "clean" else 0
        if name == "map":
            apb[1] = (21, REG_ENABLE, ENABLE_UNIT | MAP_EN)
        for k in range(frames):
            send_frame(left, slot(k), frame_lines(rng, width, height, bits))
            send_frame(right, slot(k) + 3, frame_lines(rng, width, height, bits))

    elif name == "errors":
        frames = 5
        for k in range(frames):
            image_l = frame_lines(rng, width, height, bits)
            image_r = frame_lines(rng, width, height, bits)
            if k == 1:
                image_l[3] = image_l[3][:width - 11]
                image_r[5] = image_r[5] + [rng.randint(0, 1023) for _ in range(7)]
            if k == 2:
                image_l = image_l[:height - 7]
                image_l[-1] = image_l[-1][:9]
                image_r = image_r + frame_lines(rng, width, 2, bits)
            if k == 3:
                image_l[0] = image_l[0][:1]
            cycle = slot(k)
            for row, pixels in enumerate(image_l):
                last = not (k == 2 and row == len(image_l) - 1)
                cycle = left.line(cycle, pixels, user_first=(row == 0), last=last)
            cycle = slot(k) + 5
            for row, pixels in enumerate(image_r):
                if k == 3 and row == height - 1:
                    cycle = right.line(cycle, pixels + pixels[:4], user_first=False, last=False)
                else:
                    cycle = right.line(cycle, pixels, user_first=(row == 0))

    elif name == "control":
        frames = 5
        for k in range(frames):
            image_l = frame_lines(rng, width, height, bits)
            image_r = frame_lines(rng, width, height, bits)
            send_frame(left, slot(k), image_l)
            if k != 3:
                send_frame(right, slot(k) + 2, image_r)
        # GO clear over frame 1, set again before frame 2
        apb += [(slot(1) - period // 2, REG_CTRL, 0), (slot(2) - period // 2, REG_CTRL, 1)]
        go_changes += [(slot(1) - period // 2, False), (slot(2) - period // 2, True)]

    elif name == "skip":
        frames = 6
        for k in range(frames):
            if k == 4:
                continue
            send_frame(left, slot(k), frame_lines(rng, width, height, bits))
            send_frame(right, slot(k) + 1, frame_lines(rng, width, height, bits))
        # Nothing can leave while the output is blocked, so frames 0 and 1 are
        # still in flight when frame 2 starts.
        block = (slot(1), slot(2) + period // 2)
        skipped = {2}

    else:
        raise SystemExit(f"unknown scenario {name}")

    def go_at(cycle):
        state = False
        for when, value in go_changes:
            if when < cycle:
                state = value
        return state

    errors = set()
    accepted = decide(left.beats, right.beats, go_at, skipped, errors)
    framed_l = frame_eye(left.beats, accepted, width, height, bits, "L", errors)
    framed_r = frame_eye(right.beats, accepted, width, height, bits, "R", errors)
    assert len(framed_l) == len(framed_r), (len(framed_l), len(framed_r))
    return {
        "left": left.beats, "right": right.beats, "apb": apb, "frames": framed_l,
        "errors": errors, "block": block, "pace_check": pace_check, "period": 2 * width + LINE_GAP,
        "end": slot(frames) + 4 * period, "map": 1 if name == "map" else 0,
    }


def write_beats(path, beats):
    # A beat is offered at its cycle, or right after the previous one moved
    # when the input was held back.
    with open(path, "w") as out:
        for cycle, data, user, last in beats:
            out.write(f"{cycle:08x} {data:04x} {user:x} {last:x}\n")
        out.write("ffffffff 0000 0 0\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--scenario", required=True)
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--height", type=int, required=True)
    parser.add_argument("--disp", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    result = scenario(args.scenario, args.width, args.height, args.disp, rng)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    write_beats(out / "left.hex", result["left"])
    write_beats(out / "right.hex", result["right"])
    with open(out / "apb.hex", "w") as apb:
        for cycle, addr, data in result["apb"]:
            apb.write(f"{cycle:08x} {addr:03x} {data:08x}\n")
        apb.write("ffffffff 000 00000000\n")
    with open(out / "expect.hex", "w") as expect:
        for frame in result["frames"]:
            for row in frame:
                for value in row:
                    expect.write(f"{value >> 4:02x}\n")
    error_bits = 0
    for name in result["errors"]:
        error_bits |= 1 << ERR[name]
    block = result["block"] or (0, 0)
    with open(out / "plusargs", "w") as plus:
        plus.write(f"+frames={len(result['frames'])} +errors={error_bits} "
                   f"+pace_check={result['pace_check']} +lag={12 * result['period'] + pace_const(args.width, args.disp)} "
                   f"+block_from={block[0]} +block_to={block[1]} +end={result['end']} "
                   f"+map={result['map']}\n")
    print(f"{args.scenario}: {len(result['frames'])} frames, errors 0x{error_bits:04x}")


if __name__ == "__main__":
    main()
