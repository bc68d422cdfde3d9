#!/usr/bin/env python3
"""Unit checks of the reference model against a plain scalar transcription and hand values."""

import json
import os
import sys
import tempfile
import warnings

import numpy as np
from scipy.cluster.vq import kmeans2

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_case  # noqa: E402
import gfbc_model as model  # noqa: E402
import images  # noqa: E402

STEPS = [0, 1, 2, 4, 6, 10, 16, 26]

results = {"passed": 0, "failed": 0}


def check(name, condition, detail=""):
    if condition:
        results["passed"] += 1
    else:
        results["failed"] += 1
        print("FAIL %s %s" % (name, detail))


# scalar encoder written line by line from the encoding rules

def scalar_palette(block, iters):
    ranges = [max(p[c] for p in block) - min(p[c] for p in block) for c in range(3)]
    widest = 1
    for channel in (0, 2):
        if ranges[channel] > ranges[widest]:
            widest = channel
    low = high = 0
    for i, p in enumerate(block):
        if p[widest] < block[low][widest]:
            low = i
        if p[widest] > block[high][widest]:
            high = i
    lo, hi = block[low], block[high]
    cents = [[16 * lo[c] for c in range(3)],
             [(16 * (2 * lo[c] + hi[c]) + 1) // 3 for c in range(3)],
             [(16 * (lo[c] + 2 * hi[c]) + 1) // 3 for c in range(3)],
             [16 * hi[c] for c in range(3)]]
    for _ in range(iters):
        members = [[] for _ in range(4)]
        for p in block:
            best = 0
            best_distance = None
            for k in range(4):
                d = sum((16 * p[c] - cents[k][c]) ** 2 for c in range(3))
                if best_distance is None or d < best_distance:
                    best, best_distance = k, d
            members[best].append(p)
        new = []
        for k in range(4):
            n = len(members[k])
            if n == 0:
                new.append(cents[k])
            else:
                new.append([(16 * sum(p[c] for p in members[k]) + n // 2) // n for c in range(3)])
        cents = new
    entries = [[(c + 8) >> 4 for c in cent] for cent in cents]
    index = []
    error = 0
    for p in block:
        distances = [sum((p[c] - e[c]) ** 2 for c in range(3)) for e in entries]
        best = distances.index(min(distances))
        index.append(best)
        error += distances[best]
    a = index[0]
    if a != 0:
        entries[0], entries[a] = entries[a], entries[0]
        index = [a if i == 0 else 0 if i == a else i for i in index]
    return entries, index, error


def scalar_predict(block):
    pairs = [(i, i - 1) for i in range(1, 8)] + [(8, 0)] + [(i, i - 1) for i in range(9, 16)]
    steps = []
    for c in range(3):
        largest = max(abs(block[i][c] - block[j][c]) for i, j in pairs)
        code = 7
        for s in range(8):
            if 3 * STEPS[s] >= largest:
                code = s
                break
        steps.append(code)
    recon = [list(block[0])] + [[0, 0, 0] for _ in range(15)]
    codes = [[0, 0, 0] for _ in range(16)]
    error = 0
    for i, j in pairs:
        for c in range(3):
            d = STEPS[steps[c]]
            e = block[i][c] - recon[j][c]
            if e > 2 * d:
                code, level = 1, 3 * d
            elif e >= 0:
                code, level = 0, d
            elif e >= -2 * d:
                code, level = 2, -d
            else:
                code, level = 3, -3 * d
            codes[i][c] = code
            recon[i][c] = min(max(recon[j][c] + level, 0), 255)
            error += (recon[i][c] - block[i][c]) ** 2
    return steps, codes, error


def pixel_int(p):
    return (p[0] << 16) | (p[1] << 8) | p[2]


def scalar_encode(block, iters):
    block = [list(map(int, p)) for p in block]
    entries, index, palette_error = scalar_palette(block, iters)
    steps, codes, predict_error = scalar_predict(block)
    if palette_error <= predict_error:
        word = 0
        for i in range(1, 16):
            word |= index[i] << (96 + 2 * (i - 1))
        for k in range(4):
            word |= pixel_int(entries[k]) << (24 * k)
        return word, palette_error
    word = 1 << 126
    for i in range(1, 16):
        word |= ((codes[i][0] << 4) | (codes[i][1] << 2) | codes[i][2]) << (33 + 6 * (i - 1))
    word |= ((steps[0] << 6) | (steps[1] << 3) | steps[2]) << 24
    word |= pixel_int(block[0])
    return word, predict_error


def scalar_decode(word, fill):
    mode = word >> 126
    pixels = []
    if mode == 0:
        for i in range(16):
            k = 0 if i == 0 else (word >> (96 + 2 * (i - 1))) & 3
            entry = (word >> (24 * k)) & 0xFFFFFF
            pixels.append([(entry >> 16) & 255, (entry >> 8) & 255, entry & 255])
        return pixels
    if mode != 1:
        return [[(fill >> 16) & 255, (fill >> 8) & 255, fill & 255]] * 16
    base = word & 0xFFFFFF
    base = [(base >> 16) & 255, (base >> 8) & 255, base & 255]
    sizes = [STEPS[(word >> 30) & 7], STEPS[(word >> 27) & 7], STEPS[(word >> 24) & 7]]
    for i in range(16):
        if i == 0:
            pixels.append(list(base))
            continue
        left = base if i == 8 else pixels[i - 1]
        residual = (word >> (33 + 6 * (i - 1))) & 63
        pixel = []
        for c in range(3):
            code = (residual >> (4 - 2 * c)) & 3
            level = {0: 1, 1: 3, 2: -1, 3: -3}[code] * sizes[c]
            pixel.append(min(max(left[c] + level, 0), 255))
        pixels.append(pixel)
    return pixels


# block sets

def block_sets(rng):
    width, height = 64, 16
    sets = {}
    for kind in ("gradient", "noise", "text", "ui", "random", "flat_blocks", "two_level",
                 "low_amplitude", "special", "two_centroids"):
        image = images.generate({"kind": kind}, width, height, int(rng.integers(0, 1 << 30)))
        sets[kind] = model.block_grid(image, width, height).reshape(-1, 16, 3)
    sets["small_range"] = rng.integers(0, 3, (256, 16, 3)) + rng.integers(0, 250, (256, 1, 3))
    sets["extremes"] = rng.choice([0, 1, 254, 255], (256, 16, 3))
    return sets


def test_against_scalar(rng):
    for iters in (1, 2, 3, 4):
        for name, blocks in block_sets(rng).items():
            result = model.encode_blocks(blocks, iters)
            mismatches = 0
            for n, block in enumerate(blocks):
                word, error = scalar_encode(block, iters)
                if word != model.word_to_int(result["words"][n]) or error != result["error"][n]:
                    mismatches += 1
            check("scalar encode %s iters %d" % (name, iters), mismatches == 0,
                  "%d of %d blocks differ" % (mismatches, len(blocks)))


def test_round_trip(rng):
    for iters in (1, 3, 4):
        for name, blocks in block_sets(rng).items():
            result = model.encode_blocks(blocks, iters)
            decoded = model.decode_words(result["words"])
            error = ((decoded - blocks) ** 2).sum(axis=(1, 2))
            check("round trip %s iters %d" % (name, iters), (error == result["error"]).all())
            check("decision %s iters %d" % (name, iters),
                  (result["palette"] == (result["palette_error"] <= result["predict_error"])).all())


def test_decoder_against_scalar(rng):
    words = rng.integers(0, 256, (2000, 16), dtype=np.uint8)
    fill = 0x5A6B7C
    decoded = model.decode_words(words, fill)
    mismatches = sum(decoded[n].tolist() != scalar_decode(model.word_to_int(w), fill)
                     for n, w in enumerate(words))
    check("decoder against scalar on random words", mismatches == 0, "%d differ" % mismatches)
    modes = np.array([model.word_to_int(w) >> 126 for w in words])
    check("random words cover every mode", set(modes.tolist()) == {0, 1, 2, 3})
    reserved = modes >= 2
    check("reserved mode shows fill", (decoded[reserved] == model.unpack_pixel(fill)).all())


# hand values

def test_solid():
    block = np.tile([[0x12, 0x34, 0x56]], (16, 1))
    result = model.encode_blocks(block[None], 3, trace=True)
    expected = 0
    for k in range(4):
        expected |= 0x123456 << (24 * k)
    check("solid block word", model.word_to_int(result["words"][0]) == expected)
    check("solid block error", result["error"][0] == 0)
    initial = result["palette_detail"]["centroids"][0][0]
    check("solid block four equal centroids", (initial == 16 * np.array([0x12, 0x34, 0x56])).all())


def test_initialization():
    block = np.zeros((16, 3), dtype=np.int64)
    block[5] = [0, 1, 0]
    block[9] = [0, 1, 0]
    detail = model.palette_encode(block[None], 1, trace=True)["centroids"][0][0]
    check("thirds of range 1", detail[:, 1].tolist() == [0, 5, 11, 16])

    block = np.zeros((16, 3), dtype=np.int64)
    block[3] = [0, 255, 0]
    detail = model.palette_encode(block[None], 1, trace=True)["centroids"][0][0]
    check("thirds of range 255", detail[:, 1].tolist() == [0, 1360, 2720, 4080])

    # red and green ranges equal: green is the widest, its extremes pick the points
    block = np.full((16, 3), 100, dtype=np.int64)
    block[2] = [140, 100, 100]
    block[4] = [100, 140, 100]
    block[6] = [60, 100, 100]
    block[7] = [100, 60, 100]
    detail = model.palette_encode(block[None], 1, trace=True)["centroids"][0][0]
    check("green wins a range tie", detail[0].tolist() == [1600, 960, 1600]
          and detail[3].tolist() == [1600, 2240, 1600])

    # red and blue ranges equal: red is the widest
    block = np.full((16, 3), 100, dtype=np.int64)
    block[2] = [140, 100, 100]
    block[4] = [100, 100, 140]
    block[6] = [60, 100, 100]
    block[7] = [100, 100, 60]
    detail = model.palette_encode(block[None], 1, trace=True)["centroids"][0][0]
    check("red wins over blue", detail[0].tolist() == [960, 1600, 1600]
          and detail[3].tolist() == [2240, 1600, 1600])

    # equal extremes: the lowest pixel index is taken
    block = np.full((16, 3), 50, dtype=np.int64)
    block[3] = [10, 0, 50]
    block[8] = [20, 0, 50]
    block[11] = [30, 90, 50]
    block[14] = [40, 90, 50]
    detail = model.palette_encode(block[None], 1, trace=True)["centroids"][0][0]
    check("lowest index among equal extremes", detail[0].tolist() == [160, 0, 800]
          and detail[3].tolist() == [480, 1440, 800])


def test_low_amplitude():
    block = np.zeros((16, 3), dtype=np.int64)
    block[:, 0] = [0, 0, 0, 0, 1, 1, 1, 2, 2, 3, 3, 3, 4, 4, 4, 4]
    block[:, 1:] = 77
    for iters in (1, 2, 3, 4):
        detail = model.palette_encode(block[None], iters, trace=True)
        final = detail["centroids"][-1][0][:, 0].tolist()
        check("low amplitude centroids iters %d" % iters, final == [0, 22, 48, 64], str(final))
        check("low amplitude entries iters %d" % iters,
              detail["entries"][0][:, 0].tolist() == [0, 1, 3, 4])
        check("low amplitude index iters %d" % iters,
              detail["index"][0].tolist() == [0, 0, 0, 0, 1, 1, 1, 1, 1, 2, 2, 2, 3, 3, 3, 3])
        check("low amplitude error iters %d" % iters, detail["error"][0] == 2)

        # last 8.4 centroids against kmeans2 from the same start, within 10 %
        points = block.astype(np.float64)
        engine = nearest_squared_error(points, detail["centroids"][-1][0] / 16.0)
        with warnings.catch_warnings():
            warnings.simplefilter("ignore")
            reference, _ = kmeans2(points, detail["centroids"][0][0] / 16.0, iter=iters,
                                   minit="matrix", missing="warn")
        reference = nearest_squared_error(points, reference)
        check("low amplitude against kmeans2 iters %d" % iters, engine <= 1.1 * reference,
              "%.4f against %.4f" % (engine, reference))


def nearest_squared_error(points, centroids):
    distances = ((points[:, None, :] - centroids[None, :, :]) ** 2).sum(axis=2)
    return float(distances.min(axis=1).sum())


def test_rounded_divide():
    # one channel: points 0, 0, 1 and 9: clusters {0, 0, 1} and {9} after stage one
    block = np.zeros((16, 3), dtype=np.int64)
    block[:, 0] = [0] * 10 + [1] * 5 + [9]
    detail = model.palette_encode(block[None], 1, trace=True)
    initial = detail["centroids"][0][0][:, 0].tolist()
    check("divide initial", initial == [0, 48, 96, 144], str(initial))
    final = detail["centroids"][1][0][:, 0].tolist()
    check("divide rounds to nearest, empty clusters keep", final == [5, 48, 96, 144], str(final))

    # value 2 lies exactly between c0 and c1 and goes to c0, so c0 holds eight points of sum 11
    block[:, 0] = [0, 0, 1] + [2] * 5 + [3] * 2 + [12] * 6
    detail = model.palette_encode(block[None], 1, trace=True)
    initial = detail["centroids"][0][0][:, 0].tolist()
    final = detail["centroids"][1][0][:, 0].tolist()
    check("divide second initial", initial == [0, 64, 128, 192], str(initial))
    check("divide second stage", final == [22, 48, 128, 192], str(final))


def test_swap():
    block = np.full((16, 3), 10, dtype=np.int64)
    block[0] = [200, 200, 200]
    block[1] = [200, 200, 200]
    detail = model.palette_encode(block[None], 3, trace=True)
    unswapped = detail["unswapped"][0]
    index = detail["index"][0]
    check("swap pixel 0 to entry 0", index[0] == 0
          and detail["entries"][0][0].tolist() == [200, 200, 200])
    check("swap keeps other entries", sorted(map(tuple, detail["entries"][0].tolist()))
          == sorted(map(tuple, unswapped.tolist())))
    check("swap indices follow", index.tolist() == [0, 0] + [3] * 14, str(index.tolist()))


def test_step_codes():
    cases = [(0, 0), (1, 1), (3, 1), (4, 2), (6, 2), (7, 3), (12, 3), (13, 4), (18, 4), (19, 5),
             (30, 5), (31, 6), (48, 6), (49, 7), (78, 7), (79, 7), (255, 7)]
    for largest, code in cases:
        block = np.full((16, 3), 100, dtype=np.int64)
        block[:, 1] = 0
        block[12, 1] = largest
        steps = model.predict_encode(block[None])["steps"][0]
        check("step code for M=%d" % largest, steps.tolist() == [0, code, 0], str(steps.tolist()))

    # the pair (8, 0) counts, the pair (8, 7) does not
    block = np.zeros((16, 3), dtype=np.int64)
    block[8:, 2] = 13
    check("pair 8 to 0", model.predict_encode(block[None])["steps"][0].tolist() == [0, 0, 4])
    block = np.zeros((16, 3), dtype=np.int64)
    block[:8, 2] = np.arange(8)
    block[8:, 2] = np.arange(8)
    check("pair 8 to 7 ignored", model.predict_encode(block[None])["steps"][0].tolist() == [0, 0, 1])


def test_quantizer():
    # D = 2 on green: differences from the running prediction
    block = np.zeros((16, 3), dtype=np.int64)
    block[:, 1] = [100, 104, 109, 109, 108, 103, 97, 97, 106, 106, 106, 106, 106, 106, 106, 106]
    result = model.predict_encode(block[None])
    check("quantizer step", result["steps"][0].tolist() == [0, 2, 0])
    green = result["codes"][0][:, 1].tolist()
    recon = result["recon"][0][:, 1].tolist()
    # 104-100=4 -> 00 +2 = 102; 109-102=7 -> 01 +6 = 108; 109-108=1 -> 00 = 110;
    # 108-110=-2 -> 10 = 108; 103-108=-5 -> 11 = 102; 97-102=-5 -> 11 = 96; 97-96=1 -> 00 = 98;
    # row 1 from the base: 106-100=6 -> 01 = 106, then 0 -> 00 +2 = 108, -2 -> 10 = 106, ...
    check("quantizer codes row 0", green[1:8] == [0, 1, 0, 2, 3, 3, 0], str(green))
    check("quantizer recon row 0", recon[1:8] == [102, 108, 110, 108, 102, 96, 98], str(recon))
    check("quantizer codes row 1", green[8:] == [1, 0, 2, 0, 2, 0, 2, 0], str(green))
    check("quantizer recon row 1", recon[8:] == [106, 108, 106, 108, 106, 108, 106, 108], str(recon))

    # zero step: codes still follow the sign
    block = np.full((16, 3), 40, dtype=np.int64)
    result = model.predict_encode(block[None])
    check("zero step codes", (result["codes"][0][1:] == 0).all() and result["error"][0] == 0)


def test_clamp():
    block = np.zeros((16, 3), dtype=np.int64)
    block[:, 0] = [250, 255, 180, 255, 255, 255, 0, 0, 5, 0, 0, 0, 0, 0, 0, 0]
    result = model.predict_encode(block[None])
    recon = result["recon"][0][:, 0]
    check("clamp keeps range", recon.min() >= 0 and recon.max() <= 255)
    steps, codes, error = scalar_predict(block.tolist())
    check("clamp against scalar", error == result["error"][0]
          and steps == result["steps"][0].tolist())
    encoded = model.encode_blocks(block[None], 3)
    decoded = model.decode_words(encoded["words"])[0]
    check("clamp round trip", ((decoded - block) ** 2).sum() == encoded["error"][0])


def test_predict_layout():
    rng = np.random.default_rng(4)
    for _ in range(100):
        block = (rng.integers(20, 235, (1, 3)) + np.cumsum(rng.integers(-6, 7, (16, 3)), axis=0))
        result = model.encode_blocks(block[None], 3, trace=True)
        if not result["palette"][0]:
            break
    check("layout block is predictive", not result["palette"][0])
    detail = result["predict_detail"]
    word = model.word_to_int(result["words"][0])
    check("predictive mode field", word >> 126 == 1)
    check("predictive reserved bits", (word >> 123) & 7 == 0)
    check("predictive base", word & 0xFFFFFF == pixel_int(block[0]))
    steps = detail["steps"][0]
    check("predictive step fields", [(word >> 30) & 7, (word >> 27) & 7, (word >> 24) & 7] == steps.tolist())
    codes = detail["codes"][0]
    fields = [[(word >> (33 + 6 * (i - 1) + shift)) & 3 for shift in (4, 2, 0)] for i in range(1, 16)]
    check("predictive residual fields", fields == codes[1:].tolist())


def test_tie_decision(rng):
    blocks = images.tie_blocks(16, rng)
    result = model.encode_blocks(blocks, 3)
    check("equal errors choose palette",
          (result["palette_error"] == result["predict_error"]).all() and result["palette"].all())


def test_two_centroids(rng):
    for iters in (1, 3):
        blocks = images.two_centroid_blocks(16, rng, iters)
        detail = model.palette_encode(blocks, iters, trace=True)
        entries = detail["unswapped"]
        equal = np.zeros(len(blocks), dtype=bool)
        for a in range(4):
            for b in range(a + 1, 4):
                equal |= (entries[:, a] == entries[:, b]).all(axis=1)
        check("two centroids meet iters %d" % iters, equal.all())
        result = model.encode_blocks(blocks, iters)
        check("two centroid blocks in palette mode iters %d" % iters, result["palette"].all())


# frame level

def frame_settings(width, height, window=(0, 1023, 0, 1023), enable=1, fill=0):
    return model.Settings(enable, enable, width, height, *window, fill)


def test_block_grid():
    width, height = 13, 3
    image = np.arange(width * height * 3).reshape(height, width, 3)
    grid = model.block_grid(image, width, height)
    check("grid shape", grid.shape == (2, 2, 16, 3))
    ok = True
    for by in range(2):
        for bx in range(2):
            for i in range(16):
                column = min(8 * bx + i % 8, width - 1)
                line = min(2 * by + i // 8, height - 1)
                ok &= grid[by, bx, i].tolist() == image[line, column].tolist()
    check("edge replication and odd height", ok)


def test_window():
    settings = frame_settings(36, 6, (1, 4, 1, 5))
    check("window clips to frame", model.window_blocks(settings)
          == [(bx, by) for by in (1, 2) for bx in (1, 2, 3, 4)])
    settings = frame_settings(64, 16, (10, 20, 0, 1023))
    check("window beyond frame is empty", model.window_blocks(settings) == [])
    settings = frame_settings(64, 16, enable=0)
    check("disabled input writes nothing", model.window_blocks(settings) == [])
    build = model.BUILDS["ppc4_i1"]
    settings = frame_settings(24, 5)
    addresses, words = model.encode_frame(build, np.zeros((5, 24, 3), dtype=np.uint8), settings)
    expected = [by * 240 + bx for by in range(3) for bx in range(3)]
    check("addresses use the fixed pitch", addresses.tolist() == expected)
    check("size clamp", model.clamp_size(build, 0, 4000) == (1, 1200)
          and model.clamp_size(build, 2000, 0) == (1920, 1))


def test_width_change(rng):
    build = model.BUILDS["ppc4_i1"]
    store = model.FrameStore(build)
    first = rng.integers(0, 256, (8, 64, 3)).astype(np.uint8)
    store.write(*model.encode_frame(build, first, frame_settings(64, 8)))
    before = store.words.copy()
    second = rng.integers(0, 256, (6, 36, 3)).astype(np.uint8)
    addresses, _ = model.encode_frame(build, second, frame_settings(36, 6, (1, 4, 1, 5)))
    store.write(*model.encode_frame(build, second, frame_settings(36, 6, (1, 4, 1, 5))))
    changed = np.flatnonzero((store.words != before).any(axis=1))
    check("width change writes only the window", set(changed.tolist()) <= set(addresses.tolist()))
    scan = store.scan(frame_settings(36, 6))
    first_words = model.encode_frame(build, first, frame_settings(64, 8))[1]
    first_decoded = model.decode_words(first_words).reshape(4, 8, 2, 8, 3).transpose(0, 2, 1, 3, 4) \
        .reshape(8, 64, 3)
    check("rows outside the window keep old words", (scan[0:2] == first_decoded[0:2, :36]).all()
          and (scan[:, 0:8] == first_decoded[:6, 0:8]).all())


def test_scan():
    build = model.BUILDS["ppc4_i1"]
    store = model.FrameStore(build)
    reserved = model.word_from_int(2 << 126)
    store.words[240 + 1] = reserved
    scan = store.scan(frame_settings(24, 5, fill=0xABCDEF))
    fill = [0xAB, 0xCD, 0xEF]
    check("reserved block shows fill", (scan[2:4, 8:16] == fill).all())
    check("zero words show black", (scan[0:2] == 0).all() and (scan[4] == 0).all())
    check("odd height scan shape", scan.shape == (5, 24, 3))
    scan = store.scan(frame_settings(24, 5, enable=0, fill=0x010203))
    check("disabled scan shows fill", (scan == [1, 2, 3]).all())


def test_control():
    build = model.BUILDS["ppc4_i1"]
    control = model.Control(build)
    first = frame_settings(64, 8)
    second = frame_settings(32, 4, fill=0x111111)
    check("reset settings", control.input_active.width == 1920 and not control.scan_active.scan_enable)

    control.commit(first, now=False)
    control.scan_vsync()
    check("linked commit waits for the input", not control.scan_active.scan_enable)
    control.input_vsync()
    check("input copies at its VSYNC", control.input_active == first)
    control.scan_vsync()
    check("scan copies after the link", control.scan_active == first)

    control.commit(second, now=True)
    control.scan_vsync()
    check("commit now loads the scan side", control.scan_active == second)
    check("commit now arms the input", control.input_armed and control.input_active == first)
    control.input_vsync()
    check("input takes the commit now set", control.input_active == second)

    control.input_vsync()
    control.scan_vsync()
    check("unarmed sides keep their settings", control.input_active == second
          and control.scan_active == second)


def test_geometry():
    build = model.BUILDS["ppc4_i1"]
    settings = frame_settings(40, 7)
    check("complete frame", model.input_geometry(build, settings) == (4, 0, False))
    check("short frame keeps whole pairs", model.input_geometry(build, settings, lines=6) == (3, 0, True))
    check("short frame of odd lines", model.input_geometry(build, settings, lines=5) == (2, 0, True))
    check("extra lines ignored", model.input_geometry(build, settings, lines=9) == (4, 0, True))
    check("extra beats ignored", model.input_geometry(build, settings, beats=11) == (4, 0, True))
    check("short line stops the frame", model.input_geometry(build, settings, beats=9) == (0, 0, True))
    single = frame_settings(40, 1)
    check("short single line keeps complete blocks",
          model.input_geometry(build, single, beats=5) == (0, 2, True))
    disabled = frame_settings(40, 7, enable=0)
    check("no geometry error while disabled",
          model.input_geometry(build, disabled, lines=3)[2] is False)
    coords = model.window_blocks(single, 0, 2)
    check("partial row blocks", coords == [(0, 0), (1, 0)])


def test_sequences():
    base = {"build": "ppc4_i1", "seed": 5, "memory": {"init": "zero"}}

    def run(frames, timing=None):
        case = dict(base, name="probe", frames=frames)
        if timing:
            case["timing"] = timing
        with tempfile.TemporaryDirectory() as outdir:
            path = os.path.join(outdir, "probe.json")
            with open(path, "w") as handle:
                json.dump(case, handle)
            return gen_case.run_case(gen_case.load_case(path))

    _, records, flags = run([{"width": 32, "height": 4}, {"width": 16, "height": 2, "commit": "none"}])
    check("commit none keeps the settings", records[1]["input"].width == 32
          and records[1]["scan_settings"].width == 32)

    _, records, _ = run([{"width": 32, "height": 4, "fill": "000001"},
                         {"width": 16, "height": 2, "fill": "000002", "program_line": 1}])
    check("program line commit now reaches the scan frame before it",
          records[0]["scan_settings"].fill == 2 and records[1]["input"].width == 16)
    _, records, _ = run([{"width": 32, "height": 4, "fill": "000001"},
                         {"width": 16, "height": 2, "fill": "000002", "program_line": 1,
                          "commit": "linked"}])
    check("program line linked commit waits for the next input frame",
          records[0]["scan_settings"].fill == 1 and records[1]["scan_settings"].fill == 2)

    _, records, _ = run([{"width": 32, "height": 4, "image": {"kind": "solid", "color": "ffffff"},
                          "reset_after_writes": 3}])
    scan = records[0]["scan"]
    check("reset keeps only the writes taken", (scan[0:2, 0:24] == 255).all() and (scan[0:2, 24:] == 0).all()
          and (scan[2:] == 0).all())
    check("reset writes listed whole", len(records[0]["addresses"]) == 8)

    _, records, flags = run([{"width": 32, "height": 4, "scan_reset_line": 1},
                             {"width": 32, "height": 4, "commit": "none"}])
    check("scan reset returns the registers", records[1]["input"].in_enable == 0
          and len(records[1]["addresses"]) == 0)

    _, records, flags = run([{"width": 32, "height": 4, "in_lines": 3}])
    check("short frame flags geometry", flags["geometry"] and len(records[0]["addresses"]) == 4)


def test_control_sequences():
    base = {"build": "ppc4_i1", "seed": 6, "memory": {"init": "zero"}}

    def run(frames, expect=None):
        case = dict(base, name="probe", frames=frames)
        if expect:
            case["expect"] = expect
        with tempfile.TemporaryDirectory() as outdir:
            path = os.path.join(outdir, "probe.json")
            with open(path, "w") as handle:
                json.dump(case, handle)
            loaded = gen_case.load_case(path)
            gen_case.write_case(loaded, outdir)
            lines = open(os.path.join(outdir, "expect.txt")).read().splitlines()
            return gen_case.run_case(loaded)[1], lines

    solid = {"kind": "solid", "color": "ffffff"}
    records, _ = run([{"width": 32, "height": 4, "window": [1, 2, 0, 1023], "image": solid},
                      {"width": 32, "height": 4, "window": [1, 2, 0, 1023], "fill": "00ff00",
                       "input_run": 0},
                      {"width": 32, "height": 4, "window": [1, 2, 0, 1023], "fill": "00ff00",
                       "commit": "none", "stray_win_x0": 3, "stray_win_x1": 3}])
    check("stopped input writes nothing", len(records[1]["addresses"]) == 0)
    check("commit now reaches the scan without an input VSYNC",
          records[1]["scan_settings"].fill == 0x00FF00)
    check("stopped input leaves the committed set for the next VSYNC",
          records[2]["input"].fill == 0x00FF00 and list(records[2]["addresses"]) == [1, 2, 241, 242])

    records, _ = run([{"width": 32, "height": 4},
                      {"width": 32, "height": 4, "window": [0, 1, 0, 1023], "commit": "linked",
                       "program_line": 1},
                      {"width": 32, "height": 4, "window": [2, 3, 0, 1023], "commit": "linked",
                       "commit_at_vsync": 1},
                      {"width": 32, "height": 4, "window": [2, 3, 0, 1023], "commit": "none"}])
    check("a VSYNC meeting a commit copies the older set",
          (records[1]["input"].x0, records[1]["input"].x1) == (0, 1))
    check("the commit at the VSYNC applies at the next one",
          (records[2]["input"].x0, records[2]["input"].x1) == (2, 3)
          and (records[3]["input"].x0, records[3]["input"].x1) == (2, 3))

    records, _ = run([{"width": 32, "height": 4, "fill": "000001"},
                      {"width": 24, "height": 4, "fill": "000002", "commit": "linked",
                       "commit_at_scan_vsync": 1},
                      {"width": 16, "height": 4, "fill": "000003", "commit": "both",
                       "commit_at_scan_vsync": 1},
                      {"width": 16, "height": 4, "commit": "none", "scan_cut_row": 1}])
    check("a scan VSYNC meeting a commit copies the older set",
          [record["scan_settings"].fill for record in records] == [1, 2, 3, 3])
    check("a commit at the scan VSYNC reaches the input at the next one",
          [record["input"].width for record in records] == [32, 24, 16, 16])

    records, _ = run([{"width": 32, "height": 4, "scan_reset_after_reads": 3},
                      {"width": 32, "height": 4, "commit": "none"}])
    check("reset after a read returns the registers", records[1]["input"].in_enable == 0)
    records, _ = run([{"width": 32, "height": 4, "reset_all": 1},
                      {"width": 32, "height": 4, "fill": "123456"}])
    check("reset in every port, then a committed frame", records[1]["input"].in_enable == 1
          and records[1]["scan_settings"].fill == 0x123456)

    _, lines = run([{"width": 32, "height": 4}], expect={"underruns": "counted"})
    check("counted underruns", "+underruns_counted=1" in lines
          and not any(line.startswith("+expect_underruns") for line in lines))

    for frames in ([{"width": 32, "height": 4, "commit_at_vsync": 1}],
                   [{"width": 32, "height": 4, "input_run": 0},
                    {"width": 32, "height": 4, "commit_at_vsync": 1}],
                   [{"width": 32, "height": 4, "reset_all": 1}],
                   [{"width": 32, "height": 4, "scan_cut_row": 1},
                    {"width": 32, "height": 4, "commit_at_scan_vsync": 1}],
                   [{"width": 32, "height": 4, "stray_vsync": 1, "stray_win_x0": 1}]):
        try:
            run(frames)
            check("refused sequence %s" % frames, False)
        except gen_case.CaseError:
            check("refused sequence", True)


def test_image_kinds():
    kinds = ("solid", "gradient", "noise", "text", "ui", "random", "mosaic", "flat_blocks",
             "two_level", "low_amplitude", "two_centroids", "special")
    for kind in kinds:
        shapes_ok = True
        for width, height in ((1, 1), (5, 3), (13, 7), (70, 2)):
            image = images.generate({"kind": kind}, width, height, 9)
            shapes_ok &= image.shape == (height, width, 3) and image.dtype == np.uint8
        again = images.generate({"kind": kind}, 13, 7, 9)
        check("image kind %s shapes" % kind, shapes_ok)
        check("image kind %s repeats on its seed" % kind,
              (again == images.generate({"kind": kind}, 13, 7, 9)).all())


def test_cases():
    paths = gen_case.case_paths()
    check("case files present", len(paths) >= 10)
    for path in paths:
        case = gen_case.load_case(path)
        name = case["name"]
        try:
            gen_case.check_timing(case, model.BUILDS[case["build"]])
            gen_case.check_sequence(case)
            check("case %s timing and sequence" % name, True)
        except (ValueError, KeyError) as error:
            check("case %s timing and sequence" % name, False, str(error))
        blocks = sum(-(-int(f["width"]) // 8) * -(-int(f["height"]) // 2) for f in case["frames"])
        check("case %s size" % name, blocks <= 4000 or case.get("long", False), "%d blocks" % blocks)

    with tempfile.TemporaryDirectory() as outdir:
        path = os.path.join(outdir, "probe.json")
        with open(path, "w") as handle:
            json.dump({"build": "ppc4_i1", "seed": 3, "memory": {"init": "random"},
                       "frames": [{"width": 21, "height": 5, "window": [1, 1023, 0, 1023],
                                   "image": {"kind": "text"}},
                                  {"width": 13, "height": 3, "scan_enable": 0, "fill": "00ff00"}]},
                      handle)
        gen_case.write_case(gen_case.load_case(path), outdir)
        lines = {name: open(os.path.join(outdir, name)).read().splitlines()
                 for name in os.listdir(outdir) if name != "probe.json"}
        check("probe frame lines", len(lines["frame_0.hex"]) == 105 and len(lines["frame_1.hex"]) == 39)
        check("probe scan lines", len(lines["scan_0.hex"]) == 105)
        check("probe disabled scan is empty", len(lines["scan_1.hex"]) == 0)
        writes = [line.split() for line in lines["writes_0.hex"]]
        check("probe writes", [int(a, 16) for a, _ in writes]
              == [by * 240 + bx for by in range(3) for bx in (1, 2)])
        check("probe write format", all(len(a) == 5 and len(d) == 32 for a, d in writes))
        check("probe memory image", len(lines["mem_init.hex"]) == 240 * 600)
        check("probe args", "+f1_scan_enable=0" in lines["args.txt"] and "+frames=2" in lines["args.txt"])
        check("probe expect", "+expect_f0_writes=6" in lines["expect.txt"])


def main():
    rng = np.random.default_rng(2024)
    test_solid()
    test_initialization()
    test_low_amplitude()
    test_rounded_divide()
    test_swap()
    test_step_codes()
    test_quantizer()
    test_clamp()
    test_predict_layout()
    test_tie_decision(rng)
    test_two_centroids(rng)
    test_decoder_against_scalar(rng)
    test_round_trip(rng)
    test_against_scalar(rng)
    test_block_grid()
    test_window()
    test_width_change(rng)
    test_scan()
    test_control()
    test_geometry()
    test_sequences()
    test_control_sequences()
    test_image_kinds()
    test_cases()
    print("%d passed, %d failed" % (results["passed"], results["failed"]))
    return 1 if results["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
