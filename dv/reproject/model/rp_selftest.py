#!/usr/bin/env python3
"""Checks of the reprojection model against values worked out by hand."""

import contextlib
import io
import json
import os
import shutil
import subprocess
import sys
import tempfile
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import rp_gen_case as gen  # noqa: E402
import rp_model as model  # noqa: E402

ACCURACY_LIMIT = 1 / 16
RECIPROCAL_BOUND = 1.1e-7
NEWTON_BOUND = 4.3e-8

results = {"passed": 0, "failed": 0}


def check(name, condition, detail=""):
    if condition:
        results["passed"] += 1
    else:
        results["failed"] += 1
        print("FAIL %s %s" % (name, detail))


def vertex_grid(build):
    rows, columns = build.vertex_rows, build.vertex_columns
    return np.arange(columns)[None, :, None], np.arange(rows)[:, None, None]


def test_identity():
    build = model.BUILDS["ppc4_r64_w2560_h1600"]
    column, row = vertex_grid(build)
    zero = np.zeros((build.vertex_rows, build.vertex_columns, 3), dtype=np.int64)
    tu, tv, valid = model.transform(zero, zero, column, row, np.array(model.POSE_IDENTITY))
    check("identity TU", (tu == 8192 * column).all())
    check("identity TV", (tv == 8192 * row).all())
    check("identity valid", valid.all())


def test_translation():
    build = model.BUILDS["ppc4_r64_w2560_h1600"]
    column, row = vertex_grid(build)
    zero = np.zeros((build.vertex_rows, build.vertex_columns, 3), dtype=np.int64)
    for tx, ty in ((5, -3), (-14, 14), (0.015625, -0.984375), (37.5, 2.25)):
        pose = np.array(gen.pose_coefficients({"translate": [tx, ty]}))
        tu, tv, _ = model.transform(zero, zero, column, row, pose)
        check("translation %g %g TU" % (tx, ty), (tu == 8192 * column + round(256 * tx)).all())
        check("translation %g %g TV" % (tx, ty), (tv == 8192 * row + round(256 * ty)).all())

    # integer translation of a whole line, positions by hand
    tu, tv, valid = model.transform(zero, zero, column, row,
                                    np.array(gen.pose_coefficients({"translate": [3, 2]})))
    su, sv, cell = model.interpolate(tu, tv, valid, np.array([7, 40]), 320)
    check("translated su", (su == 32 * (np.arange(320)[None, :, None] + 3)).all())
    check("translated sv", (sv[:, 0, 0] == [32 * 9, 32 * 42]).all())


def test_seeds():
    check("seed index 0", model.recip_seed(0) == 65028, str(model.recip_seed(0)))
    check("seed index 63", model.recip_seed(63) == 32897, str(model.recip_seed(63)))
    # the table again from the midpoint of each interval, rounded to nearest
    midpoint = [round(65536 / (1 + (2 * k + 1) / 128)) for k in range(64)]
    check("seed table", list(model.SEEDS) == midpoint)


def test_reciprocal():
    rng = np.random.default_rng(7)
    mantissa = np.concatenate([rng.integers(1 << 24, 1 << 25, 400000),
                               np.arange(1 << 24, (1 << 24) + 2048),
                               np.arange((1 << 25) - 2048, 1 << 25),
                               (np.arange(1, 64) << 18) + (1 << 24),
                               (np.arange(1, 64) << 18) + (1 << 24) - 1])
    yr = model.reciprocal(mantissa)
    relative = np.abs(yr.astype(np.float64) * mantissa / 2.0 ** 50 - 1)
    check("reciprocal within bound", relative.max() <= RECIPROCAL_BOUND,
          "largest relative error %.3g" % relative.max())

    # every mantissa against the bound after the second Newton step
    worst = 0.0
    for first in range(1 << 24, 1 << 25, 1 << 22):
        every = np.arange(first, first + (1 << 22), dtype=np.int64)
        error = np.abs(model.reciprocal(every).astype(np.float64) * every / 2.0 ** 50 - 1).max()
        worst = max(worst, float(error))
    check("reciprocal after two steps", worst <= NEWTON_BOUND, "largest relative error %.3g"
          % worst)

    # whole denominators, the mantissa truncation included
    nw = np.concatenate([rng.integers(1 << 33, 1 << 35, 400000), [1 << 33, (1 << 34) - 1,
                                                                  1 << 34, (1 << 35) - 1]])
    shift = (nw < 1 << 34).astype(np.int64)
    m = np.where(shift == 1, nw >> 9, nw >> 10)
    yr = model.reciprocal(m)
    value = yr.astype(np.float64) * (1 << shift) / 2.0 ** 26
    relative = np.abs(value * nw / 2.0 ** 34 - 1)
    check("denominator reciprocal within bound", relative.max() <= RECIPROCAL_BOUND,
          "largest relative error %.3g" % relative.max())
    print("reciprocal: largest relative error %.3g over every mantissa (bound %.2g), %.3g over "
          "%d denominators (bound %.2g)" % (worst, NEWTON_BOUND, relative.max(), len(nw),
                                            RECIPROCAL_BOUND))


