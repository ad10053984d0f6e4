#!/usr/bin/env python3
"""Stimulus, reference model and checks for the gsn_agg unit testbench."""

import argparse
import os
import random
import re
import sys

import numpy as np

COST_MAX = 62
P2_MAX = 193
SKEW = 8
CFG_W = 217
PATHS = ["left", "upper-left", "upper", "upper-right"]
SUM_W = 10

PITCH_SCENARIOS = ["pitch"]
SCENARIOS = ["random", "extremes", "ties", "invalid", "bubbles", "path_en", "freeze", "narrow",
             "path_mix", "tall", "tall_stalls"]
# Checker message expected for each fault; "none" is the same run without one
FAULTS = {
    "none": None,
    "bound": "left path cost above 62 + P2",
    "bound_upper_left": "upper-left path cost above 62 + P2",
    "bound_upper": "upper path cost above 62 + P2",
    "bound_upper_right": "upper-right path cost above 62 + P2",
    "ram_clash": "path-row SRAM read and written in one cycle",
    "ram_unwritten": "wrote it",
    "ram_unread": "path-row word used by row",
    "ram_overwrite": "before it was read",
    "skew_stale": "skew-buffer entry used by row",
    "path_late": "not written exactly in the fourth cycle",
    "lost": "did not leave",
    "order": "is not the next one in",
    "sum": "sum above the enabled paths",
    "hold": "output changed inside its slot",
    "out_cadence": "output strobe breaks",
    "cadence": "input strobe breaks",
    "alternate": "in consecutive slots",
    "invalid_cost": "without cost 62",
}


def clamp_bank(p1, p2):
    """Bank-load clamp of the interface specification, applied by the test."""
    p2 = min(p2, P2_MAX)
    return min(p1, p2), p2


# Reference model

def path_step(prev, cost, p1, p2e):
    """One step of a path recurrence, written from the specification."""
    if prev is None:
        return cost.copy()
    lmin = int(prev.min())
    terms = prev.copy()
    terms[1:] = np.minimum(terms[1:], prev[:-1] + p1)
    terms[:-1] = np.minimum(terms[:-1], prev[1:] + p1)
    terms = np.minimum(terms, lmin + p2e)
    return cost + terms - lmin


def reference(slots, disp):
    """Expected sums and invalid flags per input slot, None for a bubble.

    Path results are kept per frame and row, so a row reads the row above only
    from its own frame. Each row stream counts the frames it has begun, since
    row A of a new frame may start while row B finishes the last one.
    """
    left = {0: None, 1: None}
    rows = {}
    frames = {0: -1, 1: -1}
    expected = []
    for slot in slots:
        if not slot["valid"]:
            expected.append(None)
            continue
        row, col = slot["row"], slot["col"]
        stream = slot["slot_b"]
        if row == stream and slot["first"]:
            frames[stream] += 1
        frame = frames[stream]
        p1, p2, path_en = slot["banks"][slot["tag"]]
        if left[stream] is None and not slot["first"]:
            raise ValueError("row stream %d starts without a first pixel" % stream)

        # Predecessors, None where the path starts
        above = None
        if row > 0:
            above = rows.get((frame, row - 1))
            if above is None:
                raise ValueError("row %d arrives before row %d" % (row, row - 1))

        def upper(column, index):
            if above is None or column < 0 or (slot["last"] and column > col):
                return None
            if column not in above:
                raise ValueError("row %d column %d is needed before it is done"
                                 % (row - 1, column))
            return above[column][index]

        preds = [None if slot["first"] else left[stream], upper(col - 1, 1), upper(col, 2),
                 upper(col + 1, 3)]
        paths = []
        for index, prev in enumerate(preds):
            p2e = max(p1, p2 >> 1) if slot["edge"] >> index & 1 else p2
            path = path_step(prev, slot["cost"], p1, p2e)
            if path.max() > COST_MAX + p2 or path.min() < 0:
                raise ValueError("model %s path cost out of range at row %d column %d"
                                 % (PATHS[index], row, col))
            paths.append(path)
        left[stream] = paths[0]
        rows.setdefault((frame, row), {})[col] = paths
        total = np.zeros(disp, dtype=np.int64)
        for index, path in enumerate(paths):
            if path_en >> index & 1:
                total += path
        expected.append({"sum": total, "invalid": slot["invalid"]})
    return expected


