"""Test images on fixed seeds: gradients, text, UI elements, noise and special blocks."""

import numpy as np

import gfbc_model as model

# 5x7 glyphs, one row per entry, bit 4 leftmost
FONT = {
    "A": (0x0E, 0x11, 0x11, 0x1F, 0x11, 0x11, 0x11),
    "B": (0x1E, 0x11, 0x11, 0x1E, 0x11, 0x11, 0x1E),
    "C": (0x0E, 0x11, 0x10, 0x10, 0x10, 0x11, 0x0E),
    "D": (0x1E, 0x11, 0x11, 0x11, 0x11, 0x11, 0x1E),
    "E": (0x1F, 0x10, 0x10, 0x1E, 0x10, 0x10, 0x1F),
    "F": (0x1F, 0x10, 0x10, 0x1E, 0x10, 0x10, 0x10),
    "G": (0x0E, 0x11, 0x10, 0x17, 0x11, 0x11, 0x0F),
    "H": (0x11, 0x11, 0x11, 0x1F, 0x11, 0x11, 0x11),
    "I": (0x0E, 0x04, 0x04, 0x04, 0x04, 0x04, 0x0E),
    "J": (0x07, 0x02, 0x02, 0x02, 0x02, 0x12, 0x0C),
    "K": (0x11, 0x12, 0x14, 0x18, 0x14, 0x12, 0x11),
    "L": (0x10, 0x10, 0x10, 0x10, 0x10, 0x10, 0x1F),
    "M": (0x11, 0x1B, 0x15, 0x15, 0x11, 0x11, 0x11),
    "N": (0x11, 0x11, 0x19, 0x15, 0x13, 0x11, 0x11),
    "O": (0x0E, 0x11, 0x11, 0x11, 0x11, 0x11, 0x0E),
    "P": (0x1E, 0x11, 0x11, 0x1E, 0x10, 0x10, 0x10),
    "Q": (0x0E, 0x11, 0x11, 0x11, 0x15, 0x12, 0x0D),
    "R": (0x1E, 0x11, 0x11, 0x1E, 0x14, 0x12, 0x11),
    "S": (0x0F, 0x10, 0x10, 0x0E, 0x01, 0x01, 0x1E),
    "T": (0x1F, 0x04, 0x04, 0x04, 0x04, 0x04, 0x04),
    "U": (0x11, 0x11, 0x11, 0x11, 0x11, 0x11, 0x0E),
    "V": (0x11, 0x11, 0x11, 0x11, 0x11, 0x0A, 0x04),
    "W": (0x11, 0x11, 0x11, 0x15, 0x15, 0x15, 0x0A),
    "X": (0x11, 0x11, 0x0A, 0x04, 0x0A, 0x11, 0x11),
    "Y": (0x11, 0x11, 0x11, 0x0A, 0x04, 0x04, 0x04),
    "Z": (0x1F, 0x01, 0x02, 0x04, 0x08, 0x10, 0x1F),
    "0": (0x0E, 0x11, 0x13, 0x15, 0x19, 0x11, 0x0E),
    "1": (0x04, 0x0C, 0x04, 0x04, 0x04, 0x04, 0x0E),
    "2": (0x0E, 0x11, 0x01, 0x02, 0x04, 0x08, 0x1F),
    "3": (0x1F, 0x02, 0x04, 0x02, 0x01, 0x11, 0x0E),
    "4": (0x02, 0x06, 0x0A, 0x12, 0x1F, 0x02, 0x02),
    "5": (0x1F, 0x10, 0x1E, 0x01, 0x01, 0x11, 0x0E),
    "6": (0x06, 0x08, 0x10, 0x1E, 0x11, 0x11, 0x0E),
    "7": (0x1F, 0x01, 0x02, 0x04, 0x08, 0x08, 0x08),
    "8": (0x0E, 0x11, 0x11, 0x0E, 0x11, 0x11, 0x0E),
    "9": (0x0E, 0x11, 0x11, 0x0F, 0x01, 0x02, 0x0C),
    " ": (0x00, 0x00, 0x00, 0x00, 0x00, 0x00, 0x00),
    ".": (0x00, 0x00, 0x00, 0x00, 0x00, 0x0C, 0x0C),
    ",": (0x00, 0x00, 0x00, 0x00, 0x0C, 0x04, 0x08),
    ":": (0x00, 0x0C, 0x0C, 0x00, 0x0C, 0x0C, 0x00),
    "-": (0x00, 0x00, 0x00, 0x1F, 0x00, 0x00, 0x00),
    "!": (0x04, 0x04, 0x04, 0x04, 0x04, 0x00, 0x04),
    "?": (0x0E, 0x11, 0x01, 0x02, 0x04, 0x00, 0x04),
    "/": (0x00, 0x01, 0x02, 0x04, 0x08, 0x10, 0x00),
    "%": (0x18, 0x19, 0x02, 0x04, 0x08, 0x13, 0x03),
    "(": (0x02, 0x04, 0x08, 0x08, 0x08, 0x04, 0x02),
    ")": (0x08, 0x04, 0x02, 0x02, 0x02, 0x04, 0x08),
}

GLYPH_WIDTH = 5
GLYPH_HEIGHT = 7
CELL_WIDTH = 6
CELL_HEIGHT = 9

SAMPLE_TEXT = (
    "BATTERY 87% WIFI CONNECTED 12:45 SETTINGS DISPLAY BRIGHTNESS AUTO. "
    "NEW MESSAGE FROM THE SERVICE DESK: YOUR DEVICE IS UP TO DATE! "
    "FRAME 0123456789 (PARTIAL UPDATE) WINDOW / PITCH - OK? "
)

# low-amplitude block of the palette precision case: 0 x4, 1 x3, 2 x2, 3 x3, 4 x4
LOW_AMPLITUDE_LEVELS = np.array([0, 0, 0, 0, 1, 1, 1, 2, 2, 3, 3, 3, 4, 4, 4, 4])


def parse_color(text):
    return model.unpack_pixel(int(str(text), 16))


def _rng(seed, *salt):
    return np.random.default_rng([int(seed), *salt])


def _to_image(array):
    return np.clip(np.rint(array), 0, 255).astype(np.uint8)