def test_blend():
    corners = [
        ((10, 20, 30, 40, 0, 0), 10),
        ((0, 255, 0, 0, 16, 0), 128),
        ((0, 1, 0, 0, 1, 0), 0),
        ((0, 0, 0, 255, 31, 31), 239),
        ((255, 255, 255, 255, 31, 31), 255),
        ((255, 255, 255, 255, 17, 9), 255),
        ((0, 0, 255, 255, 0, 16), 128),
        ((0, 0, 0, 1, 16, 16), 0),
        ((0, 0, 2, 2, 5, 16), 1),
    ]
    for (s00, s01, s10, s11, fx, fy), expected in corners:
        value = int(model.blend_value(s00, s01, s10, s11, fx, fy))
        check("blend %s" % ((s00, s01, s10, s11, fx, fy),), value == expected,
              "%d, expected %d" % (value, expected))
    every = np.arange(32)
    fx, fy = np.meshgrid(every, every)
    check("blend never above 255", (model.blend_value(255, 255, 255, 255, fx, fy) == 255).all())


def test_window():
    # a position hovering around the boundary of rows 4 and 5, line 10, reach 14
    rmin = np.array([5, 4, 5, 6, 5, 4, 4, 3, 7, 7, 7])
    rmax = np.array([6, 5, 6, 7, 6, 5, 5, 4, 8, 8, 9])
    top = model.window_rows(rmin, rmax, np.ones(len(rmin), dtype=bool), 10, 14)
    check("window hover", list(top) == [5, 4, 4, 5, 5, 4, 4, 3, 6, 6, 7], str(list(top)))

    # beats without a considered lane keep the window, and a is clamped to the reach
    present = np.array([False, True, False, True, True])
    top = model.window_rows(np.array([0, 30, 0, 31, 20]), np.array([0, 31, 0, 32, 21]),
                            present, 10, 14)
    check("window clamp", list(top[present]) == [23, 23, 20], str(list(top)))

    # a group whose taps leave the window is filled and sets WINDOW
    width, height = 320, 64
    su = np.tile((32 * np.arange(8))[:, None], (1, 3))
    sv = np.tile((32 * np.array([10, 10, 10, 10, 10, 10, 10, 13]))[:, None], (1, 3))
    source = np.zeros((height, width, 3), dtype=np.uint8)
    _, cls = model.render_line(su, sv, np.ones(su.shape, dtype=bool), 10, width, height, 14, 4,
                               source, np.zeros(3, dtype=np.int64))
    # the second beat moves the window down to rows 12 to 14, which leaves out row 10
    check("window miss", (cls[:4] == model.CLASS_BLEND).all() and (cls[4:7] == model.CLASS_WINDOW)
          .all() and (cls[7] == model.CLASS_BLEND).all(), str(cls[:, 0]))


def scalar_vertex(du, dv, i, j, pose):
    px, py = 512 * i + du, 512 * j + dv
    nu = pose[0] * px + pose[1] * py + pose[2] * 65536
    nv = pose[3] * px + pose[4] * py + pose[5] * 65536
    nw = pose[6] * px + pose[7] * py + pose[8] * 65536
    if not (1 << 33) <= nw < (1 << 35):
        return None
    shift, mantissa = (0, nw >> 10) if nw >= 1 << 34 else (1, nw >> 9)
    divisor = 129 + 2 * ((mantissa >> 18) & 63)
    x0 = ((1 << 24) + divisor) // (2 * divisor)
    x1 = (x0 * (((1 << 41) - mantissa * x0) >> 16)) >> 16
    yr = (x1 * (((1 << 49) - mantissa * x1) >> 20)) >> 26
    limit = 1 << 23
    return tuple(min(max((((n >> 12) * yr << shift) + (1 << 27)) >> 28, -limit), limit - 1)
                 for n in (nu, nv))


