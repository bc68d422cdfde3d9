#!/usr/bin/env python3
"""Expand a test case description into the testbench's stimulus and expected files."""

import argparse
import json
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gfbc_model as model  # noqa: E402
import images  # noqa: E402

CASE_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")

TIMING_DEFAULTS = {"h_blank": 24, "v_front": 1, "v_sync": 2, "v_back": 2, "de_gaps": 0.0,
                   "mode": "serial", "scan_lag_lines": 8}

FRAME_DEFAULTS = {"width": 64, "height": 16, "window": [0, 1023, 0, 1023], "fill": "000000",
                  "in_enable": 1, "scan_enable": 1, "commit": "now", "image": {"kind": "random"}}

# optional per-frame integers passed to the testbench unchanged
FRAME_OPTIONS = ("program_line", "reset_after_writes", "scan_reset_line", "in_lines", "in_beats",
                 "input_run", "commit_at_vsync", "scan_check", "reset_all", "scan_reset_after_reads",
                 "in_stall_line", "in_stall_clocks", "scan_stall_line", "scan_stall_clocks",
                 "stray_win_x0", "stray_win_x1", "commit_at_scan_vsync", "stray_vsync",
                 "stray_fill", "scan_cut_row", "reset_clocks", "reset_at_start", "vsync_in_reset",
                 "apb_setup_in_reset", "early_start", "status_clear_bit", "status_clear_clock",
                 "scan_repeat", "vsync_pulses")

# optional per-frame line lengths, [period, beats] pairs over the active line periods of the input
# or the scan frame, passed to the testbench as "period:beats,..."
LINE_OPTIONS = ("line_beats", "scan_line_beats")

# frame options that change the register sequence and need serial mode
SERIAL_OPTIONS = ("program_line", "reset_after_writes", "scan_reset_line", "input_run",
                  "commit_at_vsync", "reset_all", "scan_reset_after_reads", "in_stall_line",
                  "scan_stall_line", "commit_at_scan_vsync", "stray_vsync", "scan_cut_row",
                  "reset_clocks", "reset_at_start", "vsync_in_reset", "apb_setup_in_reset",
                  "early_start", "status_clear_bit", "status_clear_clock", "scan_repeat",
                  "vsync_pulses") + LINE_OPTIONS

# frame options that leave the APB port to a status clear placed in the frame
CLEAR_COMPANIONS = ("status_clear_bit", "status_clear_clock", "in_stall_line", "in_stall_clocks",
                    "scan_stall_line", "scan_stall_clocks", "in_lines", "in_beats", "scan_check")

# optional timing values passed to the testbench unchanged
TIMING_OPTIONS = ("scan_extra_beats", "scan_extra_lines", "watchdog", "scan_lag_clocks")

CASE_FIELDS = ("name", "build", "seed", "memory", "timing", "frames", "checks", "expect", "long",
               "reset_access")
MEMORY_FIELDS = ("ready", "init")
TIMING_FIELDS = tuple(TIMING_DEFAULTS) + TIMING_OPTIONS + ("scan_gaps", "phase")
FRAME_FIELDS = tuple(FRAME_DEFAULTS) + FRAME_OPTIONS + LINE_OPTIONS
CHECKS = ("blocks", "latency_rule", "registers", "commit_phase")
EXPECT_FIELDS = ("overruns", "underruns", "geometry")
IMAGE_KINDS = ("solid", "gradient", "noise", "text", "ui", "random", "flat_blocks", "two_level",
               "low_amplitude", "two_centroids", "blocks", "special", "mosaic", "gradient_stops",
               "text_aa", "ui_cards")

# testbench limits: frames it holds, and reads a scan cut is placed before the end of its row
MAX_FRAMES = 64
CUT_LEAD = 4


class CaseError(ValueError):
    pass


def load_case(path):
    try:
        with open(path) as handle:
            case = json.load(handle)
    except OSError as error:
        raise CaseError("cannot read the case: %s" % error.strerror)
    except json.JSONDecodeError as error:
        raise CaseError("not valid JSON at line %d: %s" % (error.lineno, error.msg))
    check_fields(case)
    case.setdefault("name", os.path.splitext(os.path.basename(path))[0])
    case.setdefault("build", "ppc4_i1")
    case.setdefault("seed", 1)
    memory = {"ready": "always", "init": "zero"}
    memory.update(case.get("memory", {}))
    case["memory"] = memory
    timing = dict(TIMING_DEFAULTS)
    timing.update(case.get("timing", {}))
    case["timing"] = timing
    frames = []
    for frame in case["frames"]:
        full = dict(FRAME_DEFAULTS)
        full.update(frame)
        frames.append(full)
    case["frames"] = frames
    if case["build"] not in model.BUILDS:
        raise CaseError("unknown build " + case["build"])
    return case


def count(value, name, low=0, high=None):
    """A whole number in range, the only kind of value the testbench's plusargs carry."""
    if isinstance(value, bool):
        value = int(value)
    if not isinstance(value, int) or value < low or (high is not None and value > high):
        limit = "at least %d" % low if high is None else "%d to %d" % (low, high)
        raise CaseError("%s is %r, it must be a whole number %s" % (name, value, limit))
    return value


