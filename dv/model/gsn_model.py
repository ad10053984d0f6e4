"""Transaction-level model of the whole engine."""

import heapq
from dataclasses import dataclass, field

import numpy as np

from . import gsn_input, gsn_match, gsn_out, gsn_pace, gsn_rect, gsn_refine
from .gsn_regs import BY_ADDRESS, ERROR_BITS, SOF_WINDOW, RegisterFile, load_bank

# Rows of the census window below its centre
CENSUS_ROWS = 3


@dataclass
class ModelOptions:
    # False makes the final vote the horizontal vote and counts no run overflow.
    vertical_vote: bool = True
    # A start of frame in the middle of a line: "pad" ends it as a short line, "drop" loses it.
    partial_line_on_sof: str = "pad"
    # Output rows whose grid rows are taken as late (identity map, flagged, counted), by frame tag.
    grid_identity_rows: dict = field(default_factory=dict)
    # Frames, by tag, whose eyes differ: (left rows, right rows), in place of grid_identity_rows.
    grid_identity_eye_rows: dict = field(default_factory=dict)
    # Late rows that take the newest grid row g of their frame, by frame tag: ({row: g}, {row: g}).
    grid_newest_rows: dict = field(default_factory=dict)
    # Frames, by tag, whose previous-map words all arrive too late (no bonus, every pixel counted).
    prev_late_frames: tuple = ()


@dataclass
class Timing:
    pixel_gap: int = 2
    line_blank: int = 128
    frame_blank: int = 0
    right_skew: int = 0
    # Slack on the cycle a frame is done (output backpressure, map responses)
    done_slack: int = 64
    # Cycles an APB read or write takes in the testbench, least and most
    apb_cycles: tuple = (2, 4)
    margin: int = 200
    # Cycles in which the ports took each beat of each eye, from a testbench run, in place of
    # the timing above where the engine held an input
    port_times: tuple = None


@dataclass
class FrameResult:
    words: np.ndarray
    reach: np.ndarray
    bound: tuple = ()
    read: np.ndarray = None
    run_overflows: int = 0
    grid_underruns: int = 0
    prev_underruns: int = 0
    detail: dict = field(default_factory=dict)


def read_bound(height, down_arm=None):
    """Last rectified row that both eyes have read once output row y has left.

    Rows are read in order, column by column, both eyes in step. The last word
    of row y needs the census of its own pixel, which reads the last column of
    row y + 3. With the vertical vote each word also needs the census of every
    row of its segment, so some column of row y + 3 + down arm is read and the
    rows above it are complete.
    """
    rows = np.arange(height)
    census = np.minimum(rows + CENSUS_ROWS, height - 1)
    if down_arm is None:
        return census
    deepest = np.minimum(rows + CENSUS_ROWS + np.asarray(down_arm).max(axis=1), height - 1)
    return np.maximum.accumulate(np.maximum(census, deepest - 1))


def identity_rows(options, tag):
    """Rows of a frame that take the identity map on the left and on the right eye."""
    if tag in options.grid_identity_eye_rows:
        left, right = options.grid_identity_eye_rows[tag]
        return tuple(left), tuple(right)
    rows = tuple(options.grid_identity_rows.get(tag, ()))
    return rows, rows


