#!/usr/bin/env python3
"""Expand a reprojection case description into stimulus and expected files."""

import argparse
import bisect
import json
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import rp_model as model  # noqa: E402

CASE_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tests", "cases",
                        "reproject")

TIMING_FIELDS = ("line_clocks", "hsync", "de_start", "vsync_lines", "back_lines", "front_lines",
                 "front_clocks", "lead_lines", "tail_lines")
FRAME_FIELDS = ("width", "height", "image", "enable", "band", "fill", "pose", "mesh", "timing",
                "break", "program", "expect_steps", "expect_limits", "expect_timing")
CASE_FIELDS = ("name", "build", "seed", "timing", "mesh", "frames", "accesses", "resets",
               "final_reads", "long", "expect_max_error", "description", "same_clock")
ACCESS_FIELDS = ("at", "write", "read", "data", "pose", "commit", "exact", "mesh", "comment",
                 "meets_reset")
TIMING_MINIMUM = {"line_min": model.LINE_CLOCKS_MIN, "front_porch": model.FRONT_PORCH_MIN,
                  "hblank": model.HBLANK_MIN}
ANCHOR_BASES = ("clock", "in_frame", "out_frame", "active_line", "transform", "reset", "end")
BREAKS = ("G1", "G2", "G3", "G4", "G5", "G6", "G7", "G8")
FINAL_READS = ("STATUS", "OUT_FRAMES", "OUT_LINE", "RANGE_COUNT", "CTRL", "FRAME_SIZE",
               "MESH_ADDR", "IRQ_EN")


class CaseError(ValueError):
    pass


def parse_value(value, name):
    if isinstance(value, str):
        try:
            return int(value, 16)
        except ValueError:
            raise CaseError("%s is %r, it must be a number or a hex string" % (name, value))
    if isinstance(value, bool) or not isinstance(value, int):
        raise CaseError("%s is %r, it must be a number or a hex string" % (name, value))
    return value


def unknown_field(fields, known, where):
    unknown = sorted(set(fields) - set(known))
    if unknown:
        raise CaseError("unknown field %s in %s" % (unknown[0], where))


def load_case(path):
    try:
        with open(path) as handle:
            case = json.load(handle)
    except OSError as error:
        raise CaseError("cannot read the case: %s" % error.strerror)
    except json.JSONDecodeError as error:
        raise CaseError("not valid JSON at line %d: %s" % (error.lineno, error.msg))
    if not isinstance(case, dict):
        raise CaseError("the case is not a JSON object")
    unknown_field(case, CASE_FIELDS, "the case")
    case.setdefault("name", os.path.splitext(os.path.basename(path))[0])
    case.setdefault("build", "ppc4_r32_w1920")
    case.setdefault("seed", 1)
    if case["build"] not in model.BUILDS:
        raise CaseError("unknown build %s" % case["build"])
    if not isinstance(case.get("frames"), list) or not case["frames"]:
        raise CaseError("frames must be a list of at least one frame")
    unknown_field(case.get("timing", {}), TIMING_FIELDS, "timing")
    for k, frame in enumerate(case["frames"]):
        unknown_field(frame, FRAME_FIELDS, "frame %d" % k)
        unknown_field(frame.get("timing", {}), TIMING_FIELDS, "frame %d timing" % k)
        if frame.get("break") is not None and frame["break"] not in BREAKS:
            raise CaseError("frame %d break is %r, it must be one of %s"
                            % (k, frame["break"], ", ".join(BREAKS)))
    for k, access in enumerate(case.get("accesses", [])):
        unknown_field(access, ACCESS_FIELDS, "access %d" % k)
    return case


# images, meshes and poses

