"""Quality cases at 320 x 64 with D = 64, and the refinement cases."""

import numpy as np

from caselib import Case
from model import gsn_rect, gsn_refine
from model.gsn_regs import enable_word
from scenes.gsn_scene import REQUIREMENT_SCENES, SceneBuilder, requirement_scene

QUALITY_CASES = {}

QUALITY_SIZE = dict(width=320, height=64, num_disp=64)
GRID_BASE_L = 0x00200000
GRID_BASE_R = 0x00202000


def named(name):
    def register(function):
        QUALITY_CASES[name] = function
        return function
    return register


def start(case, **registers):
    values = dict(ENABLE=enable_word(path_en=0xF))
    values.update(registers)
    case.configure(**values)
    case.go()


# Quality scenes
def quality_case(kind, misaligned):
    name = f"quality_{kind}" + ("_misaligned" if misaligned else "") + "_future"
    needs = "the vertical pass" + (" and the rectifier" if misaligned else "")
    description = (f"The {kind} scene of the quality requirements at 320 x 64"
                   + (", the right eye 1 to 4 rows low and its grid correcting it" if misaligned else "")
                   + f", vertical vote (needs {needs}).")

    @named(name)
    def make(seed):
        case = Case(name, description, future=True,
                    check_lag=0 if misaligned else 1, **QUALITY_SIZE)
        scene, grids = requirement_scene(kind, case.width, case.height, case.num_disp, seed, misaligned)
        if misaligned:
            case.memory.update(gsn_rect.grid_memory(grids[0], GRID_BASE_L, case.width))
            case.memory.update(gsn_rect.grid_memory(grids[1], GRID_BASE_R, case.width))
            start(case, ENABLE=enable_word(path_en=0xF, rect=True), GRID_BASE_L=GRID_BASE_L,
                  GRID_BASE_R=GRID_BASE_R)
        else:
            start(case)
        case.add_scene(scene)
        return case
    return make


for _kind in REQUIREMENT_SCENES:
    for _misaligned in (False, True):
        quality_case(_kind, _misaligned)


# Refinement
def striped_scene(case, seed, rows):
    """A plane with a band of narrow steps over rows, whose votes need more runs than a row has."""
    width, height, disp = case.width, case.height, case.num_disp
    builder = SceneBuilder(width, height, seed=seed, max_disparity=disp + 16, contrast=0.6)
    builder.plane(2)
    top, bottom = rows
    for index, x0 in enumerate(range(4, width - 4, 5)):
        builder.step(4 + 4 * (index % 3), x0, x0 + 5, top, bottom)
    return builder.build()


def fallback_changes(case, engine):
    """Output words that the horizontal-vote fallback changes, against a vertical vote everywhere."""
    changed = 0
    for frame in engine.output_frames():
        result = engine.result(frame)
        detail, bank = result.detail, frame.bank
        luma8 = detail["left"] >> 4
        _, _, up, down = gsn_refine.arms(luma8, bank.arm_threshold)
        vertical = gsn_refine.vertical_vote(detail["h"], up, down, case.num_disp)
        target = (bank.search_offset + vertical) * 16
        checked, valid = detail["checked"], detail["valid"]
        keep = valid & (np.abs(checked - target) <= 16)
        unbounded = np.where((vertical == gsn_refine.NO_VOTE) | keep, checked, target)
        changed += int(((result.words & 0xFFFF) != (unbounded & 0xFFFF)).sum())
    return changed


def budget_rows(frame, result, num_disp):
    """Rows of a frame whose horizontal votes need more runs than the budget, refined or not."""
    detail = result.detail
    left, right, _, _ = gsn_refine.arms(detail["left"] >> 4, frame.bank.arm_threshold)
    votes = gsn_refine.horizontal_vote(detail["selection"]["dstar"], detail["valid"], left, right,
                                       num_disp)
    return int(gsn_refine.run_overflow_columns(votes).any(axis=1).sum())