def process_frame(left_raw, right_raw, bank, num_disp, memory=None, options=None, prev_words=None,
                  tag=0):
    """Output words of one frame from the raw tdata the framers delivered."""
    options = options or ModelOptions()
    memory = memory if memory is not None else {}
    height, width = left_raw.shape
    left = gsn_input.align(left_raw, bank.input_bits)
    right = gsn_input.align(right_raw, bank.input_bits)

    # rectification
    grid_underruns = 0
    if bank.rect_en:
        grid_left = gsn_rect.grid_from_memory(memory, bank.grid_base_l, width, height)
        grid_right = gsn_rect.grid_from_memory(memory, bank.grid_base_r, width, height)
        left_rows, right_rows = identity_rows(options, tag)
        newest = options.grid_newest_rows.get(tag, ({}, {}))
        left, right, flags, reach = gsn_rect.rectify_pair(
            left, right, grid_left, grid_right, left_rows, right_rows, newest)
        # each eye counts its own late rows
        grid_underruns = len(left_rows) + len(right_rows) + len(newest[0]) + len(newest[1])
        bound = tuple(gsn_rect.write_bound(grid, width, height, rows, late)
                      for grid, rows, late in zip((grid_left, grid_right), (left_rows, right_rows), newest))
    else:
        flags = np.zeros((height, width), dtype=bool)
        reach = np.arange(height)
        bound = (np.maximum(reach - gsn_rect.SPAN, 0),) * 2
    luma8 = left >> 4

    # matching
    left_sig = gsn_match.census(left)
    right_sig = gsn_match.census(right)
    edges = gsn_match.edge_flags(left, bank.edge_threshold)
    cost = gsn_match.costs(left_sig, right_sig, num_disp, bank.search_offset)
    prev_underruns = 0
    if bank.temporal_en and tag in options.prev_late_frames:
        prev_underruns = width * height
    elif bank.temporal_en:
        if prev_words is None:
            prev_words = gsn_out.read_map(memory, bank.prev_map_base, width, height)
        cost = gsn_match.temporal_bonus(cost, prev_words, luma8, bank)
    total = gsn_match.aggregate(cost, edges, bank.path_en, bank.p1, bank.p2)

    # selection and checks
    selection = gsn_match.select(total, bank)
    d_right = gsn_match.right_view(total, bank.search_offset)
    disparity, valid, dstar, confidence = gsn_match.check_and_confidence(
        selection, d_right, flags, bank)
    detail = dict(left=left, right=right, flags=flags, cost=cost, total=total,
                  selection=selection, d_right=d_right, checked=disparity.copy(),
                  valid=valid, confidence=confidence)

    # refinement
    run_overflows = 0
    if bank.refine_en:
        disparity, run_overflows, votes = gsn_refine.refine(
            disparity, valid, dstar, luma8, bank, num_disp, vertical=options.vertical_vote)
        detail.update(votes)
    words = gsn_out.output_words(disparity, confidence, luma8)
    read = read_bound(height, detail.get("down_arm"))
    return FrameResult(words=words, reach=np.asarray(reach), bound=bound, read=read,
                       run_overflows=run_overflows,
                       grid_underruns=grid_underruns, prev_underruns=prev_underruns, detail=detail)


class TimingMarginError(RuntimeError):
    """A decision of the case depends on a few cycles of testbench timing."""


class DeadlockError(RuntimeError):
    pass


@dataclass
class ApbOp:
    kind: str
    args: list
    lo: int = 0
    hi: int = 0