def fraction(value, name):
    if isinstance(value, bool) or not isinstance(value, (int, float)) or not 0 <= value <= 1:
        raise CaseError("%s is %r, it must be a fraction from 0 to 1" % (name, value))


def unknown_field(fields, known, where):
    unknown = sorted(set(fields) - set(known))
    if unknown:
        raise CaseError("unknown field %s in %s" % (unknown[0], where))


def check_ready(ready, frames):
    if ready in ("always", "one_in_eight"):
        return
    match = re.fullmatch(r"random_(\d+(\.\d*)?|\.\d+)", ready)
    if match:
        fraction(float(match.group(1)), "memory.ready probability")
        return
    match = re.fullmatch(r"stall_(\d+)_(\d+)", ready)
    if match:
        count(int(match.group(2)), "memory.ready stall length", 1)
        return
    match = re.fullmatch(r"stall_scan_(\d+)_(\d+)_(\d+)", ready)
    if match:
        count(int(match.group(1)), "memory.ready stall frame", 0, frames - 1)
        count(int(match.group(3)), "memory.ready stall length", 1)
        return
    raise CaseError("unknown memory.ready %s" % ready)


def check_fields(case):
    """Reject fields and values that the registers or the testbench cannot carry."""
    if not isinstance(case, dict):
        raise CaseError("the case is not a JSON object")
    unknown_field(case, CASE_FIELDS, "the case")
    frames = case.get("frames")
    if not isinstance(frames, list) or not 1 <= len(frames) <= MAX_FRAMES:
        raise CaseError("frames must be a list of 1 to %d frames" % MAX_FRAMES)
    count(case.get("seed", 1), "seed", 1, 0xFFFFFFFF)
    if case.get("reset_access", "read") not in ("read", "write"):
        raise CaseError("reset_access is %r, it must be read or write" % case["reset_access"])

    memory = case.get("memory", {})
    unknown_field(memory, MEMORY_FIELDS, "memory")
    check_ready(str(memory.get("ready", "always")), len(frames))
    if memory.get("init", "zero") not in ("zero", "random"):
        raise CaseError("memory.init is %r, it must be zero or random" % memory["init"])

    timing = case.get("timing", {})
    unknown_field(timing, TIMING_FIELDS, "timing")
    for name, low in (("h_blank", 1), ("v_sync", 1), ("v_back", 0), ("v_front", 0),
                      ("scan_lag_lines", 0), ("scan_extra_beats", 0), ("scan_extra_lines", 0),
                      ("watchdog", 0), ("scan_lag_clocks", 0)):
        if name in timing:
            count(timing[name], "timing." + name, low)
    for name in ("de_gaps", "scan_gaps"):
        if name in timing:
            fraction(timing[name], "timing." + name)
    if timing.get("mode", "serial") not in ("serial", "coherent"):
        raise CaseError("timing.mode is %r, it must be serial or coherent" % timing["mode"])
    if timing.get("phase", "coherent") not in ("coherent", "free"):
        raise CaseError("timing.phase is %r, it must be coherent or free" % timing["phase"])

    checks = case.get("checks", [])
    if not isinstance(checks, list) or any(name not in CHECKS for name in checks):
        raise CaseError("checks must be a list drawn from %s" % ", ".join(CHECKS))
    expect = case.get("expect", {})
    unknown_field(expect, EXPECT_FIELDS, "expect")
    for name, value in expect.items():
        if value != "counted" or name == "geometry":
            count(value, "expect." + name, 0, 1 if name == "geometry" else 0xFFFF)

    for k, frame in enumerate(frames):
        where = "frame %d" % k
        if not isinstance(frame, dict):
            raise CaseError("%s is not a JSON object" % where)
        unknown_field(frame, FRAME_FIELDS, where)
        for name in ("width", "height"):
            if name in frame:
                count(frame[name], "%s %s (FRAME_SIZE holds 12 bits)" % (where, name), 0, 4095)
        window = frame.get("window", [0, 1023, 0, 1023])
        if not isinstance(window, list) or len(window) != 4:
            raise CaseError("%s window must be [X0, X1, Y0, Y1]" % where)
        for value in window:
            count(value, "%s window value (WIN_X and WIN_Y hold 10 bits)" % where, 0, 1023)
        if not re.fullmatch(r"[0-9a-fA-F]{1,6}", str(frame.get("fill", "0"))):
            raise CaseError("%s fill is %r, it must be up to 6 hex digits" % (where, frame["fill"]))
        for name in ("in_enable", "scan_enable"):
            count(frame.get(name, 1), "%s %s" % (where, name), 0, 1)
        for name in FRAME_OPTIONS:
            if name in frame:
                count(frame[name], "%s %s" % (where, name), 0, 0xFFFFFF if name == "stray_fill"
                      else None)
        for name in LINE_OPTIONS:
            if name in frame:
                line_lengths(frame, name, where)
        image = frame.get("image", {"kind": "random"})
        if not isinstance(image, dict) or image.get("kind", "random") not in IMAGE_KINDS:
            raise CaseError("%s image must name a kind from %s" % (where, ", ".join(IMAGE_KINDS)))
        if image.get("kind") == "blocks" and "blocks" not in image:
            raise CaseError("%s image of kind blocks has no blocks" % where)


