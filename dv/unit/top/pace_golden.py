#!/usr/bin/env python3
"""Stimulus and checks for the pacer test with a stub datapath.

The testbench drives the row events, the reach look-ahead, the started rows
and the words of gsn_refine into the pacer's cluster of gsn_top. Here we make
the schedule of those inputs from a model of the datapath timing, and after the
run we check every row against the pacing rule of the interface
specification, section Output pacing, computed on our own.
"""

import argparse
import sys
from pathlib import Path

LAG_STEP = 64
AHEAD_MAX = 320
CONE_ROWS = 12
FLOOR_MARGIN = 384      # PACE_FLOOR = 4W + 4D + FLOOR_MARGIN
FRAMER_LATENCY = 4      # a row pulse comes this long after its last beat at the ports
SEQ_LATENCY = 8         # row event to the start of a rectified row
PIPE_LATENCY = 712      # census, aggregation, select, left-right delay and refine
REFINE_LATENCY = 100    # a pixel's entry into gsn_refine to its vote
TAIL_CYCLES = 2         # cycles a column of a tail job, where gsn_refine takes one
TAIL_ROWS = 8           # output rows voted by tail jobs, two a job
LATE_SLACK = 8          # pacer latency from a word's arrival to its beat
ROOM_ROWS = 20          # N(y) follows the pair of rectified row y + 20
EDGE_ROWS = 4


def reach_of(kind, row):
    if kind == "identity":
        return row
    if kind == "down4":
        return row - 4
    if kind == "up4":
        return row + 4
    if kind == "split":
        # Left eye at v = y - 2, right eye at v = y + 2, and the reach is the later one
        return max(row - 2, row + 2)
    if kind == "stall":
        return row - row // 61
    if kind == "stall31":
        return row - row // 31
    if kind == "mag3":
        # About 3% magnification, v = 0.97 y
        return (97 * row + 99) // 100
    if kind == "step2":
        # v = y down to row 1023, then steps of two every 44 rows to v = y + 4
        return row if row <= 1023 else row + (row - 1023 + 43) // 44
    if kind == "bottom_late":
        # v = y + 6 with rows 1183 to 1185 on one reach, then v = y + 4, so
        # the bottom group's data is late and its rows leave W apart behind
        # a late row
        return row + 6 if row < 1183 else (1189 if row < 1185 else row + 4)
    if kind == "bottom_stalls":
        # v = y + 7 with reach stalls at rows 1150, 1152 and 1158
        return row + 7 - (row >= 1150) - (row >= 1152) - (row >= 1158)
    if kind == "crowd":
        # Steps of two at rows 604, 608 and 612, so the cone of row 600 gains
        # 15 rows: outside the envelope, with floors past L
        return row + (row >= 604) + (row >= 608) + (row >= 612)
    raise SystemExit(f"unknown map {kind}")


def clamp(value, height):
    return min(max(value, 0), height - 1)