def image(spec, width, height, rng):
    kind = spec.get("kind", "random")
    ys, xs = np.mgrid[0:height, 0:width]
    if kind == "random":
        return rng.integers(0, 256, (height, width, 3), dtype=np.int64)
    if kind == "ramp":
        return np.stack([xs & 255, ys & 255, (xs + 3 * ys) & 255], axis=-1)
    if kind == "gradient":
        base = rng.integers(0, 256, 3)
        scale = rng.uniform(0.2, 1.5, 3)
        return np.stack([(base[c] + scale[c] * (xs if c != 1 else ys) + 0.3 * (xs + ys))
                         .astype(np.int64) % 256 for c in range(3)], axis=-1)
    if kind == "checker":
        size = int(spec.get("size", 8))
        cells = ((xs // size) + (ys // size)) & 1
        return np.stack([cells * 255, (1 - cells) * 200 + 20, (xs * 7 + ys * 13) & 255], axis=-1)
    if kind == "solid":
        color = parse_value(spec.get("color", "808080"), "image color")
        return np.broadcast_to(model.unpack(color), (height, width, 3)).copy()
    raise CaseError("unknown image kind %s" % kind)


def mesh_offsets(spec, build, rng):
    """DU and DV of every vertex and channel in 1/16 pixel, [row, column, channel]."""
    rows, columns = build.vertex_rows, build.vertex_columns
    kind = spec.get("kind", "zero")
    shape = (rows, columns, 3)
    ys = np.arange(rows)[:, None, None] * 32.0
    xs = np.arange(columns)[None, :, None] * 32.0
    if kind == "zero":
        du, dv = np.zeros(shape), np.zeros(shape)
    elif kind == "constant":
        du = np.broadcast_to(np.array(spec.get("du", [0, 0, 0]), dtype=float) * 16, shape)
        dv = np.broadcast_to(np.array(spec.get("dv", [0, 0, 0]), dtype=float) * 16, shape)
    elif kind == "random":
        amplitude = float(spec.get("amplitude", 1.0)) * 16
        du = rng.uniform(-amplitude, amplitude, shape)
        dv = rng.uniform(-amplitude, amplitude, shape)
    elif kind == "wave":
        # offsets A sin(2 pi x / L) along both axes, scaled per channel
        scale = np.array(spec.get("channel_scale", [1.0, 1.0, 1.0]))[None, None, :]
        au, lu = spec.get("u", [0, 1])
        av, lv = spec.get("v", [0, 1])
        phase = float(spec.get("phase", 0.0))
        du = 16 * au * scale * np.sin(2 * math.pi * (xs + ys * 0.25) / lu + phase)
        dv = 16 * av * scale * np.sin(2 * math.pi * (xs + ys * 0.5) / lv + phase)
    elif kind == "zigzag":
        # u and v alternate between +A and -A from one vertex column to the next
        sign = np.where(np.arange(columns) % 2 == 0, 1.0, -1.0)[None, :, None] * np.ones(shape)
        du = 16 * np.array(spec.get("u", [0.0, 0.0, 0.0]))[None, None, :] * sign
        dv = 16 * np.array(spec.get("v", [1.0, 1.0, 1.0]))[None, None, :] * sign
    elif kind == "sawtooth":
        # u runs at scale times the column and wraps inside the frame, so every cell but the
        # wrapping one reads source words at the full rate
        scale = float(spec.get("scale", 4.0))
        wrap = float(spec.get("wrap", 320))
        shift = np.array(spec.get("shift", [0.0, 0.0, 0.0]))[None, None, :]
        du = 16 * (np.mod(scale * xs + shift, wrap) - xs) * np.ones(shape)
        dv = np.zeros(shape)
    elif kind == "radial":
        # barrel distortion about the frame centre, k per channel, in pixels at the corner
        cx, cy = spec.get("center", [build.max_width / 2, build.max_height / 2])
        k = np.array(spec.get("k", [1.0, 1.0, 1.0]))[None, None, :]
        norm = cx * cx + cy * cy
        r2 = ((xs - cx) ** 2 + (ys - cy) ** 2) / norm
        du = 16 * k * r2 * (xs - cx) / math.sqrt(norm)
        dv = 16 * k * r2 * (ys - cy) / math.sqrt(norm)
    else:
        raise CaseError("unknown mesh kind %s" % kind)
    du = np.clip(np.round(du), -32768, 32767).astype(np.int64)
    dv = np.clip(np.round(dv), -32768, 32767).astype(np.int64)
    return du, dv


def mesh_words(du, dv):
    return (du & 0xFFFF) | (dv & 0xFFFF) << 16


def random_pose(spec, rng, size):
    """A pose drawn on the case seed: rotation, scale, translation and perspective."""
    width, height = size
    angle = float(spec.get("rotate", 0.5))
    scale = spec.get("scale", [0.9, 1.2])
    shift = float(spec.get("translate", 4.0))
    tilt = float(spec.get("perspective", 0.0))
    return {"center": [width / 2, height / 2], "rotate": float(rng.uniform(-angle, angle)),
            "scale": [float(rng.uniform(*scale)), float(rng.uniform(0.95, 1.05))],
            "translate": [float(rng.uniform(-shift, shift)), float(rng.uniform(-shift, shift))],
            "perspective": [float(rng.uniform(-tilt, tilt)), float(rng.uniform(-tilt, tilt))]}


def pose_coefficients(spec, rng=None, size=None):
    """Nine register values of a pose description."""
    if spec is None:
        return None
    if "random" in spec:
        spec = random_pose(spec["random"], rng, size)
    if "coefficients" in spec:
        values = [parse_value(v, "pose coefficient") for v in spec["coefficients"]]
        if len(values) != 9:
            raise CaseError("a pose has nine coefficients")
        return tuple(model.signed(v, 20) for v in values)
    matrix = np.eye(3)
    cx, cy = spec.get("center", [0.0, 0.0])
    to_center = np.array([[1, 0, cx], [0, 1, cy], [0, 0, 1.0]])
    from_center = np.array([[1, 0, -cx], [0, 1, -cy], [0, 0, 1.0]])
    step = np.eye(3)
    if "scale" in spec:
        sx, sy = spec["scale"]
        step = np.diag([sx, sy, 1.0]) @ step
    if "shear" in spec:
        # u gains shear[0] per line, v gains shear[1] per column
        step = np.array([[1, spec["shear"][0], 0], [spec["shear"][1], 1, 0], [0, 0, 1.0]]) @ step
    if "rotate" in spec:
        angle = math.radians(spec["rotate"])
        step = np.array([[math.cos(angle), -math.sin(angle), 0],
                         [math.sin(angle), math.cos(angle), 0], [0, 0, 1.0]]) @ step
    if "perspective" in spec:
        px, py = spec["perspective"]
        step = np.array([[1, 0, 0], [0, 1, 0], [px, py, 1.0]]) @ step
    matrix = to_center @ step @ from_center
    if "translate" in spec:
        tx, ty = spec["translate"]
        matrix = np.array([[1, 0, tx], [0, 1, ty], [0, 0, 1.0]]) @ matrix
    matrix = matrix / matrix[2, 2]
    flat = matrix.reshape(-1)
    values = [int(round(flat[k] * (1 << model.POSE_FRACTION[k]))) for k in range(9)]
    for k, delta in spec.get("adjust", {}).items():
        values[int(k[1]) * 3 + int(k[2])] += int(delta)
    for value in values:
        if not -(1 << 19) <= value < 1 << 19:
            raise CaseError("pose coefficient %d does not fit 20 bits" % value)
    return tuple(values)


# video timing

class Timeline:
    """Input lines of a case in stream order and the clocks the case refers to."""

    def __init__(self, case, build):
        self.case = case
        self.build = build
        self.ppc = build.pixels_per_clk
        timing = case.get("timing", {})
        widest = max(frame.get("width", 320) for frame in case["frames"])
        beats = -(-widest // self.ppc)
        self.base = {"line_clocks": max(model.LINE_CLOCKS_MIN, 40 + beats + 48), "hsync": 8,
                     "de_start": 40, "vsync_lines": 1, "back_lines": 2, "front_lines": 2,
                     "lead_lines": 2, "tail_lines": build.line_delay + 2}
        self.base.update(timing)
        pattern = self.base["line_clocks"]
        self.pattern = pattern if isinstance(pattern, list) else [pattern]
        self.lines = []
        self.frame_first = []
        self.active_lines = []
        self.rng = np.random.default_rng([int(case["seed"]), 0x7270])
        self.beats = []

    def length(self, index):
        return int(self.pattern[index % len(self.pattern)])

    def add(self, hs, vs, ds, de, vs_at=None, gap=(0, 0), length=None):
        index = len(self.lines)
        start = self.lines[-1][0] + self.lines[-1][1] if self.lines else 0
        length = self.length(index) if length is None else length
        self.lines.append([start, length, hs, vs, length if vs_at is None else vs_at, ds, de,
                           gap[0], gap[1]])
        return index

    def build_lines(self, images):
        base = self.base
        for _ in range(base["lead_lines"]):
            self.add(base["hsync"], 0, 0, 0)
        for k, frame in enumerate(self.case["frames"]):
            timing = dict(base)
            timing.update(frame.get("timing", {}))
            width, height = frame_size(self.build, frame)
            beats = -(-width // self.ppc)
            hs, ds = timing["hsync"], timing["de_start"]
            rule = frame.get("break")
            self.frame_first.append(len(self.lines))
            vsync_lines = [self.add(hs, 1, 0, 0) for _ in range(timing["vsync_lines"])]
            if rule == "G1":
                line = self.lines[vsync_lines[-1]]
                line[4] = line[1] // 2
            for _ in range(timing["back_lines"]):
                self.add(hs, 0, 0, 0)
            actives = []
            for y in range(height):
                if rule == "G7" and y == height - 1:
                    self.add(hs, 0, 0, 0)
                    continue
                index = self.add(hs, 0, ds, ds + beats)
                line = self.lines[index]
                if rule == "G2" and y == 0:
                    line[5], line[6] = hs - 1, hs - 1 + beats
                if rule == "G3" and y == height // 2:
                    line[6] += 1
                    line[7], line[8] = ds + 10, ds + 11
                if rule == "G5" and y == 3:
                    line[5], line[6] = line[1] - 1 - beats, line[1] - 1
                if rule == "G6" and y == 3:
                    line[5], line[6] = line[1] - 2 - beats, line[1] - 2
                if rule == "G6" and y == 4:
                    line[5], line[6] = 29, 29 + beats
                actives.append(index)
                pixels = np.zeros((beats * self.ppc,), dtype=np.int64)
                pixels[:width] = model.pack(images[k][y])
                pixels[width:] = self.rng.integers(0, 1 << 24, beats * self.ppc - width)
                self.beats.append(pixels.reshape(-1, self.ppc))
            self.active_lines.append(actives)
            porch = timing["front_lines"]
            clocks = timing.get("front_clocks")
            if clocks is None:
                clocks = []
            elif isinstance(clocks, int):
                clocks = [clocks] * porch
            if len(clocks) > porch:
                raise CaseError("frame %d gives %d front_clocks for %d front porch lines"
                                % (k, len(clocks), porch))
            for f in range(porch):
                length = None
                if f >= porch - len(clocks):
                    length = int(clocks[f - porch + len(clocks)])
                if rule == "G4" and f == porch - 1:
                    length = model.LINE_CLOCKS_MIN - 1
                self.add(hs, 0, 0, 0, length=length)
        for _ in range(base["tail_lines"]):
            self.add(base["hsync"], 0, 0, 0)

    def start(self, index):
        return self.lines[index][0]

    def out_start(self, index):
        return self.start(index + self.build.line_delay) + model.OUTPUT_DELAY

    @property
    def end(self):
        return self.lines[-1][0] + self.lines[-1][1]


def frame_size(build, frame):
    width = min(max(int(frame.get("width", 320)), model.MIN_WIDTH), build.max_width)
    height = min(max(int(frame.get("height", 40)), 1), build.max_height)
    return width, height


# APB placement

class Bus:
    """APB transfers, one at a time, each placed in the first free slot from its clock. A
    transfer that meets a reset completes in the second clock after it."""

    def __init__(self):
        self.transfers = []
        self.setups = []
        self.completes = []
        self.resets = []
        self.history = []

    @property
    def free(self):
        return self.completes[-1] + 1 if self.completes else 0

    def complete(self, setup, wait=0):
        for fall, rise in self.resets:
            if setup + 1 + wait >= fall and setup <= rise:
                return rise + 2 + wait
        return setup + 1 + wait

    def busy(self, setup, wait=0):
        index = bisect.bisect_right(self.setups, setup)
        if index and self.completes[index - 1] >= setup:
            return True
        return index < len(self.setups) and self.setups[index] <= self.complete(setup, wait)

    def place(self, access, write, addr, data, exact=False, deadline=None, what=""):
        """Place a transfer whose access phase is at access or the first free clock after."""
        setup = max(access - 1, 0)
        # a MESH_DATA read takes one wait state
        wait = 1 if not write and (addr & 0xFFC) == 0x48 else 0
        while self.busy(setup, wait):
            if exact:
                raise CaseError("%s: the bus is taken around clock %d, where the access is asked "
                                "for" % (what or "access", access))
            setup += 1
        if deadline is not None and self.complete(setup, wait) > deadline:
            raise CaseError("%s: the access phase falls in clock %d, after its deadline %d"
                            % (what, setup + 1, deadline))
        index = bisect.bisect_left(self.setups, setup)
        self.history.append(setup)
        self.setups.insert(index, setup)
        self.completes.insert(index, self.complete(setup, wait))
        self.transfers.insert(index, [setup, write, addr, data])
        return self.complete(setup, wait)


def register(name):
    if isinstance(name, int):
        return name
    if name in model.REGISTERS:
        return model.REGISTERS[name]
    try:
        return int(name, 16)
    except ValueError:
        raise CaseError("unknown register %s" % name)


class Generator:
    def __init__(self, case):
        self.case = case
        self.build = model.BUILDS[case["build"]]
        self.ppc = self.build.pixels_per_clk
        seed = int(case["seed"])
        rng = np.random.default_rng([seed, 0x696D])
        self.sizes = [frame_size(self.build, frame) for frame in case["frames"]]
        self.images = [image(frame.get("image", {"kind": "random"}), w, h, rng)
                       for frame, (w, h) in zip(case["frames"], self.sizes)]
        self.timeline = Timeline(case, self.build)
        self.timeline.build_lines(self.images)
        self.mesh_rng = np.random.default_rng([seed, 0x6D65])
        self.pose_rng = np.random.default_rng([seed, 0x706F])
        self.bus = Bus()
        self.resets = []
        self.placed = []

    # anchors

    def frame_vsync(self, k):
        return self.timeline.frame_first[k]

    def out_frame_start(self, k):
        return self.timeline.out_start(self.frame_vsync(k))

    def active_out(self, k, y):
        lines = self.timeline.active_lines[k]
        return self.timeline.out_start(lines[min(y, len(lines) - 1)])

    def transform_start(self, k, row):
        width, height = self.sizes[k]
        vsync = self.out_frame_start(k)
        if row == 0:
            return vsync + 1
        if row == 1:
            return vsync + 1 + 3 * model.frame_columns(width)
        return self.active_out(k, 32 * (row - 1) - 1) + 1

    def anchor(self, spec, what):
        if isinstance(spec, int):
            return spec
        if not isinstance(spec, dict):
            raise CaseError("%s: an anchor is a clock or an object" % what)
        bases = [name for name in ANCHOR_BASES if name in spec]
        if len(bases) != 1:
            raise CaseError("%s: an anchor names exactly one of %s" % (what, ", ".join(ANCHOR_BASES)))
        base = bases[0]
        try:
            offset = int(spec.get("offset", 0))
            line = int(spec.get("line", 0))
            frames = len(self.case["frames"])
            if base == "clock":
                clock = int(spec["clock"])
            elif base in ("in_frame", "out_frame"):
                k = int(spec[base])
                index = self.frame_vsync(k) + line if 0 <= k < frames else -1
                last = len(self.timeline.lines) - (self.build.line_delay if base == "out_frame"
                                                   else 0)
                if not 0 <= index < last or line < 0:
                    raise CaseError("%s: line %d of frame %s is not in the line stream"
                                    % (what, line, spec[base]))
                clock = self.timeline.start(index) if base == "in_frame" else \
                    self.timeline.out_start(index)
            elif base == "active_line":
                k, y = (int(v) for v in spec["active_line"])
                if not 0 <= k < frames or not 0 <= y < len(self.timeline.active_lines[k]) \
                        or self.timeline.active_lines[k][y] + self.build.line_delay \
                        >= len(self.timeline.lines):
                    raise CaseError("%s: active line %d of frame %d is not drawn" % (what, y, k))
                clock = self.active_out(k, y)
            elif base == "transform":
                k, row = (int(v) for v in spec["transform"])
                if not 0 <= k < frames or not 0 <= row <= -(-self.sizes[k][1] // model.CELL):
                    raise CaseError("%s: frame %d has no vertex row %d" % (what, k, row))
                clock = self.transform_start(k, row)
            elif base == "reset":
                index = int(spec["reset"])
                if not 0 <= index < len(self.resets):
                    raise CaseError("%s: reset %d is not placed before it" % (what, index))
                clock = self.resets[index][1] + 1
            else:
                clock = self.final_clock()
        except (KeyError, TypeError, ValueError) as error:
            if isinstance(error, CaseError):
                raise
            raise CaseError("%s: anchor %s does not parse" % (what, json.dumps(spec)))
        return clock + offset

    def final_clock(self):
        last = self.timeline.active_lines[-1]
        if not last:
            return self.out_frame_start(len(self.case["frames"]) - 1) + 64
        index = last[-1]
        return self.timeline.out_start(index) + self.timeline.lines[index][1] + 4

    # register programs

    def write(self, access, name, data, exact=False, deadline=None, what=""):
        return self.bus.place(access, 1, register(name), data & 0xFFFFFFFF, exact, deadline, what)

    def read(self, access, name, exact=False, what=""):
        return self.bus.place(access, 0, register(name), 0, exact, None, what)

    def load_mesh(self, access, spec, frames, what):
        du, dv = mesh_offsets(spec, self.build, self.mesh_rng)
        words = mesh_words(du, dv)
        width = max(w for w, _ in frames)
        height = max(h for _, h in frames)
        columns = model.frame_columns(width)
        rows = -(-height // model.CELL) + 1
        for row in range(rows):
            address = 3 * row * self.build.vertex_columns
            access = self.write(access, "MESH_ADDR", address, what=what) + 1
            for column in range(columns):
                for channel in range(3):
                    access = self.write(access, "MESH_DATA", int(words[row, column, channel]),
                                        what=what) + 1
        return access

    def pose_writes(self, access, pose, commit, exact=False, deadline=None, what=""):
        for k, value in enumerate(pose):
            access = self.write(access, "POSE%d" % k, value, exact and k == 0, None, what) + 1
        if commit:
            access = self.write(access, "COMMIT", 1, False, deadline, what) + 1
        return access

    def program(self):
        case = self.case
        frames = case["frames"]
        access = 1
        if frames[0].get("program", True) and self.sizes[0] != (self.build.max_width,
                                                                self.build.max_height):
            width, height = self.sizes[0]
            access = self.write(access, "FRAME_SIZE", width | height << 16,
                                deadline=self.timeline.start(self.frame_vsync(0)),
                                what="frame 0 FRAME_SIZE") + 1
        if "mesh" in case:
            access = self.load_mesh(access, case["mesh"], self.sizes, "vertex table load")
        previous = None
        for k, frame in enumerate(frames):
            width, height = self.sizes[k]
            vsync_in = self.timeline.start(self.frame_vsync(k))
            vsync_out = self.out_frame_start(k)
            after_reset = [rise + 4 for fall, rise in self.resets
                           if (previous is None or previous["vsync_in"] < fall) and fall < vsync_in]
            fresh = previous is None or bool(after_reset)
            if after_reset:
                access = max(access, max(after_reset))
            if not frame.get("program", True):
                previous = {"vsync_in": vsync_in, "size": (width, height), "pose": None,
                            "last_out": self.active_out(k, height - 1)}
                continue

            # frame size, taken at the input VSYNC of the frame
            if k and (fresh and (width, height) != (self.build.max_width, self.build.max_height)
                      or not fresh and (width, height) != previous["size"]):
                earliest = previous["vsync_in"] + 2 if previous and not after_reset else access
                access = self.write(max(access, earliest), "FRAME_SIZE", width | height << 16,
                                    deadline=vsync_in, what="frame %d FRAME_SIZE" % k) + 1

            # vertex table of this frame, while the output is disabled
            if "mesh" in frame:
                if previous and previous.get("enable"):
                    raise CaseError("frame %d loads the vertex table after an enabled frame" % k)
                earliest = self.out_frame_start(k - 1) + 2 if k else access
                access = self.load_mesh(max(access, earliest), frame["mesh"], [(width, height)],
                                        "frame %d vertex table" % k)

            # settings and pose, after the last transform start of the frame before
            earliest = previous["last_out"] + 2 if previous and not after_reset else access
            access = max(access, earliest)
            deadline = vsync_out - 1
            what = "frame %d settings" % k
            enable, band = int(frame.get("enable", 0)), int(frame.get("band", 0))
            fill = parse_value(frame.get("fill", "000000"), "fill")
            pose = pose_coefficients(frame.get("pose", {}), self.pose_rng, (width, height))
            access = self.write(access, "CTRL", enable | band << 1, deadline=deadline,
                                what=what) + 1
            access = self.write(access, "FILL", fill, deadline=deadline, what=what) + 1
            if pose is not None and (fresh or pose != previous.get("pose")):
                access = self.pose_writes(access, pose, True, deadline=deadline, what=what)
            previous = {"vsync_in": vsync_in, "size": (width, height),
                        "pose": pose if pose is not None else (previous or {}).get("pose"),
                        "enable": enable, "last_out": self.active_out(k, height - 1)}

    def extra(self, exact_only):
        for k, spec in enumerate(self.case.get("accesses", [])):
            exact = bool(spec.get("exact", False))
            if exact != exact_only:
                continue
            what = "access %d" % k
            if "at" not in spec:
                raise CaseError("%s has no anchor" % what)
            access = self.anchor(spec["at"], what)
            mark = len(self.bus.history)
            self.placed.append((k, spec, access, mark))
            if "pose" in spec:
                pose = pose_coefficients(spec["pose"])
                self.pose_writes(access, pose, bool(spec.get("commit", False)), exact, None, what)
            elif "commit" in spec:
                self.write(access, "COMMIT", int(spec["commit"]), exact, None, what)
            elif "write" in spec:
                self.write(access, spec["write"], parse_value(spec.get("data", 0), what), exact,
                           None, what)
            elif "read" in spec:
                self.read(access, spec["read"], exact, what)
            elif "mesh" in spec:
                self.load_mesh(access, spec["mesh"], self.sizes, what)
            else:
                raise CaseError("%s is neither a read, a write, a pose nor a commit" % what)

    def place_resets(self):
        for k, spec in enumerate(self.case.get("resets", [])):
            what = "reset %d" % k
            clocks = int(spec.get("clocks", 3))
            if "fall" in spec and "rise" in spec:
                fall, rise = self.anchor(spec["fall"], what), self.anchor(spec["rise"], what)
            elif "rise" in spec:
                rise = self.anchor(spec["rise"], what)
                fall = rise - clocks
            else:
                fall = self.anchor(spec["fall"], what)
                rise = fall + clocks
            if fall < 1 or rise <= fall:
                raise CaseError("%s must fall after clock 0 and rise after it falls" % what)
            if self.resets and fall <= self.resets[-1][1]:
                raise CaseError("%s falls in clock %d, not after reset %d rises" % (what, fall, k - 1))
            if rise + 2 >= self.timeline.end:
                raise CaseError("%s rises in clock %d, after the last input line" % (what, rise))
            self.resets.append((fall, rise))
        self.bus.resets = self.resets

    def generate(self):
        self.place_resets()
        self.extra(True)
        self.program()
        self.extra(False)
        self.check_bus()
        if self.case.get("final_reads", True):
            access = max(self.final_clock(), self.bus.free + 1)
            for name in FINAL_READS:
                access = self.read(access, name) + 1
        clocks = max(self.timeline.end, self.bus.free + 4)
        beats = np.concatenate(self.timeline.beats) if self.timeline.beats else \
            np.zeros((0, self.ppc), dtype=np.int64)
        self.stimulus = model.Stimulus(self.build, clocks, [tuple(line) for line in
                                                            self.timeline.lines],
                                       beats, self.resets, [tuple(t) for t in self.bus.transfers])
        return self.stimulus

    def check_bus(self):
        previous = -1
        for (setup, _, addr, _), complete in zip(self.bus.transfers, self.bus.completes):
            if setup <= previous:
                raise CaseError("two transfers meet at clock %d (PADDR %03x); move one" %
                                (setup, addr))
            previous = complete


def check_timing(k, spec, frame):
    for name, wanted in spec.items():
        if name not in ("line_min", "front_porch", "hblank", "vblank"):
            raise CaseError("frame %d expect_timing has no field %s" % (k, name))
        if wanted == "min":
            wanted = model.vblank_min(frame.width) if name == "vblank" else TIMING_MINIMUM[name]
        if frame.timing.get(name) != wanted:
            raise CaseError("frame %d has %s %s, the case expects %s"
                            % (k, name, frame.timing.get(name), wanted))


def check_placement(case, generator, result, by_start):
    """Every access placed against an event lands in that event's clock."""
    output_starts = {frame.start for frame in result.output_frames}
    input_starts = {int(start) for epoch in result.epoch_list for start in epoch.frame_starts}
    for k, spec, clock, _ in generator.placed:
        anchor = spec["at"]
        if not spec.get("exact") or not isinstance(anchor, dict):
            continue
        base = clock - int(anchor.get("offset", 0))
        if "transform" in anchor:
            frame_index, row = (int(v) for v in anchor["transform"])
            frame = by_start.get(generator.timeline.start(generator.frame_vsync(frame_index)))
            started = frame.row_starts.get(row) if frame is not None else None
            if started is None or started[0] != base:
                raise CaseError("access %d is placed at the transform start of vertex row %d of "
                                "frame %d in clock %d, where the model starts %s" % (
                                    k, row, frame_index, base,
                                    "no row" if started is None else "it in clock %d" % started[0]))
        if "out_frame" in anchor and int(anchor.get("line", 0)) == 0 and base not in output_starts:
            raise CaseError("access %d is placed at an output VSYNC in clock %d, where the model "
                            "has none" % (k, base))
    by_setup = {transfer.setup: transfer for transfer in result.transfers}
    for k, spec, clock, mark in generator.placed:
        if "meets_reset" not in spec:
            continue
        index = int(spec["meets_reset"])
        transfer = by_setup.get(generator.bus.history[mark]) if mark < len(generator.bus.history) \
            else None
        if not 0 <= index < len(generator.resets) or transfer is None \
                or transfer.meets_reset != generator.resets[index] \
                or not generator.resets[index][0] <= transfer.setup:
            raise CaseError("access %d does not have its setup phase in reset %d" % (k, index))
    for pair in case.get("same_clock", []):
        if not isinstance(pair, list) or len(pair) != 2:
            raise CaseError("same_clock takes pairs of anchors")
        clocks = [generator.anchor(anchor, "same_clock") for anchor in pair]
        if clocks[0] != clocks[1]:
            raise CaseError("same_clock: %s is clock %d and %s clock %d"
                            % (json.dumps(pair[0]), clocks[0], json.dumps(pair[1]), clocks[1]))
        for anchor, clock in zip(pair, clocks):
            if isinstance(anchor, dict) and int(anchor.get("line", 0)) == 0 \
                    and "offset" not in anchor:
                if "out_frame" in anchor and clock not in output_starts:
                    raise CaseError("same_clock: the model has no output VSYNC in clock %d" % clock)
                if "in_frame" in anchor and clock not in input_starts:
                    raise CaseError("same_clock: the model has no input VSYNC in clock %d" % clock)


def check_expectations(case, generator, result):
    by_start = {}
    for frame in result.output_frames:
        epoch = result.epoch_list[frame.epoch]
        by_start.setdefault(int(epoch.frame_starts[frame.input_frame]), frame)
    check_placement(case, generator, result, by_start)
    for k, spec in enumerate(case["frames"]):
        frame = by_start.get(generator.timeline.start(generator.frame_vsync(k)))
        if frame is None:
            if any(name in spec for name in ("expect_limits", "expect_steps", "expect_timing")):
                raise CaseError("frame %d has expect fields but is never drawn" % k)
            continue
        if "expect_timing" in spec:
            check_timing(k, spec["expect_timing"], frame)
        rule = spec.get("break")
        if rule and rule not in frame.geometry:
            raise CaseError("frame %d breaks %s but the model finds %s" %
                            (k, rule, ", ".join(frame.geometry) or "no rule broken"))
        if not rule and frame.geometry:
            raise CaseError("frame %d unexpectedly breaks %s" % (k, ", ".join(frame.geometry)))
        if "expect_limits" in spec and bool(spec["expect_limits"]) != frame.limits:
            raise CaseError("frame %d is %s the geometry limits (%s), the case expects otherwise"
                            % (k, "within" if frame.limits else "outside", frame.limit_detail))
        if "expect_steps" in spec and list(spec["expect_steps"]) != list(frame.steps):
            raise CaseError("frame %d has source steps %s, the case expects %s"
                            % (k, list(frame.steps), spec["expect_steps"]))


def write_lines(path, lines):
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
        if lines:
            handle.write("\n")


def beat_lines(beats, ppc):
    beats = np.asarray(beats, dtype=np.int64)
    return ["".join("%06x" % int(beats[b, lane]) for lane in range(ppc - 1, -1, -1))
            for b in range(beats.shape[0])]


def expand(case):
    generator = Generator(case)
    stimulus = generator.generate()
    result = model.simulate(stimulus)
    check_expectations(case, generator, result)
    return generator, stimulus, result


def write_case(case, outdir):
    generator, stimulus, result = expand(case)
    build = stimulus.build
    ppc = build.pixels_per_clk
    os.makedirs(outdir, exist_ok=True)
    write_lines(os.path.join(outdir, "video_in.txt"),
                [" ".join(str(int(v)) for v in line) for line in stimulus.lines])
    write_lines(os.path.join(outdir, "video_in.hex"), beat_lines(stimulus.beats, ppc))
    write_lines(os.path.join(outdir, "reset.txt"),
                ["%d %d" % reset for reset in stimulus.resets])
    write_lines(os.path.join(outdir, "apb.txt"),
                ["%d %d %03x %08x" % tuple(t) for t in stimulus.transfers])
    write_lines(os.path.join(outdir, "apb_expect.txt"),
                ["%d %d %08x %08x" % (t.complete, t.slverr, t.rdata & t.mask if t.mask else 0,
                                      t.mask if not t.write else 0) for t in result.transfers])
    write_lines(os.path.join(outdir, "video_out.txt"),
                ["%d %d %d %d %d %d %d" % record for record in result.records])
    write_lines(os.path.join(outdir, "video_out.hex"), beat_lines(result.out_beats, ppc))
    write_lines(os.path.join(outdir, "irq.txt"), ["%d %s" % run for run in result.irq])
    write_lines(os.path.join(outdir, "limits.txt"), ["%d %d" % span for span in result.limit_spans])
    args = ["+case=%s" % case["name"], "+build=%s" % build.name, "+seed=%d" % int(case["seed"]),
            "+ppc=%d" % ppc, "+max_width=%d" % build.max_width,
            "+max_height=%d" % build.max_height, "+ring_lines=%d" % build.ring_lines,
            "+clocks=%d" % stimulus.clocks, "+in_lines=%d" % len(stimulus.lines),
            "+in_beats=%d" % len(stimulus.beats), "+transfers=%d" % len(stimulus.transfers),
            "+resets=%d" % len(stimulus.resets)]
    write_lines(os.path.join(outdir, "args.txt"), args)
    expect = ["+out_records=%d" % len(result.records), "+out_beats=%d" % len(result.out_beats),
              "+irq_records=%d" % len(result.irq), "+limit_records=%d" % len(result.limit_spans)]
    write_lines(os.path.join(outdir, "expect.txt"), expect)
    return generator, stimulus, result


def summary(case, stimulus, result):
    lines = ["%s: build %s, %d clocks, %d input lines, %d transfers, %d resets"
             % (case["name"], stimulus.build.name, stimulus.clocks, len(stimulus.lines),
                len(stimulus.transfers), len(stimulus.resets))]
    for frame in result.output_frames:
        lines.append("  output frame at %d: %dx%d enable %d band %d, %s, %s, steps %s, "
                     "range %d, window %d, error %.4f" % (
                         frame.start, frame.width, frame.height, frame.enable, frame.band,
                         "geometry " + ",".join(frame.geometry) if frame.geometry else "timing ok",
                         "within limits" if frame.limits else "outside limits (%s)"
                         % frame.limit_detail, list(frame.steps), frame.range_pixels,
                         frame.window_pixels, frame.error))
    checked = sum(1 for record in result.records if record[6] == 1)
    lines.append("  %d output records, %d checked lines, %d checked beats, %d irq records"
                 % (len(result.records), checked, len(result.out_beats), len(result.irq)))
    return lines


def case_paths():
    return sorted(os.path.join(CASE_DIR, name) for name in os.listdir(CASE_DIR)
                  if name.endswith(".json"))


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", nargs="?", help="case description (JSON)")
    parser.add_argument("outdir", nargs="?", help="output folder")
    parser.add_argument("--list", action="store_true", help="print every case and its build")
    parser.add_argument("--all", metavar="ROOT", help="expand every case into ROOT/<case>")
    options = parser.parse_args(argv)
    path = options.case
    try:
        if options.list:
            for path in case_paths():
                case = load_case(path)
                print(case["name"], case["build"])
            return 0
        if options.all:
            for path in case_paths():
                case = load_case(path)
                _, stimulus, result = write_case(case, os.path.join(options.all, case["name"]))
                print("\n".join(summary(case, stimulus, result)))
            return 0
        if not options.case or not options.outdir:
            parser.error("a case and an output folder are needed")
        case = load_case(options.case)
        _, stimulus, result = write_case(case, options.outdir)
        print("\n".join(summary(case, stimulus, result)))
    except (CaseError, model.ModelError) as error:
        print("%s: refused: %s" % (path, error), file=sys.stderr)
        return 2
    except (KeyError, IndexError, TypeError, ValueError) as error:
        print("%s: refused: a field does not parse (%s: %s)" % (path, type(error).__name__, error),
              file=sys.stderr)
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main())