class Engine:
    """Runs two input streams and an APB script in cycle order.

    Stream items are ("beat", tdata, tuser, tlast) or ("gap", n). APB ops are
    ("W", addr, data, strb), ("R", addr, None, mask), ("WAIT", n),
    ("WAITFRAME", k), ("WAITIRQ", "done" or "error") and ("RESET", n). The
    model fills in the expected value of every read. Cycle times are those of
    a testbench that holds tready high; every decision that a few cycles could
    change is refused with TimingMarginError.
    """

    WAITS = ("WAITFRAME", "WAITIRQ")

    def __init__(self, width, height, num_disp, options=None, timing=None, memory=None):
        self.width = width
        self.height = height
        self.num_disp = num_disp
        self.options = options or ModelOptions()
        self.timing = timing or Timing()
        self.memory = dict(memory or {})
        self.regs = RegisterFile(width, height, num_disp)
        self.framers = [gsn_input.EyeFramer(eye, width, height, self._error, self._rows_done,
                                            self.options.partial_line_on_sof)
                        for eye in range(2)]
        self.frames = []
        self.results = {}
        self.in_flight = []
        self.pending = None
        self.next_tag = 0
        self.frames_out = 0
        self.events = []
        self.sequence = 0
        self.changes = {}
        self.ctrl_writes = []
        self.accesses = []
        self.resets = []
        self.errors = []
        self.last_event = 0
        self.event_window = (0, 0)
        self.sync = -1
        # The pacing rule runs across frames from the last row that left.
        self.last_leave = None

    # bookkeeping
    def _change(self, name, lo, hi=None):
        self.changes.setdefault(name, []).append((lo, lo if hi is None else hi))

    def _error(self, name, time):
        self.regs.raise_error(ERROR_BITS[name])
        self.errors.append((time, name))
        self._change("ERROR_STATUS", time)
        self._change("IRQ_STATUS", time)
        self.event_window = (time, time + 4)

    def _push(self, time, kind, payload):
        heapq.heappush(self.events, (time, self.sequence, kind, payload))
        self.sequence += 1

    def _check_margin(self, what, time, lo, hi):
        margin = self.timing.margin
        if lo - margin <= time <= hi + margin:
            raise TimingMarginError(f"{what} at cycle {time} is within {margin} cycles of {lo}..{hi}")

    # frames
    def _rows_done(self, frame, eye):
        if frame.discarded or not frame.complete():
            return
        left, right = frame.images()
        result = process_frame(left, right, frame.bank, self.num_disp, self.memory, self.options,
                               tag=frame.tag)
        self.results[frame.tag] = result
        frame.row_complete_times = frame.row_complete()
        deadline = gsn_pace.deadlines(frame.row_complete_times, result.reach, self.width,
                                      self.num_disp, previous_leave=self.last_leave)
        lag = gsn_pace.port_lags(frame.row_complete_times, deadline, result.reach)
        self.last_leave = int(deadline[-1])
        frame.deadline = deadline
        frame.lag = lag
        lo = int(deadline[-1])
        hi = lo + self.timing.done_slack + (64 if frame.bank.map_en else 0)
        frame.done = (lo, hi)
        first = int(frame.row_complete_times[0])
        if frame.bank.map_en:
            result.bursts = gsn_out.map_bursts(result.words, frame.bank.map_base)
            gsn_out.apply_bursts(self.memory, result.bursts)
        # These counts happen somewhere between the frame's first row and its end.
        if result.run_overflows:
            self.regs.count("RUN_OVERFLOWS", result.run_overflows)
            self._error("RUN_OVERFLOW", first)
            for name in ("RUN_OVERFLOWS", "ERROR_STATUS", "IRQ_STATUS"):
                self._change(name, first, hi)
        if result.grid_underruns:
            self.regs.count("GRID_UNDERRUNS", result.grid_underruns)
            self._error("GRID_UNDERRUN", frame.accept_time)
            for name in ("GRID_UNDERRUNS", "ERROR_STATUS", "IRQ_STATUS"):
                self._change(name, frame.accept_time, hi)
        if result.prev_underruns:
            self.regs.count("PREV_UNDERRUNS", result.prev_underruns)
            self._error("PREV_UNDERRUN", frame.accept_time)
            for name in ("PREV_UNDERRUNS", "ERROR_STATUS", "IRQ_STATUS"):
                self._change(name, frame.accept_time, hi)
        self._change("MAX_ROW_LAG", first, hi)
        self._push(lo, "done", frame)

    def _frame_done(self, frame):
        if frame.discarded or frame not in self.in_flight:
            return
        lo, hi = frame.done
        self.in_flight.remove(frame)
        self.regs.frames_in_flight = len(self.in_flight)
        self.regs.count("FRAME_COUNT")
        self.regs.values["IRQ_STATUS"] |= 1
        self.regs.values["MAX_ROW_LAG"] = max(self.regs.values["MAX_ROW_LAG"], int(frame.lag.max()))
        self.frames_out += 1
        for name in ("FRAME_COUNT", "IRQ_STATUS", "STATUS"):
            self._change(name, lo, hi)
        self.last_event = max(self.last_event, hi)
        self.event_window = (lo, hi + 4)

    def _sof(self, eye, time):
        """The frame a start-of-frame beat on eye belongs to, None when discarded."""
        for lo, hi in self.ctrl_writes:
            self._check_margin("start of frame against a CTRL write", time, lo, hi)
        for lo, hi in self.resets:
            self._check_margin("start of frame against a reset", time, lo, hi)
        pending = self.pending
        if pending is not None and pending["eye"] != eye:
            limit = pending["time"] + SOF_WINDOW
            self._check_margin("partner start of frame against the window", time, limit, limit)
            self.pending = None
            return pending["frame"]
        if pending is not None:
            raise TimingMarginError(f"second start of frame on eye {eye} before its partner")

        frame = None
        if self.regs.go:
            for other in self.in_flight:
                if other.done is not None:
                    self._check_margin("start of frame against a frame done", time, *other.done)
            if len(self.in_flight) >= 2:
                self._error("FRAME_SKIPPED", time)
            else:
                bank = load_bank(self.regs.committed, self.num_disp)
                frame = gsn_input.FrameInput(self.next_tag, bank, time, self.height)
                self.next_tag += 1
                self.frames.append(frame)
                self.in_flight.append(frame)
                self.regs.frames_in_flight = len(self.in_flight)
                self._change("STATUS", time)
        self.pending = dict(eye=eye, time=time, frame=frame)
        self._push(time + SOF_WINDOW, "window", self.pending)
        return frame

    def _window(self, pending, time):
        if self.pending is not pending:
            return
        self.pending = None
        frame = pending["frame"]
        if frame is None:
            return
        frame.discarded = True
        self.in_flight.remove(frame)
        self.regs.frames_in_flight = len(self.in_flight)
        self._change("STATUS", time)
        self.framers[pending["eye"]].abandon()
        self._error("SOF_UNPAIRED", time)

    # streams
    def _next_beat(self, state):
        """Cycle the eye's next beat is presented, None at the end of the stream."""
        items = state["items"]
        while state["index"] < len(items) and items[state["index"]][0] == "gap":
            state["time"] += items[state["index"]][1]
            state["index"] += 1
        if state["index"] >= len(items):
            return None
        if state["port"] is not None:
            if state["beats"] >= len(state["port"]):
                raise ValueError(f"no port time for beat {state['beats']}")
            return state["port"][state["beats"]]
        tuser = items[state["index"]][2]
        time = state["time"]
        if tuser and state["beats"]:
            time += self.timing.frame_blank
        return max(time, state["ready"])

    def _beat(self, eye, state, present):
        _, tdata, tuser, tlast = state["items"][state["index"]]
        framer = self.framers[eye]
        if tuser:
            # The start-of-frame beat waits while the eye pads the frame it ends.
            pad = framer.pad_cycles()
            if state["port"] is not None:
                present -= pad
            time = present + pad
            framer.end_frame(present)
            frame = self._sof(eye, time)
            if frame is not None:
                frame.sof_items[eye] = state["index"]
            ready = framer.start_frame(frame, time, tdata, tlast)
        else:
            time = present
            ready = framer.pixel(time, tdata, tlast)
        state["index"] += 1
        state["beats"] += 1
        state["ready"] = ready + 1
        state["time"] = time + self.timing.pixel_gap + (self.timing.line_blank if tlast else 0)
        state["log"].append(time)
        self.last_event = max(self.last_event, time)

    # APB
    def _access(self, op, lo, hi):
        low, high = self.timing.apb_cycles
        op.lo, op.hi = lo, hi + high
        if op.kind == "W":
            addr, data, strb = op.args
            name = BY_ADDRESS.get(addr & 0xFFC)
            self.regs.write(addr, data, strb)
            if name == "CTRL":
                self.ctrl_writes.append((op.lo, op.hi))
            if name in STATUS_NAMES:
                self.accesses.append((f"write of {name}", name, op.lo, op.hi, self.sync))
        else:
            addr, _, mask = op.args
            name = BY_ADDRESS.get(addr & 0xFFC)
            data, _ = self.regs.read(addr)
            op.args = [addr, data & mask, mask]
            if name in STATUS_NAMES:
                self.accesses.append((f"read of {name}", name, op.lo, op.hi, self.sync))
        return lo + low, hi + high

    def _reset(self, op, lo, hi):
        cycles = op.args[0]
        if self.in_flight or self.pending is not None:
            raise TimingMarginError(f"reset at {lo} with a frame in flight")
        self.regs.reset()
        self.last_leave = None
        for framer in self.framers:
            framer.reset()
        self.resets.append((lo, hi + cycles))
        op.lo, op.hi = lo, hi + cycles
        return lo + cycles + 1, hi + cycles + 1

    def _satisfied(self, op):
        if op.kind == "WAITFRAME":
            return self.frames_out >= op.args[0]
        return self.regs.irq(op.args[0])

    def run(self, left_items, right_items, apb_ops):
        ports = self.timing.port_times or (None, None)
        streams = [dict(items=list(items), index=0, time=self.timing.right_skew if eye else 0,
                        ready=0, beats=0, log=[], port=ports[eye])
                   for eye, items in enumerate((left_items, right_items))]
        ops = [ApbOp(op[0], list(op[1:])) for op in apb_ops]
        index, lo, hi = 0, 0, 0
        blocked = False

        while True:
            candidates = []
            if index < len(ops):
                op = ops[index]
                if op.kind in self.WAITS:
                    if self._satisfied(op):
                        if blocked:
                            # Changes up to the event that released the wait come before
                            # everything the script does next.
                            lo = max(lo, self.event_window[0])
                            hi = max(hi, self.event_window[1])
                            self.sync = self.event_window[1]
                        op.lo, op.hi = lo, hi
                        blocked = False
                        index += 1
                        continue
                    blocked = True
                else:
                    candidates.append((lo, 1, "apb"))
            if self.events:
                candidates.append((self.events[0][0], 0, "event"))
            for eye in range(2):
                present = self._next_beat(streams[eye])
                if present is not None:
                    candidates.append((present, 2 + eye, eye))
            if not candidates:
                break

            time, _, what = min(candidates)
            if what == "event":
                _, _, kind, payload = heapq.heappop(self.events)
                if kind == "done":
                    self._frame_done(payload)
                else:
                    self._window(payload, time)
            elif what == "apb":
                op = ops[index]
                if op.kind == "WAIT":
                    lo, hi = lo + op.args[0], hi + op.args[0]
                elif op.kind == "RESET":
                    lo, hi = self._reset(op, lo, hi)
                elif op.kind in ("W", "R"):
                    lo, hi = self._access(op, lo, hi)
                else:
                    raise ValueError(f"unknown APB op {op.kind}")
                index += 1
            else:
                self._beat(what, streams[what], time)

        if index < len(ops):
            raise DeadlockError(f"APB op {index} ({ops[index].kind} {ops[index].args}) never completes")
        for eye, stream in enumerate(streams):
            if stream["port"] is not None and stream["beats"] != len(stream["port"]):
                raise ValueError(f"eye {eye}: {len(stream['port'])} port times for {stream['beats']} beats")
        self.apb_ops = ops
        self.apb_end = (lo, hi)
        self.stream_times = [stream["log"] for stream in streams]
        self._final_checks()
        return self.output_frames()

    def _final_checks(self):
        margin = self.timing.margin
        for what, name, lo, hi, sync in self.accesses:
            for change_lo, change_hi in self.changes.get(name, []):
                if change_hi <= sync:
                    continue
                if change_lo - margin <= hi and lo <= change_hi + margin:
                    raise TimingMarginError(
                        f"{what} at {lo}..{hi} against a change at {change_lo}..{change_hi}")
        for lo, hi in self.resets:
            for log in self.stream_times:
                for time in log:
                    self._check_margin("input beat against a reset", time, lo, hi)
        for frame in self.frames:
            if not frame.discarded and not frame.complete():
                raise DeadlockError(f"frame {frame.tag} is accepted but never completes")
        if self.last_event + margin > self.apb_end[0]:
            raise TimingMarginError(
                f"last event at {self.last_event} is too close to the end of the APB script "
                f"at {self.apb_end[0]}")

    def output_frames(self):
        return [frame for frame in self.frames if not frame.discarded]

    def result(self, frame):
        return self.results[frame.tag]


STATUS_NAMES = ("IRQ_STATUS", "IRQ_ENABLE", "ERROR_STATUS", "STATUS", "FRAME_COUNT", "MAX_ROW_LAG",
                "GRID_UNDERRUNS", "PREV_UNDERRUNS", "RUN_OVERFLOWS", "MAP_DROPS")