def line_lengths(frame, name, where="frame"):
    """Beats of single line periods, as a dictionary from period to beats."""
    pairs = frame.get(name, [])
    if not isinstance(pairs, list) or not all(isinstance(pair, list) and len(pair) == 2
                                              for pair in pairs):
        raise CaseError("%s %s must be a list of [period, beats] pairs" % (where, name))
    lengths = {}
    for period, beats in pairs:
        count(period, "%s %s period" % (where, name), 0, 4095)
        count(beats, "%s %s beats" % (where, name), 0, 0xFFFF)
        if int(period) in lengths:
            raise CaseError("%s %s gives period %d twice" % (where, name, int(period)))
        lengths[int(period)] = int(beats)
    return lengths


def line_plusarg(lengths):
    return ",".join("%d:%d" % (period, lengths[period]) for period in sorted(lengths))


def frame_settings(build, frame):
    return model.register_settings(build, frame["in_enable"], frame["scan_enable"], frame["width"],
                                   frame["height"], frame["window"], int(frame["fill"], 16))


def initial_memory(build, case):
    if case["memory"]["init"] != "random":
        return None
    rng = np.random.default_rng([int(case["seed"]), 0x6D656D])
    return rng.integers(0, 256, (build.pitch * build.rows, model.WORD_BYTES), dtype=np.uint8)


