#!/usr/bin/env python3
"""Check a replayed case: output words, model tolerances, quality and row lag."""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))

from model import gsn_pace  # noqa: E402
from scenes import gsn_quality  # noqa: E402

LAG_STEP = 64
LINE_BLANK_MIN = 128
INVALID = 0xFFFF
INPUT_FIFO = 512
CACHE_ROWS = 64
QUEUED_STARTS = 7
SPAN_BACK = 62


class CaseError(Exception):
    pass


def read_fields(path, count, base, what, skip=None, keys=0):
    """Line number and fields of every non-blank line of exactly count fields.

    The first keys fields stay text and the others are numbers in base.
    """
    with open(path) as source:
        for number, line in enumerate(source, 1):
            fields = line.split()
            if not fields or fields[0] == skip:
                continue
            if len(fields) != count:
                raise CaseError(f"{path}:{number}: expected '{what}'")
            try:
                yield number, tuple(fields[:keys]) + tuple(int(field, base) for field in fields[keys:])
            except ValueError as error:
                raise CaseError(f"{path}:{number}: {error}") from None


def read_config(path):
    return {key: value for _, (key, value) in read_fields(path, 2, 10, "key value", keys=1)}


def read_words(path):
    return [fields for _, fields in read_fields(path, 3, 16, "word tuser tlast")]


def read_lags(path):
    lags = {}
    for number, (frame, row, lag) in read_fields(path, 3, 10, "frame row lag_cycles"):
        if (frame, row) in lags:
            raise CaseError(f"{path}:{number}: frame {frame} row {row} appears twice")
        lags[frame, row] = lag
    return lags


def read_beats(path):
    """(tuser, tlast) of every beat an eye offers, gaps left out."""
    return [fields[1:] for _, fields in read_fields(path, 3, 16, "data tuser tlast", skip="GAP")]


def source_rows(beats, width, height, name, accepted):
    """Source row of every beat, numbered across accepted frames, and -1 for a discarded frame.

    accepted maps an input frame to its output frame. The hold rule leaves out the
    padding of short lines and frames, so the check takes only inputs whose frames
    are exactly H lines of W pixels.
    """
    rows = np.empty(len(beats), dtype=np.int64)
    frame = -1
    for index, (user, last) in enumerate(beats):
        if user:
            if frame >= 0 and position != width * height:
                raise CaseError(f"{name}: frame {frame} has {position} pixels, the hold check needs whole frames")
            frame += 1
            position = 0
        if frame < 0:
            raise CaseError(f"{name}: beat {index} comes before the first start of frame")
        if position >= width * height or bool(last) != (position % width == width - 1):
            raise CaseError(f"{name}: beat {index} breaks the line structure, the hold check needs whole lines")
        rows[index] = accepted[frame] * height + position // width if frame in accepted else -1
        position += 1
    if frame >= 0 and position != width * height:
        raise CaseError(f"{name}: the last frame has {position} pixels, the hold check needs whole frames")
    return rows, frame + 1


def read_holds(path):
    return [fields for _, fields in read_fields(path, 4, 10, "cycle eye beat words_out")]


def beat_times(outdir, config, taken):
    """Cycle in which the ports took each of the first taken[eye] beats of each eye.

    A beat is offered in the cycle the stream timing of case.cfg gives after the beat
    before it was taken, and each cycle it is refused is a line of holds.txt, so it is
    taken that many cycles later.
    """
    path = os.path.join(outdir, "holds.txt")
    if not os.path.exists(path):
        raise CaseError("holds.txt is missing, so the cycles of the beats are unknown")
    refusals = ({}, {})
    for cycle, eye, beat, _ in read_holds(path):
        refusals[eye].setdefault(beat, []).append(cycle)
    times = []
    for eye, name in enumerate(("left", "right")):
        time = config["right_skew"] if eye else 0
        beat = 0
        cycles = []
        with open(os.path.join(outdir, f"{name}.txt")) as source:
            for number, line in enumerate(source, 1):
                fields = line.split()
                if len(fields) == 2 and fields[0] == "GAP":
                    time += int(fields[1])
                    continue
                if len(fields) != 3:
                    raise CaseError(f"{name}.txt:{number}: expected 'data tuser tlast' or 'GAP n'")
                if beat == taken[eye]:
                    break
                user, last = int(fields[1], 16), int(fields[2], 16)
                due = time + (config["frame_blank"] if user and beat else 0)
                held = refusals[eye].pop(beat, [])
                if held != list(range(due, due + len(held))):
                    raise CaseError(f"{name} beat {beat}: offered at {due}, refused in cycles {held[:3]}..., "
                                    f"not one run from the offer")
                cycles.append(due + len(held))
                time = cycles[-1] + config["pixel_gap"] + (config["line_blank"] if last else 0)
                beat += 1
        if beat != taken[eye]:
            raise CaseError(f"{name}: {taken[eye]} beats taken, the stream has {beat}")
        if any(index < beat for index in refusals[eye]):
            raise CaseError(f"{name}: refusals of beats out of order in holds.txt")
        times.append(cycles)
    return times