def scalar_pixel(x, y, channel, frame, source, words, reach, vcm):
    """One channel of one output pixel of an enabled frame, rules 1 to 4 and the blend."""
    corners = {}
    for di in (0, 1):
        for dj in (0, 1):
            i, j = (x >> 5) + di, (y >> 5) + dj
            word = int(words[3 * (j * vcm + i) + channel])
            du, dv = model.signed(word, 16), model.signed(word >> 16, 16)
            corners[di, dj] = scalar_vertex(du, dv, i, j, frame.row_starts[j][1])
    fill = frame.fill >> (16 - 8 * channel) & 255
    if None in corners.values() or x >= frame.width:
        return fill
    fx, fy = x & 31, y & 31
    column = [[(32 - fy) * corners[di, 0][k] + fy * corners[di, 1][k] for k in (0, 1)]
              for di in (0, 1)]
    su = ((32 - fx) * column[0][0] + fx * column[1][0] + 4096) >> 13
    sv = ((32 - fx) * column[0][1] + fx * column[1][1] + 4096) >> 13
    if su < 0 or sv < 0 or su >= 32 * frame.width or sv >= 32 * frame.height:
        return fill
    r0, c0 = sv >> 5, su >> 5
    if not y - reach <= r0 <= y + reach:
        return fill
    r1, c1 = min(r0 + 1, frame.height - 1), min(c0 + 1, frame.width - 1)
    tap = [[int(source[r, c, channel]) for c in (c0, c1)] for r in (r0, r1)]
    return int(model.blend_value(tap[0][0], tap[0][1], tap[1][0], tap[1][1], su & 31, sv & 31))


def test_scalar():
    rng = np.random.default_rng(11)
    for name in ("chromatic_radial", "random_geometry_2", "ppc2"):
        case = gen.load_case(os.path.join(gen.CASE_DIR, name + ".json"))
        generator = gen.Generator(case)
        result = model.Model(generator.generate()).run()
        build = result.build
        bad = 0
        for k, frame in enumerate(result.output_frames):
            if not frame.enable or not frame.exact:
                continue
            epoch = result.epoch_list[frame.epoch]
            lines = {int(epoch.active_index[n]): n for n in frame.pixels}
            source = generator.images[frame.input_frame]
            for _ in range(300):
                y = int(rng.integers(frame.height))
                x = int(rng.integers(len(frame.pixels[lines[y]].reshape(-1))))
                got = int(frame.pixels[lines[y]].reshape(-1)[x])
                want = [scalar_pixel(x, y, c, frame, source, frame.mesh, build.reach,
                                     build.vertex_columns) for c in range(3)]
                bad += got != (want[0] << 16 | want[1] << 8 | want[2])
        check("scalar transcription of %s" % name, bad == 0, "%d pixels differ" % bad)


def replay_stimulus(pattern, lines, hsync=6, ds=30, beats=480):
    build = model.BUILDS["ppc4_r32_w1920"]
    records = []
    start = 0
    for n in range(lines):
        length = pattern[n % len(pattern)]
        vs = 1 if n in (2, 3) else 0
        active = 6 <= n < 6 + 8
        records.append((start, length, hsync, vs, length, ds if active else 0,
                        ds + beats if active else 0, 0, 0))
        start += length
    beats_array = np.zeros((8 * beats, 4), dtype=np.int64)
    size = [(0, 1, 0x014, 1920 | 8 << 16)]
    return model.Stimulus(build, start, records, beats_array, [], size)


def test_replay():
    pattern = [540, 540, 539, 540, 539]
    stimulus = replay_stimulus(pattern, 40)
    result = model.Model(stimulus, pixels=False).run()
    starts = [record[0] for record in stimulus.lines]
    lengths = [record[1] for record in stimulus.lines]
    lines = [r for r in result.records if r[0] in set(s + 64 for s in starts)]
    delay = stimulus.build.line_delay
    good = len(lines) == 40 - delay
    for n, record in enumerate(lines):
        start, end, hs, vs, ds, de, kind = record
        expected_end = starts[n + delay + 1] + 64 if n + delay + 1 < 40 else stimulus.clocks
        good &= start == starts[n + delay] + 64 and end == expected_end
        if n + delay + 1 < 40:
            good &= end - start == lengths[n + delay]
        replayed = n >= 2
        good &= (hs, vs) == ((6, 1 if n in (2, 3) else 0) if replayed else (0, 0))
        good &= (ds, de) == ((30, 510) if replayed and 6 <= n < 14 else (0, 0))
    check("replay of 539 and 540 clock lines", good)
    frame = result.output_frames[0] if result.output_frames else None
    check("output VSYNC", frame is not None and frame.start == starts[2 + delay] + 64)
    check("first output frame with no broken rule", frame is not None and not frame.geometry,
          str(frame.geometry if frame else None))


