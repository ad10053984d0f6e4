"""Output words, map layout and bursts, row deadlines and lag."""

import numpy as np


def output_words(disparity, confidence, luma8):
    return ((np.asarray(disparity, dtype=np.uint32) & 0xFFFF)
            | (np.asarray(confidence, dtype=np.uint32) & 0xFF) << 16
            | (np.asarray(luma8, dtype=np.uint32) & 0xFF) << 24).astype(np.uint32)


def map_pitch(width):
    return -(-4 * width // 64) * 64


def map_address(base, width, x, y):
    return base + y * map_pitch(width) + 4 * x


def map_bursts(words, base):
    """Write bursts of one frame in output order: (address, [(data, strb)] * 4)."""
    height, width = words.shape
    pitch = map_pitch(width)
    bursts = []
    for y in range(height):
        for offset in range(0, pitch, 64):
            beats = []
            for beat in range(4):
                data, strb = 0, 0
                for lane in range(4):
                    x = (offset + 16 * beat + 4 * lane) // 4
                    if x < width:
                        data |= int(words[y, x]) << (32 * lane)
                        strb |= 0xF << (4 * lane)
                beats.append((data, strb))
            bursts.append((base + y * pitch + offset, beats))
    return bursts


def apply_bursts(memory, bursts):
    """Write bursts into a word memory {byte address: word}, honouring strobes."""
    for address, beats in bursts:
        for beat, (data, strb) in enumerate(beats):
            for lane in range(4):
                if strb >> (4 * lane) & 0xF == 0xF:
                    memory[address + 16 * beat + 4 * lane] = data >> (32 * lane) & 0xFFFFFFFF
    return memory


def read_map(memory, base, width, height, fill=None):
    """Words of a map from memory; missing words take fill (None raises)."""
    words = np.zeros((height, width), dtype=np.uint32)
    for y in range(height):
        for x in range(width):
            address = map_address(base, width, x, y)
            if address in memory:
                words[y, x] = memory[address]
            elif fill is None:
                raise KeyError(f"map word at {address:#x} was never written")
            else:
                words[y, x] = fill
    return words


PACE_AHEAD = 320
PERIOD_LINES = 4
LAG_STEP = 64
PACE_MARGIN = 1344
LINE_BLANK_MIN = 128


def pace_const(width, num_disp):
    """7W + 4D + 1344, capped a lag step inside four line periods of the fastest sensor line."""
    return min(7 * width + 4 * num_disp + PACE_MARGIN, 4 * (2 * width + LINE_BLANK_MIN) - LAG_STEP)


def line_period(row_complete):
    """P of a frame, the shortest of its first line periods E(k) - E(k - 1)."""
    events = np.asarray(row_complete, dtype=np.int64)
    lines = min(PERIOD_LINES, len(events) - 1)
    return int(np.diff(events[:lines + 1]).min())


def look_ahead(width):
    return min(PACE_AHEAD, width)


def lag_target(period, width, num_disp):
    return 12 * period + pace_const(width, num_disp)


def clamped_reach(reach, height):
    return np.clip(np.asarray(reach, dtype=np.int64), 0, height - 1)


def targets(row_complete, reach, width, num_disp):
    """target(y) of every row, the latest schedule over the look-ahead."""
    events = np.asarray(row_complete, dtype=np.int64)
    height = len(events)
    rc = clamped_reach(reach, height)
    anchor = events[rc]
    lag = lag_target(line_period(events), width, num_disp)
    ahead = look_ahead(width)
    result = np.zeros(height, dtype=np.int64)
    for y in range(height):
        n = min(y + ahead - 1, height - 1)
        bound = int(anchor[n]) + lag
        for i in range(n - 1, y - 1, -1):
            latest = min(int(anchor[i]) + lag, bound - 2 * width)
            if rc[i + 1] == rc[i] + 1:
                latest = min(latest, bound - int(anchor[i + 1]) + int(anchor[i]) + LAG_STEP)
            bound = latest
        result[y] = bound
    return result


def deadlines(row_complete, reach, width, num_disp, leave=None, previous_leave=None):
    """Deadline of every output row and its lag.

    row_complete holds E(s) for the frame's rows. leave, when given, holds the
    cycles the rows actually left (late data), from which the rule continues.
    previous_leave is the cycle the last row of the frame before left, None
    after a reset.
    """
    height = len(row_complete)
    target = targets(row_complete, reach, width, num_disp)
    deadline = np.zeros(height, dtype=np.int64)
    previous = previous_leave
    for y in range(height):
        due = int(target[y])
        if previous is not None:
            due = max(due, int(previous) + 2 * width)
        deadline[y] = due
        previous = due if leave is None else int(leave[y])
    anchor = np.asarray(row_complete, dtype=np.int64)[clamped_reach(reach, height)]
    final = deadline if leave is None else np.asarray(leave, dtype=np.int64)
    return deadline, final - anchor
