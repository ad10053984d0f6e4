"""Case directories for the testbench: streams, APB script and expected results."""

import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))

from model import gsn_input, gsn_match, gsn_model, gsn_out, gsn_pace, gsn_rect  # noqa: E402
from model.gsn_regs import ADDRESS, enable_word  # noqa: E402
from scenes import gsn_quality, gsn_scene  # noqa: E402

LEAD = 1000
END_WAIT = 1000
APB_NOMINAL = 3

# The RTL today: left path only, identity map, no temporal bonus, horizontal vote only.
TODAY_ENABLE = enable_word(path_en=0xF)

STATUS_CHECKS = (("ERROR_STATUS", 0xFFFF), ("IRQ_STATUS", 0x3), ("STATUS", 0xF),
                 ("FRAME_COUNT", 0xFFFFFFFF), ("GRID_UNDERRUNS", 0xFFFFFFFF),
                 ("PREV_UNDERRUNS", 0xFFFFFFFF), ("RUN_OVERFLOWS", 0xFFFFFFFF),
                 ("MAP_DROPS", 0xFFFFFFFF))

CFG_KEYS = ("width", "height", "num_disp", "frames", "pixel_gap", "line_blank", "frame_blank",
            "right_skew", "out_ready_pct", "out_ready_seed", "axi_rd_latency", "axi_wr_ready_pct",
            "axi_seed", "timeout_cycles", "check_lag", "check_tready", "map_base", "map_pitch")


# beat-list edits of one frame
def lines_of(items):
    lines, line = [], []
    for item in items:
        line.append(item)
        if item[3]:
            lines.append(line)
            line = []
    return lines + ([line] if line else [])


def join(lines):
    return [item for line in lines for item in line]


def _with(item, tuser=None, tlast=None):
    kind, tdata, old_user, old_last = item
    return (kind, tdata, old_user if tuser is None else tuser, old_last if tlast is None else tlast)


def short_line(row, keep):
    def edit(items):
        lines = lines_of(items)
        lines[row] = lines[row][:keep - 1] + [_with(lines[row][keep - 1], tlast=1)]
        return join(lines)
    return edit


def long_line(row, extra, value=0x5A):
    def edit(items):
        lines = lines_of(items)
        body = lines[row][:-1] + [_with(lines[row][-1], tlast=0)]
        lines[row] = body + [("beat", value, 0, 0)] * (extra - 1) + [("beat", value, 0, 1)]
        return join(lines)
    return edit


def drop_lines(count):
    def edit(items):
        return join(lines_of(items)[:-count])
    return edit


def extra_lines(count):
    def edit(items):
        lines = lines_of(items)
        return join(lines + [[_with(item, tuser=0) for item in lines[1 + k % (len(lines) - 1)]]
                             for k in range(count)])
    return edit


def drop_tlast(row):
    def edit(items):
        lines = lines_of(items)
        lines[row] = lines[row][:-1] + [_with(lines[row][-1], tlast=0)]
        return join(lines)
    return edit


def drop_tuser():
    def edit(items):
        return [_with(items[0], tuser=0)] + list(items[1:])
    return edit


def truncate(row, keep):
    """The frame ends after keep pixels of row, without tlast."""
    def edit(items):
        lines = lines_of(items)
        return join(lines[:row]) + lines[row][:keep]
    return edit