def test_registers():
    build = model.BUILDS["ppc4_r32_w1920"]
    transfers = [(0, 0, 0x000, 0), (2, 0, 0x004, 0), (4, 0, 0x008, 0), (6, 0, 0x00C, 0),
                 (8, 1, 0x014, 100), (10, 0, 0x014, 0), (12, 1, 0x024, 0xFFFFF), (14, 0, 0x024, 0),
                 (16, 1, 0x000, 5), (18, 0, 0x060, 0), (20, 0, 0x01C, 0), (22, 1, 0x013, 3),
                 (24, 0, 0x010, 0), (26, 1, 0x054, 1)]
    stimulus = model.Stimulus(build, 64, [], np.zeros((0, 4), dtype=np.int64), [], transfers)
    result = model.Model(stimulus).run()
    got = [(t.slverr, t.rdata) for t in result.transfers if not t.write]
    expected = [(0, 0x47465250), (0, 0x100E2004), (0, 0x04B00780), (0, 0x0027003D),
                (0, 0x00010140), (0, 0xFFFFFFFF), (1, 0), (0, 0), (0, 3)]
    check("register reads", got == expected, str([(e, "%x" % v) for e, v in got]))
    writes = [t.slverr for t in result.transfers if t.write]
    check("register write errors", writes == [0, 0, 1, 0, 1], str(writes))


def test_reset_transfers():
    """Vertex table accesses set up before the fall of reset use the values after it."""
    build = model.BUILDS["ppc4_r32_w1920"]
    transfers = [(2, 1, 0x048, 0x1234), (4, 1, 0x044, 7), (18, 0, 0x048, 0), (28, 0, 0x044, 0),
                 (30, 1, 0x044, 5), (39, 1, 0x048, 0x55AA), (48, 0, 0x044, 0), (50, 1, 0x044, 0),
                 (52, 0, 0x048, 0)]
    stimulus = model.Stimulus(build, 64, [], np.zeros((0, 4), dtype=np.int64),
                              [(20, 24), (40, 44)], transfers)
    result = model.Model(stimulus).run()
    got = [(t.complete, t.slverr, t.rdata) for t in result.transfers if not t.write]
    expected = [(27, 0, 0x1234), (29, 0, 1), (49, 0, 1), (54, 0, 0x55AA)]
    check("vertex table access across the fall of reset", got == expected,
          str([(c, e, "%x" % v) for c, e, v in got]))
    writes = [(t.complete, t.slverr) for t in result.transfers if t.write]
    check("vertex table write across the fall of reset", writes[3] == (46, 0), str(writes))


def test_cases():
    worst = 0.0
    count = 0
    start = time.time()
    for path in gen.case_paths():
        case = gen.load_case(path)
        try:
            generator = gen.Generator(case)
            stimulus = generator.generate()
            result = model.Model(stimulus, pixels=False).run()
            gen.check_expectations(case, generator, result)
        except (gen.CaseError, model.ModelError) as error:
            check("case %s" % case["name"], False, str(error))
            continue
        for frame in result.output_frames:
            if frame.enable and not frame.geometry:
                worst = max(worst, frame.error)
                count += 1
        if not case.get("resets"):
            starts = {}
            for frame in result.output_frames:
                if frame.enable and not frame.geometry:
                    starts[frame.input_frame] = {row: clock for row, (clock, _)
                                                 in frame.row_starts.items()}
            expected = {k: {row: generator.transform_start(k, row) for row in rows}
                        for k, rows in starts.items()}
            check("transform starts of %s" % case["name"], starts == expected)
    check("coordinate accuracy", worst <= ACCURACY_LIMIT, "largest error %.4f" % worst)
    print("coordinate accuracy: largest error %.4f pixel over %d enabled frames of %d cases "
          "(limit %.4f), %.1f s" % (worst, count, len(gen.case_paths()), ACCURACY_LIMIT,
                                    time.time() - start))


