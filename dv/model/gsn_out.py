"""Output words, map layout and bursts."""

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