def read_port_times(path):
    times = ([], [])
    for _, (eye, cycle) in read_fields(path, 2, 10, "eye cycle"):
        times[eye].append(cycle)
    return times


def read_times(path):
    """Port events of the testbench: E(s) per eye and the cycle each row's last pixel left, by frame."""
    events, leave = {}, {}
    with open(path) as source:
        for number, line in enumerate(source, 1):
            fields = line.split()
            if not fields:
                continue
            try:
                if fields[0] == "E" and len(fields) == 5:
                    frame, row, left, right = (int(field) for field in fields[1:])
                    events.setdefault(frame, []).append((row, left, right))
                elif fields[0] == "O" and len(fields) == 4:
                    frame, row, cycle = (int(field) for field in fields[1:])
                    leave.setdefault(frame, {})[row] = cycle
                else:
                    raise ValueError("expected 'E frame row left right' or 'O frame row cycle'")
            except ValueError as error:
                raise CaseError(f"{path}:{number}: {error}") from None
    for frame, rows in events.items():
        if [row for row, _, _ in rows] != list(range(len(rows))):
            raise CaseError(f"{path}: source rows of frame {frame} out of order")
    return events, leave


def lag_limit(info):
    """16 line periods, or for lines faster than the sensors' the lag target plus one step where it is longer."""
    period = info["line_period"]
    target = 12 * period + info["pace_const"]
    if target <= 16 * period or period >= 2 * info["width"] + LINE_BLANK_MIN:
        return 16 * period, False
    return target + LAG_STEP, True