def refusal_cases():
    """Cases the testbench cannot run, one for each kind of field the generator takes."""
    frame = {"width": 320, "height": 40}
    enabled = {"width": 320, "height": 40, "enable": 1, "pose": {"translate": [1, 0]}}
    mesh = {"kind": "zero"}
    base = {"frames": [frame, frame]}

    def variant(**fields):
        case = json.loads(json.dumps(base))
        case.update(fields)
        return case

    def access(**fields):
        return variant(accesses=[fields])

    return [
        ("unknown case field", variant(colour=1)),
        ("unknown build", variant(build="ppc8_r32_w1920")),
        ("no frames", variant(frames=[])),
        ("unknown frame field", variant(frames=[dict(frame, depth=3)])),
        ("unknown timing field", variant(timing={"porch": 2})),
        ("unknown break", variant(frames=[frame, dict(frame, **{"break": "G12"})])),
        ("break not named", variant(timing={"hsync": 8, "de_start": 4})),
        ("DE past the line end", variant(timing={"line_clocks": 100})),
        ("front_clocks past the porch", variant(frames=[dict(frame, timing={"front_clocks":
                                                                            [64, 64, 64]})])),
        ("width not a number", variant(frames=[dict(frame, width="wide")])),
        ("unknown image", variant(frames=[dict(frame, image={"kind": "stripes"})])),
        ("unknown mesh", variant(mesh={"kind": "twisted"}, frames=[enabled])),
        ("pose past 20 bits", variant(mesh=mesh, frames=[dict(enabled, pose={"scale": [3, 1]})])),
        ("vertex table never written", variant(frames=[enabled])),
        ("vertex table after an enabled frame",
         variant(mesh=mesh, frames=[enabled, dict(frame, mesh=mesh)])),
        ("access without anchor", access(read="ID")),
        ("anchor with two bases", access(at={"clock": 5, "end": True}, read="ID")),
        ("anchor not an object", access(at="soon", read="ID")),
        ("anchor past the frames", access(at={"in_frame": 4}, read="ID")),
        ("anchor past the lines", access(at={"out_frame": 1, "line": 900}, read="ID")),
        ("active line past the height", access(at={"active_line": [0, 40]}, read="ID")),
        ("vertex row past the frame", variant(mesh=mesh, frames=[enabled], accesses=[
            {"at": {"transform": [0, 3]}, "commit": 1}])),
        ("transform start of a disabled frame",
         access(at={"transform": [0, 1]}, commit=1, exact=True)),
        ("unknown register", access(at=300, read="SPEED")),
        ("access of no kind", access(at=300, data=1)),
        ("two exact accesses in one clock", variant(accesses=[
            {"at": 300, "read": "ID", "exact": True}, {"at": 300, "read": "CTRL", "exact": True}])),
        ("reset before clock 1", variant(resets=[{"fall": 0, "clocks": 3}])),
        ("overlapping resets", variant(resets=[{"fall": 400, "clocks": 5},
                                               {"fall": 403, "clocks": 5}])),
        ("reset after the input", variant(resets=[{"fall": 10 ** 6}])),
        ("meets_reset without a reset", access(at=300, read="MESH_DATA", meets_reset=0)),
        ("meets_reset outside the reset", variant(
            resets=[{"fall": 400, "clocks": 4}],
            accesses=[{"at": 300, "read": "MESH_DATA", "meets_reset": 0}])),
        ("same_clock apart", variant(same_clock=[[{"in_frame": 1}, {"out_frame": 0}]])),
        ("expect_limits wrong", variant(frames=[dict(frame, expect_limits=0)])),
        ("expect_steps wrong", variant(mesh=mesh, frames=[dict(enabled,
                                                               expect_steps=[0, 0, 0, 0])])),
        ("expect_timing wrong", variant(frames=[dict(frame, expect_timing={"vblank": "min"})])),
        ("expect_timing unknown", variant(frames=[dict(frame, expect_timing={"porch": 2})])),
    ]


def test_refusals():
    directory = tempfile.mkdtemp(prefix="rp_refusal_")
    path = os.path.join(directory, "case.json")
    for name, case in refusal_cases():
        with open(path, "w") as handle:
            json.dump(case, handle)
        error = io.StringIO()
        with contextlib.redirect_stderr(error), contextlib.redirect_stdout(io.StringIO()):
            try:
                code = gen.main([path, os.path.join(directory, "out")])
            except SystemExit as stop:
                code = stop.code
        lines = error.getvalue().splitlines()
        check("refused: %s" % name, code == 2 and len(lines) == 1 and "refused" in lines[0],
              "exit %s, %r" % (code, lines[:2]))
    with open(path, "w") as handle:
        handle.write("{\"frames\": [")
    command = subprocess.run([sys.executable, gen.__file__, path, os.path.join(directory, "out")],
                             capture_output=True, text=True)
    check("refused from the command line", command.returncode == 2
          and len(command.stderr.splitlines()) == 1, command.stderr)
    shutil.rmtree(directory)


def main():
    test_identity()
    test_translation()
    test_seeds()
    test_reciprocal()
    test_blend()
    test_window()
    test_scalar()
    test_replay()
    test_registers()
    test_reset_transfers()
    test_cases()
    test_refusals()
    print("%d passed, %d failed" % (results["passed"], results["failed"]))
    return 1 if results["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
