"""Register map, APB access rules and the clamped active bank."""

from dataclasses import dataclass

ID_VALUE = 0x47534E01
SOF_WINDOW = 1024

# name: (offset, kind, mask, reset); a reset of None is filled in from the build size
REGISTERS = {
    "ID": (0x000, "ro", 0xFFFFFFFF, ID_VALUE),
    "SIZE": (0x004, "ro", 0x0FFF0FFF, None),
    "DISP": (0x008, "ro", 0x000001FF, None),
    "CTRL": (0x010, "ctrl", 0x00000001, 0),
    "ENABLE": (0x014, "shadow", 0x00000F7F, 0x00000F3C),
    "INPUT_BITS": (0x018, "shadow", 0x0000000F, 8),
    "GRID_BASE_L": (0x020, "shadow", 0xFFFFFFC0, 0),
    "GRID_BASE_R": (0x024, "shadow", 0xFFFFFFC0, 0),
    "MAP_BASE": (0x028, "shadow", 0xFFFFFFC0, 0),
    "PREV_MAP_BASE": (0x02C, "shadow", 0xFFFFFFC0, 0),
    "P1": (0x030, "shadow", 0x000000FF, 10),
    "P2": (0x034, "shadow", 0x000000FF, 120),
    "EDGE_THRESHOLD": (0x038, "shadow", 0x00000FFF, 256),
    "SEARCH_OFFSET": (0x03C, "shadow", 0x00000FFF, 0),
    "UNIQUENESS": (0x040, "shadow", 0x000000FF, 16),
    "LRC_TOLERANCE": (0x044, "shadow", 0x0000000F, 1),
    "TEMPORAL_BONUS": (0x048, "shadow", 0x0000003F, 8),
    "TEMPORAL_LUMA_THRESHOLD": (0x04C, "shadow", 0x000000FF, 4),
    "ARM_THRESHOLD": (0x050, "shadow", 0x000000FF, 20),
    "IRQ_STATUS": (0x060, "w1c", 0x00000003, 0),
    "IRQ_ENABLE": (0x064, "rw", 0x00000003, 0),
    "ERROR_STATUS": (0x068, "w1c", 0x0000FFFF, 0),
    "STATUS": (0x070, "ro", 0x0000000F, 0),
    "FRAME_COUNT": (0x074, "counter", 0xFFFFFFFF, 0),
    "MAX_ROW_LAG": (0x078, "counter", 0xFFFFFFFF, 0),
    "GRID_UNDERRUNS": (0x07C, "counter", 0xFFFFFFFF, 0),
    "PREV_UNDERRUNS": (0x080, "counter", 0xFFFFFFFF, 0),
    "RUN_OVERFLOWS": (0x084, "counter", 0xFFFFFFFF, 0),
    "MAP_DROPS": (0x088, "counter", 0xFFFFFFFF, 0),
}

ADDRESS = {name: spec[0] for name, spec in REGISTERS.items()}
BY_ADDRESS = {spec[0]: name for name, spec in REGISTERS.items()}
SHADOW_NAMES = [name for name, spec in REGISTERS.items() if spec[1] == "shadow"]

# ENABLE fields
RECT_EN = 1 << 0
TEMPORAL_EN = 1 << 1
UNIQ_EN = 1 << 2
LRC_EN = 1 << 3
REFINE_EN = 1 << 4
SUBPIX_EN = 1 << 5
MAP_EN = 1 << 6
PATH_EN_SHIFT = 8

# ERROR_STATUS bits
ERROR_BITS = {
    "L_SHORT_LINE": 0, "L_LONG_LINE": 1, "L_SHORT_FRAME": 2, "L_LONG_FRAME": 3,
    "R_SHORT_LINE": 4, "R_LONG_LINE": 5, "R_SHORT_FRAME": 6, "R_LONG_FRAME": 7,
    "SOF_UNPAIRED": 8, "FRAME_SKIPPED": 9, "AXI_READ": 10, "AXI_WRITE": 11,
    "MAP_DROP": 12, "GRID_UNDERRUN": 13, "PREV_UNDERRUN": 14, "RUN_OVERFLOW": 15,
}


def enable_word(rect=False, temporal=False, uniq=True, lrc=True, refine=True,
                subpix=True, map_en=False, path_en=0xF):
    word = path_en << PATH_EN_SHIFT
    for flag, bit in ((rect, RECT_EN), (temporal, TEMPORAL_EN), (uniq, UNIQ_EN),
                      (lrc, LRC_EN), (refine, REFINE_EN), (subpix, SUBPIX_EN),
                      (map_en, MAP_EN)):
        if flag:
            word |= bit
    return word


def reset_values(width, height, num_disp):
    values = {}
    for name, (_, _, _, reset) in REGISTERS.items():
        values[name] = reset
    values["SIZE"] = width | (height << 16)
    values["DISP"] = num_disp
    return values


