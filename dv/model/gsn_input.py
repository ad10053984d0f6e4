"""Input alignment and the framing of one eye's stream."""

import numpy as np


def align(tdata, input_bits):
    """12-bit left-aligned luma from raw tdata."""
    tdata = np.asarray(tdata, dtype=np.int32)
    return ((tdata & ((1 << input_bits) - 1)) << (12 - input_bits)).astype(np.int32)


class FrameInput:
    """An accepted frame as delivered by both eyes."""

    def __init__(self, tag, bank, accept_time, height):
        self.tag = tag
        self.bank = bank
        self.accept_time = accept_time
        self.height = height
        self.rows = ([], [])
        self.row_times = ([], [])
        self.discarded = False
        self.done = None
        self.sof_items = {}

    def complete(self):
        return all(len(rows) == self.height for rows in self.rows)

    def row_complete(self):
        return np.maximum(np.array(self.row_times[0]), np.array(self.row_times[1]))

    def images(self):
        return np.array(self.rows[0], dtype=np.int32), np.array(self.rows[1], dtype=np.int32)


class EyeFramer:
    """Delivers exactly W pixels per line and H lines per frame of one eye.

    A line is complete at its W-th pixel; beats after that up to tlast are
    dropped. A start of frame ends the line in progress as a short line
    (partial_line_on_sof "pad") or drops it ("drop") before padding the
    missing lines.
    """

    def __init__(self, eye, width, height, on_error, on_rows_done, partial_line_on_sof="pad"):
        self.eye = eye
        self.prefix = "LR"[eye] + "_"
        self.width = width
        self.height = height
        self.on_error = on_error
        self.on_rows_done = on_rows_done
        self.partial_line_on_sof = partial_line_on_sof
        self.reset()

    def reset(self):
        self.frame = None
        self.line = []
        self.drop_line = False
        self.drop_frame = False

    def _error(self, name, time):
        self.on_error(self.prefix + name, time)

    def _deliver(self, row, time):
        frame = self.frame
        frame.rows[self.eye].append(np.array(row, dtype=np.int32))
        frame.row_times[self.eye].append(int(time))
        if len(frame.rows[self.eye]) == self.height:
            self.on_rows_done(frame, self.eye)

    def pad_cycles(self):
        """Cycles of padding a start of frame causes in the present state."""
        if self.frame is None or self.frame.discarded:
            return 0
        cycles = 0
        lines = len(self.frame.rows[self.eye])
        if self.line and len(self.line) < self.width and not self.drop_line:
            if self.partial_line_on_sof == "pad":
                cycles += self.width - len(self.line)
                lines += 1
        if lines < self.height:
            cycles += (self.height - lines) * self.width
        return cycles

    def end_frame(self, time):
        """A start of frame is presented at time: close the current frame."""
        frame = self.frame
        if frame is None or frame.discarded:
            self.reset()
            return
        now = time
        if self.line and not self.drop_line and len(self.line) < self.width:
            if self.partial_line_on_sof == "pad":
                self._error("SHORT_LINE", time)
                now += self.width - len(self.line)
                self._deliver(self.line + [self.line[-1]] * (self.width - len(self.line)), now)
        done = len(frame.rows[self.eye])
        if done < self.height:
            self._error("SHORT_FRAME", time)
            last = frame.rows[self.eye][-1] if done else np.zeros(self.width, dtype=np.int32)
            for _ in range(self.height - done):
                now += self.width
                self._deliver(last, now)
        self.reset()

    def start_frame(self, frame, time, tdata, tlast):
        """The start-of-frame beat transferred at time; frame is None when discarded."""
        self.reset()
        self.frame = frame
        if frame is not None:
            return self.pixel(time, tdata, tlast)
        return time

    def abandon(self):
        self.reset()

    def pixel(self, time, tdata, tlast):
        """A beat without tuser; returns the first cycle the eye is ready again."""
        if self.frame is None or self.frame.discarded or self.drop_frame:
            return time
        if self.drop_line:
            self._error("LONG_LINE", time)
            if tlast:
                self.drop_line = False
            return time
        if len(self.frame.rows[self.eye]) == self.height:
            self._error("LONG_FRAME", time)
            self.drop_frame = True
            return time
        self.line.append(int(tdata))
        if len(self.line) == self.width:
            row, self.line = self.line, []
            self.drop_line = not tlast
            self._deliver(row, time)
            return time
        if tlast:
            self._error("SHORT_LINE", time)
            pad = self.width - len(self.line)
            row, self.line = self.line + [self.line[-1]] * pad, []
            self._deliver(row, time + pad)
            return time + pad
        return time


def frame_beats(tdata):
    """Beats ("beat", tdata, tuser, tlast) of one clean frame, raster order."""
    tdata = np.asarray(tdata)
    height, width = tdata.shape
    beats = []
    for y in range(height):
        for x in range(width):
            beats.append(("beat", int(tdata[y, x]), int(x == 0 and y == 0), int(x == width - 1)))
    return beats