class Datapath:
    """Row starts and refine output times of the datapath, from the schedule
    of the architecture: rows stream behind their newest source row, so they
    start 2W before it is in and end no earlier than it, at one pixel a cycle
    otherwise. Pairs start once row 2p + 4 is complete (or, past the frame,
    once the event of source row Rc(2p) + 4 has passed) and issue 4W apart. A
    word of row y is voted once row y + 8 has passed its column, and the last
    eight rows are voted by tail jobs of two rows that run back to back right
    after the last pair, at TAIL_CYCLES a column. Voted words wait in
    gsn_refine until the output buffer takes them."""

    def __init__(self, width, height, rect_cycles):
        self.width = width
        self.height = height
        self.rect_cycles = rect_cycles
        self.rect_free = 0
        self.pair_free = 0

    def frame(self, events, reaches, period):
        width, height = self.width, self.height
        starts = []
        ends = []
        for row in range(height):
            source = events[clamp(reaches[row], height)]
            start = max(source - 2 * width + SEQ_LATENCY, self.rect_free)
            starts.append(start)
            self.rect_free = max(start + width * self.rect_cycles, source + SEQ_LATENCY)
            ends.append(self.rect_free)
        pair_time = 4 * width
        pairs = []
        for pair in range((height + 1) // 2):
            ahead = 2 * pair + 4
            if ahead <= height - 1:
                ready = ends[ahead] + SEQ_LATENCY
            else:
                # Past the frame the pair waits for source row Rc(2p) + 4,
                # virtual beyond the last row
                source = clamp(reaches[2 * pair], height) + 4
                if source <= height - 1:
                    wait = events[source]
                else:
                    wait = events[height - 1] + (source - height + 1) * period
                ready = max(ends[height - 1], wait) + SEQ_LATENCY
            start = max(ready, self.pair_free)
            pairs.append(start)
            self.pair_free = start + pair_time

        def column_time(row, col):
            return pairs[row // 2] + 16 + 4 * col + (32 if row % 2 else 0) + PIPE_LATENCY

        # First word, word spacing and the cycle the row takes a row of the
        # record ring of gsn_refine. Rows y and y + 1 are voted column by
        # column while the pair of row y + 8 goes by, and the two rows of a
        # tail job column by column as the job runs.
        words = []
        tail_first = height - TAIL_ROWS
        tail_start = column_time(height - 1, width - 1) - REFINE_LATENCY + 4
        for row in range(height):
            reserve = column_time(row, 0) - REFINE_LATENCY
            if row < tail_first:
                words.append((column_time(row + 8, 0), 4, reserve))
                continue
            job = (row - tail_first) // 2
            start = tail_start + job * TAIL_CYCLES * width
            words.append((start + REFINE_LATENCY, TAIL_CYCLES, reserve))
        return starts, words


def hold_window(args, frames, width, disp):
    """The output hold, from the first line time of row hold_row of frame 0 at
    its lag target, for hold_lines line periods, or None."""
    if not args.hold_lines:
        return None
    frame = frames[0]
    events = frame["events"]
    period = line_period(events)
    lag = 12 * period + min(7 * width + 4 * disp + 1344, 8 * width + 448)
    row = args.hold_row
    start = events[clamp(frame["reaches"][row], len(events))] + lag - 2 * (width - 1)
    return start, start + args.hold_lines * period


def make_case(args):
    width, height = args.width, args.height
    maps = args.maps.split(",")
    datapath = Datapath(width, height, args.rect_cycles)
    schedule = []
    ahead = []
    rows = []
    frames = []
    first = 1000 + 2 * args.period
    tag = 0
    for index, kind in enumerate(maps):
        period = args.period
        events = [first + s * period + (args.gap if s > 0 else 0) for s in range(height)]
        accept = first - period
        reaches = [reach_of(kind, row) for row in range(height)]
        schedule.append((accept, "A", tag, 0, 0))
        for source, event in enumerate(events):
            # Each pulse carries the port cycle of its row's last beat, and the
            # later of the two is the event. The hand-overs follow the ports by
            # 0 to 3 cycles more on each eye, so that the eyes come in either
            # order, together or a cycle apart, and the later stamp is on
            # either eye.
            left_delay = source % 4
            right_delay = (source // 2) % 4
            left_port, right_port = (event - 3, event) if source % 2 == 0 else (event, event - 5)
            schedule.append((left_port + FRAMER_LATENCY + left_delay, "L", tag, source, left_port))
            schedule.append((right_port + FRAMER_LATENCY + right_delay, "R", tag, source, right_port))
        starts, words = datapath.frame(events, reaches, line_period(events))
        for row in range(height):
            schedule.append((starts[row], "S", tag, row, reaches[row]))
            ahead.append((accept, tag, row, reaches[row]))
            rows.append((tag, row) + words[row])
        frames.append({"events": events, "reaches": reaches, "period": period, "tag": tag})
        first = events[-1] + period + args.blank
        tag ^= 1
    order = {"A": 0, "L": 1, "R": 2, "S": 3}
    schedule.sort(key=lambda item: (item[0], order[item[1]]))
    return schedule, ahead, rows, frames


def pace_floor(width, disp):
    return 4 * width + 4 * disp + FLOOR_MARGIN


def line_period(events):
    """P of a frame, the smallest of its first line periods."""
    return min(events[k] - events[k - 1] for k in range(1, min(4, len(events) - 1) + 1))


def targets(frame, width, disp):
    """target(y) of every row of one frame, from the recursion of the
    specification: the later of the upper bound U and the floor bound Lo.
    Also U16(y), the same recursion as U from Ev + 16P - 64, which caps the
    late-row term, and the floors."""
    height = len(frame["reaches"])
    events = frame["events"]
    period = line_period(events)
    lag = 12 * period + min(7 * width + 4 * disp + 1344, 8 * width + 448)
    reach = [clamp(r, height) for r in frame["reaches"]]
    event = [events[r] for r in reach]
    floor = [event[i] + max(reach[min(i + CONE_ROWS, height - 1)] - reach[i], 0) * period +
             pace_floor(width, disp) for i in range(height)]
    cone = [max(reach[min(i + CONE_ROWS, height - 1)] - reach[i], 0) * period for i in range(height)]
    result = []
    caps = []
    ahead = min(AHEAD_MAX, width)
    late_limit = 16 * period - LAG_STEP
    for y in range(height):
        # Source rows past Rc(y) are predicted from E(Rc(y)), as the engine does
        def ev(i):
            if reach[i] <= reach[y]:
                return events[reach[i]]
            return events[reach[y]] + (reach[i] - reach[y]) * period

        last = min(y + ahead - 1, height - 1)
        upper = ev(last) + lag
        cap = ev(last) + late_limit
        lower = ev(last) + cone[last] + pace_floor(width, disp)
        for i in range(last - 1, y - 1, -1):
            step_one = reach[i + 1] == reach[i] + 1
            here, below = ev(i), ev(i + 1)
            candidates = [here + lag, upper - width]
            cap_candidates = [here + late_limit, cap - width]
            if step_one:
                candidates.append(upper - below + here + LAG_STEP)
                cap_candidates.append(cap - below + here + LAG_STEP)
            upper = min(candidates)
            cap = min(cap_candidates)
            own_floor = here + cone[i] + pace_floor(width, disp)
            lower = max(own_floor, lower - below + here - LAG_STEP) if step_one else own_floor
        result.append(max(upper, lower))
        caps.append(cap)
    return result, caps, lag, reach, floor


def pair_bounds(frames, width):
    """S(p) of every pair of every frame, the latest start the specification
    gives it from the port events, chained across frames from reset: the
    event of the pair's newest census row, virtual past the frame, and 4W
    after the pair before it. Rows 0 to 4 cost the rectifier W each before
    pair 0."""
    result = []
    before = None
    for frame in frames:
        events = frame["events"]
        height = len(events)
        period = line_period(events)
        reach = [clamp(r, height) for r in frame["reaches"]]

        def event(row):
            if row <= height - 1:
                return events[row]
            return events[height - 1] + (row - height + 1) * period

        starts = []
        for pair in range((height + 1) // 2):
            if pair == 0:
                ready = max(event(reach[k]) + (EDGE_ROWS - k) * width
                            for k in range(min(EDGE_ROWS, height - 1) + 1))
            elif 2 * pair + EDGE_ROWS <= height - 1:
                ready = event(reach[2 * pair + EDGE_ROWS])
            else:
                ready = event(max(reach[2 * pair] + EDGE_ROWS, height - 1))
            if before is not None:
                ready = max(ready, before + 4 * width)
            starts.append(ready)
            before = ready
        result.append(starts)
    return result


def room_bound(frames, bounds, index, row, width):
    """N(y) = max(S(p - 2) + 4W, A(p) - W) for row y of frame index, p the
    pair of rectified row y + 20, counted on into the frames after it, and
    p - 2 back into the frame before it. A(p) = max(E(s - 3) + 6W,
    E(0) + 4W(p + 1)) - 4 from the events of p's own frame, s being its
    newest source row.
    None where the frame of p is not in the run or lies past the next frame."""
    rectified = row + ROOM_ROWS
    start = index
    while index < len(frames) and rectified >= len(frames[index]["events"]):
        rectified -= len(frames[index]["events"])
        index += 1
    if index >= len(frames) or index > start + 1:
        return None
    events = frames[index]["events"]
    height = len(events)
    reach = [clamp(r, height) for r in frames[index]["reaches"]]
    pair = rectified // 2
    if 2 * pair + EDGE_ROWS <= height - 1:
        source = reach[2 * pair + EDGE_ROWS]
    else:
        source = max(reach[2 * pair] + EDGE_ROWS, height - 1)
    floor = events[0] + 4 * width * (pair + 1)
    if source >= 3:
        before = source - 3
        floor = max(floor, 6 * width + (events[before] if before <= height - 1 else
                    events[height - 1] + (before - height + 1) * line_period(events)))
    room = floor - 4 - width

    # S(p - 2), back across the frames before p's
    earlier, frame = pair - 2, index
    while earlier < 0 and frame > 0:
        frame -= 1
        earlier += len(bounds[frame])
    if earlier >= 0:
        room = max(room, bounds[frame][earlier] + 4 * width)
    return room


def envelope(frame, width, disp, caps, floors, lag):
    """Whether a frame's map lies inside the envelope of the specification,
    and whether the 64-cycle promise is made for it."""
    height = len(frame["reaches"])
    events = frame["events"]
    period = line_period(events)
    raw = frame["reaches"]
    reach = [clamp(r, height) for r in raw]
    notes = []
    if raw[0] < -4 or raw[-1] > height + 3:
        notes.append("ends reach more than 4 rows past the image")
    # Rows 1 to 4 come before the first pair and cost the rectifier W each,
    # every later row costs the pairs 2W, and the rows that share source row
    # H - 1 leave the backlog unchanged.
    backlog = [0] * height
    for y in range(1, height):
        cost = width if y <= 4 else 2 * width
        if reach[y] == reach[y - 1] == height - 1:
            backlog[y] = backlog[y - 1]
        else:
            backlog[y] = max(0, backlog[y - 1] + cost - (reach[y] - reach[y - 1]) * period)
    # Data bound B(y) = F(y) + X(min(y + 12, H - 1)) within 16P of Ev(y)
    ahead = [backlog[min(y + CONE_ROWS, height - 1)] for y in range(height)]
    bound = [floors[y] + ahead[y] for y in range(height)]
    past = [y for y in range(height) if bound[y] - events[reach[y]] > 16 * period]
    if past:
        worst = max(past, key=lambda y: bound[y] - events[reach[y]])
        notes.append(f"data bound of row {worst} {bound[worst] - events[reach[worst]]} cycles after its "
                     f"source row, over {16 * period} on {len(past)} rows")
    inside = not notes
    stalls = [y for y in range(1, height) if reach[y] == reach[y - 1] and 0 < reach[y] < height - 1]
    promise = inside
    if any(later - earlier < 31 for earlier, later in zip(stalls, stalls[1:])):
        notes.append("reach stalls closer than 31 rows")
        promise = False
    # K holds the rows below a floor above U at most 64 cycles a row lower,
    # up to U16, and a row with a backlog must have its words by U
    above = [y for y in range(height) if floors[y] > caps[y]]
    if above:
        notes.append(f"{len(above)} floors above U16, from row {above[0]}")
        promise = False
    upper_shift = 16 * period - LAG_STEP - lag
    late = [y for y in range(height) if ahead[y] > 0 and bound[y] > caps[y] - upper_shift]
    if late:
        notes.append(f"{len(late)} data bounds above U with a backlog, from row {late[0]}")
        promise = False
    return inside, promise, notes


def check(args):
    schedule, ahead, rows, frames = make_case(args)
    width, disp = args.width, args.disp
    leaves = {}
    lags = {}
    freezes = None
    freeze_runs = []
    occupancy = {}
    hold = hold_window(args, frames, width, disp)
    held_rows = set()
    recovered = None
    extra = []
    with open(Path(args.out) / "rows.log") as log:
        for line in log:
            fields = line.split()
            if fields[0] == "row":
                frame, row, leave, lag, ring, words = (int(f) for f in fields[1:7])
                leaves[frame, row] = leave
                lags[frame, row] = lag
                occupancy[frame, row] = (ring, words)
            elif fields[0] == "freezes":
                freezes = int(fields[1])
            elif fields[0] == "freeze_run":
                freeze_runs.append((int(fields[1]), int(fields[2])))
            else:
                extra.append(" ".join(fields))
    failures = []
    height = args.height
    if freezes is None:
        failures.append("no freeze count in the log")
    elif freezes != 0 and hold is None:
        failures.append(f"pipeline frozen for {freezes} cycles with the output ready")
    if len(leaves) != len(frames) * height:
        failures.append(f"{len(leaves)} rows left, expected {len(frames) * height}")
    previous_leave = None
    late_rows = 0
    worst_late = 0
    tightest = None
    summary = []
    bounds = pair_bounds(frames, width)
    for index, frame in enumerate(frames):
        roomed = []
        target, caps, lag_target, reach, floors = targets(frame, width, disp)
        limit = 16 * frame["period"]
        frame_lags = []
        events = frame["events"]
        inside, promise, notes = envelope(frame, width, disp, caps, floors, lag_target)
        if notes:
            summary.append(f"frame {index}: " + ", ".join(notes) + (
                "" if inside else ", outside the envelope, limits not checked"))
        for y in range(height):
            if (index, y) not in leaves:
                break
            leave = leaves[index, y]
            deadline = target[y]
            if y > 0 and reach[y] == reach[y - 1] + 1:
                late = min(previous_leave - events[reach[y - 1]] + events[reach[y]] - LAG_STEP, caps[y])
                deadline = max(deadline, late)
            room = room_bound(frames, bounds, index, y, width)
            if room is not None and room < deadline:
                deadline = room
                roomed.append(y)
            if previous_leave is not None:
                deadline = max(deadline, previous_leave + width)
            first_word, step = rows[index * height + y][2:4]
            data_end = first_word + step * (width - 1) + LATE_SLACK
            lag = leave - frame["events"][reach[y]]
            frame_lags.append(lag)
            if lags[index, y] != lag:
                failures.append(f"frame {index} row {y}: ROW_LAG {lags[index, y]}, expected {lag}")
            if tightest is None or deadline - data_end < tightest[0]:
                tightest = (deadline - data_end, index, y)
            # Rows from the first one due in the output hold leave as the hold
            # allows, up to the first one after it that ends on its deadline
            # with its lag back within 16P - 64, where K takes over
            if hold is not None and recovered is None and leave >= hold[0]:
                if (leave > deadline or deadline - 2 * (width - 1) < hold[1] or
                        lag > limit - LAG_STEP):
                    held_rows.add((index, y))
                    previous_leave = leave
                    continue
                recovered = (index, y, leave)
            if data_end <= deadline:
                if leave != deadline:
                    failures.append(f"frame {index} row {y}: left at {leave}, deadline {deadline}")
            else:
                late_rows += 1
                worst_late = max(worst_late, data_end - deadline)
                if leave < deadline or leave > data_end:
                    failures.append(f"frame {index} row {y}: late row left at {leave}, "
                                    f"deadline {deadline}, data in by {data_end}")
            if inside and lag > limit:
                failures.append(f"frame {index} row {y}: lag {lag} over 16P = {limit}")
            # Down from the cap U16 after an output hold the lag may fall faster
            settled = (index, y - 1) not in held_rows and frame_lags[y - 1] <= limit - LAG_STEP
            if (promise and settled and y > 0 and reach[y] == reach[y - 1] + 1 and
                    abs(lag - frame_lags[y - 1]) > LAG_STEP):
                failures.append(f"frame {index} row {y}: lag changes by {lag - frame_lags[y - 1]}")
            previous_leave = leave
        if frame_lags:
            steps = [abs(b - a) for y, (a, b) in enumerate(zip(frame_lags, frame_lags[1:]), 1)
                     if reach[y] == reach[y - 1] + 1]
            summary.append(f"frame {index}: P {frame['period']}, L {lag_target}, lag "
                           f"{min(frame_lags)} to {max(frame_lags)}, limit {limit}, largest change "
                           f"{max(steps, default=0)} where the reach advances by one, N below the "
                           f"target or K on {len(roomed)} rows" +
                           (f" ({roomed[0]} to {roomed[-1]})" if roomed else ""))
    for line in summary:
        print("pace_golden: " + line)
    print(f"pace_golden: {late_rows} rows with late data, worst by {worst_late} cycles")
    if tightest is not None:
        print(f"pace_golden: tightest row frame {tightest[1]} row {tightest[2]}, data in "
              f"{tightest[0]} cycles before its deadline")
    print(f"pace_golden: freeze cycles {freezes}, " + ", ".join(extra))
    if hold is not None:
        # After the output hold, from the first row back on its deadline: the
        # pipeline must not freeze with the output ready, and we report what
        # the record ring and the output buffer held at each row's end.
        print(f"pace_golden: output held from cycle {hold[0]} to {hold[1]}, {len(held_rows)} rows "
              f"leave as the hold allows")
        if recovered is None:
            failures.append("no row back on its deadline after the output hold")
        else:
            after = [key for key in occupancy if key[0] > recovered[0] or
                     (key[0] == recovered[0] and key[1] >= recovered[1])]
            ring_after = max(occupancy[key][0] for key in after)
            words_after = max(occupancy[key][1] for key in after)
            late_freezes = sum(end - max(begin, recovered[2]) for begin, end in freeze_runs
                               if end > recovered[2])
            print(f"pace_golden: from frame {recovered[0]} row {recovered[1]} on, back on its deadline "
                  f"at {recovered[2]}: {late_freezes} freeze cycles, record ring up to {ring_after} rows "
                  f"and output buffer up to {words_after} words ({words_after / width:.2f} rows) at row "
                  f"ends")
            if late_freezes:
                failures.append(f"pipeline frozen for {late_freezes} cycles with the output ready after "
                                f"the rows were back on their deadlines")
    for line in failures[:20]:
        print("pace_golden: " + line)
    if failures:
        print(f"pace_golden: FAIL, {len(failures)} failures")
        return 1
    print("pace_golden: PASS")
    return 0


def generate(args):
    schedule, ahead, rows, frames = make_case(args)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    codes = {"A": 0, "L": 1, "R": 2, "S": 3}
    with open(out / "schedule.txt", "w") as handle:
        for cycle, kind, tag, row, reach in schedule:
            handle.write(f"{cycle} {codes[kind]} {tag} {row} {reach}\n")
        handle.write("-1 0 0 0 0\n")
    with open(out / "ahead.txt", "w") as handle:
        for cycle, tag, row, reach in ahead:
            handle.write(f"{cycle} {tag} {row} {reach}\n")
        handle.write("-1 0 0 0\n")
    with open(out / "words.txt", "w") as handle:
        for tag, row, first_word, step, reserve in rows:
            handle.write(f"{tag} {row} {first_word} {step} {reserve}\n")
        handle.write("-1 0 0 0 0\n")
    last = rows[-1][2] + 4 * args.width + 40 * args.period
    hold = hold_window(args, frames, args.width, args.disp)
    with open(out / "plusargs", "w") as handle:
        handle.write(f"+rows={len(rows)} +end={last}" +
                     (f" +hold_start={hold[0]} +hold_cycles={hold[1] - hold[0]}" if hold else "") + "\n")
    print(f"pace_golden: {len(frames)} frames, maps {args.maps}, P {args.period}, "
          f"blanking {args.blank}, gap before line 1 {args.gap}, "
          f"rectifier {args.rect_cycles} cycles a pixel")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["generate", "check"])
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--height", type=int, required=True)
    parser.add_argument("--disp", type=int, required=True)
    parser.add_argument("--period", type=int, required=True)
    parser.add_argument("--maps", required=True,
                        help="one map a frame: identity, down4, up4, split, stall, stall31, mag3, step2, "
                        "bottom_late, bottom_stalls, crowd")
    parser.add_argument("--blank", type=int, default=0, help="extra cycles between frames")
    parser.add_argument("--gap", type=int, default=0, help="extra cycles before line 1 of every frame")
    parser.add_argument("--rect-cycles", type=int, default=1)
    parser.add_argument("--hold-row", type=int, default=300,
                        help="row of frame 0 whose first line time starts the output hold")
    parser.add_argument("--hold-lines", type=int, default=0, help="line periods of output hold, 0 for none")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if args.command == "generate":
        generate(args)
        return 0
    return check(args)


if __name__ == "__main__":
    sys.exit(main())