def _tile_blocks(blocks, width, height):
    """Place blocks (N, 16, 3) on the block grid in raster order, repeating as needed."""
    blocks_per_row = -(-width // 8)
    block_rows = -(-height // 2)
    total = blocks_per_row * block_rows
    chosen = np.asarray(blocks)[np.arange(total) % len(blocks)]
    image = chosen.reshape(block_rows, blocks_per_row, 2, 8, 3).transpose(0, 2, 1, 3, 4)
    image = image.reshape(block_rows * 2, blocks_per_row * 8, 3)
    return image[:height, :width].astype(np.uint8)


# smooth content

def gradient(width, height, rng, direction="diagonal", colors=None):
    if colors is None:
        start, end = rng.integers(0, 256, (2, 3))
    else:
        start, end = (parse_color(c) for c in colors)
    y, x = np.mgrid[0:height, 0:width].astype(np.float64)
    if direction == "horizontal":
        t = x / max(width - 1, 1)
    elif direction == "vertical":
        t = y / max(height - 1, 1)
    elif direction == "radial":
        radius = np.hypot(x - width / 2, y - height / 2)
        t = radius / max(radius.max(), 1)
    else:
        t = (x + y) / max(width + height - 2, 1)
    return _to_image(start + (end - start) * t[..., None])


def noise(width, height, rng, scale=16, octaves=3, amplitude=60.0):
    """Value noise over a random base colour, bilinear between lattice points."""
    image = np.zeros((height, width, 3))
    y, x = np.mgrid[0:height, 0:width].astype(np.float64)
    cell = float(scale)
    weight = amplitude
    for _ in range(octaves):
        grid = rng.normal(0.0, 1.0, (int(height / cell) + 2, int(width / cell) + 2, 3))
        gy, gx = y / cell, x / cell
        iy, ix = gy.astype(int), gx.astype(int)
        fy, fx = (gy - iy)[..., None], (gx - ix)[..., None]
        top = grid[iy, ix] * (1 - fx) + grid[iy, ix + 1] * fx
        bottom = grid[iy + 1, ix] * (1 - fx) + grid[iy + 1, ix + 1] * fx
        image += weight * (top * (1 - fy) + bottom * fy)
        cell = max(cell / 2, 1.0)
        weight /= 2
    base = rng.integers(64, 192, 3)
    return _to_image(base + image)


def render_text(width, height, rng, text=SAMPLE_TEXT, scale=1, foreground=None,
                background=None, smooth=False):
    """Text from the bitmap font, wrapped over the whole image."""
    fg = parse_color(foreground) if foreground else np.array([20, 20, 24])
    bg = parse_color(background) if background else np.array([242, 240, 236])
    columns = max(width // (CELL_WIDTH * scale), 1)
    lines = -(-height // (CELL_HEIGHT * scale))
    text = text.upper()
    offset = int(rng.integers(0, len(text)))
    mask = np.zeros((lines * CELL_HEIGHT, columns * CELL_WIDTH), dtype=bool)
    for line in range(lines):
        for column in range(columns):
            glyph = FONT.get(text[(offset + line * columns + column) % len(text)], FONT["?"])
            for row, bits in enumerate(glyph):
                for dot in range(GLYPH_WIDTH):
                    if bits & (1 << (GLYPH_WIDTH - 1 - dot)):
                        mask[line * CELL_HEIGHT + 1 + row, column * CELL_WIDTH + dot] = True
    mask = np.kron(mask, np.ones((scale, scale), dtype=bool))
    canvas = np.zeros((height, width))
    rows_used = min(height, mask.shape[0])
    columns_used = min(width, mask.shape[1])
    canvas[:rows_used, :columns_used] = mask[:rows_used, :columns_used]
    if smooth:
        # soften the horizontal edges the way subpixel-free antialiasing does
        padded = np.pad(canvas, ((0, 0), (1, 1)), mode="edge")
        canvas = 0.25 * padded[:, :-2] + 0.5 * padded[:, 1:-1] + 0.25 * padded[:, 2:]
    return _to_image(bg + (fg - bg) * canvas[..., None])


def ui(width, height, rng):
    """Flat panels, framed buttons, progress bars, round icons and labels."""
    image = np.zeros((height, width, 3))
    image[:] = rng.integers(200, 250, 3)
    title = min(12, height)
    image[:title] = gradient(width, title, rng, "vertical")

    for _ in range(max(2, width * height // 1500)):
        x0 = int(rng.integers(0, max(width - 8, 1)))
        y0 = int(rng.integers(0, max(height - 4, 1)))
        x1 = min(width, x0 + int(rng.integers(8, 80)))
        y1 = min(height, y0 + int(rng.integers(4, 24)))
        kind = rng.integers(0, 4)
        face = rng.integers(0, 256, 3)
        if kind == 0:
            image[y0:y1, x0:x1] = face
            image[y0, x0:x1] = image[y1 - 1, x0:x1] = face // 2
            image[y0:y1, x0] = image[y0:y1, x1 - 1] = face // 2
        elif kind == 1:
            fraction = rng.uniform(0.1, 0.9)
            split = x0 + int((x1 - x0) * fraction)
            image[y0:y1, x0:x1] = (230, 230, 230)
            if split > x0:
                image[y0:y1, x0:split] = gradient(split - x0, y1 - y0, rng, "horizontal")
        elif kind == 2:
            y, x = np.mgrid[y0:y1, x0:x1]
            radius = min(x1 - x0, y1 - y0) / 2
            centre_y, centre_x = (y0 + y1) / 2, (x0 + x1) / 2
            coverage = np.clip(radius - np.hypot(y - centre_y + 0.5, x - centre_x + 0.5), 0, 1)
            image[y0:y1, x0:x1] += (face - image[y0:y1, x0:x1]) * coverage[..., None]
        else:
            label = render_text(x1 - x0, y1 - y0, rng, foreground="%06x" % int(model.pack_pixel(face // 3)),
                                background="%06x" % int(model.pack_pixel(face)))
            image[y0:y1, x0:x1] = label
    return _to_image(image)


# vector glyphs

def _arc(cx, cy, rx, ry, start, end):
    count = max(2, int(np.ceil(abs(end - start) / 12.0)) + 1)
    angles = np.radians(np.linspace(start, end, count))
    return list(zip(cx + rx * np.cos(angles), cy + ry * np.sin(angles)))


def _ring(cx, cy, rx, ry):
    return _arc(cx, cy, rx, ry, 0, 360)


# stroke centre lines in glyph units: baseline at 0, y up, cap height 10, x-height 7,
# with the ink width first
GLYPH_STROKES = {
    "a": (6, [_ring(3, 3.5, 3, 3.5), [(6, 7), (6, 0)]]),
    "b": (6, [[(0, 10), (0, 0)], _ring(3, 3.5, 3, 3.5)]),
    "c": (5.6, [_arc(3, 3.5, 3, 3.5, 40, 320)]),
    "d": (6, [[(6, 10), (6, 0)], _ring(3, 3.5, 3, 3.5)]),
    "e": (6, [[(0, 3.6), (6, 3.6)] + _arc(3, 3.5, 3, 3.5, 0, 320)]),
    "f": (4.2, [[(1.5, 0)] + _arc(3.2, 8.3, 1.7, 1.7, 180, 40), [(0, 7), (4.2, 7)]]),
    "g": (6, [_ring(3, 3.5, 3, 3.5), [(6, 7)] + _arc(3, -0.5, 3, 2.5, 0, -160)]),
    "h": (6, [[(0, 10), (0, 0)], _arc(3, 4, 3, 3, 180, 0) + [(6, 0)]]),
    "i": (0, [[(0, 0), (0, 7)], [(0, 9.4), (0, 9.6)]]),
    "j": (3, [[(3, 9.4), (3, 9.6)], [(3, 7)] + _arc(1.5, -1.5, 1.5, 1.5, 0, -150)]),
    "k": (5.6, [[(0, 10), (0, 0)], [(5.5, 7), (0, 2.4)], [(2, 4.3), (5.6, 0)]]),
    "l": (0, [[(0, 10), (0, 0)]]),
    "m": (9, [[(0, 7), (0, 0)], _arc(2.25, 4.5, 2.25, 2.5, 180, 0) + [(4.5, 0)],
              _arc(6.75, 4.5, 2.25, 2.5, 180, 0) + [(9, 0)]]),
    "n": (6, [[(0, 7), (0, 0)], _arc(3, 4, 3, 3, 180, 0) + [(6, 0)]]),
    "o": (6, [_ring(3, 3.5, 3, 3.5)]),
    "p": (6, [[(0, 7), (0, -3)], _ring(3, 3.5, 3, 3.5)]),
    "q": (6, [[(6, 7), (6, -3)], _ring(3, 3.5, 3, 3.5)]),
    "r": (4.6, [[(0, 7), (0, 0)], _arc(3.5, 4, 3.5, 3, 180, 70)]),
    "s": (5.6, [_arc(2.8, 5.25, 2.6, 1.75, 30, 270) + _arc(2.8, 1.75, 2.8, 1.75, 90, -150)]),
    "t": (4, [[(1.3, 9.5)] + _arc(2.8, 1.5, 1.5, 1.5, 180, 300), [(0, 7), (4, 7)]]),
    "u": (6, [[(0, 7)] + _arc(3, 3, 3, 3, 180, 360), [(6, 7), (6, 0)]]),
    "v": (6, [[(0, 7), (3, 0), (6, 7)]]),
    "w": (9, [[(0, 7), (2.25, 0), (4.5, 6), (6.75, 0), (9, 7)]]),
    "x": (6, [[(0, 7), (6, 0)], [(0, 0), (6, 7)]]),
    "y": (6, [[(0, 7), (3.1, 0.3)], [(6, 7), (2, -3), (0.6, -3)]]),
    "z": (6, [[(0, 7), (6, 7), (0, 0), (6, 0)]]),
    "A": (7, [[(0, 0), (3.5, 10), (7, 0)], [(1.3, 3.6), (5.7, 3.6)]]),
    "B": (6.2, [[(0, 5), (0, 10), (3.3, 10)] + _arc(3.3, 7.5, 2.5, 2.5, 90, -90) + [(0, 5)],
                [(0, 5), (0, 0), (3.6, 0)] + _arc(3.6, 2.5, 2.6, 2.5, -90, 90) + [(0, 5)]]),
    "C": (6.6, [_arc(3.8, 5, 3.8, 5, 45, 315)]),
    "D": (7, [[(2.5, 0), (0, 0), (0, 10), (2.5, 10)] + _arc(2.5, 5, 4.5, 5, 90, -90)]),
    "E": (6, [[(6, 10), (0, 10), (0, 0), (6, 0)], [(0, 5.1), (5, 5.1)]]),
    "F": (6, [[(6, 10), (0, 10), (0, 0)], [(0, 5.1), (5, 5.1)]]),
    "G": (7.6, [_arc(3.8, 5, 3.8, 5, 45, 340) + [(7.5, 4.6), (4.3, 4.6)]]),
    "H": (7, [[(0, 0), (0, 10)], [(7, 0), (7, 10)], [(0, 5.1), (7, 5.1)]]),
    "I": (0, [[(0, 0), (0, 10)]]),
    "J": (5, [[(5, 10)] + _arc(2.5, 2.8, 2.5, 2.8, 0, -180)]),
    "K": (6.4, [[(0, 0), (0, 10)], [(6.2, 10), (0, 3.4)], [(2.3, 5.8), (6.4, 0)]]),
    "L": (5.6, [[(0, 10), (0, 0), (5.6, 0)]]),
    "M": (8.4, [[(0, 0), (0, 10), (4.2, 1.5), (8.4, 10), (8.4, 0)]]),
    "N": (7, [[(0, 0), (0, 10), (7, 0), (7, 10)]]),
    "O": (8, [_ring(4, 5, 4, 5)]),
    "P": (6.2, [[(0, 0), (0, 10), (3.4, 10)] + _arc(3.4, 7.4, 2.8, 2.6, 90, -90) + [(0, 4.8)]]),
    "Q": (8.2, [_ring(4, 5, 4, 5), [(4.6, 2.6), (8.2, -0.6)]]),
    "R": (6.4, [[(0, 0), (0, 10), (3.4, 10)] + _arc(3.4, 7.4, 2.8, 2.6, 90, -90) + [(0, 4.8)],
                [(3.2, 4.8), (6.4, 0)]]),
    "S": (6.4, [_arc(3.3, 7.5, 3.0, 2.5, 25, 270) + _arc(3.3, 2.5, 3.1, 2.5, 90, -155)]),
    "T": (7, [[(0, 10), (7, 10)], [(3.5, 10), (3.5, 0)]]),
    "U": (7, [[(0, 10)] + _arc(3.5, 3.5, 3.5, 3.5, 180, 360) + [(7, 10)]]),
    "V": (7, [[(0, 10), (3.5, 0), (7, 10)]]),
    "W": (10, [[(0, 10), (2.5, 0), (5, 8.5), (7.5, 0), (10, 10)]]),
    "X": (7, [[(0, 10), (7, 0)], [(0, 0), (7, 10)]]),
    "Y": (7, [[(0, 10), (3.5, 5), (7, 10)], [(3.5, 5), (3.5, 0)]]),
    "Z": (7, [[(0, 10), (7, 10), (0, 0), (7, 0)]]),
    "0": (6, [_ring(3, 5, 3, 5)]),
    "1": (3, [[(0, 8), (3, 10), (3, 0)]]),
    "2": (6.2, [_arc(3, 7, 3, 3, 155, -35) + [(0, 0), (6.2, 0)]]),
    "3": (6.1, [_arc(3, 7.6, 2.8, 2.4, 150, -90) + _arc(3, 2.6, 3.1, 2.6, 90, -150)]),
    "4": (6.4, [[(4.8, 0), (4.8, 10), (0, 3), (6.4, 3)]]),
    "5": (6, [[(5.6, 10), (0.7, 10), (0.3, 5.6)] + _arc(3, 3.2, 3, 3.2, 140, -150)]),
    "6": (6, [_ring(3, 3.2, 3, 3.2), _arc(4.0, 3.2, 3.9, 6.8, 180, 75)]),
    "7": (6, [[(0, 10), (6, 10), (2, 0)]]),
    "8": (6, [_ring(3, 7.6, 2.6, 2.4), _ring(3, 2.6, 3, 2.6)]),
    "9": (6, [_ring(3, 6.8, 3, 3.2), _arc(2.0, 6.8, 3.9, 6.8, 0, -105)]),
    ".": (0, [[(0, 0.1), (0, 0.3)]]),
    ",": (1, [[(1, 0.6), (0, -1.8)]]),
    ":": (0, [[(0, 0.1), (0, 0.3)], [(0, 6.5), (0, 6.7)]]),
    "!": (0, [[(0, 10), (0, 3)], [(0, 0.1), (0, 0.3)]]),
    "?": (5.6, [_arc(2.8, 7.4, 2.8, 2.6, 160, -60) + [(2.8, 3.2)], [(2.8, 0.1), (2.8, 0.3)]]),
    "-": (3.6, [[(0, 4), (3.6, 4)]]),
    "'": (0, [[(0, 10), (0, 7.4)]]),
    "/": (5, [[(0, -1), (5, 10.5)]]),
    "%": (8, [_ring(1.6, 7.8, 1.6, 2.2), _ring(6.4, 2.2, 1.6, 2.2), [(0.6, 0), (7.4, 10)]]),
    "(": (1.6, [_arc(5.4, 3.5, 5.4, 7.5, 135, 225)]),
    ")": (1.6, [_arc(-3.8, 3.5, 5.4, 7.5, 45, -45)]),
    "+": (6, [[(3, 1), (3, 7)], [(0, 4), (6, 4)]]),
    " ": (3, []),
}

GLYPH_EM = 14.0
GLYPH_ASCENT = 11.0
GLYPH_DESCENT = 3.6
GLYPH_SPACING = 2.0
GLYPH_SAMPLES = 8
SUBPIXEL_STEPS = 4

_glyph_tiles = {}

WORDS = (
    "the a of and to in is for on with your display panel refresh rate brightness battery "
    "settings network update message calendar today tomorrow meeting photos music video camera "
    "weather sunny cloudy notes reminder download complete storage available connected paired "
    "headset controller tracking boundary guardian room scale passthrough window volume "
    "notifications privacy account sign out search results recent files shared folder edit "
    "view share delete archive reply forward inbox draft sent schedule alarm timer stopwatch "
    "night mode colour temperature text size bold contrast zoom keyboard language region "
    "wallpaper theme dark light automatic manual restart later install now version frame "
    "partial window pitch latency memory signal strong weak offline online sync backup"
).split()


def _bayer(size):
    matrix = np.zeros((1, 1))
    while matrix.shape[0] < size:
        matrix = np.block([[4 * matrix, 4 * matrix + 2], [4 * matrix + 3, 4 * matrix + 1]])
    return (matrix + 0.5) / matrix.size


def _sample_grid(height, width, samples):
    y = (np.arange(height * samples) + 0.5) / samples
    x = (np.arange(width * samples) + 0.5) / samples
    return y[:, None], x[None, :]


def _coverage(inside, height, width, samples):
    return inside.reshape(height, samples, width, samples).mean(axis=(1, 3))


def _stroke_coverage(strokes, height, width, radius, samples):
    """Coverage (H, W) of round-capped strokes whose points are in pixel coordinates."""
    distance = np.full((height * samples, width * samples), np.inf)
    y_all, x_all = _sample_grid(height, width, samples)
    reach = radius + 1.0
    for points in strokes:
        points = np.asarray(points, dtype=np.float64)
        if len(points) == 1:
            points = np.repeat(points, 2, axis=0)
        for (ax, ay), (bx, by) in zip(points[:-1], points[1:]):
            r0 = max(int((min(ay, by) - reach) * samples), 0)
            r1 = min(int((max(ay, by) + reach) * samples) + 1, height * samples)
            c0 = max(int((min(ax, bx) - reach) * samples), 0)
            c1 = min(int((max(ax, bx) + reach) * samples) + 1, width * samples)
            if r1 <= r0 or c1 <= c0:
                continue
            y, x = y_all[r0:r1], x_all[:, c0:c1]
            dx, dy = bx - ax, by - ay
            length = dx * dx + dy * dy
            t = np.clip(((x - ax) * dx + (y - ay) * dy) / length, 0, 1) if length else 0.0
            near = (x - ax - t * dx) ** 2 + (y - ay - t * dy) ** 2
            np.minimum(distance[r0:r1, c0:c1], near, out=distance[r0:r1, c0:c1])
    return _coverage(distance <= radius * radius, height, width, samples)


def _polygon_coverage(polygons, height, width, samples=4):
    """Even-odd fill coverage (H, W) of closed polygons in pixel coordinates."""
    y, x = _sample_grid(height, width, samples)
    inside = np.zeros((height * samples, width * samples), dtype=bool)
    for polygon in polygons:
        points = np.asarray(polygon, dtype=np.float64)
        for (ax, ay), (bx, by) in zip(points, np.roll(points, -1, axis=0)):
            if ay == by:
                continue
            crosses = (ay <= y) != (by <= y)
            edge = ax + (y - ay) * (bx - ax) / (by - ay)
            inside ^= crosses & (x < edge)
    return _coverage(inside, height, width, samples)


def _rounded_rect_coverage(height, width, box, radius, samples=4):
    """Coverage of a rounded rectangle (x0, y0, x1, y1) inside a tile of H x W pixels."""
    x0, y0, x1, y1 = box
    radius = min(radius, (x1 - x0) / 2, (y1 - y0) / 2)
    y, x = _sample_grid(height, width, samples)
    qx = np.maximum(np.abs(x - (x0 + x1) / 2) - (x1 - x0) / 2 + radius, 0)
    qy = np.maximum(np.abs(y - (y0 + y1) / 2) - (y1 - y0) / 2 + radius, 0)
    return _coverage(qx * qx + qy * qy <= radius * radius, height, width, samples)


def _blur(array, sigma):
    reach = int(np.ceil(3 * sigma))
    taps = np.exp(-0.5 * (np.arange(-reach, reach + 1) / sigma) ** 2)
    taps /= taps.sum()
    height, width = array.shape
    padded = np.pad(array, reach)
    across = sum(taps[k] * padded[:, k:k + width] for k in range(len(taps)))
    return sum(taps[k] * across[k:k + height] for k in range(len(taps)))


def _paint(image, top, left, coverage, color, opacity=1.0):
    """Blend a colour (or an image of the tile's size) into image under coverage."""
    height, width = image.shape[:2]
    rows, columns = coverage.shape
    y0, x0 = max(top, 0), max(left, 0)
    y1, x1 = min(top + rows, height), min(left + columns, width)
    if y1 <= y0 or x1 <= x0:
        return
    alpha = opacity * coverage[y0 - top:y1 - top, x0 - left:x1 - left, None]
    color = np.asarray(color, dtype=np.float64)
    if color.ndim == 3:
        color = color[y0 - top:y1 - top, x0 - left:x1 - left]
    region = image[y0:y1, x0:x1]
    region += (color - region) * alpha


def _glyph_tile(char, size, weight, phase_x, phase_y):
    """Coverage tile of a glyph and the pixel of the tile that holds the pen position."""
    key = (char, size, weight, phase_x, phase_y)
    if key not in _glyph_tiles:
        ink, strokes = GLYPH_STROKES[char]
        unit = size / GLYPH_EM
        radius = 0.5 * weight * unit
        left = int(np.ceil(radius)) + 1
        top = int(np.ceil(GLYPH_ASCENT * unit)) + 1
        width = left + int(np.ceil((ink + weight + GLYPH_SPACING) * unit)) + 2
        height = top + int(np.ceil(GLYPH_DESCENT * unit)) + 2
        bearing = 0.5 * (weight + GLYPH_SPACING)
        pen_x = left + phase_x / SUBPIXEL_STEPS
        pen_y = top + phase_y / SUBPIXEL_STEPS
        outline = [[(pen_x + (bearing + x) * unit, pen_y - y * unit) for x, y in stroke]
                   for stroke in strokes]
        _glyph_tiles[key] = (_stroke_coverage(outline, height, width, radius, GLYPH_SAMPLES),
                             top, left)
    return _glyph_tiles[key]


def _advance(char, size, weight):
    return (GLYPH_STROKES[char][0] + weight + GLYPH_SPACING) * size / GLYPH_EM


def text_width(text, size, weight=1.3):
    return sum(_advance(char, size, weight) for char in text)


def fit_text(text, size, weight, room):
    """Leading words of text that fit in room pixels."""
    words = text.split(" ")
    while len(words) > 1 and text_width(" ".join(words), size, weight) > room:
        words.pop()
    return " ".join(words)


def draw_text(image, text, x, baseline, size, color, weight=1.3):
    """Draw a string from pen position x on the baseline, both fractional, and return the end x."""
    for char in text:
        if char not in GLYPH_STROKES:
            char = "?"
        pen_x = int(np.floor(x * SUBPIXEL_STEPS))
        pen_y = int(np.floor(baseline * SUBPIXEL_STEPS))
        tile, top, left = _glyph_tile(char, size, weight, pen_x % SUBPIXEL_STEPS,
                                      pen_y % SUBPIXEL_STEPS)
        if char != " ":
            _paint(image, pen_y // SUBPIXEL_STEPS - top, pen_x // SUBPIXEL_STEPS - left, tile,
                   color)
        x += _advance(char, size, weight)
    return x


def sentence(rng, words):
    """A sentence of random words with a capital, a number now and then, and punctuation."""
    chosen = [WORDS[int(n)] for n in rng.integers(0, len(WORDS), words)]
    for n in range(len(chosen)):
        roll = rng.uniform()
        if roll < 0.06:
            chosen[n] = "%d" % rng.integers(0, 2000)
        elif roll < 0.09:
            chosen[n] = "%d:%02d" % (rng.integers(0, 24), rng.integers(0, 60))
        elif roll < 0.11:
            chosen[n] = "%d%%" % rng.integers(0, 101)
        elif roll < 0.15:
            chosen[n] = chosen[n].capitalize()
        elif roll < 0.17:
            chosen[n] = chosen[n] + ","
    chosen[0] = chosen[0].capitalize()
    return " ".join(chosen) + ".?!"[int(rng.choice(3, p=[0.8, 0.1, 0.1]))]


def draw_paragraphs(image, rng, box, sizes, color, weight=1.3, heading_weight=2.0,
                    line_spacing=1.4):
    """Fill box (x0, y0, x1, y1) with headings and wrapped paragraphs at fractional positions.

    color is a colour or a function of (rng, top, bottom) that returns one per paragraph.
    """
    x0, y0, x1, y1 = box
    top = y0 + rng.uniform(0, 1)
    while True:
        size = float(sizes[int(rng.integers(0, len(sizes)))])
        heading = size >= 24 or rng.uniform() < 0.15
        stroke = heading_weight if heading else weight
        lines = 1 if heading else int(rng.integers(2, 6))
        height = size * line_spacing
        if top + size * (GLYPH_ASCENT + GLYPH_DESCENT) / GLYPH_EM > y1:
            return
        ink = color(rng, int(top), int(top + lines * height)) if callable(color) else color
        text = sentence(rng, int(rng.integers(3, 7)) if heading else 60).split(" ")
        for _ in range(lines):
            baseline = top + size * GLYPH_ASCENT / GLYPH_EM
            if baseline + size * GLYPH_DESCENT / GLYPH_EM > y1:
                return
            x = x0 + rng.uniform(0, 1)
            while text and x + text_width(text[0], size, stroke) <= x1:
                x = draw_text(image, text.pop(0) + " ", x, baseline, size, ink, stroke)
            top += height
            if not text:
                break
        top += size * 0.6


# layered content

def gradient_field(width, height, rng, layout="grid", stops=4):
    """Smooth colour field (H, W, 3) in floats from several colour stops in two dimensions.

    The grid layout eases between stops on a grid of that many columns and as many rows as keep
    the cells near square. The points layout blends stops at random points by Gaussian weights.
    """
    y, x = np.mgrid[0:height, 0:width].astype(np.float64)
    if layout == "grid":
        columns = max(2, stops)
        rows = max(2, int(round(columns * height / max(width, 1))))
        colors = rng.integers(0, 256, (rows, columns, 3)).astype(np.float64)

        def ease(position, count):
            scaled = position * (count - 1)
            index = np.minimum(scaled.astype(int), count - 2)
            fraction = scaled - index
            return index, fraction * fraction * (3 - 2 * fraction)

        iy, fy = ease(y / max(height - 1, 1), rows)
        ix, fx = ease(x / max(width - 1, 1), columns)
        fy, fx = fy[..., None], fx[..., None]
        upper = colors[iy, ix] * (1 - fx) + colors[iy, ix + 1] * fx
        lower = colors[iy + 1, ix] * (1 - fx) + colors[iy + 1, ix + 1] * fx
        return upper * (1 - fy) + lower * fy
    centers = rng.uniform(0, 1, (stops, 2)) * (width, height)
    colors = rng.integers(0, 256, (stops, 3)).astype(np.float64)
    spread = rng.uniform(0.12, 0.3, stops) * np.hypot(width, height)
    weights = np.stack([np.exp(-0.5 * ((x - cx) ** 2 + (y - cy) ** 2) / s ** 2)
                        for (cx, cy), s in zip(centers, spread)], axis=-1) + 1e-9
    return (weights @ colors) / weights.sum(axis=-1, keepdims=True)


def gradient_stops(width, height, rng, layout="grid", stops=4, dither_bits=0, bayer=4):
    """Colour-stop gradient, optionally reduced to dither_bits per channel by Bayer dithering."""
    field = gradient_field(width, height, rng, layout, stops)
    if not dither_bits:
        return _to_image(field)
    levels = (1 << dither_bits) - 1
    threshold = np.tile(_bayer(bayer), (-(-height // bayer), -(-width // bayer)))
    reduced = np.floor(field * levels / 255 + threshold[:height, :width, None])
    return _to_image(np.clip(reduced, 0, levels) * 255 / levels)


def _contrasting(rng, backdrop, top, bottom):
    """A saturated colour that reads against the backdrop rows top to bottom."""
    rows = backdrop[max(top, 0):max(bottom, top + 1)]
    light = rows.size > 0 and (rows @ [0.3, 0.59, 0.11]).mean() > 128
    hue = rng.uniform(0, 1, 3)
    return 170 * hue / hue.max() * (0.35 if light else 1) + (0 if light else 85)


def text_aa(width, height, rng, sizes=(11, 13, 16, 20, 28, 40), foreground=None,
            background=None, backdrop=None, weight=1.3):
    """Antialiased text over a flat colour, a gradient or a texture.

    Without a foreground every paragraph takes a colour that contrasts with the backdrop.
    """
    if backdrop:
        image = generate(backdrop, width, height, int(rng.integers(0, 1 << 30))).astype(np.float64)
    else:
        image = np.empty((height, width, 3))
        image[:] = parse_color(background) if background else (250, 250, 248)
    if foreground:
        color = parse_color(foreground)
    else:
        source = image.copy()

        def color(rng, top, bottom):
            return _contrasting(rng, source, top, bottom)
    margin = min(12, width // 8)
    draw_paragraphs(image, rng, (margin, margin * 0.5, width - margin, height), sizes, color,
                    weight)
    return _to_image(image)


ICONS = {
    "check": [[(0.2, 0.55), (0.42, 0.75), (0.8, 0.3)]],
    "close": [[(0.25, 0.25), (0.75, 0.75)], [(0.75, 0.25), (0.25, 0.75)]],
    "menu": [[(0.2, y), (0.8, y)] for y in (0.3, 0.5, 0.7)],
    "search": [_ring(0.42, 0.42, 0.22, 0.22), [(0.58, 0.58), (0.82, 0.82)]],
    "home": [[(0.15, 0.5), (0.5, 0.18), (0.85, 0.5)],
             [(0.27, 0.42), (0.27, 0.82), (0.73, 0.82), (0.73, 0.42)]],
    "arrow": [[(0.2, 0.5), (0.8, 0.5)], [(0.55, 0.25), (0.8, 0.5), (0.55, 0.75)]],
    "plus": [[(0.5, 0.22), (0.5, 0.78)], [(0.22, 0.5), (0.78, 0.5)]],
    "gear": [_ring(0.5, 0.5, 0.2, 0.2)] + [
        [(0.5 + 0.28 * np.cos(a), 0.5 + 0.28 * np.sin(a)),
         (0.5 + 0.38 * np.cos(a), 0.5 + 0.38 * np.sin(a))] for a in np.arange(8) * np.pi / 4],
    "bell": [_arc(0.5, 0.45, 0.22, 0.25, 180, 360) + [(0.72, 0.68), (0.8, 0.74), (0.2, 0.74),
                                                      (0.28, 0.68), (0.28, 0.45)],
             [(0.45, 0.84), (0.55, 0.84)]],
}

FILLED_ICONS = {
    "play": [[(0.33, 0.22), (0.33, 0.78), (0.8, 0.5)]],
    "heart": [[(0.5 + 0.3 * np.sin(t) ** 3,
                0.48 - 0.025 * (13 * np.cos(t) - 5 * np.cos(2 * t) - 2 * np.cos(3 * t)
                                - np.cos(4 * t)))
               for t in np.linspace(0, 2 * np.pi, 48, endpoint=False)]],
}


def draw_icon(image, name, x, y, size, color):
    """Line or filled icon in a size x size box at integer x, y."""
    box = int(np.ceil(size)) + 2
    if name in FILLED_ICONS:
        outline = [[(1 + px * size, 1 + py * size) for px, py in polygon]
                   for polygon in FILLED_ICONS[name]]
        tile = _polygon_coverage(outline, box, box)
    else:
        outline = [[(1 + px * size, 1 + py * size) for px, py in stroke] for stroke in ICONS[name]]
        tile = _stroke_coverage(outline, box, box, max(0.6, 0.045 * size), 4)
    _paint(image, y - 1, x - 1, tile, color)


def draw_card(image, box, radius, fill, opacity=1.0, shadow=None):
    """Rounded rectangle with an optional drop shadow (offset, blur sigma, opacity)."""
    x0, y0, x1, y1 = box
    if shadow:
        offset, sigma, strength = shadow
        reach = int(np.ceil(3 * sigma)) + 2
        rows, columns = int(y1 - y0) + 2 * reach, int(x1 - x0) + 2 * reach
        mask = _rounded_rect_coverage(rows, columns, (reach, reach + offset, reach + x1 - x0,
                                                      reach + offset + y1 - y0), radius)
        _paint(image, int(y0) - reach, int(x0) - reach, _blur(mask, sigma), (0, 0, 0), strength)
    left, top = int(np.floor(x0)), int(np.floor(y0))
    rows, columns = int(np.ceil(y1)) - top + 1, int(np.ceil(x1)) - left + 1
    tile = _rounded_rect_coverage(rows, columns, (x0 - left, y0 - top, x1 - left, y1 - top),
                                  radius)
    _paint(image, top, left, tile, fill, opacity)


def _accent(rng):
    hue = rng.uniform(0, 1, 3)
    return 40 + 190 * (hue - hue.min()) / max(np.ptp(hue), 1e-6)


def _status_bar(image, rng, dark):
    width = image.shape[1]
    bar = 28
    ink = (235, 236, 240) if dark else (30, 32, 36)
    draw_card(image, (0, 0, width, bar), 0, (18, 19, 24) if dark else (250, 250, 252), 0.9)
    draw_text(image, "%d:%02d" % (rng.integers(0, 24), rng.integers(0, 60)), 14.3, 19.6, 15.0,
              ink, 1.8)
    right = width - 16
    outline = _rounded_rect_coverage(15, 28, (1, 1, 25, 14), 3.5) \
        - _rounded_rect_coverage(15, 28, (2.5, 2.5, 23.5, 12.5), 2.5)
    _paint(image, 7, right - 27, outline, ink)
    level = rng.uniform(0.2, 1)
    draw_card(image, (right - 24, 10.5, right - 24 + 19 * level, 17.5), 1.5, ink)
    draw_card(image, (right - 2, 11.5, right + 0.5, 16.5), 1, ink)
    bars = right - 62
    for n in range(4):
        draw_card(image, (bars + 5 * n, 20 - 3 * (n + 1), bars + 5 * n + 3, 20), 1, ink,
                  1.0 if n < 3 else 0.35)
    wifi = [_arc(10, 14, r, r, 225, 315) for r in (3.5, 7, 10.5)] + [[(10, 13.6), (10, 14)]]
    _paint(image, 4, bars - 30, _stroke_coverage(wifi, 18, 20, 0.9, 4), ink)


def ui_cards(width, height, rng, theme="light"):
    """Cards with rounded corners and drop shadows, controls, icons and labels.

    The dark theme puts translucent panels over a dimmed colour field, as a headset does.
    """
    dark = theme == "dark"
    if dark:
        image = 0.55 * gradient_field(width, height, rng, "points", 5)
        ink, muted, surface = (236, 238, 242), (150, 156, 168), (28, 30, 38)
    else:
        image = np.empty((height, width, 3))
        image[:] = (241, 243, 246)
        ink, muted, surface = (28, 30, 34), (108, 114, 124), (255, 255, 255)
    gap = 16
    columns = max(1, width // 320)
    column_width = (width - gap * (columns + 1)) / columns
    for column in range(columns):
        x0 = gap + column * (column_width + gap)
        x1 = x0 + column_width
        y = 28 + gap
        while y < height:
            card_height = float(rng.integers(110, 280))
            y1 = min(y + card_height, height + 40)
            radius = float(rng.choice([8, 12, 16]))
            draw_card(image, (x0, y, x1, y1), radius, surface, 0.82 if dark else 1.0,
                      None if dark else (float(rng.uniform(2, 5)), float(rng.uniform(3, 7)),
                                         float(rng.uniform(0.15, 0.3))))
            _card_content(image, rng, (x0 + 14, y + 12, x1 - 14, y1 - 10), ink, muted, dark)
            y = y1 + gap
    _status_bar(image, rng, dark)
    return _to_image(image)


def _card_content(image, rng, box, ink, muted, dark):
    x0, y0, x1, y1 = box
    accent = _accent(rng)
    y = y0

    # header with avatar
    if y + 40 <= y1:
        face = gradient_field(36, 36, rng, "grid", 2)
        _paint(image, int(y), int(x0), _rounded_rect_coverage(36, 36, (0, 0, 36, 36), 18), face)
        draw_text(image, WORDS[int(rng.integers(0, len(WORDS)))][0].upper(), int(x0) + 12.3,
                  int(y) + 24.5, 17.0, (255, 255, 255), 2.0)
        room = x1 - x0 - 80
        draw_text(image, fit_text(sentence(rng, 3)[:-1], 16.0, 2.0, room), x0 + 48.4, y + 15.2,
                  16.0, ink, 2.0)
        draw_text(image, fit_text(sentence(rng, 4)[:-1].lower(), 12.0, 1.3, room), x0 + 48.4,
                  y + 32.6, 12.0, muted, 1.3)
        draw_icon(image, str(rng.choice(list(ICONS))), int(x1) - 22, int(y) + 6, 20, muted)
        y += 48

    # body text
    lines = int(rng.integers(1, 4))
    draw_paragraphs(image, rng, (x0, y, x1, min(y1, y + lines * 19.6)), (13, 14), ink)
    y += lines * 19.6 + 6

    # controls, one row each
    while True:
        kind = int(rng.integers(0, 5))
        height = (30, 30, 30, 40, 4)[kind]
        if y + height > y1:
            return
        if kind == 0:
            label = WORDS[int(rng.integers(0, len(WORDS)))].capitalize()
            wide = text_width(label, 14.0, 1.8) + 32
            draw_card(image, (x0, y, x0 + wide, y + 30), 15, accent)
            draw_text(image, label, x0 + 16.2, y + 19.8, 14.0, (255, 255, 255), 1.8)
            draw_icon(image, str(rng.choice(list(FILLED_ICONS))), int(x0 + wide + 12), int(y + 3),
                      24, accent)
        elif kind == 1:
            draw_text(image, fit_text(sentence(rng, 2)[:-1], 14.0, 1.3, x1 - x0 - 60), x0,
                      y + 19.5, 14.0, ink)
            on = rng.uniform() < 0.5
            draw_card(image, (x1 - 44, y + 4, x1, y + 26), 11, accent if on else muted)
            knob = x1 - 33 + (22 if on else 0)
            draw_card(image, (knob - 9, y + 6, knob + 9, y + 24), 9, (255, 255, 255), 1.0,
                      (1.0, 1.2, 0.25))
        elif kind == 2:
            level = x0 + (x1 - x0) * rng.uniform(0.05, 0.95)
            draw_card(image, (x0, y + 13, x1, y + 17), 2, muted, 0.5)
            draw_card(image, (x0, y + 13, level, y + 17), 2, accent)
            draw_card(image, (level - 9, y + 6, level + 9, y + 24), 9, (255, 255, 255), 1.0,
                      (1.0, 1.5, 0.3))
        elif kind == 3:
            x = x0
            while x + 40 <= x1:
                draw_card(image, (x, y, x + 40, y + 40), 10, _accent(rng) * (0.8 if dark else 1))
                draw_icon(image, str(rng.choice(list(ICONS))), int(x) + 8, int(y) + 8, 24,
                          (255, 255, 255))
                x += 54
        else:
            draw_card(image, (x0, y + 1.5, x1, y + 2.5), 0, muted, 0.4)
        y += height + 8


def random_pixels(width, height, rng):
    return rng.integers(0, 256, (height, width, 3)).astype(np.uint8)


def solid(width, height, color):
    return np.broadcast_to(parse_color(color), (height, width, 3)).astype(np.uint8)


# block-structured content

def flat_blocks(width, height, rng):
    """Every block one colour, including the channel extremes."""
    count = -(-width // 8) * -(-height // 2)
    colors = rng.integers(0, 256, (max(count, 4), 3))
    colors[:4] = [[0, 0, 0], [255, 255, 255], [255, 0, 0], [0, 255, 255]]
    return _tile_blocks(np.repeat(colors[:, None, :], 16, axis=1), width, height)


def two_level_blocks(width, height, rng):
    """Two random colours per block in a random pattern."""
    count = -(-width // 8) * -(-height // 2)
    colors = rng.integers(0, 256, (count, 2, 3))
    pattern = rng.integers(0, 2, (count, 16))
    return _tile_blocks(np.take_along_axis(colors, pattern[:, :, None], axis=1), width, height)


def low_amplitude_blocks(count, rng):
    """The 0 x4, 1 x3, 2 x2, 3 x3, 4 x4 block on one channel, in shuffled orders."""
    blocks = np.empty((count, 16, 3), dtype=np.int64)
    for n in range(count):
        base = rng.integers(0, 250, 3)
        channel = n % 3
        order = LOW_AMPLITUDE_LEVELS if n < 3 else rng.permutation(LOW_AMPLITUDE_LEVELS)
        blocks[n] = base
        blocks[n, :, channel] += order
    return blocks


def _equal_pairs(centroids):
    pairs = np.zeros(centroids.shape[0], dtype=bool)
    for a in range(4):
        for b in range(a + 1, 4):
            pairs |= (centroids[:, a] == centroids[:, b]).all(axis=1)
    return pairs


def two_centroid_blocks(count, rng, iters):
    """Blocks in which two distinct 8.4 centroids round to one palette entry.

    Exact meetings of 8.4 centroids are rare at random and are driven by the blocks
    kind instead, so the search looks for a pair that meets after the final rounding.
    Only blocks that are written in palette mode are kept.
    """
    found = []
    for _ in range(100):
        trials = 4096
        span = rng.integers(2, 4, (trials, 1, 1))
        blocks = rng.integers(0, 253, (trials, 1, 3)) + rng.integers(0, 1 << 20, (trials, 16, 3)) % span
        detail = model.palette_encode(blocks, iters, trace=True)
        meet = ~_equal_pairs(detail["centroids"][-1]) & _equal_pairs(detail["unswapped"])
        wins = detail["error"] <= model.predict_encode(blocks)["error"]
        found.append(blocks[meet & wins])
        if sum(len(f) for f in found) >= count:
            return np.concatenate(found)[:count]
    raise RuntimeError("no two-centroid blocks found")


def tie_blocks(count, rng):
    """Blocks whose palette and predictive errors are equal, so palette must win."""
    found = []
    while sum(len(f) for f in found) < count:
        trials = 4096
        blocks = rng.integers(0, 256, (trials, 1, 3)) + rng.integers(-3, 4, (trials, 16, 3))
        blocks = np.clip(blocks, 0, 255)
        palette = model.palette_encode(blocks, 3)["error"]
        predict = model.predict_encode(blocks)["error"]
        found.append(blocks[(palette == predict) & (palette > 0)])
    return np.concatenate(found)[:count]


def clamp_blocks(count, rng):
    """Large steps next to the channel limits, so the predictive chains clamp."""
    blocks = np.where(rng.integers(0, 2, (count, 16, 3)) == 1,
                      rng.integers(230, 256, (count, 16, 3)),
                      rng.integers(0, 26, (count, 16, 3)))
    blocks[: count // 2, 8:] = 255 - blocks[: count // 2, 8:]
    return blocks


def channel_tie_blocks(count, rng):
    """Equal ranges on two or three channels, for the widest-channel tie order."""
    blocks = np.empty((count, 16, 3), dtype=np.int64)
    for n in range(count):
        span = int(rng.integers(1, 120))
        base = rng.integers(0, 256 - span, 3)
        values = rng.integers(0, span + 1, (16, 3))
        values[rng.permutation(16)[:2]] = [[0, 0, 0], [span, span, span]]
        if n % 2:
            values[:, n % 3] = 0
        blocks[n] = base + values
    return blocks


def explicit_blocks(width, height, blocks):
    """Blocks given as 16 hex pixels each, tiled in raster order."""
    pixels = np.array([[parse_color(pixel) for pixel in block] for block in blocks])
    if pixels.ndim != 3 or pixels.shape[1:] != (16, 3):
        raise ValueError("explicit blocks need 16 pixels each")
    return _tile_blocks(pixels, width, height)


def special_blocks(width, height, rng, iters):
    """Mix of the directed block types, tiled in a fixed order."""
    groups = [
        low_amplitude_blocks(8, rng),
        two_centroid_blocks(8, rng, iters),
        tie_blocks(4, rng),
        clamp_blocks(6, rng),
        channel_tie_blocks(6, rng),
        np.repeat(rng.integers(0, 256, (4, 1, 3)), 16, axis=1),
    ]
    return _tile_blocks(np.concatenate(groups), width, height)


def mosaic(width, height, rng, iters, tile=(64, 32)):
    """Tiles of the natural kinds, for the quality set."""
    image = np.zeros((height, width, 3), dtype=np.uint8)
    kinds = ["gradient", "text", "ui", "noise"]
    for y in range(0, height, tile[1]):
        for x in range(0, width, tile[0]):
            h, w = min(tile[1], height - y), min(tile[0], width - x)
            kind = kinds[int(rng.integers(0, len(kinds)))]
            image[y:y + h, x:x + w] = generate({"kind": kind}, w, h, int(rng.integers(0, 1 << 30)), iters)
    return image


def generate(spec, width, height, seed, iters=3):
    """Image (H, W, 3) uint8 for an image description of a test case."""
    kind = spec.get("kind", "random")
    rng = _rng(spec.get("seed", seed), sum(map(ord, kind)))
    if kind == "solid":
        return solid(width, height, spec.get("color", "000000"))
    if kind == "gradient":
        return gradient(width, height, rng, spec.get("direction", "diagonal"), spec.get("colors"))
    if kind == "noise":
        return noise(width, height, rng, spec.get("scale", 16), spec.get("octaves", 3),
                     spec.get("amplitude", 60.0))
    if kind == "text":
        return render_text(width, height, rng, spec.get("text", SAMPLE_TEXT), spec.get("scale", 1),
                           spec.get("foreground"), spec.get("background"), spec.get("smooth", False))
    if kind == "ui":
        return ui(width, height, rng)
    if kind == "gradient_stops":
        return gradient_stops(width, height, rng, spec.get("layout", "grid"), spec.get("stops", 4),
                              spec.get("dither_bits", 0), spec.get("bayer", 4))
    if kind == "text_aa":
        return text_aa(width, height, rng, spec.get("sizes", (11, 13, 16, 20, 28, 40)),
                       spec.get("foreground"), spec.get("background"), spec.get("backdrop"),
                       spec.get("weight", 1.3))
    if kind == "ui_cards":
        return ui_cards(width, height, rng, spec.get("theme", "light"))
    if kind == "random":
        return random_pixels(width, height, rng)
    if kind == "flat_blocks":
        return flat_blocks(width, height, rng)
    if kind == "two_level":
        return two_level_blocks(width, height, rng)
    if kind == "low_amplitude":
        return _tile_blocks(low_amplitude_blocks(-(-width // 8) * -(-height // 2), rng), width, height)
    if kind == "two_centroids":
        count = min(-(-width // 8) * -(-height // 2), 64)
        return _tile_blocks(two_centroid_blocks(count, rng, iters), width, height)
    if kind == "blocks":
        return explicit_blocks(width, height, spec["blocks"])
    if kind == "special":
        return special_blocks(width, height, rng, iters)
    if kind == "mosaic":
        return mosaic(width, height, rng, iters)
    raise ValueError("unknown image kind " + kind)