# Stimulus

class Frame:
    def __init__(self, tag, rows, p1, p2, path_en=0xF, costs="mixed", edge_rate=0.3,
                 extra_invalid=0.0, offset=0):
        self.tag = tag
        self.rows = rows
        self.p1, self.p2 = clamp_bank(p1, p2)
        self.path_en = path_en
        self.costs = costs
        self.edge_rate = edge_rate
        self.extra_invalid = extra_invalid
        self.offset = offset


class Plan:
    def __init__(self, frames, width, gaps=(0, 2), overlap=False, stall_rate=0.0,
                 freeze_rate=0.0):
        self.frames = frames
        self.width = width
        self.gaps = gaps
        self.overlap = overlap
        self.stall_rate = stall_rate
        self.freeze_rate = freeze_rate


def scenario_plan(name, disp, width, rng):
    def random_bank():
        return clamp_bank(rng.randrange(0, 256), rng.randrange(0, 256))

    if name == "random":
        frames = []
        for index in range(3):
            p1, p2 = random_bank()
            frames.append(Frame(index % 2, 5, p1, p2, costs="mixed"))
        return Plan(frames, width, gaps=(0, 3))
    if name == "extremes":
        # Raw register values, clamped as the bank load does
        settings = [(193, 193, False), (255, 255, False), (0, 0, False), (40, 30, False),
                    (220, 250, True), (0, 193, False), (0, 193, True), (193, 193, True),
                    (1, 2, True), (96, 193, True), (100, 193, True), (10, 120, True),
                    (5, 60, False)]
        frames = [Frame(index % 2, 2, p1, p2, costs="bound" if index % 3 else "mixed",
                        edge_rate=1.0 if edges else 0.3)
                  for index, (p1, p2, edges) in enumerate(settings)]
        return Plan(frames, width, gaps=(0, 1))
    if name == "ties":
        frames = [Frame(0, 4, 10, 10, costs="ties"), Frame(1, 4, 0, 0, costs="ties"),
                  Frame(0, 3, 10, 120, costs="ties", edge_rate=0.5)]
        return Plan(frames, width)
    if name == "invalid":
        offset = max(1, disp // 2)
        frames = [Frame(0, 4, 10, 120, costs="mixed", extra_invalid=0.1, offset=offset),
                  Frame(1, 3, 30, 193, costs="bound", extra_invalid=0.3, offset=0)]
        return Plan(frames, width)
    if name == "bubbles":
        frames = []
        for index in range(4):
            p1, p2 = random_bank()
            frames.append(Frame(index % 2, 3 + index % 2, p1, p2, costs="mixed"))
        return Plan(frames, width, gaps=(0, 6), overlap=True, stall_rate=0.1)
    if name == "path_en":
        frames = [Frame(index % 2, 2, 12, 100, path_en=path_en, costs="mixed")
                  for index, path_en in enumerate([0xF, 0x0, 0x1, 0xE, 0x3, 0x8, 0xF])]
        return Plan(frames, width, gaps=(0, 2), overlap=True)
    if name == "freeze":
        frames = []
        for index in range(4):
            p1, p2 = random_bank()
            frames.append(Frame(index % 2, 3, p1, p2, costs="mixed"))
        return Plan(frames, width, gaps=(0, 3), overlap=True, stall_rate=0.05,
                    freeze_rate=0.25)
    if name == "narrow":
        frames = [Frame(index % 2, 4, 10, 120, costs="mixed") for index in range(3)]
        return Plan(frames, 12, gaps=(0, 0), overlap=True)
    if name == "path_mix":
        frames = [Frame(index % 2, 3 + index % 3, 12, 100, path_en=path_en, costs="mixed",
                        edge_rate=0.5)
                  for index, path_en in enumerate(rng.sample(range(16), 16))]
        return Plan(frames, width, gaps=(0, 2))
    if name == "tall":
        frames = []
        for index, rows in enumerate([9, 8, 11, 7]):
            p1, p2 = random_bank()
            frames.append(Frame(index % 2, rows, p1, p2, costs="mixed", edge_rate=0.4))
        return Plan(frames, width, gaps=(0, 0), overlap=True)
    if name == "tall_stalls":
        frames = []
        for index, rows in enumerate([8, 9, 10]):
            p1, p2 = random_bank()
            frames.append(Frame(index % 2, rows, p1, p2, path_en=rng.randrange(16),
                                costs="mixed", extra_invalid=0.05, offset=index))
        return Plan(frames, width, gaps=(0, 4), stall_rate=0.08, freeze_rate=0.15)
    if name == "pitch":
        # Pairs back to back, each A row right after the one before, so the
        # check can require a pitch of exactly 4W
        frames = []
        for index, rows in enumerate([10, 7, 12]):
            p1, p2 = random_bank()
            frames.append(Frame(index % 2, rows, p1, p2, costs="mixed", edge_rate=0.3))
        return Plan(frames, width, gaps=(0, 0), overlap=True)
    raise ValueError("unknown scenario %s" % name)


def pixel_costs(frame, col, disp, rng):
    mode = frame.costs
    if mode == "mixed":
        mode = rng.choice(["random", "random", "bound", "ties", "smooth"])
    if mode == "random":
        cost = [rng.randrange(0, COST_MAX + 1) for _ in range(disp)]
    elif mode == "bound":
        cost = [COST_MAX] * disp
        cost[rng.randrange(disp)] = 0
    elif mode == "ties":
        low, high = rng.choice([(0, COST_MAX), (10, 11), (30, 30), (0, 0), (COST_MAX, COST_MAX)])
        cost = [rng.choice([low, high]) for _ in range(disp)]
    else:
        centre = rng.randrange(disp)
        slope = rng.randrange(1, 8)
        cost = [min(COST_MAX, abs(d - centre) * slope + rng.randrange(0, 4)) for d in range(disp)]
    invalid = [0] * disp
    for d in range(disp):
        if col - frame.offset - d < 0 or rng.random() < frame.extra_invalid:
            invalid[d] = 1
            cost[d] = COST_MAX
    return cost, invalid


def build_timeline(plan, disp, rng):
    """Slot pairs in order, each [A slot, B slot], None for a bubble."""
    width = plan.width
    timeline = []
    cursor = 0

    def place(index, stream, pixel):
        while len(timeline) <= index:
            timeline.append([None, None])
        if timeline[index][stream] is not None:
            raise ValueError("two pixels in one slot")
        timeline[index][stream] = pixel

    for frame in plan.frames:
        for pair in range((frame.rows + 1) // 2):
            for stream in (0, 1):
                row = 2 * pair + stream
                if row >= frame.rows:
                    continue
                for col in range(width):
                    cost, invalid = pixel_costs(frame, col, disp, rng)
                    edge = sum(1 << bit for bit in range(4) if rng.random() < frame.edge_rate)
                    pixel = {
                        "frame": frame, "row": row, "col": col, "tag": frame.tag,
                        "first": int(col == 0), "last": int(col == width - 1),
                        "last_row": int(row == frame.rows - 1),
                        "luma8": rng.randrange(256), "clamp": rng.randrange(2),
                        "edge": edge, "cost": cost, "invalid": invalid,
                    }
                    place(cursor + stream * SKEW + col, stream, pixel)
            cursor += width + (0 if plan.overlap else SKEW) + rng.randint(*plan.gaps)
    while len(timeline) < cursor + SKEW:
        timeline.append([None, None])

    # Mid-row stalls hold both row streams for one slot pair
    stalled = []
    for entry in timeline:
        while rng.random() < plan.stall_rate:
            stalled.append([None, None])
        stalled.append(entry)
    stalled.extend([None, None] for _ in range(8))
    return stalled


def hex_bits(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def write_stimulus(plan, disp, rng, path):
    half = disp // 2
    timeline = build_timeline(plan, disp, rng)
    banks = {0: (10, 120, 0xF), 1: (10, 120, 0xF)}
    last_use = {0: -100, 1: -100}
    enabled = 0
    lines = []

    def garbage_line(pen, strobe=None):
        return [pen, rng.randrange(2) if strobe is None else strobe, rng.randrange(2),
                rng.randrange(2), rng.randrange(4096), rng.randrange(4096), rng.randrange(2),
                rng.randrange(2), rng.randrange(2), rng.randrange(2), rng.randrange(256),
                rng.randrange(2), rng.randrange(16), None, None,
                rng.getrandbits(half * 6), rng.getrandbits(half)]

    def emit(fields):
        nonlocal enabled
        while plan.freeze_rate and rng.random() < plan.freeze_rate:
            for _ in range(rng.randint(1, 4)):
                frozen = garbage_line(0)
                lines.append(finish(frozen))
        lines.append(finish(fields))
        enabled += 1

    def finish(fields):
        b0, b1 = banks[0], banks[1]
        return fields[:13] + list(b0) + list(b1) + fields[15:]

    for pair in timeline:
        for stream in (0, 1):
            pixel = pair[stream]
            if pixel is None:
                first = garbage_line(1, 1)
                first[2] = stream
                first[3] = 0
                second = garbage_line(1, 0)
                emit(first)
                emit(second)
                continue
            frame = pixel["frame"]
            setting = (frame.p1, frame.p2, frame.path_en)
            if banks[frame.tag] != setting:
                if enabled - last_use[frame.tag] <= 8:
                    raise ValueError("bank %d changed while in use" % frame.tag)
                banks[frame.tag] = setting
            last_use[frame.tag] = enabled
            first = [1, 1, stream, 1, pixel["row"], pixel["col"], pixel["tag"], pixel["first"],
                     pixel["last"], pixel["last_row"], pixel["luma8"], pixel["clamp"],
                     pixel["edge"], None, None,
                     hex_bits(pixel["cost"][:half], 6), hex_bits(pixel["invalid"][:half], 1)]
            second = garbage_line(1, 0)
            second[15] = hex_bits(pixel["cost"][half:], 6)
            second[16] = hex_bits(pixel["invalid"][half:], 1)
            emit(first)
            emit(second)

    with open(path, "w") as stim:
        stim.write("filler %x %x\n" % (rng.getrandbits(CFG_W), rng.getrandbits(CFG_W)))
        for fields in lines:
            stim.write(" ".join("%x" % value for value in fields) + "\n")
    return len(lines)


# Checks

def unpack(word, count, width):
    mask = (1 << width) - 1
    return np.array([(word >> (index * width)) & mask for index in range(count)], dtype=np.int64)


def read_slots(path, disp):
    """Input slots as the unit sees them, from the stimulus file."""
    half = disp // 2
    slots = []
    enabled = -1
    pending = None
    with open(path) as stim:
        stim.readline()
        for text in stim:
            value = [int(field, 16) for field in text.split()]
            if not value[0]:
                continue
            enabled += 1
            banks = {0: tuple(value[13:16]), 1: tuple(value[16:19])}
            if value[1]:
                pending = {
                    "enabled": enabled, "slot_b": value[2], "valid": value[3], "row": value[4],
                    "col": value[5], "tag": value[6], "first": value[7], "last": value[8],
                    "last_row": value[9], "luma8": value[10], "clamp": value[11],
                    "edge": value[12], "banks": banks, "low": value[19], "low_invalid": value[20],
                }
                slots.append(pending)
            elif pending is not None:
                pending["cost"] = np.concatenate(
                    [unpack(pending["low"], half, 6), unpack(value[19], half, 6)])
                pending["invalid"] = pending["low_invalid"] | (value[20] << half)
                pending = None
    if pending is not None:
        slots.pop()
    return slots


def read_outputs(path):
    """Output slots; the fields of a bubble slot may be unknown and stay text."""
    names = ["valid", "slot_b", "row", "col", "tag", "first", "last", "last_row", "luma8",
             "clamp", "sum", "invalid"]
    outputs = []
    with open(path) as out:
        for text in out:
            fields = text.split()
            slot = {"enabled": int(fields[0])}
            slot.update(zip(names, fields[1:]))
            if slot["valid"] in ("0", "1"):
                slot["valid"] = int(slot["valid"])
            if slot["valid"] == 1:
                for name in names[1:]:
                    slot[name] = int(slot[name], 16)
            outputs.append(slot)
    return outputs


SIDEBAND = ["slot_b", "row", "col", "tag", "first", "last", "last_row", "luma8", "clamp"]


def compare(slots, outputs, expected, disp, latency):
    """Returns (passed, failed, messages), one count per input slot."""
    passed = failed = 0
    messages = []
    last_valid = max((index for index, slot in enumerate(slots) if slot["valid"]), default=-1)
    if len(outputs) <= last_valid:
        messages.append("only %d output slots for %d input slots" % (len(outputs), last_valid + 1))
        failed += last_valid + 1 - len(outputs)
    for index, (slot, out) in enumerate(zip(slots, outputs)):
        problems = []
        if out["enabled"] - slot["enabled"] != latency:
            problems.append("latency %d" % (out["enabled"] - slot["enabled"]))
        if out["valid"] != slot["valid"]:
            problems.append("valid %s, expected %d" % (out["valid"], slot["valid"]))
        elif slot["valid"]:
            for name in SIDEBAND:
                if out[name] != slot[name]:
                    problems.append("%s %d, expected %d" % (name, out[name], slot[name]))
            if out["invalid"] != expected[index]["invalid"]:
                problems.append("invalid flags %x, expected %x"
                                % (out["invalid"], expected[index]["invalid"]))
            got = unpack(out["sum"], disp, SUM_W)
            lanes = np.nonzero(got != expected[index]["sum"])[0]
            if len(lanes):
                lane = lanes[0]
                problems.append("%d sums differ, d=%d gives %d, expected %d"
                                % (len(lanes), lane, got[lane], expected[index]["sum"][lane]))
        if problems:
            failed += 1
            if len(messages) < 10:
                messages.append("slot %d (row %d column %d, stream %d): %s"
                                % (index, slot["row"], slot["col"], slot["slot_b"],
                                   "; ".join(problems)))
        else:
            passed += 1
    return passed, failed, messages


def measure_pitch(outputs, pitch):
    """Enabled cycles between the first A slots of consecutive pairs at the output"""
    pitches = []
    off = 0
    last = None
    for out in outputs:
        if out["valid"] == 1 and out["slot_b"] == 0 and out["first"] == 1:
            if last is not None:
                pitches.append(out["enabled"] - last)
                off += out["enabled"] - last != pitch
            last = out["enabled"]
    return pitches, off


def stimulus_command(args):
    rng = random.Random(args.seed * 1000 + (SCENARIOS + PITCH_SCENARIOS).index(args.scenario))
    plan = scenario_plan(args.scenario, args.disp, args.width, rng)
    write_stimulus(plan, args.disp, rng, args.stim)
    return 0


def check_command(args):
    label = args.label + ":"
    with open(args.log) as handle:
        log = handle.read()
    if not re.search(r"^tb_gsn_agg: \d+ cycles", log, re.MULTILINE):
        print("%s the simulation did not finish, see %s" % (label, args.log))
        print("%s 0 passed, 1 failed" % label)
        return 1
    slots = read_slots(args.stim, args.disp)
    expected = reference(slots, args.disp)
    passed, failed, messages = compare(slots, read_outputs(args.out), expected, args.disp,
                                       args.latency)
    for message in messages:
        print("  " + message)
    valid = sum(slot["valid"] for slot in slots)
    print("%s %d slots, %d pixels" % (label, len(slots), valid))
    if args.pitch:
        pitches, off = measure_pitch(read_outputs(args.out), args.pitch)
        print("%s %d pairs after another, pitch %s enabled cycles" % (
            label, len(pitches), "/".join(str(p) for p in sorted(set(pitches))) or "none"))
        if off or not pitches:
            print("%s %d pairs off the pitch of %d" % (label, off, args.pitch))
            failed += max(off, 1)
    print("%s %d passed, %d failed" % (label, passed, failed))
    return 0 if failed == 0 and passed > 0 else 1


def break_stimulus(source, target, fault, latency):
    """Copies a stimulus with one input fault; returns the enabled cycle to force at."""
    with open(source) as stim:
        header = stim.readline()
        lines = [text.split() for text in stim]
    enabled_lines = [index for index, fields in enumerate(lines) if fields[0] == "1"]
    strobes = [index for index in enabled_lines
               if lines[index][1] == "1" and lines[index][3] == "1"]
    pick = strobes[len(strobes) // 2]
    if fault == "ram_clash":
        # A row A pixel that reads the path-row SRAM, so the forced write
        # meets a read in the same cycle
        reads = [index for index in strobes if lines[index][2] == "0"
                 and int(lines[index][4], 16) > 0 and lines[index][8] == "0"]
        pick = reads[len(reads) // 2]
    force_at = enabled_lines.index(pick)
    if fault == "hold":
        # Second cycle of the picked pixel's own output slot, which holds a pixel
        force_at += latency + 1
    elif fault == "cadence":
        after = enabled_lines[enabled_lines.index(pick) + 1]
        lines[after][1] = "1"
    elif fault == "alternate":
        following = enabled_lines[enabled_lines.index(pick) + 2]
        lines[following][1] = "1"
        lines[following][2] = lines[pick][2]
        lines[following][3] = "1"
        lines[following][7] = "1"
        # Row 0 and not the last column, so the extra pixel reads no SRAM word
        lines[following][4] = "0"
        lines[following][8] = "0"
        # Clean invalid flags keep the invalid-cost rule quiet
        lines[following][20] = "0"
        lines[enabled_lines[enabled_lines.index(pick) + 3]][20] = "0"
    elif fault == "invalid_cost":
        lines[pick][20] = "%x" % (int(lines[pick][20], 16) | 1)
        cost = int(lines[pick][19], 16) & ~0x3F
        lines[pick][19] = "%x" % (cost | 5)
    with open(target, "w") as stim:
        stim.write(header)
        for fields in lines:
            stim.write(" ".join(fields) + "\n")
    return force_at


def fault_command(args):
    """Writes a stimulus with one fault and the plusargs that go with it."""
    rng = random.Random(args.seed * 1000 + len(SCENARIOS) + sorted(FAULTS).index(args.fault))
    plan = scenario_plan("random", args.disp, args.width, rng)
    # No path enabled, so the sum bound is 0 and only the fault under test fires
    plan.frames = [Frame(0, 4, 10, 120, path_en=0, costs="bound"),
                   Frame(1, 4, 10, 120, path_en=0, costs="bound")]
    clean = args.stim + ".clean"
    write_stimulus(plan, args.disp, rng, clean)
    force_at = break_stimulus(clean, args.stim, args.fault, args.latency)
    os.remove(clean)
    with open(args.plusargs, "w") as handle:
        handle.write("+fault=%s +fault_cycle=%d\n" % (args.fault, force_at))
    return 0


def expect_command(args):
    """A fault passes when the run failed with the checker's message for it."""
    with open(args.log) as handle:
        log = handle.read()
    message = FAULTS[args.fault]
    if message is None:
        seen = re.search(r"^tb_gsn_agg: \d+ cycles", log, re.MULTILINE) is not None
        good = args.exit == 0 and seen
        note = "end of run %s" % ("seen" if seen else "missing")
    else:
        seen = message in log
        good = args.exit != 0 and seen
        note = "checker message %s" % ("seen" if seen else "missing")
    if not good:
        print("fault %s: exit %d, %s" % (args.fault, args.exit, note))
    print("fault_%s: %d passed, %d failed" % (args.fault, int(good), int(not good)))
    return 0 if good else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)

    stimulus = commands.add_parser("stimulus", help="write the stimulus of a scenario")
    stimulus.add_argument("--scenario", choices=SCENARIOS + PITCH_SCENARIOS, required=True)
    stimulus.set_defaults(run=stimulus_command)

    check = commands.add_parser("check", help="compare a run with the reference model")
    check.add_argument("--out", required=True)
    check.add_argument("--log", required=True)
    check.add_argument("--latency", type=int, required=True)
    check.add_argument("--label", required=True)
    check.add_argument("--pitch", type=int, default=0,
                       help="enabled cycles from one A row start to the next, 0 for any")
    check.set_defaults(run=check_command)

    fault = commands.add_parser("fault", help="write a stimulus and plusargs with one fault")
    fault.add_argument("--fault", choices=sorted(FAULTS), required=True)
    fault.add_argument("--plusargs", required=True)
    fault.add_argument("--latency", type=int, required=True)
    fault.set_defaults(run=fault_command)

    expect = commands.add_parser("expect", help="check that a fault was caught")
    expect.add_argument("--fault", choices=sorted(FAULTS), required=True)
    expect.add_argument("--log", required=True)
    expect.add_argument("--exit", type=int, required=True)
    expect.set_defaults(run=expect_command)

    for command in (stimulus, check, fault):
        command.add_argument("--stim", required=True)
        command.add_argument("--disp", type=int, required=True)
    for command in (stimulus, fault):
        command.add_argument("--width", type=int, required=True)
        command.add_argument("--seed", type=int, default=1)

    args = parser.parse_args()
    return args.run(args)


if __name__ == "__main__":
    sys.exit(main())