class Case:
    # A case run twice: the first run ("probe") records when the ports took every beat, and
    # the second is modelled at those cycles (port_times, one list per eye).
    probe = False
    port_times = None
    # Cycles in which an earlier run took every beat, for align_start
    align_times = None

    def __init__(self, name, description, width=64, height=24, num_disp=16, future=False,
                 vertical_vote=None, **cfg):
        self.name = name
        self.description = description
        self.width, self.height, self.num_disp = width, height, num_disp
        self.future = future
        self.cfg = dict(width=width, height=height, num_disp=num_disp, frames=0, pixel_gap=2,
                        line_blank=320 if width < 1024 else 128, frame_blank=2000, right_skew=0,
                        out_ready_pct=100, out_ready_seed=1, axi_rd_latency=8, axi_wr_ready_pct=100,
                        axi_seed=1, timeout_cycles=0, check_lag=1, check_tready=1, map_base=0,
                        map_pitch=gsn_out.map_pitch(width))
        self.cfg.update(cfg)
        self.options = gsn_model.ModelOptions()
        if vertical_vote is not None:
            self.options.vertical_vote = vertical_vote
        self.items = ([], [])
        self.stream_time = [0, 0]
        self.stream_beats = [0, 0]
        self.frame_index = 0
        self.frame_origin = LEAD
        self.ops = []
        self.apb_time = 0
        self.apb_exact = True
        self.memory = {}
        self.inputs = []
        self.done_slack = 64

    # timing
    @property
    def line_period(self):
        return self.width * self.cfg["pixel_gap"] + self.cfg["line_blank"]

    @property
    def frame_period(self):
        return self.height * self.line_period + self.cfg["frame_blank"]

    def frame_start(self, index):
        """Nominal cycle of the first beat of a frame not yet added, on the left eye."""
        if index < self.frame_index:
            raise ValueError(f"frame {index} is already placed")
        return self.frame_origin + index * self.frame_period

    # APB
    def _op(self, *op, cycles=APB_NOMINAL):
        self.ops.append(op)
        self.apb_time += cycles

    def write(self, register, value, strb=0xF):
        address = ADDRESS[register] if isinstance(register, str) else register
        self._op("W", address, value & 0xFFFFFFFF, strb)

    def read(self, register, mask=0xFFFFFFFF):
        address = ADDRESS[register] if isinstance(register, str) else register
        self._op("R", address, None, mask)

    def configure(self, **values):
        for name, value in values.items():
            self.write(name, value)

    def go(self):
        self.write("CTRL", 1)

    def stop(self):
        self.write("CTRL", 0)

    def wait(self, cycles):
        self._op("WAIT", int(cycles), cycles=int(cycles))

    def wait_until(self, cycle):
        if not self.apb_exact:
            raise ValueError("wait_until after a wait on the engine")
        if cycle < self.apb_time:
            raise ValueError(f"cycle {cycle} has passed (APB at {self.apb_time})")
        self.wait(cycle - self.apb_time)

    def wait_frame(self, count):
        self._op("WAITFRAME", count, cycles=0)
        self.apb_exact = False

    def wait_irq(self, which):
        self._op("WAITIRQ", which, cycles=0)
        self.apb_exact = False

    def reset(self, cycles):
        self._op("RESET", cycles, cycles=cycles + 1)

    # streams
    def _append(self, eye, items):
        time = self.stream_time[eye]
        for item in items:
            if item[0] == "gap":
                time += item[1]
                continue
            if item[2] and self.stream_beats[eye]:
                time += self.cfg["frame_blank"]
            time += self.cfg["pixel_gap"] + (self.cfg["line_blank"] if item[3] else 0)
            self.stream_beats[eye] += 1
        self.items[eye].extend(items)
        self.stream_time[eye] = time

    def _natural_start(self, eye, first):
        time = self.stream_time[eye]
        if first[2] and self.stream_beats[eye]:
            time += self.cfg["frame_blank"]
        return time

    def idle(self, cycles):
        """Both streams pause; later frames keep their spacing after the pause."""
        self.frame_origin += cycles
        for eye in range(2):
            self._append(eye, [("gap", cycles)])

    def add_frame(self, left, right, truth=None, occluded=None, edits=(None, None)):
        start = self.frame_start(self.frame_index)
        first_items = []
        for eye, image in enumerate((left, right)):
            items = gsn_input.frame_beats(image)
            if edits[eye] is not None:
                items = edits[eye](items)
            natural = self._natural_start(eye, next(item for item in items if item[0] != "gap"))
            # Keep every frame at its nominal start whatever the edits removed.
            if natural < start:
                self._append(eye, [("gap", start - natural)])
            first_items.append(len(self.items[eye]))
            self._append(eye, items)
        self.inputs.append(dict(truth=truth, occluded=occluded, first_items=first_items))
        self.frame_index += 1
        self.cfg["frames"] = self.frame_index

    def align_start(self, index):
        """Delay the earlier eye's start of frame index by as much as it led the other one in an earlier run.

        Nothing changes without align_times. The gap goes in just before the start of frame, so
        every beat before it is offered as in that run.
        """
        if self.align_times is None:
            return
        starts = []
        for eye in range(2):
            first = self.inputs[index]["first_items"][eye]
            beat = sum(1 for item in self.items[eye][:first] if item[0] != "gap")
            starts.append(self.align_times[eye][beat])
        lead = abs(starts[0] - starts[1])
        eye = 0 if starts[0] < starts[1] else 1
        if lead:
            self.items[eye].insert(self.inputs[index]["first_items"][eye], ("gap", lead))
            self.stream_time[eye] += lead
            for later in self.inputs[index + 1:]:
                later["first_items"][eye] += 1
            self.inputs[index]["first_items"][eye] += 1

    def add_scene(self, scene, bits=8, garbage=False, seed=0, noise=0.0, edits=(None, None)):
        """Quantize a scene to tdata; noise is sensor noise in LSBs of the input."""
        rng = np.random.default_rng(seed)
        images = []
        for image in (scene.left, scene.right):
            if noise:
                image = image + rng.normal(0.0, noise / ((1 << bits) - 1), image.shape)
            images.append(gsn_scene.quantize(image, bits, rng, garbage))
        left, right = images
        self.add_frame(left, right, scene.truth, scene.occluded, edits)

    # model
    def _timing(self, nominal=False):
        return gsn_model.Timing(pixel_gap=self.cfg["pixel_gap"], line_blank=self.cfg["line_blank"],
                                frame_blank=self.cfg["frame_blank"], right_skew=self.cfg["right_skew"],
                                done_slack=self.done_slack,
                                port_times=None if nominal else self.port_times)

    def _run(self, final_ops, nominal=False):
        engine = gsn_model.Engine(self.width, self.height, self.num_disp, self.options,
                                  self._timing(nominal), self.memory)
        engine.run(self.items[0], self.items[1], list(self.ops) + final_ops)
        return engine

    def simulate(self, nominal=False):
        """The model's run of the case; nominal takes the stream timing even in a two-run case."""
        longest = max(self.stream_time) + self.cfg["right_skew"]
        tail = 20 * self.line_period + gsn_pace.pace_const(self.width, self.num_disp)
        probe = self._run([("WAIT", longest + tail + 4 * self.done_slack + 20000)], nominal)
        if nominal:
            return probe
        if self.probe:
            # The first run of a two-run case only has to take every beat, however long the
            # engine holds the inputs, so its script ends on a wait of twice the streams and more.
            return self._run([("WAIT", 2 * longest + tail + 4 * self.done_slack + 20000)])
        count = probe.frames_out
        final = [("WAITFRAME", count)] if count else []
        # The script ends after the last input beat and the last frame, so the
        # status checks see a quiet engine.
        released = probe.output_frames()[-1].done[0] if count else 0
        released = max(released, probe.apb_ops[len(self.ops) - 1].hi if self.ops else 0)
        final.append(("WAIT", max(END_WAIT, probe.last_event - released + END_WAIT)))
        engine = self._run(final)
        if engine.frames_out != count:
            raise RuntimeError("the two model passes disagree on the frame count")
        return engine

    # output
    def build(self, outdir):
        engine = self.simulate()
        os.makedirs(outdir, exist_ok=True)
        frames = engine.output_frames()
        self.cfg["timeout_cycles"] = 2 * int(engine.apb_end[1]) + 20000
        if self.port_times is not None:
            with open(os.path.join(outdir, "port_times.txt"), "w") as out:
                for eye, times in enumerate(self.port_times):
                    out.write("".join(f"{eye} {int(time)}\n" for time in times))

        with open(os.path.join(outdir, "case.cfg"), "w") as out:
            for key in CFG_KEYS:
                out.write(f"{key} {int(self.cfg[key])}\n")
            for key in sorted(set(self.cfg) - set(CFG_KEYS)):
                out.write(f"{key} {int(self.cfg[key])}\n")
        for eye, name in enumerate(("left.txt", "right.txt")):
            with open(os.path.join(outdir, name), "w") as out:
                for item in self.items[eye]:
                    if item[0] == "gap":
                        out.write(f"GAP {item[1]}\n")
                    else:
                        out.write(f"{item[1]:04x} {item[2]:x} {item[3]:x}\n")
        with open(os.path.join(outdir, "apb.txt"), "w") as out:
            for op in engine.apb_ops:
                out.write(format_op(op) + "\n")

        written = set()
        with open(os.path.join(outdir, "expected_out.txt"), "w") as out:
            for frame in frames:
                result = engine.result(frame)
                for y in range(self.height):
                    for x in range(self.width):
                        out.write(f"{int(result.words[y, x]):08x} {int(x == 0 and y == 0):x} "
                                  f"{int(x == self.width - 1):x}\n")
                for address, beats in getattr(result, "bursts", []):
                    for beat, (_, strb) in enumerate(beats):
                        for lane in range(4):
                            if strb >> (4 * lane) & 0xF:
                                written.add(address + 16 * beat + 4 * lane)
        if written:
            with open(os.path.join(outdir, "expected_map.txt"), "w") as out:
                for address in sorted(written):
                    out.write(f"{address:08x} {engine.memory[address]:08x}\n")
        if self.memory:
            with open(os.path.join(outdir, "memory.txt"), "w") as out:
                for address in sorted(self.memory):
                    out.write(f"{address:08x} {self.memory[address]:08x}\n")
        with open(os.path.join(outdir, "expected_status.txt"), "w") as out:
            for name, mask in STATUS_CHECKS:
                value, _ = engine.regs.read(ADDRESS[name])
                out.write(f"R {ADDRESS[name]:03x} {value & mask:08x} {mask:08x}\n")
        with open(os.path.join(outdir, "expected_lag.txt"), "w") as out:
            for index, frame in enumerate(frames):
                for y, lag in enumerate(frame.lag):
                    out.write(f"{index} {y} {int(lag)}\n")
        if any(frame.bank.rect_en for frame in frames):
            with open(os.path.join(outdir, "expected_reach.txt"), "w") as out:
                for index, frame in enumerate(frames):
                    for y, reach in enumerate(engine.result(frame).reach):
                        out.write(f"{index} {y} {int(reach)}\n")

        info = self._info(engine, frames, outdir)
        with open(os.path.join(outdir, "case_info.json"), "w") as out:
            json.dump(info, out, indent=1)
        return info

    def _info(self, engine, frames, outdir):
        arrays = {}
        per_frame = []
        for index, frame in enumerate(frames):
            result = engine.result(frame)
            detail = result.detail
            entry = dict(tag=frame.tag, search_offset=frame.bank.search_offset,
                         input_bits=frame.bank.input_bits, p1=frame.bank.p1, p2=frame.bank.p2,
                         subpix_en=frame.bank.subpix_en, rect_en=frame.bank.rect_en)
            arrays[f"checked_{index}"] = detail["checked"]
            arrays[f"dstar_{index}"] = detail["selection"]["dstar"]
            arrays[f"reach_{index}"] = result.reach
            arrays[f"read_{index}"] = result.read
            arrays[f"whole_rows_{index}"] = self._whole_rows(frame, result.reach)
            for eye, name in enumerate(("left", "right")):
                arrays[f"bound_{name}_{index}"] = result.bound[eye]
            arrays[f"fit_{index}"] = gsn_match.subpixel_float(detail["total"], detail["selection"]["dstar"],
                                                              frame.bank.search_offset)
            left_raw, right_raw = frame.images()
            arrays[f"luma_{index}"] = self._float_luma(frame, left_raw, right_raw, engine)
            frame.input_index = self._input_index(frame)
            source = self.inputs[frame.input_index]
            if source["truth"] is not None:
                mask = gsn_quality.evaluation_mask(source["truth"], source["occluded"],
                                                   frame.bank.search_offset, self.num_disp)
                arrays[f"truth_{index}"] = source["truth"]
                arrays[f"mask_{index}"] = mask
                entry["model_quality"] = gsn_quality.quality(result.words, source["truth"], mask)
            entry["input_frame"] = frame.input_index
            per_frame.append(entry)
        np.savez_compressed(os.path.join(outdir, "model.npz"), **arrays)
        if any(frame.bank.rect_en for frame in frames):
            # The testbench compares the left rectifier's output with these, in 1/1024 LSB.
            with open(os.path.join(outdir, "rect_float.txt"), "w") as out:
                for index in range(len(frames)):
                    luma = np.rint(arrays[f"luma_{index}"] * 1024).astype(np.int64)
                    for y in range(self.height):
                        out.write("".join(f"{index} {y} {x} {int(luma[y, x])}\n" for x in range(self.width)))
        return dict(name=self.name, description=self.description, future=self.future,
                    width=self.width, height=self.height, num_disp=self.num_disp,
                    line_period=self.line_period,
                    pace_const=gsn_pace.pace_const(self.width, self.num_disp),
                    vertical_vote=self.options.vertical_vote,
                    errors=sorted({name for _, name in engine.errors}),
                    frames_in=self.frame_index, frames_out=len(frames), frames=per_frame)

    def _whole_rows(self, frame, reach):
        if not frame.bank.rect_en:
            return np.zeros(self.height, dtype=bool)
        grids = [gsn_rect.grid_from_memory(self.memory, base, self.width, self.height)
                 for base in (frame.bank.grid_base_l, frame.bank.grid_base_r)]
        return gsn_rect.whole_rows(grids[0], grids[1], reach, self.width, self.height)

    def _input_index(self, frame):
        for index, source in enumerate(self.inputs):
            for eye in range(2):
                if frame.sof_items.get(eye) == source["first_items"][eye]:
                    return index
        raise RuntimeError(f"output frame {frame.tag} matches no input frame")

    def _float_luma(self, frame, left_raw, right_raw, engine):
        left = gsn_input.align(left_raw, frame.bank.input_bits)
        if not frame.bank.rect_en:
            return left.astype(np.float64)
        right = gsn_input.align(right_raw, frame.bank.input_bits)
        grids = [gsn_rect.grid_from_memory(self.memory, base, self.width, self.height)
                 for base in (frame.bank.grid_base_l, frame.bank.grid_base_r)]
        left_rows, right_rows = gsn_model.identity_rows(self.options, frame.tag)
        newest = self.options.grid_newest_rows.get(frame.tag, ({}, {}))
        return gsn_rect.rectify_pair_float(left, right, grids[0], grids[1], left_rows, right_rows, newest)[0]


def format_op(op):
    kind, args = op.kind, op.args
    if kind == "W":
        address, data, strb = args
        return f"W {address:03x} {data:08x}" + ("" if strb == 0xF else f" {strb:x}")
    if kind == "R":
        address, expect, mask = args
        return f"R {address:03x} {expect:08x}" + ("" if mask == 0xFFFFFFFF else f" {mask:08x}")
    if kind in ("WAIT", "WAITFRAME", "RESET"):
        return f"{kind} {int(args[0])}"
    if kind == "WAITIRQ":
        return f"WAITIRQ {args[0]}"
    raise ValueError(kind)
