#!/usr/bin/env python3
"""Mean PSNR and palette error against SciPy's kmeans2 over the generated image set."""

import argparse
import json
import os
import sys
import time
import warnings

import numpy as np
from scipy.cluster.vq import kmeans2

ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..")
sys.path.insert(0, os.path.join(ROOT, "model"))

import gfbc_model as model  # noqa: E402
import images  # noqa: E402
import palette_trace as trace  # noqa: E402

DEFAULT_SET = os.path.join(ROOT, "tests", "cases", "quality", "generated_set.json")

PSNR_TARGET = 38.0
PSNR_CAP = 100.0
BLOCK_PSNR_FLOOR = 30.0
ERROR_MARGIN = 1.10
ERROR_FRACTION_TARGET = 0.95
PEAK = 255.0

CHUNK = 32768
KMEANS_BATCH = 16
KMEANS_SPACING = 1024.0
KMEANS_CHECK_STRIDE = 211


def load_set(path, iters):
    with open(path) as handle:
        entries = json.load(handle)["images"]
    for entry in entries:
        picture = images.generate(entry["image"], entry["width"], entry["height"], entry["seed"],
                                  iters)
        yield entry["name"], picture


def psnr(squared_error, samples):
    """PSNR in dB of a squared error summed over samples, capped at PSNR_CAP."""
    squared_error = np.asarray(squared_error, dtype=np.float64)
    with np.errstate(divide="ignore"):
        value = 10 * np.log10(PEAK * PEAK * samples / squared_error)
    return np.minimum(value, PSNR_CAP)


def joined(parts):
    first = parts[0]
    if isinstance(first, dict):
        return {key: joined([part[key] for part in parts]) for key in first}
    if isinstance(first, list):
        return [joined([part[n] for part in parts]) for n in range(len(first))]
    return np.concatenate(parts)


def chunked(function, blocks, *args, **kwargs):
    """Run a model function over blocks in chunks and join its results."""
    return joined([function(blocks[start:start + CHUNK], *args, **kwargs)
                   for start in range(0, len(blocks), CHUNK)])


class BlockSet:
    """Every block of the set, the distinct blocks among them and where each came from."""

    def __init__(self, names, pictures):
        self.names = names
        self.shapes = [picture.shape for picture in pictures]
        grids = [model.block_grid(picture, picture.shape[1], picture.shape[0])
                 for picture in pictures]
        self.grid_shapes = [grid.shape[:2] for grid in grids]
        blocks = np.concatenate([grid.reshape(-1, model.BLOCK_PIXELS, 3) for grid in grids])
        self.image_of = np.repeat(np.arange(len(grids)), [grid.shape[0] * grid.shape[1]
                                                          for grid in grids])
        self.offsets = np.concatenate([[0], np.cumsum([grid.shape[0] * grid.shape[1]
                                                       for grid in grids])])
        keys = np.ascontiguousarray(blocks.astype(np.uint8).reshape(len(blocks), -1))
        keys = keys.view(np.dtype((np.void, keys.shape[1]))).ravel()
        _, first, inverse = np.unique(keys, return_index=True, return_inverse=True)
        self.unique = blocks[first]
        self.first = first
        self.inverse = inverse.ravel()
        self.weight = np.bincount(self.inverse, minlength=len(first))

    def origin(self, n):
        """Image, bx and by of the first copy of distinct block n."""
        index = self.first[n]
        image = self.image_of[index]
        position = index - self.offsets[image]
        columns = self.grid_shapes[image][1]
        return self.names[image], position % columns, position // columns

    def image_blocks(self, image, values):
        return values[self.inverse[self.offsets[image]:self.offsets[image + 1]]]


def decoded_image(blocks, grid_shape, shape):
    rows, columns = grid_shape
    image = blocks.reshape(rows, columns, 2, model.BLOCK_COLS, 3).transpose(0, 2, 1, 3, 4)
    return image.reshape(rows * 2, columns * model.BLOCK_COLS, 3)[:shape[0], :shape[1]]