class Checker:
    def __init__(self, outdir, quality_tolerance):
        self.outdir = outdir
        self.quality_tolerance = quality_tolerance
        self.failures = []
        self.notes = []

    def path(self, name):
        return os.path.join(self.outdir, name)

    def fail(self, text):
        self.failures.append(text)

    def run(self):
        self.config = read_config(self.path("case.cfg"))
        with open(self.path("case_info.json")) as source:
            self.info = json.load(source)
        self.model = np.load(self.path("model.npz"))
        expected = read_words(self.path("expected_out.txt"))
        if not os.path.exists(self.path("observed_out.txt")):
            raise CaseError("observed_out.txt is missing")
        observed = read_words(self.path("observed_out.txt"))
        self.check_words(expected, observed)
        self.check_frames(expected, observed)
        if self.config.get("check_lag", 0):
            self.check_lag()
        else:
            self.notes.append("lag not checked (check_lag 0)")
        if os.path.exists(self.path("port_times.txt")):
            self.check_port_times()
        if self.config.get("check_hold", 0):
            self.check_hold()
        if self.config.get("check_pace", 0):
            self.check_pace()
        if self.config.get("check_read_order", 0):
            self.check_read_order()
        if self.config.get("check_read_cap", 0):
            self.check_read_cap()
        if self.config.get("min_grid_open", 0):
            self.check_grid_open(self.config["min_grid_open"])

    def check_read_order(self):
        """The specification's example: with both grids and the previous map asking from the
        first read on, the ARIDs after reset are 1, 2, 1 and then 3 until 16 reads are open."""
        if not os.path.exists(self.path("reads.txt")):
            raise CaseError("reads.txt is missing")
        with open(self.path("reads.txt")) as source:
            events = [line.split() for line in source if line.strip()]
        if any(len(fields) != 3 or fields[0] not in "AR" for fields in events):
            raise CaseError("reads.txt has a line that is not an AR or last R event")
        order = []
        for kind, _, ident in events:
            if kind == "R":
                break
            order.append(int(ident))
        expected = [1, 2, 1] + [3] * 13
        if order[:16] != expected:
            self.fail("ARIDs of the first 16 reads " + " ".join(map(str, order[:16])) + ", expected " +
                      " ".join(map(str, expected)))

    def read_events(self):
        if not os.path.exists(self.path("reads.txt")):
            raise CaseError("reads.txt is missing")
        with open(self.path("reads.txt")) as source:
            events = [line.split() for line in source if line.strip()]
        if any(len(fields) != 3 or fields[0] not in "AR" for fields in events):
            raise CaseError("reads.txt has a line that is not an AR or last R event")
        return [(kind, int(cycle), int(ident)) for kind, cycle, ident in events]

    def check_read_cap(self):
        """The read limits at the ports in every cycle: no grid read on AR may leave its own ARID above 2
        outstanding or ARIDs 1 and 2 above 3, and no previous-map read may leave ARID 3 above 13."""
        events = self.read_events()
        if not any(kind == "A" for kind, _, _ in events):
            raise CaseError("reads.txt has no read")
        open_reads = {1: 0, 2: 0, 3: 0}
        over = []
        for kind, cycle, ident in events:
            if kind == "R":
                open_reads[ident] -= 1
                continue
            open_reads[ident] += 1
            if ident in (1, 2):
                bad = open_reads[ident] > 2 or open_reads[1] + open_reads[2] > 3
            else:
                bad = open_reads[3] > 13
            if bad:
                over.append(f"cycle {cycle} ARID {ident} with {open_reads[1]}, {open_reads[2]}, "
                            f"{open_reads[3]} open")
        if over:
            self.fail(f"{len(over)} reads over their limit, first " + "; ".join(over[:4]))
        else:
            self.notes.append(f"read limits kept on all {sum(kind == 'A' for kind, _, _ in events)} reads")

    def check_grid_open(self, least):
        """Each grid ARID must at some point have at least this many reads open at the ports."""
        open_reads = {1: 0, 2: 0, 3: 0}
        most = {1: 0, 2: 0}
        for kind, _, ident in self.read_events():
            open_reads[ident] += 1 if kind == "A" else -1
            if ident in most:
                most[ident] = max(most[ident], open_reads[ident])
        if min(most.values()) < least:
            self.fail(f"grid reads open at most {most[1]} (ARID 1) and {most[2]} (ARID 2), expected at least "
                      f"{least} each")
        else:
            self.notes.append(f"grid reads open at most {most[1]} and {most[2]}")

    def check_words(self, expected, observed):
        if len(observed) != len(expected):
            self.fail(f"{len(observed)} output words, expected {len(expected)}")
        mismatches = [index for index, (a, b) in enumerate(zip(expected, observed)) if a != b]
        for index in mismatches[:5]:
            self.fail(f"word {index}: observed {observed[index][0]:08x} {observed[index][1]:x} "
                      f"{observed[index][2]:x}, expected {expected[index][0]:08x} "
                      f"{expected[index][1]:x} {expected[index][2]:x}")
        if len(mismatches) > 5:
            self.fail(f"{len(mismatches)} words differ in all")

    def check_frames(self, expected, observed):
        width, height = self.info["width"], self.info["height"]
        size = width * height
        for index, frame in enumerate(self.info["frames"]):
            chunk = observed[index * size:(index + 1) * size]
            if len(chunk) < size:
                self.fail(f"frame {index}: only {len(chunk)} of {size} words observed")
                continue
            words = np.array([word for word, _, _ in chunk], dtype=np.int64).reshape(height, width)
            final = np.array([word for word, _, _ in expected[index * size:(index + 1) * size]],
                             dtype=np.int64).reshape(height, width)
            self.check_tolerances(index, frame, words, final)
            if f"truth_{index}" in self.model:
                truth, mask = self.model[f"truth_{index}"], self.model[f"mask_{index}"]
                seen = gsn_quality.quality(words, truth, mask)
                model = frame["model_quality"]
                self.notes.append(
                    f"frame {index}: within 1 px {seen['good_share']:.3f} (model {model['good_share']:.3f}), "
                    f"RMS {seen['rms']:.3f} (model {model['rms']:.3f}), invalid {seen['invalid_share']:.3f}")
                if seen["good_share"] < model["good_share"] - self.quality_tolerance:
                    self.fail(f"frame {index}: quality {seen['good_share']:.3f} is below the model's "
                              f"{model['good_share']:.3f}")

    def check_tolerances(self, index, frame, words, final):
        # Luma within 1 LSB (12-bit) of the floating-point rectifier.
        luma = self.model[f"luma_{index}"]
        luma8 = (words >> 24) & 0xFF
        bad = (luma < luma8 * 16 - 1) | (luma > luma8 * 16 + 16)
        if bad.any():
            y, x = np.argwhere(bad)[0]
            self.fail(f"frame {index}: {int(bad.sum())} luma values more than 1 LSB from the "
                      f"floating-point rectifier, first at ({x}, {y})")

        # Subpixel fraction within 1/16 pixel of the equiangular fit, where refinement kept it.
        if not frame["subpix_en"]:
            return
        checked = self.model[f"checked_{index}"]
        dstar = self.model[f"dstar_{index}"]
        fit = self.model[f"fit_{index}"]
        disparity = words & 0xFFFF
        kept = (checked != INVALID) & ((final & 0xFFFF) == checked) & ~np.isnan(fit)
        kept &= disparity != INVALID
        fraction = disparity - (frame["search_offset"] + dstar) * 16
        bad = kept & (np.abs(fraction - np.nan_to_num(fit)) > 1.0)
        if bad.any():
            y, x = np.argwhere(bad)[0]
            self.fail(f"frame {index}: {int(bad.sum())} fractions more than 1/16 pixel from the "
                      f"equiangular fit, first at ({x}, {y})")

    def check_port_times(self):
        """A case modelled at the cycles of a first run must see its beats taken in the same cycles."""
        modelled = read_port_times(self.path("port_times.txt"))
        seen = beat_times(self.outdir, self.config, [len(times) for times in modelled])
        for eye, name in enumerate(("left", "right")):
            moved = [k for k, (a, b) in enumerate(zip(modelled[eye], seen[eye])) if a != b]
            if moved:
                self.fail(f"{name} beat {moved[0]} taken in cycle {seen[eye][moved[0]]}, modelled at "
                          f"{modelled[eye][moved[0]]} from the first run ({len(moved)} beats moved)")
        self.notes.append(f"port times: {len(modelled[0])} left and {len(modelled[1])} right beats taken in "
                          f"the cycles the model was given")

    def check_hold(self):
        """Every refused input beat against the specification's hold rule.

        With the FIFO full, beat k - 512 is the next one the cache takes, and its
        source row s overwrites row s - 64. Some row y not yet read must still
        need that row, s - 64 >= B(y), with B from the eye's own map. Once output
        row y has left, the rows through the model's read bound of y are read.
        """
        if not os.path.exists(self.path("holds.txt")):
            raise CaseError("holds.txt is missing")
        if self.config.get("reset_cuts_frame", 0) or any(
                line.split()[:1] == ["RESET"] for line in open(self.path("apb.txt"))):
            raise CaseError("the hold check numbers beats from the start, so it takes no case with a reset")
        width, height = self.info["width"], self.info["height"]
        frames = self.info["frames_out"]
        accepted = {entry["input_frame"]: index for index, entry in enumerate(self.info["frames"])}
        if sorted(accepted) != [entry["input_frame"] for entry in self.info["frames"]]:
            raise CaseError("output frames out of the order of their input frames")
        for frame in range(frames):
            if self.model[f"reach_{frame}"][0] >= SPAN_BACK:
                raise CaseError(f"frame {frame}: row 0 reaches {self.model[f'reach_{frame}'][0]}, outside the "
                                f"frames the hold rule covers")
        holds = read_holds(self.path("holds.txt"))
        read = np.concatenate([frame * height + self.model[f"read_{frame}"] for frame in range(frames)])
        failures = 0
        waived = 0
        margin = None
        refused = set()
        for eye, name in enumerate(("left", "right")):
            beats = read_beats(self.path(f"{name}.txt"))
            rows, frames_in = source_rows(beats, width, height, name, accepted)
            if frames_in != self.info["frames_in"]:
                raise CaseError(f"{name}: {frames_in} frames offered, {self.info['frames_in']} expected")
            # A discarded frame's beats never wait for the cache, so the FIFO counts accepted beats.
            kept = rows >= 0
            order = np.cumsum(kept) - kept
            taken = rows[kept]
            starts = np.concatenate(([0], np.cumsum([user for user, _ in beats])))
            bound = np.concatenate([frame * height + self.model[f"bound_{name}_{frame}"]
                                    for frame in range(frames)]).astype(np.int64)
            # Lowest bound over the rows from n on; no row left past the last
            lowest = np.append(np.minimum.accumulate(bound[::-1])[::-1], np.iinfo(np.int64).max)
            unread = np.concatenate(([0], read + 1))
            for cycle, hold_eye, beat, words in holds:
                if hold_eye != eye:
                    continue
                refused.add((eye, beat))
                if not 0 <= beat < len(rows):
                    raise CaseError(f"cycle {cycle}: {name} beat {beat} refused, the eye offers {len(rows)}")
                if starts[beat] - starts[max(beat - INPUT_FIFO, 0)] >= QUEUED_STARTS:
                    waived += 1
                    continue
                sent = min(words // width, len(bound))
                first = int(unread[sent])
                if not kept[beat]:
                    text = "the beat belongs to a discarded frame, whose input is taken at full rate"
                elif order[beat] < INPUT_FIFO:
                    text = f"only {order[beat]} beats of accepted frames taken, the input FIFO cannot be full"
                else:
                    source = int(taken[order[beat] - INPUT_FIFO])
                    slack = int(source - CACHE_ROWS - lowest[first])
                    margin = slack if margin is None else min(margin, slack)
                    if slack >= 0:
                        continue
                    text = (f"source row {source} would overwrite row {source - CACHE_ROWS}, and the rows "
                            f"not yet read (from row {first}) need rows from {lowest[first]} on")
                failures += 1
                if failures <= 5:
                    self.fail(f"cycle {cycle}: {name} tready low for beat {beat} with {sent} rows sent: {text}")
        if failures > 5:
            self.fail(f"{failures} refused cycles break the hold rule in all")
        for eye, name in enumerate(("left", "right")):
            if self.config.get("expect_hold_eyes", 0) >> eye & 1 and not any(hold[1] == eye for hold in holds):
                self.fail(f"the {name} eye was never held, so its hold went untested")
        self.notes.append(f"hold rule: {len(holds)} refused cycles over {len(refused)} beats, {waived} with "
                          f"{QUEUED_STARTS} starts of frame in the last {INPUT_FIFO} beats left out, "
                          + ("no margin measured" if margin is None else f"smallest margin {margin} rows"))

    def check_lag(self):
        if not os.path.exists(self.path("lag.txt")):
            raise CaseError("lag.txt is missing")
        lags = read_lags(self.path("lag.txt"))
        expected = read_lags(self.path("expected_lag.txt"))
        height = self.info["height"]
        frames = self.info["frames_out"]
        limit, small = lag_limit(self.info)
        check_limit = self.config.get("check_lag_limit", 1)
        check_step = self.config.get("check_lag_step", 1)
        check_rule = self.config.get("check_lag_rule", 1)
        if not check_limit:
            self.notes.append("lag limit not checked (check_lag_limit 0)")
        if not check_step:
            self.notes.append("lag changes between rows not checked (check_lag_step 0)")
        if not check_rule:
            self.notes.append("lags not compared with the pacing rule (check_lag_rule 0)")
        if small:
            self.notes.append(f"12P + PACE_CONST exceeds 16 line periods at this line period; lag "
                              f"limit {limit} cycles")
        missing = [key for key in expected if key not in lags]
        if missing:
            self.fail(f"lag.txt lacks {len(missing)} rows, first frame {missing[0][0]} row {missing[0][1]}")
        extra = [key for key in lags if key not in expected]
        if extra:
            self.fail(f"lag.txt has {len(extra)} rows not expected, "
                      f"first frame {extra[0][0]} row {extra[0][1]}")
        worst, worst_step, steps = 0, 0, 0
        for frame in range(frames):
            reach = np.clip(self.model[f"reach_{frame}"], 0, height - 1)
            for row in range(height):
                lag = lags.get((frame, row))
                if lag is None:
                    continue
                worst = max(worst, lag)
                if check_limit and lag > limit:
                    self.fail(f"frame {frame} row {row}: lag {lag} exceeds {limit}")
                if check_rule and abs(lag - expected[frame, row]) > LAG_STEP:
                    self.fail(f"frame {frame} row {row}: lag {lag}, paced lag {expected[frame, row]}")
                previous = lags.get((frame, row - 1))
                # The variation is promised only where the clamped reach advances by one.
                if previous is None or reach[row] != reach[row - 1] + 1:
                    continue
                steps += 1
                worst_step = max(worst_step, abs(lag - previous))
                if check_step and abs(lag - previous) > LAG_STEP:
                    self.fail(f"frame {frame} row {row}: lag moves by {lag - previous} from the row above")
        self.notes.append(f"largest lag {worst} cycles (limit {limit}), largest change {worst_step} "
                          f"cycles over {steps} rows whose reach advances by one")

    def check_pace(self):
        """Lag cases, from the ports and the model's reach alone.

        Every row within 16 line periods of E(Rc(y)) and the lag moving by at
        most 64 cycles where the clamped reach advances by one, for frames whose
        map the model finds inside the envelope, and no input beat refused.
        """
        for name in ("row_times.txt", "holds.txt"):
            if not os.path.exists(self.path(name)):
                raise CaseError(f"{name} is missing")
        events, leave = read_times(self.path("row_times.txt"))
        width, height = self.info["width"], self.info["height"]
        num_disp = self.info["num_disp"]
        frames = self.info["frames_out"]
        check_limit = self.config.get("check_pace_limit", 1)
        check_step = self.config.get("check_pace_step", 1)
        expect_inside = self.config.get("pace_inside", 1)
        self.pace = {}
        for frame in range(frames):
            rows = events.get(frame, [])
            if len(rows) != height:
                self.fail(f"frame {frame}: {len(rows)} of {height} source rows complete on both eyes")
                continue
            out = leave.get(frame, {})
            if sorted(out) != list(range(height)):
                self.fail(f"frame {frame}: {len(out)} of {height} rows left")
                continue
            e = gsn_pace.row_events([left for _, left, _ in rows], [right for _, _, right in rows])
            period = gsn_pace.line_period(e)
            reach = self.model[f"reach_{frame}"]
            rc = gsn_pace.clamped_reach(reach, height)
            left_at = np.array([out[row] for row in range(height)], dtype=np.int64)
            lag = gsn_pace.port_lags(e, left_at, reach)
            report = gsn_pace.envelope(reach, period, width, num_disp)
            self.pace[frame] = dict(events=e, leave=left_at, lag=lag, period=period, envelope=report)
            where = "inside" if report["inside"] else "outside (" + "; ".join(report["reasons"]) + ")"
            self.notes.append(f"frame {frame}: P {period}, map {where}, backlog {report['backlog']}, data bound "
                              f"{report['data']} of {16 * period} (row {report['data_row']}), stalls "
                              f"{len(report['stalls'])} (closest {report['stall_gap']} rows apart), steps of "
                              f"two {len(report['steps_of_two'])}, floors above U16 "
                              f"{len(report['floors_above_cap'])}, data bounds above U "
                              f"{len(report['data_above_upper'])}")
            if expect_inside >= 0 and bool(expect_inside) != report["inside"]:
                raise CaseError(f"frame {frame}: the case expects its map "
                                f"{'inside' if expect_inside else 'outside'} the envelope, the model finds "
                                f"it {where}")
            limit = gsn_pace.LAG_LINES * period
            advance = np.flatnonzero(np.diff(rc) == 1) + 1
            change = np.abs(np.diff(lag))[advance - 1]
            worst_change = int(change.max()) if change.size else 0
            self.notes.append(f"frame {frame}: port lag {int(lag.min())} to {int(lag.max())} cycles (row "
                              f"{int(lag.argmax())}), 16P {limit}, largest change {worst_change} over "
                              f"{advance.size} rows whose reach advances by one")
            if not report["inside"]:
                continue
            checked = np.ones(height, dtype=bool)
            hold_row = self.config.get("pace_hold_row")
            if hold_row is not None and frame == 0:
                # The pairs carry the delay, so the rows are back once both rows of a pair are
                rows = np.arange(height - 1)
                back = np.flatnonzero((rows > hold_row) & (rows % 2 == 0) & (lag[:-1] <= limit) &
                                      (lag[1:] <= limit))
                late = np.flatnonzero((np.arange(height) >= hold_row) & (lag > limit))
                if not late.size:
                    raise CaseError(f"frame 0: no row from row {hold_row} on leaves over 16P, the output "
                                    f"hold of the case did not delay the rows")
                back = back[back > late[0]]
                if not back.size:
                    self.fail(f"frame 0: the rows from row {late[0]} never come back within 16P")
                    continue
                checked[hold_row:back[0]] = False
                over = int((lag[hold_row:back[0]] > limit).sum())
                self.notes.append(f"frame 0: {over} of rows {late[0]} to {back[0] - 1} over 16P after the "
                                  f"output hold, up to {int(lag[hold_row:back[0]].max())} cycles; checked from "
                                  f"row {back[0]} on")
            if check_limit:
                for row in np.flatnonzero(checked & (lag > limit))[:5]:
                    self.fail(f"frame {frame} row {row}: port lag {lag[row]} exceeds 16P = {limit}")
                if (checked & (lag > limit)).sum() > 5:
                    self.fail(f"frame {frame}: {int((checked & (lag > limit)).sum())} rows over 16P in all")
            if check_step and gsn_pace.step_promised(report):
                bad = advance[(change > gsn_pace.LAG_STEP) & checked[advance] & checked[advance - 1]]
                for row in bad[:5]:
                    self.fail(f"frame {frame} row {row}: port lag moves by {lag[row] - lag[row - 1]} from the "
                              f"row above, the reach advancing by one")
                if bad.size > 5:
                    self.fail(f"frame {frame}: {bad.size} rows move by more than {gsn_pace.LAG_STEP} in all")
            elif check_step:
                self.notes.append(f"frame {frame}: the 64-cycle change is not promised (reach stalls closer "
                                  f"than {gsn_pace.STALL_GAP} rows, floors above U16 or data bounds "
                                  f"above U)")
        self.check_deadlines()
        if self.config.get("check_first_pixel", 0):
            self.check_first_pixels()
        holds = read_holds(self.path("holds.txt"))
        if not self.config.get("check_pace_ready", 1):
            self.notes.append(f"input tready low in {len(holds)} cycles, not checked (check_pace_ready 0)")
        elif holds:
            cycle, eye, beat, _ = holds[0]
            self.fail(f"input tready low in {len(holds)} cycles, first at cycle {cycle} for "
                      f"{('left', 'right')[eye]} beat {beat}")
        else:
            self.notes.append("input tready never low while a beat was offered")

    def check_deadlines(self):
        """Every row's last pixel against the deadline rule and the bounds on late rows.

        The deadline takes N(y) from the pair starts and events of the run's
        frames, and the last rows of the run's last frame have none. No row may end
        before its deadline, nor after max(deadline(y), R(y) + 16),
        R(y) being the cycle by which the pair schedule has its words ready, from
        the port events. Behind an output hold R(y) gives way to X(y) from the
        first row whose row y - 2 ended after the hold, up to the first two rows
        in a row on which X is R again, and the rows before those leave as the
        hold allows. A case with late grid rows has no bound.
        A frame named by pace_deadline_frames must have R(y) + 16 at or before
        the deadline of every row, so that each of its rows is held to end
        exactly on it.
        """
        width = self.info["width"]
        num_disp = self.info["num_disp"]
        check = self.config.get("check_pace_deadline", 1)
        hold_start = self.config.get("out_hold_start", 0)
        hold_end = hold_start + self.config.get("out_hold_cycles", 0)
        if self.config.get("out_ready_pct", 100) != 100:
            raise CaseError("the deadline check needs the output ready outside the hold of the case")
        late_grid = "GRID_UNDERRUN" in self.info["errors"]
        on_deadline = self.config.get("pace_deadline_frames", 0)
        if late_grid:
            self.notes.append("late grid rows: no bound on late rows, deadlines checked as the earliest end only")
        order = sorted(self.pace)
        for frame in order:
            if frame > 0 and frame - 1 not in self.pace:
                raise CaseError(f"frame {frame}: the frame before it has no rows, no deadline")

        # Pair starts of every frame first, since N of a frame's last rows comes from the next one
        frames = [(self.pace[frame]["events"], self.model[f"reach_{frame}"]) for frame in order]
        starts = gsn_pace.run_starts(frames, width)
        previous, behind = (None, None), None
        phase = "before" if hold_end > hold_start else "none"
        for index, frame in enumerate(order):
            entry = self.pace[frame]
            leave = entry["leave"]
            reach = self.model[f"reach_{frame}"]
            room = gsn_pace.room_bounds(frames, starts, index, width)
            plan = gsn_pace.schedules(entry["events"], reach, width, num_disp)
            due = gsn_pace.deadlines(entry["events"], reach, width, num_disp, leave=leave,
                                     previous_leave=previous[1], plan=plan, room=room)
            plain = gsn_pace.deadlines(entry["events"], reach, width, num_disp, leave=leave,
                                       previous_leave=previous[1], plan=plan)
            moved = np.flatnonzero(due != plain)
            where = (f" (row {int(moved[0])})" if moved.size == 1 else
                     f" (rows {int(moved[0])} to {int(moved[-1])})" if moved.size else "")
            self.notes.append(f"frame {frame}: N moves {moved.size} deadline{'' if moved.size == 1 else 's'}{where}"
                              + (f" by up to {int((plain - due).max())} cycles" if moved.size else "")
                              + ("" if index + 1 < len(order) else ", no next frame for the last rows"))
            whole = bool(self.model[f"whole_rows_{frame}"].any()) if f"whole_rows_{frame}" in self.model else False
            if whole:
                self.notes.append(f"frame {frame}: rows read their newest source row right to left, so R(y) "
                                  f"takes PACE_FLOOR + W")
            before = int(starts[index - 1][-1]) if index else None
            ready, _ = gsn_pace.words_ready(entry["events"], reach, width, num_disp, before, whole)
            two_above = np.concatenate(([-1 if value is None else value for value in previous], leave))

            # Rows the hold lets go as it allows, then rows behind it up to their pairs' catching up
            free = np.zeros(len(due), dtype=bool)
            first = 0 if phase == "behind" else None
            for row in range(len(due)):
                if phase == "before" and leave[row] >= hold_start:
                    phase = "held"
                if phase == "held" and two_above[row] >= hold_end:
                    phase, first = "behind", row
                if phase == "held":
                    free[row] = True
            words = ready.copy()
            if phase == "behind":
                if behind is None and previous[0] is not None:
                    behind = ((previous[0], None), (previous[1], None))
                caught, end = gsn_pace.late_bound(ready, leave, width, first, behind)
                words[first:end] = caught[first:end]
                if end < len(due):
                    phase, behind = "after", None
                    self.notes.append(f"frame {frame}: X(y) is R(y) again from row {end} on, after the output hold")
                else:
                    behind = tuple((int(leave[row]), int(caught[row]) if row >= first else None)
                                   for row in (len(due) - 2, len(due) - 1))
            bound = np.maximum(due, words + gsn_pace.PIPE_CYCLES)
            bound[free] = np.iinfo(np.int64).max
            if late_grid:
                bound[:] = np.iinfo(np.int64).max
            entry["deadline"], entry["bound"] = due, bound
            previous = (int(leave[-2]), int(leave[-1]))
            if on_deadline >> frame & 1:
                loose = np.flatnonzero(bound != due)
                if loose.size:
                    row = int(loose[0])
                    raise CaseError(f"frame {frame}: the case expects every row on its deadline, but row {row} "
                                    f"may end up to {int(bound[row] - due[row])} cycles later (words ready by "
                                    f"{int(words[row])}, deadline {int(due[row])})")

            late = leave - due
            early = np.flatnonzero(late < 0)
            over = np.flatnonzero(leave > bound)
            bounded = (bound > due) & (bound < np.iinfo(np.int64).max)
            closest = int((bound - leave)[bounded].min()) if bounded.any() else None
            self.notes.append(f"frame {frame}: {int((late == 0).sum())} rows end on their deadline, "
                              f"{int((late > 0).sum())} later (up to {int(max(late.max(), 0))} cycles), "
                              f"{early.size} earlier; {int(bounded.sum())} rows with a bound past their "
                              f"deadline, the closest end {closest} cycles before its bound"
                              + (f"; rows {int(np.flatnonzero(free)[0])} to {int(np.flatnonzero(free)[-1])} let go "
                                 f"by the output hold" if free.any() else ""))
            if not check:
                continue
            for row in early[:5]:
                self.fail(f"frame {frame} row {row}: last pixel at {leave[row]}, {-late[row]} cycles before "
                          f"its deadline {due[row]}")
            for row in over[:5]:
                self.fail(f"frame {frame} row {row}: last pixel at {leave[row]}, {leave[row] - bound[row]} "
                          f"cycles after its bound {bound[row]} (deadline {due[row]}, words ready by "
                          f"{words[row]})")
            if early.size + over.size > 10:
                self.fail(f"frame {frame}: {early.size} rows early and {over.size} past their bound in all")


    def check_first_pixels(self):
        """The first pixel of every row whose words are ready by its deadline against the pixel rule.

        Pixel 0 is due at max(deadline(y) - 2(W - 1), leave(y - 1) + 1). Only rows whose
        bound is their deadline are judged, and none due within one cycle after the output hold.
        """
        path = self.path("first_times.txt")
        if not os.path.exists(path):
            raise CaseError("first_times.txt is missing")
        first = {}
        with open(path) as source:
            for number, line in enumerate(source, 1):
                fields = line.split()
                if len(fields) != 4 or fields[0] != "F":
                    raise CaseError(f"{path}:{number}: expected 'F frame row cycle'")
                first[int(fields[1]), int(fields[2])] = int(fields[3])
        width = self.info["width"]
        hold_start = self.config.get("out_hold_start", 0)
        hold_end = hold_start + self.config.get("out_hold_cycles", 0)
        judged, previous = 0, None
        for frame in sorted(self.pace):
            entry = self.pace[frame]
            for row, end in enumerate(entry["leave"]):
                due, bound = int(entry["deadline"][row]), int(entry["bound"][row])
                if previous is not None and bound == due:
                    expected = max(due - 2 * (width - 1), previous + 1)
                    if not hold_start <= expected <= hold_end:
                        judged += 1
                        seen = first.get((frame, row))
                        if seen != expected:
                            self.fail(f"frame {frame} row {row}: first pixel at {seen}, due at {expected} "
                                      f"(deadline {due}, row above ended at {previous})")
                previous = int(end)
        if judged == 0:
            self.fail("no first pixel could be judged")
        self.notes.append(f"{judged} first pixels judged against the pixel rule")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir")
    parser.add_argument("--quality-tolerance", type=float, default=0.01,
                        help="share of pixels the observed quality may fall short of the model's")
    args = parser.parse_args()
    checker = Checker(args.outdir, args.quality_tolerance)
    try:
        checker.run()
    except (CaseError, OSError, KeyError, ValueError) as error:
        print(f"{args.outdir}: FAIL: {error}")
        return 2
    for note in checker.notes:
        print(f"{args.outdir}: {note}")
    for failure in checker.failures:
        print(f"{args.outdir}: FAIL: {failure}")
    if checker.failures:
        return 1
    print(f"{args.outdir}: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