@dataclass(frozen=True)
class Bank:
    """One active bank: the committed set after the bank-load clamps."""
    rect_en: bool
    temporal_en: bool
    uniq_en: bool
    lrc_en: bool
    refine_en: bool
    subpix_en: bool
    map_en: bool
    path_en: int
    input_bits: int
    grid_base_l: int
    grid_base_r: int
    map_base: int
    prev_map_base: int
    p1: int
    p2: int
    edge_threshold: int
    search_offset: int
    uniqueness: int
    lrc_tolerance: int
    temporal_bonus: int
    temporal_luma_threshold: int
    arm_threshold: int


def load_bank(committed, num_disp):
    """Copy a committed set into a bank with the four clamps, in their order."""
    enable = committed["ENABLE"]
    input_bits = min(max(committed["INPUT_BITS"], 8), 12)
    p2 = min(committed["P2"], 193)
    p1 = min(committed["P1"], p2)
    search_offset = min(committed["SEARCH_OFFSET"], 4095 - num_disp)
    return Bank(
        rect_en=bool(enable & RECT_EN),
        temporal_en=bool(enable & TEMPORAL_EN),
        uniq_en=bool(enable & UNIQ_EN),
        lrc_en=bool(enable & LRC_EN),
        refine_en=bool(enable & REFINE_EN),
        subpix_en=bool(enable & SUBPIX_EN),
        map_en=bool(enable & MAP_EN),
        path_en=(enable >> PATH_EN_SHIFT) & 0xF,
        input_bits=input_bits,
        grid_base_l=committed["GRID_BASE_L"],
        grid_base_r=committed["GRID_BASE_R"],
        map_base=committed["MAP_BASE"],
        prev_map_base=committed["PREV_MAP_BASE"],
        p1=p1,
        p2=p2,
        edge_threshold=committed["EDGE_THRESHOLD"],
        search_offset=search_offset,
        uniqueness=committed["UNIQUENESS"],
        lrc_tolerance=committed["LRC_TOLERANCE"],
        temporal_bonus=committed["TEMPORAL_BONUS"],
        temporal_luma_threshold=committed["TEMPORAL_LUMA_THRESHOLD"],
        arm_threshold=committed["ARM_THRESHOLD"],
    )


def default_bank(width, height, num_disp, **changes):
    """Bank from the reset values, with register values overridden by name."""
    values = reset_values(width, height, num_disp)
    for name, value in changes.items():
        values[name] = value & REGISTERS[name][2]
    return load_bank(values, num_disp)


def strobe_mask(strb):
    mask = 0
    for lane in range(4):
        if strb >> lane & 1:
            mask |= 0xFF << (8 * lane)
    return mask


class RegisterFile:
    """APB view of the registers; status fields are driven by the engine."""

    def __init__(self, width, height, num_disp):
        self.width = width
        self.height = height
        self.num_disp = num_disp
        self.reset()

    def reset(self):
        self.values = reset_values(self.width, self.height, self.num_disp)
        self.committed = {name: self.values[name] for name in SHADOW_NAMES}
        self.go = False
        self.frames_in_flight = 0

    def status_word(self):
        busy = 1 if self.frames_in_flight else 0
        return int(self.go) | (busy << 1) | (min(self.frames_in_flight, 2) << 2)

    def read(self, address):
        """Returns (data, slverr)."""
        name = BY_ADDRESS.get(address & 0xFFC)
        if name is None:
            return 0, True
        if name == "STATUS":
            return self.status_word(), False
        if name == "CTRL":
            return int(self.go), False
        return self.values[name] & REGISTERS[name][2], False

    def write(self, address, data, strb=0xF):
        """Returns (commit, slverr); commit is True for a write that sets GO."""
        name = BY_ADDRESS.get(address & 0xFFC)
        if name is None:
            return False, True
        kind, mask = REGISTERS[name][1], REGISTERS[name][2]
        lanes = strobe_mask(strb)
        if kind == "ro":
            return False, True
        if kind == "counter":
            self.values[name] = 0
            return False, False
        if kind == "w1c":
            self.values[name] &= ~(data & lanes & mask)
            return False, False
        if kind == "ctrl":
            if not lanes & 1:
                return False, False
            if data & 1:
                self.committed = {n: self.values[n] for n in SHADOW_NAMES}
                self.go = True
                return True, False
            self.go = False
            return False, False
        self.values[name] = (self.values[name] & ~lanes | data & lanes) & mask
        return False, False

    def raise_error(self, bit):
        self.values["ERROR_STATUS"] |= 1 << bit
        self.values["IRQ_STATUS"] |= 2

    def count(self, name, amount=1):
        self.values[name] = min(self.values[name] + amount, 0xFFFFFFFF)

    def irq(self, which):
        bit = {"done": 1, "error": 2}[which]
        return bool(self.values["IRQ_STATUS"] & self.values["IRQ_ENABLE"] & bit)