def psnr_section(blockset, pictures, encoded, iters, out):
    decoded = chunked(lambda words: {"pixels": model.decode_words(words)},
                      encoded["words"])["pixels"]
    unique_error = ((decoded - blockset.unique) ** 2).sum(axis=(1, 2))
    rows, low_blocks, values, lossy = [], [], [], []
    pooled_error, pooled_samples = 0, 0
    for image, (name, picture) in enumerate(zip(blockset.names, pictures)):
        shape, grid_shape = blockset.shapes[image], blockset.grid_shapes[image]
        reconstructed = decoded_image(blockset.image_blocks(image, decoded), grid_shape, shape)
        error = int(((reconstructed - picture.astype(np.int64)) ** 2).sum())
        samples = picture.size
        value = float(psnr(error, samples))
        values.append(value)
        if error:
            lossy.append(value)
        pooled_error += error
        pooled_samples += samples

        block_psnr = psnr(blockset.image_blocks(image, unique_error), model.BLOCK_PIXELS * 3)
        palette = blockset.image_blocks(image, encoded["palette"])
        low = np.flatnonzero(block_psnr < BLOCK_PSNR_FLOOR)
        columns = grid_shape[1]
        for n in low:
            mode = "palette" if palette[n] else "predictive"
            low_blocks.append((name, n % columns, n // columns, mode, float(block_psnr[n])))
        rows.append("%-22s %4dx%-4d %7d %8.1f%% %8s %7d" % (
            name, shape[1], shape[0], len(palette), 100.0 * palette.mean(),
            "%.2f" % value if error else "lossless", len(low)))

    with open(os.path.join(out, "blocks_under_30db.txt"), "w") as handle:
        for entry in low_blocks:
            handle.write("%s %d %d %s %.2f\n" % entry)
    print("blocks under %.0f dB at %d stages (image, bx, by, mode, PSNR dB):"
          % (BLOCK_PSNR_FLOOR, iters))
    for entry in low_blocks:
        print("  %s %d %d %s %.2f" % entry)

    return {
        "rows": rows,
        "mean": float(np.mean(values)),
        "lossy mean": float(np.mean(lossy)) if lossy else PSNR_CAP,
        "lossy count": len(lossy),
        "count": len(values),
        "pooled": float(psnr(pooled_error, pooled_samples)),
        "low": len(low_blocks),
    }


def scipy_stages(blocks, initial, stages):
    """kmeans2 from the engine's initial centroids, with the centroids after every stage.

    Each stage is one call with iter=1 started from the centroids that the stage before left,
    which is exactly the loop that kmeans2 runs for iter=stages. The blocks go KMEANS_BATCH to a
    call and every block keeps its own four clusters. A fourth coordinate holds KMEANS_SPACING
    times the block's place in the batch, on its points and its centroids alike. It adds exactly
    zero to a distance within a block, and more than any RGB distance to another block's
    centroid, so each block ends as a call of its own would leave it. missing="warn" keeps an
    empty cluster at its previous centroid, which is the engine's rule, and its warnings are
    silenced.
    """
    history = [np.empty(initial.shape, dtype=np.float64) for _ in range(stages)]
    with warnings.catch_warnings():
        warnings.simplefilter("ignore")
        for start in range(0, len(blocks), KMEANS_BATCH):
            points = blocks[start:start + KMEANS_BATCH]
            count = len(points)
            tag = KMEANS_SPACING * np.arange(count)
            data = np.column_stack([points.reshape(-1, 3), np.repeat(tag, model.BLOCK_PIXELS)])
            book = np.column_stack([initial[start:start + count].reshape(-1, 3),
                                    np.repeat(tag, model.PALETTE_SIZE)])
            for stage in range(stages):
                book, _ = kmeans2(data, book, iter=1, minit="matrix", missing="warn",
                                  check_finite=False)
                history[stage][start:start + count] = \
                    book.reshape(count, model.PALETTE_SIZE, 4)[:, :, :3]
    return history


def scipy_single(blocks, initial, iters):
    result = np.empty(initial.shape, dtype=np.float64)
    with warnings.catch_warnings():
        warnings.simplefilter("ignore")
        for n in range(len(blocks)):
            result[n], _ = kmeans2(blocks[n], initial[n].copy(), iter=iters, minit="matrix",
                                   missing="warn", check_finite=False)
    return result


def palette_error_section(blockset, encoded, psnr_iters, iters_list, out):
    rows, fractions, mismatches = [], {}, {}

    # palette blocks at every stage count, and kmeans2 once over all of them
    details, chosen = {}, {}
    for iters in iters_list:
        if iters == psnr_iters:
            details[iters] = encoded["palette_detail"]
        else:
            details[iters] = chunked(model.palette_encode, blockset.unique, iters, trace=True)
        chosen[iters] = np.flatnonzero(details[iters]["error"] <= encoded["predict_error"])
    union = np.unique(np.concatenate(list(chosen.values())))
    initial = details[iters_list[0]]["centroids"][0][union] / 16.0
    history = scipy_stages(blockset.unique[union].astype(np.float64), initial, max(iters_list))

    for iters in iters_list:
        detail, picked = details[iters], chosen[iters]
        blocks = blockset.unique[picked]
        final = history[iters - 1][np.searchsorted(union, picked)]

        # chained batches against single calls on a fixed sample
        sample = np.arange(0, len(picked), KMEANS_CHECK_STRIDE)
        single = scipy_single(blocks[sample].astype(np.float64),
                              detail["centroids"][0][picked[sample]] / 16.0, iters)
        mismatches[iters] = int((single != final[sample]).any(axis=(1, 2)).sum())

        engine = trace.nearest_error_fixed(blocks, detail["centroids"][-1][picked])
        reference = trace.nearest_error(blocks, final)
        rounded = detail["error"][picked].astype(np.float64)
        weights = blockset.weight[picked]

        # both sides are exact sums of squares, so the slack only absorbs float rounding
        slack = 1e-9 * (1 + reference)
        within = engine <= ERROR_MARGIN * reference + slack
        rounded_within = rounded <= ERROR_MARGIN * reference + slack
        total = weights.sum()
        fraction = weights[within].sum() / total
        fractions[iters] = fraction
        positive = reference > 0
        ratio = np.average(engine[positive] / reference[positive], weights=weights[positive])
        failing = np.flatnonzero(~within)
        rows.append("%6d %9d %8d %11.2f%% %11.2f%% %10.4f %8d %8d" % (
            iters, total, len(picked), 100 * fraction,
            100 * weights[rounded_within].sum() / total, ratio, weights[failing].sum(),
            len(sample)))

        listed = [(*blockset.origin(picked[n]), weights[n], engine[n], reference[n])
                  for n in failing]
        with open(os.path.join(out, "palette_error_failing_i%d.txt" % iters), "w") as handle:
            for entry in listed:
                handle.write("%s %d %d %d %.4f %.4f\n" % entry)
        print("palette blocks outside 10%% of kmeans2 at %d stages "
              "(image, bx, by of the first copy, copies, engine error, kmeans2 error):" % iters)
        for entry in listed:
            print("  %s %d %d %d %.4f %.4f" % entry)
    return rows, fractions, mismatches


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--set", default=DEFAULT_SET)
    parser.add_argument("--psnr-iters", type=int, default=3)
    parser.add_argument("--iters", type=int, nargs="+", default=[1, 2, 3, 4])
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    started = time.time()

    names, pictures = [], []
    for name, picture in load_set(args.set, args.psnr_iters):
        names.append(name)
        pictures.append(picture)
    blockset = BlockSet(names, pictures)
    encoded = chunked(model.encode_blocks, blockset.unique, args.psnr_iters, trace=True)

    quality = psnr_section(blockset, pictures, encoded, args.psnr_iters, args.out)
    rows, fractions, mismatches = palette_error_section(blockset, encoded, args.psnr_iters,
                                                        args.iters, args.out)

    # figures last, so that they follow the lists
    missed = []
    print()
    print("PSNR of the model's decode at %d Lloyd stages" % args.psnr_iters)
    print("%-22s %9s %7s %9s %8s %7s" % ("image", "size", "blocks", "palette", "PSNR dB",
                                         "<30 dB"))
    for row in quality["rows"]:
        print(row)
    verdict = "met" if quality["mean"] >= PSNR_TARGET else "MISSED"
    print("mean PSNR %.2f dB over %d images (a lossless image counts as %.0f dB), "
          "target %.1f dB: %s" % (quality["mean"], quality["count"], PSNR_CAP, PSNR_TARGET,
                                  verdict))
    print("mean PSNR of the %d lossy images %.2f dB, PSNR of the whole set's squared error "
          "%.2f dB" % (quality["lossy count"], quality["lossy mean"], quality["pooled"]))
    print("%d blocks under %.0f dB" % (quality["low"], BLOCK_PSNR_FLOOR))
    if quality["mean"] < PSNR_TARGET:
        missed.append("mean PSNR")

    print()
    print("palette error of the last 8.4 centroids against scipy.cluster.vq.kmeans2")
    print("%6s %9s %8s %12s %12s %10s %8s %8s" % ("stages", "blocks", "unique", "within 10%",
                                                  "8-bit within", "mean ratio", "outside",
                                                  "checked"))
    for row in rows:
        print(row)
    for iters, fraction in fractions.items():
        if fraction < ERROR_FRACTION_TARGET:
            missed.append("palette error at %d stages (%.2f%%)" % (iters, 100 * fraction))
        if mismatches[iters]:
            missed.append("batched kmeans2 differs from single calls on %d blocks at %d stages"
                          % (mismatches[iters], iters))
    print("target: at least %.0f%% of palette blocks within 10%%" % (100 * ERROR_FRACTION_TARGET))

    print()
    print("quality run took %.0f s" % (time.time() - started))
    if missed:
        print("FAIL quality: missed " + ", ".join(missed))
        return 1
    print("PASS quality")
    return 0


if __name__ == "__main__":
    sys.exit(main())
