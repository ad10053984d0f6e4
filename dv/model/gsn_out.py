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


def pace_delay(width, num_disp):
    return 6 * width + 4 * num_disp + 1024


def row_events(row_complete, count):
    """E(s) for s = 0 .. count-1, virtual rows past the frame's last."""
    row_complete = np.asarray(row_complete, dtype=np.int64)
    height = len(row_complete)
    period = row_complete[-1] - row_complete[-2]
    s = np.arange(count)
    extra = np.maximum(s - (height - 1), 0)
    return np.where(s < height, row_complete[np.minimum(s, height - 1)],
                    row_complete[-1] + extra * period)


def deadlines(row_complete, reach, width, num_disp, leave=None):
    """Deadline of every output row and its lag.

    row_complete holds E(s) for the frame's rows. leave, when given, holds the
    cycles the rows actually left (late data), from which the rule continues.
    """
    height = len(row_complete)
    reach = np.asarray(reach, dtype=np.int64)
    events = row_events(row_complete, int(max(reach.max(), 0)) + 13)
    delay = pace_delay(width, num_disp)
    deadline = np.zeros(height, dtype=np.int64)
    previous = None
    for y in range(height):
        start = events[max(reach[y] + 12, 0)] + delay
        if previous is not None:
            start = max(start, previous + 2 * width)
        deadline[y] = start
        previous = start if leave is None else leave[y]
    anchor = np.asarray(row_complete, dtype=np.int64)[np.clip(reach, 0, height - 1)]
    final = deadline if leave is None else np.asarray(leave, dtype=np.int64)
    return deadline, final - anchor
