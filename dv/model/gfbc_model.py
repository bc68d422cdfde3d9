"""Transaction-level reference model of the Goanna-FBC codec and frame store."""

from dataclasses import dataclass

import numpy as np

BLOCK_COLS = 8
BLOCK_PIXELS = 16
PALETTE_SIZE = 4
WORD_BITS = 128
WORD_BYTES = 16

MODE_PALETTE = 0
MODE_PREDICT = 1

STEP_SIZE = np.array([0, 1, 2, 4, 6, 10, 16, 26], dtype=np.int64)
STEP_THRESHOLD = 3 * STEP_SIZE

# widest channel tie order: green, red, blue
WIDEST_ORDER = np.array([1, 0, 2])

# predictive chains: pixel i is predicted from pixel PREDECESSOR[i]
PREDECESSOR = np.array([0, 0, 1, 2, 3, 4, 5, 6, 0, 8, 9, 10, 11, 12, 13, 14])

# residual code to level multiplier of D: 00 +D, 01 +3D, 10 -D, 11 -3D
CODE_LEVEL = np.array([1, 3, -1, -3], dtype=np.int64)


@dataclass(frozen=True)
class Build:
    pixels_per_clk: int = 4
    lloyd_iters: int = 3
    max_width: int = 1920
    max_height: int = 1200
    write_fifo_depth: int = 16

    @property
    def pitch(self):
        return -(-self.max_width // BLOCK_COLS)

    @property
    def rows(self):
        return -(-self.max_height // 2)


BUILDS = {
    "ppc4_i3": Build(pixels_per_clk=4, lloyd_iters=3),
    "ppc4_i1": Build(pixels_per_clk=4, lloyd_iters=1),
    "ppc2_i3": Build(pixels_per_clk=2, lloyd_iters=3),
    "ppc4_i2": Build(pixels_per_clk=4, lloyd_iters=2, max_width=720, max_height=1600),
    "ppc2_i4": Build(pixels_per_clk=2, lloyd_iters=4, max_width=2560, max_height=1600),
    "ppc4_i4": Build(pixels_per_clk=4, lloyd_iters=4, max_width=2560, max_height=1600),
    "ppc4_i1_f4": Build(pixels_per_clk=4, lloyd_iters=1, max_width=720, write_fifo_depth=4),
    "ppc2_i1_f8": Build(pixels_per_clk=2, lloyd_iters=1, max_width=720, write_fifo_depth=8),
}


def pack_pixel(rgb):
    rgb = np.asarray(rgb, dtype=np.int64)
    return (rgb[..., 0] << 16) | (rgb[..., 1] << 8) | rgb[..., 2]


def unpack_pixel(value):
    value = np.asarray(value, dtype=np.int64)
    return np.stack([(value >> 16) & 0xFF, (value >> 8) & 0xFF, value & 0xFF], axis=-1)


# encoder

def palette_encode(pixels, iters, trace=False):
    """Palette path for blocks (N, 16, 3). Returns entries, indices and error."""
    pixels = np.asarray(pixels, dtype=np.int64)
    count = pixels.shape[0]
    rows = np.arange(count)

    # initialization
    ranges = pixels.max(axis=1) - pixels.min(axis=1)
    widest = WIDEST_ORDER[np.argmax(ranges[:, WIDEST_ORDER], axis=1)]
    values = pixels[rows, :, widest]
    low = pixels[rows, np.argmin(values, axis=1)]
    high = pixels[rows, np.argmax(values, axis=1)]
    centroids = np.stack([
        16 * low,
        (16 * (2 * low + high) + 1) // 3,
        (16 * (low + 2 * high) + 1) // 3,
        16 * high,
    ], axis=1)
    history = [centroids]

    # lloyd stages
    scaled = 16 * pixels
    for _ in range(iters):
        distance = ((scaled[:, :, None, :] - centroids[:, None, :, :]) ** 2).sum(axis=3)
        member = np.argmin(distance, axis=2)[:, :, None] == np.arange(PALETTE_SIZE)
        members = member.sum(axis=1)
        sums = np.einsum("npk,npc->nkc", member.astype(np.int64), pixels)
        divisor = np.maximum(members, 1)[:, :, None]
        updated = (16 * sums + divisor // 2) // divisor
        centroids = np.where(members[:, :, None] > 0, updated, centroids)
        history.append(centroids)

    # final stage
    entries = (centroids + 8) >> 4
    distance = ((pixels[:, :, None, :] - entries[:, None, :, :]) ** 2).sum(axis=3)
    index = np.argmin(distance, axis=2)
    error = distance.min(axis=2).sum(axis=1)

    # reorder so that pixel 0 shows entry 0
    first = index[:, 0]
    swapped = entries.copy()
    swapped[rows, 0] = entries[rows, first]
    swapped[rows, first] = entries[rows, 0]
    index = np.where(index == 0, first[:, None], np.where(index == first[:, None], 0, index))

    result = {"entries": swapped, "index": index, "error": error}
    if trace:
        result["centroids"] = history
        result["unswapped"] = entries
    return result


def predict_encode(pixels):
    """Predictive path for blocks (N, 16, 3). Returns base, steps, codes and error."""
    pixels = np.asarray(pixels, dtype=np.int64)

    # step codes
    later = np.arange(1, BLOCK_PIXELS)
    largest = np.abs(pixels[:, later] - pixels[:, PREDECESSOR[later]]).max(axis=1)
    steps = np.minimum((STEP_THRESHOLD[None, None, :] < largest[:, :, None]).sum(axis=2), 7)
    size = STEP_SIZE[steps]

    # closed-loop chains
    recon = np.empty_like(pixels)
    recon[:, 0] = pixels[:, 0]
    codes = np.zeros_like(pixels)
    for i in later:
        prediction = recon[:, PREDECESSOR[i]]
        diff = pixels[:, i] - prediction
        code = np.where(diff > 2 * size, 1,
                        np.where(diff >= 0, 0,
                                 np.where(diff >= -2 * size, 2, 3)))
        codes[:, i] = code
        recon[:, i] = np.clip(prediction + CODE_LEVEL[code] * size, 0, 255)

    error = ((recon - pixels) ** 2).sum(axis=(1, 2))
    return {"base": pixels[:, 0].copy(), "steps": steps, "codes": codes, "error": error,
            "recon": recon}


def _set_field(bits, lsb, width, value):
    value = np.asarray(value, dtype=np.int64)
    for bit in range(width):
        bits[:, WORD_BITS - 1 - (lsb + bit)] = (value >> bit) & 1


def encode_blocks(pixels, iters, trace=False):
    """Encode blocks (N, 16, 3) into words (N, 16) uint8, most significant byte first."""
    pixels = np.asarray(pixels, dtype=np.int64).reshape(-1, BLOCK_PIXELS, 3)
    count = pixels.shape[0]
    palette = palette_encode(pixels, iters, trace)
    predict = predict_encode(pixels)
    use_palette = palette["error"] <= predict["error"]

    # palette word
    palette_bits = np.zeros((count, WORD_BITS), dtype=np.uint8)
    _set_field(palette_bits, 126, 2, np.full(count, MODE_PALETTE))
    for i in range(1, BLOCK_PIXELS):
        _set_field(palette_bits, 96 + 2 * (i - 1), 2, palette["index"][:, i])
    for k in range(PALETTE_SIZE):
        _set_field(palette_bits, 24 * k, 24, pack_pixel(palette["entries"][:, k]))

    # predictive word
    predict_bits = np.zeros((count, WORD_BITS), dtype=np.uint8)
    _set_field(predict_bits, 126, 2, np.full(count, MODE_PREDICT))
    codes = predict["codes"]
    for i in range(1, BLOCK_PIXELS):
        residual = (codes[:, i, 0] << 4) | (codes[:, i, 1] << 2) | codes[:, i, 2]
        _set_field(predict_bits, 33 + 6 * (i - 1), 6, residual)
    steps = predict["steps"]
    _set_field(predict_bits, 24, 9, (steps[:, 0] << 6) | (steps[:, 1] << 3) | steps[:, 2])
    _set_field(predict_bits, 0, 24, pack_pixel(predict["base"]))

    bits = np.where(use_palette[:, None], palette_bits, predict_bits)
    words = np.packbits(bits, axis=1)
    error = np.where(use_palette, palette["error"], predict["error"])
    result = {"words": words, "palette": use_palette, "error": error,
              "palette_error": palette["error"], "predict_error": predict["error"]}
    if trace:
        result["palette_detail"] = palette
        result["predict_detail"] = predict
    return result


# decoder, kept apart from the encoder

def _word_limbs(words):
    words = np.asarray(words, dtype=np.uint8).reshape(-1, WORD_BYTES)
    weights = np.uint64(1) << (np.arange(7, -1, -1, dtype=np.uint64) * np.uint64(8))
    high = (words[:, :8].astype(np.uint64) * weights).sum(axis=1, dtype=np.uint64)
    low = (words[:, 8:].astype(np.uint64) * weights).sum(axis=1, dtype=np.uint64)
    return high, low


def _field(limbs, lsb, width):
    high, low = limbs
    mask = np.uint64((1 << width) - 1)
    if lsb >= 64:
        value = high >> np.uint64(lsb - 64)
    elif lsb + width <= 64:
        value = low >> np.uint64(lsb)
    else:
        value = (low >> np.uint64(lsb)) | (high << np.uint64(64 - lsb))
    return (value & mask).astype(np.int64)


def decode_words(words, fill=0):
    """Decode words (N, 16) uint8 into pixels (N, 16, 3). Reserved modes show fill."""
    limbs = _word_limbs(words)
    count = limbs[0].shape[0]
    mode = _field(limbs, 126, 2)
    out = np.empty((count, BLOCK_PIXELS, 3), dtype=np.int64)

    # palette mode
    palette = np.stack([unpack_pixel(_field(limbs, 24 * k, 24)) for k in range(PALETTE_SIZE)],
                       axis=1)
    selected = np.zeros((count, BLOCK_PIXELS), dtype=np.int64)
    for i in range(1, BLOCK_PIXELS):
        selected[:, i] = _field(limbs, 96 + 2 * (i - 1), 2)
    palette_pixels = np.take_along_axis(palette, selected[:, :, None], axis=1)

    # predictive mode
    base = unpack_pixel(_field(limbs, 0, 24))
    delta = np.stack([STEP_SIZE[_field(limbs, 30, 3)],
                      STEP_SIZE[_field(limbs, 27, 3)],
                      STEP_SIZE[_field(limbs, 24, 3)]], axis=1)
    predict_pixels = np.empty((count, BLOCK_PIXELS, 3), dtype=np.int64)
    for row in range(2):
        left = base
        for column in range(BLOCK_COLS):
            i = row * BLOCK_COLS + column
            if i == 0:
                predict_pixels[:, 0] = base
                continue
            residual = _field(limbs, 33 + 6 * (i - 1), 6)
            code = np.stack([(residual >> 4) & 3, (residual >> 2) & 3, residual & 3], axis=1)
            magnitude = np.where((code & 1) == 1, 3 * delta, delta)
            level = np.where(code >= 2, -magnitude, magnitude)
            left = np.clip(left + level, 0, 255)
            predict_pixels[:, i] = left

    out[:] = unpack_pixel(fill)
    out[mode == MODE_PALETTE] = palette_pixels[mode == MODE_PALETTE]
    out[mode == MODE_PREDICT] = predict_pixels[mode == MODE_PREDICT]
    return out


def word_hex(words):
    return [bytes(row).hex() for row in np.asarray(words, dtype=np.uint8)]


def word_from_int(value):
    return np.frombuffer(int(value).to_bytes(WORD_BYTES, "big"), dtype=np.uint8).copy()


def word_to_int(word):
    return int.from_bytes(bytes(np.asarray(word, dtype=np.uint8)), "big")


# frame level

@dataclass
class Settings:
    in_enable: int = 0
    scan_enable: int = 0
    width: int = 1920
    height: int = 1200
    x0: int = 0
    x1: int = 1023
    y0: int = 0
    y1: int = 1023
    fill: int = 0


def clamp_size(build, width, height):
    """FRAME_SIZE keeps 12 bits of each field and clamps to 1 to the build maximum."""
    width = min(max(int(width) & 0xFFF, 1), build.max_width)
    height = min(max(int(height) & 0xFFF, 1), build.max_height)
    return width, height


def register_settings(build, in_enable, scan_enable, width, height, window, fill):
    """Settings as the registers store them."""
    width, height = clamp_size(build, width, height)
    x0, x1, y0, y1 = (int(value) & 0x3FF for value in window)
    return Settings(int(in_enable) & 1, int(scan_enable) & 1, width, height, x0, x1, y0, y1,
                    int(fill) & 0xFFFFFF)


class Control:
    """Pending, committed, staging and active settings with the armed flags and the link."""

    def __init__(self, build):
        self.build = build
        self.reset()

    def reset(self):
        initial = Settings(width=self.build.max_width, height=self.build.max_height)
        self.pending = initial
        self.committed = initial
        self.staging = initial
        self.input_active = initial
        self.scan_active = initial
        self.input_armed = False
        self.scan_armed = False
        self.linked = False

    def clock(self, commit=None, now=False, input_vsync=False, scan_vsync=False):
        """One clock of events. Every load reads the copies and flags as they were at its start."""
        input_load = input_vsync and self.input_armed
        scan_load = scan_vsync and self.scan_armed
        link_load = input_load and self.linked
        committed, staging = self.committed, self.staging

        if input_load:
            self.input_active = committed
        if scan_load:
            self.scan_active = staging
        if link_load:
            self.staging = committed
        self.scan_armed = link_load or (self.scan_armed and not scan_vsync)
        if input_vsync:
            self.input_armed = False
        if input_load:
            self.linked = False

        # the newer pending set of a commit wins over the link load
        if commit is not None:
            self.pending = commit
            self.committed = commit
            self.input_armed = True
            self.linked = not now
            if now:
                self.staging = commit
                self.scan_armed = True

    def commit(self, settings, now):
        self.clock(commit=settings, now=now)

    def input_vsync(self):
        self.clock(input_vsync=True)

    def scan_vsync(self):
        self.clock(scan_vsync=True)


def block_grid(image, width, height):
    """Blocks (BR, BPR, 16, 3) of an image (H, W, 3) with edge replication."""
    image = np.asarray(image, dtype=np.int64)[:height, :width]
    blocks_per_row = -(-width // BLOCK_COLS)
    block_rows = -(-height // 2)
    columns = np.minimum(np.arange(blocks_per_row * BLOCK_COLS), width - 1)
    lines = np.minimum(np.arange(block_rows * 2), height - 1)
    padded = image[lines][:, columns]
    return padded.reshape(block_rows, 2, blocks_per_row, BLOCK_COLS, 3) \
                 .transpose(0, 2, 1, 3, 4).reshape(block_rows, blocks_per_row, BLOCK_PIXELS, 3)


def input_geometry(build, settings, lines=None, beats=None):
    """Blocks completed by a frame of the given lines and beats, and whether it is a geometry error.

    Returns the number of complete block rows, the number of blocks completed in the row
    after them, and the error flag.
    """
    width, height = settings.width, settings.height
    needed = -(-width // build.pixels_per_clk)
    lines = height if lines is None else lines
    beats = needed if beats is None else beats
    block_rows = -(-height // 2)
    error = bool(settings.in_enable) and (lines != height or beats != needed)

    if beats < needed:
        # the first line ends short and no later block is written; only a single-line frame
        # completes blocks in that line, those whose last column arrived before the end
        if height == 1 and lines >= 1:
            delivered = beats * build.pixels_per_clk
            partial = sum(1 for bx in range(-(-width // BLOCK_COLS))
                          if min(BLOCK_COLS * bx + 7, width - 1) < delivered)
            return 0, partial, error
        return 0, 0, error
    if lines >= height:
        return block_rows, 0, error
    return lines // 2, 0, error


def window_blocks(settings, complete_rows=None, partial=0):
    """Block coordinates written for the settings, in raster order."""
    if not settings.in_enable:
        return []
    blocks_per_row = -(-settings.width // BLOCK_COLS)
    block_rows = -(-settings.height // 2)
    complete_rows = block_rows if complete_rows is None else complete_rows
    x_last = min(settings.x1, blocks_per_row - 1)
    y_last = min(settings.y1, block_rows - 1)
    coords = []
    for by in range(settings.y0, y_last + 1):
        for bx in range(settings.x0, x_last + 1):
            if by < complete_rows or (by == complete_rows and bx < partial):
                coords.append((bx, by))
    return coords


def encode_frame(build, image, settings, lines=None, beats=None):
    """Writes of one input frame as (addresses, words) in the order they must be made."""
    complete_rows, partial, _ = input_geometry(build, settings, lines, beats)
    coords = window_blocks(settings, complete_rows, partial)
    if not coords:
        return np.zeros(0, dtype=np.int64), np.zeros((0, WORD_BYTES), dtype=np.uint8)
    grid = block_grid(image, settings.width, settings.height)
    bx = np.array([c[0] for c in coords])
    by = np.array([c[1] for c in coords])
    words = encode_blocks(grid[by, bx], build.lloyd_iters)["words"]
    return by * build.pitch + bx, words


class FrameStore:
    """Word-addressed frame memory of PITCH * ROWS words."""

    def __init__(self, build, init=None):
        self.build = build
        size = build.pitch * build.rows
        if init is None:
            self.words = np.zeros((size, WORD_BYTES), dtype=np.uint8)
        else:
            self.words = np.array(init, dtype=np.uint8).reshape(size, WORD_BYTES)

    def write(self, addresses, words):
        for address, word in zip(addresses, words):
            self.words[address] = word

    def scan(self, settings):
        """Expected scan output (H, W, 3) of the active area for the scan settings."""
        width, height = settings.width, settings.height
        fill = unpack_pixel(settings.fill)
        if not settings.scan_enable:
            return np.broadcast_to(fill, (height, width, 3)).copy()
        blocks_per_row = -(-width // BLOCK_COLS)
        block_rows = -(-height // 2)
        addresses = (np.arange(block_rows)[:, None] * self.build.pitch
                     + np.arange(blocks_per_row)[None, :]).reshape(-1)
        pixels = decode_words(self.words[addresses], settings.fill)
        frame = pixels.reshape(block_rows, blocks_per_row, 2, BLOCK_COLS, 3) \
                      .transpose(0, 2, 1, 3, 4).reshape(block_rows * 2, blocks_per_row * BLOCK_COLS, 3)
        return frame[:height, :width]