class OverflowCase(Case):
    """Refuses to build unless the run budget overflows on some rows only and the fallback shows."""

    def __init__(self, *args, refine=True, **kwargs):
        super().__init__(*args, **kwargs)
        self.refine = refine

    def simulate(self):
        engine = super().simulate()
        frames = engine.output_frames()
        needed = [budget_rows(frame, engine.result(frame), self.num_disp) for frame in frames]
        counted = [engine.result(frame).run_overflows for frame in frames]
        if not all(0 < rows < self.height for rows in needed):
            raise RuntimeError(f"{self.name}: rows over the run budget per frame {needed}, "
                               "expected some but not all")
        if counted != (needed if self.refine else [0] * len(frames)):
            raise RuntimeError(f"{self.name}: the model counts {counted} overflowing rows")
        if self.refine and fallback_changes(self, engine) == 0:
            raise RuntimeError(f"{self.name}: the horizontal-vote fallback changes no word")
        return engine


@named("refine_run_overflow_future")
def refine_run_overflow_future(seed):
    case = OverflowCase("refine_run_overflow_future", "A band of 5-pixel steps needs more than W/8 runs "
                        "per row: the rows count in RUN_OVERFLOWS and their columns fall back to the "
                        "horizontal vote (needs the vertical pass).", future=True, vertical_vote=True)
    start(case)
    case.wait_frame(1)
    case.read("RUN_OVERFLOWS")
    case.read("ERROR_STATUS")
    case.add_scene(striped_scene(case, seed, (8, 14)))
    # The second frame waits, so that the read sees the first frame's count alone.
    case.idle(4 * case.frame_period)
    case.add_scene(striped_scene(case, seed + 1, (2, 20)))
    return case


@named("refine_off_budget")
def refine_off_budget(seed):
    case = OverflowCase("refine_off_budget", "REFINE_EN clear on a scene that exceeds the run budget: "
                        "the words are those of the left-right check and RUN_OVERFLOWS stays 0.",
                        vertical_vote=True, refine=False)
    start(case, ENABLE=enable_word(path_en=0xF, refine=False))
    case.add_scene(striped_scene(case, seed, (8, 14)))
    case.add_scene(striped_scene(case, seed + 1, (2, 20)))
    return case


def _random_scene(case, seed):
    width, height, disp = case.width, case.height, case.num_disp
    builder = SceneBuilder(width, height, seed=seed, max_disparity=disp + 16)
    builder.plane(1 + 0.2 * disp, slope_x=0.25 * disp / width)
    builder.step(disp - 2, width // 3, width // 3 + max(width // 4, 12), height // 5, height - height // 5)
    return builder.build()


@named("refine_odd_height_future")
def refine_odd_height_future(seed):
    case = Case("refine_odd_height_future", "H = 25 with the vertical vote, and a band of "
                "steps over the last nine rows that exceeds the run budget (needs the vertical pass).",
                height=25, future=True,
                vertical_vote=True)
    start(case)
    case.add_scene(_random_scene(case, seed))
    case.add_scene(striped_scene(case, seed + 1, (16, 25)))
    return case


@named("refine_backpressure_future")
def refine_backpressure_future(seed):
    percent = 4
    case = Case("refine_backpressure_future", f"m_axis_out_tready high {percent}% of cycles with the "
                "vertical vote and no frame blanking: a frame takes about six times as long to leave "
                "as to arrive, so the output stops in the middle of rows and the buffers behind it "
                "fill (needs the vertical pass).", future=True, vertical_vote=True,
                out_ready_pct=percent, out_ready_seed=seed + 11, line_blank=128, frame_blank=0,
                check_lag=0, check_tready=0)
    case.done_slack = case.width * case.height * 2 * 100 // percent + 500
    start(case)
    case.add_scene(_random_scene(case, seed))
    case.add_scene(striped_scene(case, seed + 1, (8, 14)))
    return case