def input_lines(build, frame):
    """Active lines and beats per line that the testbench drives for a frame."""
    if not input_runs(frame):
        return 0, 0
    width, height = model.clamp_size(build, frame["width"], frame["height"])
    lines = int(frame.get("in_lines", height))
    beats = int(frame.get("in_beats", -(-width // build.pixels_per_clk)))
    return (lines, beats) if beats > 0 else (0, 0)


def check_sequence(case):
    serial = case["timing"]["mode"] == "serial"
    frames = case["frames"]
    build = model.BUILDS[case["build"]]
    ready = case["memory"]["ready"]
    for k, frame in enumerate(frames):
        lines, _ = input_lines(build, frame)
        if "program_line" in frame and k > 0:
            before, _ = input_lines(build, frames[k - 1])
            if int(frame["program_line"]) >= before or frames[k - 1].get("reset_all"):
                raise CaseError("frame %d: the registers are written in line %d of frame %d, which "
                                "sends %d input lines%s" % (k, int(frame["program_line"]), k - 1,
                                                           before, " and is cut by a reset"
                                                           if frames[k - 1].get("reset_all") else ""))
        if "in_stall_line" in frame and int(frame["in_stall_line"]) >= lines:
            raise CaseError("frame %d: in_stall_line %d, but the frame sends %d input lines"
                            % (k, int(frame["in_stall_line"]), lines))
        if "reset_clocks" in frame and ("reset_after_writes" not in frame
                                        and "scan_reset_line" not in frame
                                        or int(frame["reset_clocks"]) < 1):
            raise CaseError("frame %d: reset_clocks is 1 or more and needs reset_after_writes or "
                            "scan_reset_line" % k)
        if int(frame.get("vsync_in_reset", 0)) > 2:
            raise CaseError("frame %d: vsync_in_reset is 1 (a VSYNC in the last clock of reset) or 2 "
                            "(held high into the first clock after it)" % k)
        if (frame.get("vsync_in_reset") or frame.get("apb_setup_in_reset")) \
                and not frame.get("reset_at_start"):
            raise CaseError("frame %d: vsync_in_reset and apb_setup_in_reset need reset_at_start" % k)
        if frame.get("reset_at_start"):
            if frame["commit"] != "none" or not input_runs(frame) or frame.get("reset_all") \
                    or frame.get("stray_vsync") or "stray_win_x0" in frame:
                raise CaseError("frame %d: a frame started by a reset needs an input frame, no "
                                "commit of its own (the reset clears it) and no stray writes" % k)
            if k + 1 < len(frames) and frames[k + 1].get("commit_at_vsync"):
                raise CaseError("frame %d: commit_at_vsync meets the accesses after the reset"
                                % (k + 1))
        if "scan_cut_row" in frame and ready != "always" and not ready.startswith("stall_scan_"):
            raise CaseError("frame %d: a scan cut needs ready held" % k)
        if frame["commit"] not in ("now", "linked", "both", "none"):
            raise CaseError("frame %d: unknown commit %s" % (k, frame["commit"]))
        special = [name for name in SERIAL_OPTIONS if name in frame]
        if special and not serial:
            raise CaseError("frame %d: %s needs serial mode" % (k, special[0]))
        if "program_line" in frame and k == 0:
            raise CaseError("frame 0 cannot be programmed during a frame before it")
        if "reset_after_writes" in frame and k + 1 < len(frames) and "program_line" in frames[k + 1]:
            raise CaseError("frame %d: a reset and the next frame's programming meet" % k)
        if frame.get("commit_at_vsync"):
            if k == 0 or not input_runs(frames[k - 1]) or "program_line" in frame:
                raise CaseError("frame %d: commit_at_vsync needs an input frame before it" % k)
            if frame["commit"] == "none":
                raise CaseError("frame %d: commit_at_vsync needs a commit" % k)
        if frame.get("commit_at_scan_vsync"):
            if k == 0 or frame["commit"] == "none" or "program_line" in frame \
                    or frame.get("commit_at_vsync"):
                raise CaseError("frame %d: commit_at_scan_vsync needs a commit of its own and a "
                                "frame before it" % k)
            if "scan_cut_row" in frames[k - 1] or frames[k - 1].get("stray_vsync"):
                raise CaseError("frame %d: the scan VSYNC before it has another use" % k)
        if frame.get("stray_vsync") and (k + 1 < len(frames) and frames[k + 1].get("commit_at_vsync")
                                         or "stray_win_x0" not in frame or "stray_fill" not in frame):
            raise CaseError("frame %d: stray_vsync needs stray_win_x0 and stray_fill and the "
                            "input VSYNC to itself" % k)
        if "scan_cut_row" in frame and int(frame["scan_cut_row"]) < 1:
            raise CaseError("frame %d: a cut in row 0 meets the fetch of row 1" % k)
        if frame.get("reset_all") and (not input_runs(frame) or k + 1 == len(frames)
                                       or frames[k + 1]["commit"] == "none"):
            raise CaseError("frame %d: reset_all needs an input frame and a committed frame after it"
                            % k)
        check_line_options(case, frames, k)
        check_status_clear(frames, k)


def check_line_options(case, frames, k):
    """Line lengths, repeated scan frames and lone VSYNCs, each against the options that meet it."""
    frame = frames[k]
    upcoming = frames[k + 1] if k + 1 < len(frames) else {}
    if "line_beats" in frame:
        cut = [name for name in ("reset_after_writes", "reset_all") if name in frame]
        if int(frame.get("vsync_in_reset", 0)) == 1:
            cut.append("vsync_in_reset")
        if cut:
            raise CaseError("frame %d: line_beats meets %s, which cuts the frame short" % (k, cut[0]))
        if int(case["timing"]["v_front"]) < 1:
            raise CaseError("frame %d: line_beats needs timing.v_front of 1 or more, so that the "
                            "last line ends at an HSYNC before the next frame" % k)
        lines = int(frame.get("in_lines", frame["height"])) if input_runs(frame) else 0
        beyond = [period for period in line_lengths(frame, "line_beats") if period >= lines]
        if beyond:
            raise CaseError("frame %d: line_beats period %d, but the frame sends %d line periods"
                            % (k, beyond[0], lines))
    if frame.get("scan_repeat"):
        meets = "scan_cut_row" in frame or "scan_reset_line" in frame \
            or "scan_reset_after_reads" in frame or frame.get("stray_vsync") or frame.get("reset_all")
        if meets or upcoming.get("commit_at_scan_vsync"):
            raise CaseError("frame %d: scan_repeat needs the scan VSYNCs of the frame to itself"
                            % k)
    if frame.get("vsync_pulses") and (frame.get("reset_all") or "program_line" in upcoming
                                      or upcoming.get("commit_at_vsync")
                                      or upcoming.get("commit_at_scan_vsync")):
        raise CaseError("frame %d: vsync_pulses needs the end of the frame to itself" % k)


def check_status_clear(frames, k):
    """A status clear finds its frame by counting the frames each source has run, and measures
    the event clock in an earlier frame of the same stimulus."""
    frame = frames[k]
    if "status_clear_clock" in frame and "status_clear_bit" not in frame:
        raise CaseError("frame %d: status_clear_clock needs status_clear_bit" % k)
    if "status_clear_bit" not in frame:
        return
    bit = int(frame["status_clear_bit"])
    clock = int(frame.get("status_clear_clock", 0))
    if bit > 2 or clock > 3:
        raise CaseError("frame %d: status_clear_bit is 0 to 2 and status_clear_clock 0 to 3" % k)
    if clock and not any(int(before.get("status_clear_bit", -1)) == bit
                         and not int(before.get("status_clear_clock", 0)) for before in frames[:k]):
        raise CaseError("frame %d: no frame before it measures the event of STATUS bit %d" % (k, bit))
    if any(not input_runs(before) or "scan_cut_row" in before for before in frames[:k + 1]):
        raise CaseError("frame %d: a status clear needs every frame up to it to run its input and "
                        "its scan once" % k)
    others = [name for name in FRAME_OPTIONS if name in frame and name not in CLEAR_COMPANIONS]
    if others:
        raise CaseError("frame %d: %s meets the status clear on the APB port" % (k, others[0]))
    if k + 1 < len(frames):
        upcoming = frames[k + 1]
        if "program_line" in upcoming or upcoming.get("commit_at_vsync") \
                or upcoming.get("commit_at_scan_vsync"):
            raise CaseError("frame %d: the next frame's commit meets the status clear" % k)


def input_runs(frame):
    return bool(int(frame.get("input_run", 1)))


def commits_at_start(frame):
    return frame["commit"] != "none" and "program_line" not in frame \
        and not frame.get("commit_at_vsync") and not frame.get("commit_at_scan_vsync")


def commit_now(frame):
    """COMMIT_NOW applies when both bits are written."""
    return frame["commit"] in ("now", "both")


def input_view(build, frame, active, k=0):
    """Lines and beats the testbench drives, checked against what the block will read."""
    width, height = model.clamp_size(build, frame["width"], frame["height"])
    lines = int(frame.get("in_lines", height))
    beats = int(frame.get("in_beats", -(-width // build.pixels_per_clk)))
    if active.in_enable:
        read_lines = min(active.height, lines)
        read_columns = min(active.width, beats * build.pixels_per_clk)
        if read_lines > height or read_columns > width:
            raise CaseError("frame %d: the block would read pixels outside the frame image" % k)
        # the model encodes written blocks from an image of the active size
        if width < active.width or height < active.height:
            rows, partial, _ = model.input_geometry(build, active, lines, beats)
            if model.window_blocks(active, rows, partial):
                raise CaseError("frame %d: %s" % (k, smaller_frame(frame, width, height, active)))
    return width, height, lines, beats


def smaller_frame(frame, width, height, active):
    return ("a %dx%d frame%s is smaller than the active input size %dx%d; give it that size and "
            "shorten it with in_lines or in_beats" % (width, height, " without a commit"
                                                     if frame["commit"] == "none" else "",
                                                     active.width, active.height))


def counted_lines(lines, beats, lengths):
    """Beats of the lines the block counts, the line periods that carry beats, in order."""
    return [length for length in (lengths.get(period, beats) for period in range(lines)) if length]


def line_geometry(build, settings, counted):
    """Complete block rows, blocks completed in the row after them and the geometry error of a
    frame whose lines carry the given beats.

    Beats after the first BEATS of a line and lines from H on are ignored. A short line ends the
    writes of the frame, except for the blocks it completed before it ended, which happens on the
    second line of a pair and on the last line of an odd-height frame.
    """
    width, height = settings.width, settings.height
    needed = -(-width // build.pixels_per_clk)
    error = bool(settings.in_enable) and (len(counted) != height
                                          or any(beats != needed for beats in counted[:height]))
    rows = -(-height // 2) if len(counted) >= height else len(counted) // 2
    partial = 0
    short = [line for line, beats in enumerate(counted[:height]) if beats < needed]
    if short and short[0] // 2 < rows:
        line = short[0]
        rows = line // 2
        if line % 2 == 1 or line == height - 1:
            delivered = counted[line] * build.pixels_per_clk
            partial = sum(1 for bx in range(-(-width // model.BLOCK_COLS))
                          if min(model.BLOCK_COLS * bx + 7, width - 1) < delivered)
    return rows, partial, error


def encode_rows(build, image, settings, rows, partial):
    """Writes of a frame that completes the given block rows and blocks of the row after them."""
    coords = model.window_blocks(settings, rows, partial)
    if not coords:
        return np.zeros(0, dtype=np.int64), np.zeros((0, model.WORD_BYTES), dtype=np.uint8)
    grid = model.block_grid(image, settings.width, settings.height)
    bx = np.array([c[0] for c in coords])
    by = np.array([c[1] for c in coords])
    words = model.encode_blocks(grid[by, bx], build.lloyd_iters)["words"]
    return by * build.pitch + bx, words


def run_case(case):
    """Model every frame of a case. Returns the initial memory, per-frame records and flags."""
    build = model.BUILDS[case["build"]]
    check_sequence(case)
    init = initial_memory(build, case)
    store = model.FrameStore(build, init)
    control = model.Control(build)
    frames = case["frames"]
    geometry = False
    records = []
    timing = case["timing"]
    coincide = timing["mode"] == "coherent" and timing["scan_lag_lines"] == 0 \
        and int(timing.get("scan_lag_clocks", 0)) == 0

    for k, frame in enumerate(frames):
        settings = frame_settings(build, frame)
        if frame.get("reset_at_start"):
            control.reset()
            geometry = False
        if commits_at_start(frame):
            control.commit(settings, commit_now(frame))

        # input frame, whose VSYNC comes before a COMMIT written in the same clock; a VSYNC in the
        # last clock of reset starts no frame, so the lines after it are ignored
        if input_runs(frame) and int(frame.get("vsync_in_reset", 0)) == 1:
            active = model.Settings(in_enable=0)
            width, height, lines, beats = input_view(build, frame, active, k)
        elif input_runs(frame):
            control.clock(input_vsync=True, scan_vsync=coincide or bool(frame.get("reset_at_start")))
            active = control.input_active
            width, height, lines, beats = input_view(build, frame, active, k)
        else:
            active = model.Settings(in_enable=0)
            width, height = model.clamp_size(build, frame["width"], frame["height"])
            lines, beats = 0, 0
        image = images.generate(frame["image"], width, height, int(case["seed"]) * 1000 + k,
                                build.lloyd_iters)
        checked_geometry = None
        if "line_beats" in frame and input_runs(frame):
            counted = counted_lines(lines, beats, line_lengths(frame, "line_beats"))
            if active.in_enable and len(counted) < active.height:
                raise CaseError("frame %d: line_beats leaves %d lines with beats, fewer than the "
                                "%d of the frame; add line periods with in_lines"
                                % (k, len(counted), active.height))
            rows, partial, error = line_geometry(build, active, counted)
            addresses, words = encode_rows(build, image, active, rows, partial)

            # GEOMETRY is read after the frame's writes and cleared
            checked_geometry = geometry or error
            geometry = False
        else:
            addresses, words = model.encode_frame(build, image, active, lines, beats)
            if input_runs(frame):
                geometry |= model.input_geometry(build, active, lines, beats)[2]
        if k + 1 < len(frames) and frames[k + 1].get("commit_at_vsync"):
            upcoming = frames[k + 1]
            control.commit(frame_settings(build, upcoming), commit_now(upcoming))

        if k + 1 < len(frames) and "program_line" in frames[k + 1]:
            upcoming = frames[k + 1]
            control.commit(frame_settings(build, upcoming), commit_now(upcoming))

        if "reset_after_writes" in frame:
            kept = int(frame["reset_after_writes"])
            if kept >= len(addresses):
                raise CaseError("frame %d: no write is pending after %d writes" % (k, kept))
            store.write(addresses[:kept], words[:kept])
            control.reset()
            geometry = False
            control.commit(settings, True)
        else:
            store.write(addresses, words)

        # scan frame
        if not coincide:
            control.scan_vsync()
        scan_settings = control.scan_active
        records.append({"image": image, "addresses": addresses, "words": words,
                        "scan": store.scan(scan_settings), "settings": settings,
                        "input": active, "scan_settings": scan_settings,
                        "geometry": checked_geometry})

        # repeated scan frames find the scan side disarmed
        for _ in range(int(frame.get("scan_repeat", 0))):
            control.scan_vsync()
            if control.scan_active != scan_settings:
                raise CaseError("frame %d: a repeated scan frame would take new settings" % k)

        # the scan frame cut short is run again from a scan VSYNC that finds nothing armed
        if "scan_cut_row" in frame:
            control.scan_vsync()
            if control.scan_active != scan_settings:
                raise CaseError("frame %d: the scan frame after the cut would take new settings" % k)

        # a COMMIT in the clock of this scan VSYNC, which copies the older set
        if k + 1 < len(frames) and frames[k + 1].get("commit_at_scan_vsync"):
            upcoming = frames[k + 1]
            control.commit(frame_settings(build, upcoming), commit_now(upcoming))

        # a reset in the scan frame, or in every port at once, returns every register copy; the
        # VSYNCs in the first clock after it find nothing armed
        if "scan_reset_line" in frame or "scan_reset_after_reads" in frame or frame.get("reset_all"):
            control.reset()
            geometry = False

        # lone VSYNCs on both sides in one clock, each starting a frame without lines
        pulses = int(frame.get("vsync_pulses", 0))
        if pulses:
            if control.input_active.in_enable or control.scan_active.scan_enable \
                    or control.input_armed or control.scan_armed:
                raise CaseError("frame %d: vsync_pulses needs the input and the scan disabled and "
                                "nothing armed after the frame" % k)
            for _ in range(pulses):
                control.clock(input_vsync=True, scan_vsync=True)

    return init, records, {"geometry": geometry}


def coherent_lag_range(case, build, height, line_clocks):
    """Scan VSYNC lags, in clocks, at which scan frame N shows input frame N."""
    timing = case["timing"]
    active_start = timing["v_sync"] + timing["v_back"]
    total = active_start + height + timing["v_front"]
    encode = 64 + 16 * max(0, build.lloyd_iters - 3) + 2 * build.write_fifo_depth
    return (active_start + 4) * line_clocks + encode, (total - 2) * line_clocks


def free_phase(case):
    """Coherent timing at a phase outside the coherent range, checked block by block."""
    return case["timing"].get("phase", "coherent") == "free"


def check_timing(case, build):
    """Reject coherent cases whose phase or row 0 lead is outside the specification's rule."""
    timing = case["timing"]
    if timing["mode"] != "coherent":
        if free_phase(case):
            raise CaseError("a free-phase case needs timing.mode coherent")
        return
    frames = case["frames"]
    sizes = [model.clamp_size(build, f["width"], f["height"]) for f in frames]
    slots = max(-(-w // build.pixels_per_clk) for w, _ in sizes)
    height = max(h for _, h in sizes)
    line_clocks = slots + timing["h_blank"]
    first, last = coherent_lag_range(case, build, height, line_clocks)
    lag = timing["scan_lag_lines"] * line_clocks + int(timing.get("scan_lag_clocks", 0))
    frame_clocks = (timing["v_sync"] + timing["v_back"] + height + timing["v_front"]) * line_clocks
    if lag >= frame_clocks:
        raise CaseError("scan lag of %d clocks is not shorter than a frame of %d clocks"
                        % (lag, frame_clocks))
    inside = first <= lag <= last
    if free_phase(case) and inside:
        raise CaseError("free-phase scan lag of %d clocks inside the coherent range %d to %d"
                        % (lag, first, last))
    if not free_phase(case) and not inside:
        raise CaseError("scan lag of %d clocks outside the coherent range %d to %d"
                        % (lag, first, last))
    lead = (timing["v_sync"] + timing["v_back"]) * (slots + timing["h_blank"])
    for k, (width, _) in enumerate(sizes):
        blocks = -(-width // 8)
        needed = -(-blocks * 8 // 3) + 8
        if lead < needed:
            raise CaseError("frame %d: %d clocks before the first scan line, %d needed"
                            % (k, lead, needed))


def write_lines(path, lines):
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
        if lines:
            handle.write("\n")


def pixel_lines(image):
    flat = model.pack_pixel(np.asarray(image, dtype=np.int64).reshape(-1, 3))
    return ["%06x" % value for value in flat]


def case_args(case, build, records, init):
    timing = case["timing"]
    args = [
        "+case=%s" % case["name"],
        "+build=%s" % case["build"],
        "+frames=%d" % len(records),
        "+seed=%d" % int(case["seed"]),
        "+ready=%s" % case["memory"]["ready"],
        "+mem_init=%d" % (1 if init is not None else 0),
        "+h_blank=%d" % timing["h_blank"],
        "+v_front=%d" % timing["v_front"],
        "+v_sync=%d" % timing["v_sync"],
        "+v_back=%d" % timing["v_back"],
        "+de_gaps_pct=%d" % round(100 * float(timing["de_gaps"])),
        "+scan_gaps_pct=%d" % round(100 * float(timing.get("scan_gaps", 0.0))),
        "+mode=%s" % timing["mode"],
        "+scan_lag_lines=%d" % timing["scan_lag_lines"],
        "+max_width=%d" % build.max_width,
        "+max_height=%d" % build.max_height,
    ]
    args += ["+%s=%d" % (name, int(timing[name])) for name in TIMING_OPTIONS if name in timing]
    if free_phase(case):
        args.append("+free_phase=1")
    args += ["+check_%s=1" % name for name in case.get("checks", [])]
    if "reset_access" in case:
        args.append("+reset_access=%s" % case["reset_access"])
    for k, (frame, record) in enumerate(zip(case["frames"], records)):
        settings = record["settings"]
        args += [
            "+f%d_width=%d" % (k, settings.width),
            "+f%d_height=%d" % (k, settings.height),
            "+f%d_win_x0=%d" % (k, settings.x0),
            "+f%d_win_x1=%d" % (k, settings.x1),
            "+f%d_win_y0=%d" % (k, settings.y0),
            "+f%d_win_y1=%d" % (k, settings.y1),
            "+f%d_fill=%06x" % (k, settings.fill),
            "+f%d_in_enable=%d" % (k, settings.in_enable),
            "+f%d_scan_enable=%d" % (k, settings.scan_enable),
            "+f%d_commit=%s" % (k, frame["commit"]),
        ]
        args += ["+f%d_%s=%d" % (k, name, int(frame[name])) for name in FRAME_OPTIONS if name in frame]
        args += ["+f%d_%s=%s" % (k, name, line_plusarg(line_lengths(frame, name)))
                 for name in LINE_OPTIONS if name in frame]
        if record["geometry"] is not None:
            args.append("+f%d_geometry=%d" % (k, int(record["geometry"])))
    return args


def check_runs(case, build, records):
    """Reject cases that the testbench cannot run to the end, from the modelled settings."""
    timing = case["timing"]
    coherent = timing["mode"] == "coherent"
    checks = case.get("checks", [])
    ready = case["memory"]["ready"]
    if (free_phase(case) or ready.startswith("stall_scan_")) and "blocks" not in checks:
        raise CaseError("a free-phase case or a stall across a scan VSYNC needs the blocks check")
    if ready.startswith("stall_scan_") and not coherent:
        raise CaseError("a stall across a scan VSYNC needs timing.mode coherent")
    extra_lines = int(timing.get("scan_extra_lines", 0 if coherent else 1))
    extra_beats = int(timing.get("scan_extra_beats", 0 if coherent else 1))
    scan_gaps = round(100 * float(timing.get("scan_gaps", 0.0)))
    gaps = round(100 * float(timing["de_gaps"]))
    slots, tallest = 0, 0
    for frame in case["frames"]:
        width, height = model.clamp_size(build, frame["width"], frame["height"])
        beats = int(frame.get("in_beats", -(-width // build.pixels_per_clk)))
        slots = max(slots, beats + -(-beats * gaps // 100))
        tallest = max(tallest, int(frame.get("in_lines", height)))
    for k, (frame, record) in enumerate(zip(case["frames"], records)):
        scan = record["scan_settings"]
        active = record["input"]
        width, height = model.clamp_size(build, frame["width"], frame["height"])
        if input_runs(frame) and active.in_enable and "in_lines" not in frame \
                and "in_beats" not in frame and (width < active.width or height < active.height):
            raise CaseError("frame %d: %s" % (k, smaller_frame(frame, width, height, active)))
        scan_lines = scan.height + extra_lines

        # a row is fetched during two scan lines, which must cover the fetch budget of the
        # specification, or the row may be late with ready held
        if not coherent and scan.scan_enable:
            beats = -(-scan.width // build.pixels_per_clk) + extra_beats
            line_clocks = timing["h_blank"] + beats + -(-beats * scan_gaps // 100)
            budget = -(-(-(-scan.width // 8)) * 8 // 3) + 8
            if 2 * line_clocks < budget:
                raise CaseError("frame %d: two scan lines of %d clocks are shorter than the %d "
                                "clocks a row fetch may take" % (k, line_clocks, budget))
        for name in ("scan_reset_line", "scan_stall_line"):
            if name in frame and int(frame[name]) >= scan_lines:
                raise CaseError("frame %d: %s %d, but its scan frame has %d lines"
                                % (k, name, int(frame[name]), scan_lines))
        if "scan_line_beats" in frame:
            beyond = [period for period in line_lengths(frame, "scan_line_beats")
                      if period >= scan_lines]
            if beyond:
                raise CaseError("frame %d: scan_line_beats period %d, but its scan frame has %d "
                                "line periods" % (k, beyond[0], scan_lines))
        if frame.get("reset_all") and not scan.scan_enable:
            raise CaseError("frame %d: reset_all needs the scan enabled, for the read in flight at "
                            "the reset" % k)
        reads = -(-scan.width // 8) * -(-scan.height // 2) if scan.scan_enable else 0
        if "scan_reset_after_reads" in frame and int(frame["scan_reset_after_reads"]) >= reads:
            raise CaseError("frame %d: reset after read %d, but its scan frame makes %d reads"
                            % (k, int(frame["scan_reset_after_reads"]), reads))
        if "scan_cut_row" in frame and (not scan.scan_enable or -(-scan.width // 8) <= CUT_LEAD
                                        or int(frame["scan_cut_row"]) >= -(-scan.height // 2)):
            raise CaseError("frame %d: a scan cut needs the scan enabled, more than %d words a row "
                            "and row %d in the frame" % (k, CUT_LEAD, int(frame["scan_cut_row"])))
        if coherent and not frame.get("scan_check", 1) and "blocks" not in checks:
            raise CaseError("frame %d: a coherent frame without its scan check needs the blocks "
                            "check" % k)
        if coherent and (-(-scan.width // build.pixels_per_clk) > slots or scan.height > tallest):
            raise CaseError("frame %d: a %dx%d scan frame does not fit the coherent timing of the "
                            "input frames" % (k, scan.width, scan.height))


def write_case(case, outdir, runnable=False):
    """Expected files of a case, refused first when runnable asks for a case the testbench can
    run to the end."""
    build = model.BUILDS[case["build"]]
    check_timing(case, build)
    init, records, flags = run_case(case)
    if runnable:
        check_runs(case, build, records)
    os.makedirs(outdir, exist_ok=True)

    # a count that only the run can tell is checked against what the testbench observes
    expect = {"overruns": 0, "underruns": 0, "geometry": int(flags["geometry"])}
    expect.update(case.get("expect", {}))
    expect_lines = ["+%s_counted=1" % name if value == "counted" else
                    "+expect_%s=%d" % (name, int(value)) for name, value in expect.items()]

    for k, record in enumerate(records):
        expect_lines.append("+expect_f%d_writes=%d" % (k, len(record["addresses"])))
        write_lines(os.path.join(outdir, "frame_%d.hex" % k), pixel_lines(record["image"]))
        write_lines(os.path.join(outdir, "writes_%d.hex" % k),
                    ["%05x %s" % (address, word) for address, word
                     in zip(record["addresses"], model.word_hex(record["words"]))])
        scan = pixel_lines(record["scan"]) if record["scan_settings"].scan_enable else []
        if free_phase(case) and scan:
            # the block checker decides each pixel, and the scan checker sees the fill colour
            scan = ["%06x" % record["scan_settings"].fill] * len(scan)
        write_lines(os.path.join(outdir, "scan_%d.hex" % k), scan)

    mem_path = os.path.join(outdir, "mem_init.hex")
    if init is not None:
        write_lines(mem_path, model.word_hex(init))
    elif os.path.exists(mem_path):
        os.remove(mem_path)
    write_lines(os.path.join(outdir, "args.txt"), case_args(case, build, records, init))
    write_lines(os.path.join(outdir, "expect.txt"), expect_lines)


def case_paths():
    return sorted(os.path.join(CASE_DIR, name) for name in os.listdir(CASE_DIR)
                  if name.endswith(".json"))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", nargs="?", help="case description (JSON)")
    parser.add_argument("outdir", nargs="?", help="output folder")
    parser.add_argument("--list", action="store_true", help="print every case and its build")
    parser.add_argument("--all", metavar="ROOT", help="expand every case into ROOT/<case>")
    options = parser.parse_args()

    # a case that cannot run is refused with one line, not a traceback or a watchdog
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
                write_case(case, os.path.join(options.all, case["name"]), runnable=True)
            return 0
        if not options.case or not options.outdir:
            parser.error("a case and an output folder are needed")
        write_case(load_case(options.case), options.outdir, runnable=True)
    except CaseError as error:
        print("%s: refused: %s" % (path, error), file=sys.stderr)
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main())
