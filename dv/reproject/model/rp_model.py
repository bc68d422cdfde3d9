"""Transaction-level reference model of the reprojection engine."""

import heapq
from dataclasses import dataclass, field

import numpy as np

OUTPUT_DELAY = 64
LINE_CLOCKS_MIN = 64
LINE_CLOCKS_MAX = 8191
OFFSET_CAP = 8191
FRONT_PORCH_MIN = 2
HBLANK_MIN = 32
MIN_WIDTH = 320
CELL = 32
CHANNELS = 3
BLOCK_ID = 0x47465250

RANGE_LEAD = 20
WINDOW_LEAD = 4

REGISTERS = {"ID": 0x00, "CONFIG": 0x04, "MAX_SIZE": 0x08, "MESH_SIZE": 0x0C, "CTRL": 0x10,
             "FRAME_SIZE": 0x14, "FILL": 0x18, "COMMIT": 0x1C, "MESH_ADDR": 0x44,
             "MESH_DATA": 0x48, "STATUS": 0x4C, "IRQ_EN": 0x50, "OUT_FRAMES": 0x54,
             "OUT_LINE": 0x58, "RANGE_COUNT": 0x5C}
REGISTERS.update({"POSE%d" % k: 0x20 + 4 * k for k in range(9)})
READ_ONLY = (0x00, 0x04, 0x08, 0x0C, 0x54, 0x58)
LAST_OFFSET = 0x5C

STATUS_RANGE, STATUS_WINDOW, STATUS_LATE, STATUS_GEOMETRY, STATUS_POSE = 0, 1, 2, 3, 4
STATUS_OUT_FRAME, STATUS_IN_FRAME = 5, 6
STATUS_EVENTS = 7

POSE_IDENTITY = (1 << 18, 0, 0, 0, 1 << 18, 0, 0, 0, 1 << 18)
POSE_FRACTION = (18, 18, 6, 18, 18, 6, 30, 30, 18)


class ModelError(ValueError):
    pass


@dataclass(frozen=True)
class Build:
    name: str
    pixels_per_clk: int
    max_width: int
    max_height: int
    ring_lines: int

    @property
    def reach(self):
        return self.ring_lines // 2 - 2

    @property
    def line_delay(self):
        return self.reach + 2

    @property
    def vertex_columns(self):
        return -(-self.max_width // CELL) + 1

    @property
    def vertex_rows(self):
        return -(-self.max_height // CELL) + 1

    @property
    def entries(self):
        return CHANNELS * self.vertex_columns * self.vertex_rows

    def read_only_value(self, offset):
        return {0x00: BLOCK_ID,
                0x04: self.pixels_per_clk | self.ring_lines << 8 | self.reach << 16
                | self.line_delay << 24,
                0x08: self.max_width | self.max_height << 16,
                0x0C: self.vertex_columns | self.vertex_rows << 16}[offset]


BUILDS = {build.name: build for build in (
    Build("ppc4_r32_w1920", 4, 1920, 1200, 32),
    Build("ppc2_r32_w1920", 2, 1920, 1200, 32),
    Build("ppc4_r16_w720", 4, 720, 1200, 16),
    Build("ppc4_r64_w2560_h1600", 4, 2560, 1600, 64),
)}


def frame_columns(width):
    return -(-width // CELL) + 1


def vblank_min(width):
    return 6 * frame_columns(width) + 80


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# vertex transform

def recip_seed(index):
    divisor = 129 + 2 * index
    return ((1 << 24) + divisor) // (2 * divisor)


SEEDS = np.array([recip_seed(index) for index in range(64)], dtype=np.int64)


def reciprocal(mantissa):
    """Yr of a mantissa in [2^24, 2^25), 26 fraction bits."""
    mantissa = np.asarray(mantissa, dtype=np.int64)
    x0 = SEEDS[(mantissa >> 18) & 63]
    e1 = (1 << 41) - mantissa * x0
    x1 = (x0 * (e1 >> 16)) >> 16
    e2 = (1 << 49) - mantissa * x1
    return (x1 * (e2 >> 20)) >> 26


def saturate(value, bits):
    return np.clip(value, -(1 << (bits - 1)), (1 << (bits - 1)) - 1)


def transform(du, dv, columns, rows, pose):
    """TU, TV (8 fraction bits) and validity of vertices at columns and rows, with pose an
    array of nine coefficients broadcast against them on a last axis."""
    pose = np.asarray(pose, dtype=np.int64)
    h = [pose[..., k] for k in range(9)]
    px = 512 * np.asarray(columns, dtype=np.int64) + du
    py = 512 * np.asarray(rows, dtype=np.int64) + dv
    nu = h[0] * px + h[1] * py + h[2] * 65536
    nv = h[3] * px + h[4] * py + h[5] * 65536
    nw = h[6] * px + h[7] * py + h[8] * 65536
    valid = (nw >= 1 << 33) & (nw < 1 << 35)
    shift = (nw < 1 << 34).astype(np.int64)
    mantissa = np.where(shift == 1, nw >> 9, nw >> 10)
    mantissa = np.where(valid, mantissa, 1 << 24)
    yr = reciprocal(mantissa)
    tu = saturate((((nu >> 12) * yr << shift) + (1 << 27)) >> 28, 24)
    tv = saturate((((nv >> 12) * yr << shift) + (1 << 27)) >> 28, 24)
    return tu, tv, valid


def transform_reference(du, dv, columns, rows, pose):
    """Exact homography in pixels, in double precision."""
    pose = np.asarray(pose, dtype=np.float64)
    h = [pose[..., k] / (1 << POSE_FRACTION[k]) for k in range(9)]
    px = (512 * np.asarray(columns, dtype=np.float64) + du) / 16
    py = (512 * np.asarray(rows, dtype=np.float64) + dv) / 16
    w = h[6] * px + h[7] * py + h[8]
    return (h[0] * px + h[1] * py + h[2]) / w, (h[3] * px + h[4] * py + h[5]) / w


def interpolate(tu, tv, valid, lines, count):
    """su, sv and cell validity of positions 0 to count - 1 of each line, per channel.

    tu, tv and valid are indexed [row, column, channel]."""
    lines = np.asarray(lines, dtype=np.int64)
    band = lines >> 5
    y = (lines & 31)[:, None, None]
    cu = (32 - y) * tu[band] + y * tu[band + 1]
    cv = (32 - y) * tv[band] + y * tv[band + 1]
    cvalid = valid[band] & valid[band + 1]
    positions = np.arange(count)
    cell = positions >> 5
    x = (positions & 31)[None, :, None]
    pu = (32 - x) * cu[:, cell] + x * cu[:, cell + 1]
    pv = (32 - x) * cv[:, cell] + x * cv[:, cell + 1]
    return (pu + (1 << 12)) >> 13, (pv + (1 << 12)) >> 13, cvalid[:, cell] & cvalid[:, cell + 1]


def interpolate_reference(ru, rv, lines, count):
    lines = np.asarray(lines, dtype=np.int64)
    band = lines >> 5
    y = (lines & 31)[:, None, None] / 32.0
    cu = (1 - y) * ru[band] + y * ru[band + 1]
    cv = (1 - y) * rv[band] + y * rv[band + 1]
    positions = np.arange(count)
    cell = positions >> 5
    x = (positions & 31)[None, :, None] / 32.0
    return (1 - x) * cu[:, cell] + x * cu[:, cell + 1], (1 - x) * cv[:, cell] + x * cv[:, cell + 1]


# classification, window and blend

CLASS_INVALID, CLASS_OUTSIDE_LINE, CLASS_OUTSIDE, CLASS_RANGE, CLASS_WINDOW, CLASS_BLEND = \
    1, 2, 3, 4, 5, 7


def window_rows(rmin, rmax, present, y, reach):
    """Top row a of the group window of each beat of one channel."""
    low, high = y - reach, y + reach - 1
    top = np.zeros(len(rmin), dtype=np.int64)
    beats = np.flatnonzero(present)
    if not len(beats):
        return top
    first = min(max(int(rmin[beats[0]]), low), high)
    if (rmin[beats] >= first).all() and (rmax[beats] <= first + 2).all():
        top[:] = first
        return top
    current = None
    for beat in beats.tolist():
        small, large = int(rmin[beat]), int(rmax[beat])
        if current is None or small < current:
            current = small
        elif large > current + 2:
            current = large - 2
        current = min(max(current, low), high)
        top[beat] = current
    return top


def render_line(su, sv, cell_valid, y, width, height, reach, ppc, source, fill):
    """Channels of one output line and the class of every position and channel.

    su, sv and cell_valid are [position, channel], source is [row, column, channel]."""
    count = su.shape[0]
    positions = np.arange(count)[:, None]
    cls = np.full(su.shape, CLASS_BLEND, dtype=np.int8)
    row0 = sv >> 5
    outside = (su < 0) | (su >= 32 * width) | (sv < 0) | (sv >= 32 * height)
    far = (row0 < y - reach) | (row0 > y + reach)
    for rule, mask in ((CLASS_RANGE, far), (CLASS_OUTSIDE, outside),
                       (CLASS_OUTSIDE_LINE, np.broadcast_to(positions >= width, su.shape)),
                       (CLASS_INVALID, ~cell_valid)):
        cls[mask] = rule

    # clamped taps and the group window
    col = np.clip(su >> 5, 0, width - 1)
    col1 = np.minimum(col + 1, width - 1)
    row = np.clip(row0, max(0, y - reach), min(height - 1, y + reach))
    row1 = np.minimum(row + 1, height - 1)
    beats = count // ppc
    considered = (cls != CLASS_INVALID).reshape(beats, ppc, CHANNELS)
    big = np.int64(1 << 40)
    cmin = np.where(considered, col.reshape(beats, ppc, CHANNELS), big).min(axis=1)
    rmin = np.where(considered, row.reshape(beats, ppc, CHANNELS), big).min(axis=1)
    rmax = np.where(considered, row1.reshape(beats, ppc, CHANNELS), -big).max(axis=1)
    present = considered.any(axis=1)
    top = np.stack([window_rows(rmin[:, c], rmax[:, c], present[:, c], y, reach)
                    for c in range(CHANNELS)], axis=1)
    word = np.where(present, cmin >> 4, 0)
    top = np.repeat(top, ppc, axis=0)
    word = np.repeat(word, ppc, axis=0)
    blend = cls == CLASS_BLEND
    miss = blend & ((row < top) | (row1 > top + 2) | (col1 > 16 * word + 31))
    cls[miss] = CLASS_WINDOW
    blend &= ~miss

    # bilinear blend
    channel = np.broadcast_to(np.arange(CHANNELS)[None, :], su.shape)
    value = blend_value(source[row, col, channel].astype(np.int64),
                        source[row, col1, channel].astype(np.int64),
                        source[row1, col, channel].astype(np.int64),
                        source[row1, col1, channel].astype(np.int64), su & 31, sv & 31)
    out = np.where(blend, value, np.asarray(fill, dtype=np.int64)[None, :])
    return out, cls


def blend_value(s00, s01, s10, s11, fx, fy):
    top_sum = s00 * (32 - fx) + s01 * fx
    bottom_sum = s10 * (32 - fx) + s11 * fx
    return (top_sum * (32 - fy) + bottom_sum * fy + 512) >> 10


def pack(channels):
    channels = np.asarray(channels, dtype=np.int64)
    return (channels[..., 0] << 16) | (channels[..., 1] << 8) | channels[..., 2]


def unpack(pixels):
    pixels = np.asarray(pixels, dtype=np.int64)
    return np.stack([(pixels >> 16) & 255, (pixels >> 8) & 255, pixels & 255], axis=-1)


# stimulus and results

@dataclass
class Stimulus:
    build: Build
    clocks: int
    lines: list          # (start, length, hsync, vsync, vsync_at, ds, de, gap_ds, gap_de)
    beats: np.ndarray    # [DE clock, lane] pixels in DE clock order
    resets: list = field(default_factory=list)     # (fall, rise)
    transfers: list = field(default_factory=list)  # (setup, write, addr, data)


@dataclass
class Transfer:
    setup: int
    write: int
    addr: int
    data: int
    complete: int = 0
    slverr: int = 0
    rdata: int = 0
    mask: int = 0
    accepted: bool = True
    status_read: bool = False
    decide: int = 0
    meets_reset: tuple = None


@dataclass
class OutputFrame:
    start: int             # V
    epoch: int
    input_frame: int
    first_line: int
    width: int = 0
    height: int = 0
    enable: int = 0
    band: int = 0
    fill: int = 0
    frame_pose: tuple = POSE_IDENTITY
    row_starts: dict = field(default_factory=dict)   # row -> (T, pose)
    mesh: np.ndarray = None
    mesh_known: np.ndarray = None
    end: int = 0
    geometry: tuple = ()
    limits: bool = True
    limit_detail: str = ""
    exact: bool = True
    range_pixels: int = 0
    window_pixels: int = 0
    error: float = 0.0
    steps: tuple = (0, 0, 0, 0)
    timing: dict = field(default_factory=dict)


class Epoch:
    """Input lines and frames between two resets."""

    def __init__(self, index, begin, end):
        self.index = index
        self.begin = begin
        self.end = end


class StatusBit:
    def __init__(self):
        self.sets = []
        self.windows = []
        self.clears = []

    def freeze(self):
        self.set_array = np.array(sorted(self.sets), dtype=np.int64)
        self.clear_array = np.array(sorted(self.clears), dtype=np.int64)

    def value(self, clock):
        """0, 1 or None (not specified) as shown in a clock."""
        index = np.searchsorted(self.clear_array, clock - 1, side="right")
        since = int(self.clear_array[index - 1]) + 1 if index else -(1 << 40)
        first = np.searchsorted(self.set_array, since, side="left")
        if first < len(self.set_array) and self.set_array[first] <= clock:
            return 1
        for low, high in self.windows:
            if max(low, since) <= min(high, clock):
                return None
        return 0


class Model:
    def __init__(self, stimulus, pixels=True):
        self.stim = stimulus
        self.pixels = pixels
        self.build = stimulus.build
        self.ppc = self.build.pixels_per_clk
        self.mesh = np.zeros(self.build.entries, dtype=np.int64)
        self.mesh_known = np.zeros(self.build.entries, dtype=bool)

    # input analysis

    def signals(self):
        clocks = self.stim.clocks
        hsync = np.zeros(clocks + 1, dtype=np.int8)
        vsync = np.zeros(clocks + 1, dtype=np.int8)
        de = np.zeros(clocks + 1, dtype=np.int8)
        last = -1
        for start, length, hs, vs, vs_at, ds, de_end, gap_ds, gap_de in self.stim.lines:
            if start <= last or start + length > clocks:
                raise ModelError("input line at clock %d overlaps or runs past the end" % start)
            last = start + length - 1
            # the testbench drives a record only within its own clocks
            if length < 1 or hs < 0 or not 0 <= vs_at <= length or not 0 <= ds <= de_end <= length \
                    or (gap_de > gap_ds and not ds < gap_ds < gap_de < de_end):
                raise ModelError("input line at clock %d has a sync or DE outside its %d clocks"
                                 % (start, length))
            hsync[start:start + min(hs, length)] = 1
            vsync[start:start + vs_at] = vs
            vsync[start + vs_at:start + length] = 1 - vs
            de[start + ds:start + de_end] = 1
            if gap_de > gap_ds:
                de[start + gap_ds:start + gap_de] = 0
        self.hsync, self.vsync, self.de = hsync, vsync, de
        self.de_clocks = np.flatnonzero(de)
        if len(self.de_clocks) != len(self.stim.beats):
            raise ModelError("%d DE clocks but %d beats" % (len(self.de_clocks),
                                                            len(self.stim.beats)))

    def epochs(self):
        bounds = []
        begin = 0
        for fall, rise in self.stim.resets:
            bounds.append((begin, fall))
            begin = rise + 1
        bounds.append((begin, self.stim.clocks))
        result = []
        for index, (begin, end) in enumerate(bounds):
            epoch = Epoch(index, begin, end)
            self.analyse(epoch)
            result.append(epoch)
        return result

    def analyse(self, epoch):
        begin, end = epoch.begin, epoch.end
        hsync = self.hsync[begin:end].astype(np.int64)
        vsync = self.vsync[begin:end].astype(np.int64)
        before = np.concatenate([[0], hsync[:-1]])
        starts = np.flatnonzero((hsync == 1) & (before == 0)) + begin
        epoch.starts = starts
        count = len(starts)
        bounds = np.append(starts, end)
        epoch.lengths = np.diff(bounds)
        epoch.length_known = np.append(np.ones(max(count - 1, 0), dtype=bool),
                                       np.zeros(min(count, 1), dtype=bool))
        falls = np.flatnonzero((hsync == 0) & (before == 1)) + begin
        following = np.searchsorted(falls, starts, side="right")
        fall_clock = np.append(falls, end)[following]
        epoch.hs = np.minimum(fall_clock, bounds[1:]) - starts
        epoch.vs = self.vsync[starts].astype(np.int64) if count else np.zeros(0, dtype=np.int64)
        first = np.searchsorted(self.de_clocks, starts)
        last = np.searchsorted(self.de_clocks, bounds[1:])
        epoch.beat_first = first
        epoch.de_count = last - first
        epoch.active = epoch.de_count > 0
        safe_first = np.minimum(first, max(len(self.de_clocks) - 1, 0))
        safe_last = np.maximum(last - 1, 0)
        if len(self.de_clocks):
            epoch.ds = np.where(epoch.active, self.de_clocks[safe_first] - starts, 0)
            epoch.de = np.where(epoch.active, self.de_clocks[safe_last] + 1 - starts, 0)
        else:
            epoch.ds = np.zeros(count, dtype=np.int64)
            epoch.de = np.zeros(count, dtype=np.int64)

        vbefore = np.concatenate([[0], vsync[:-1]])
        epoch.frame_starts = np.flatnonzero((vsync == 1) & (vbefore == 0)) + begin
        epoch.vsync_changes = np.flatnonzero(vsync != vbefore) + begin
        epoch.dirty = np.flatnonzero((self.de[begin:end] == 1)
                                     & ((hsync == 1) | (vsync == 1))) + begin
        # frame of each line, -1 before the first frame start
        epoch.line_frame = np.searchsorted(epoch.frame_starts, starts, side="right") - 1
        epoch.active_index = np.zeros(count, dtype=np.int64)
        for frame in range(len(epoch.frame_starts)):
            members = np.flatnonzero((epoch.line_frame == frame) & epoch.active)
            epoch.active_index[members] = np.arange(len(members))

        # replay
        delay = self.build.line_delay
        outputs = max(count - delay, 0)
        out_start = starts[delay:] + OUTPUT_DELAY
        outputs = int(np.searchsorted(out_start, end, side="left")) if outputs else 0
        epoch.out_start = out_start[:outputs]
        epoch.out_end = np.minimum(np.append(out_start[1:outputs + 1], end)[:outputs]
                                   if outputs else np.zeros(0, dtype=np.int64), end)
        epoch.outputs = outputs
        epoch.replayed = epoch.line_frame[:outputs] >= 0
        epoch.out_frames = []
        for n in range(outputs):
            if not epoch.replayed[n] or not epoch.vs[n]:
                continue
            if n > 0 and epoch.replayed[n - 1] and epoch.vs[n - 1]:
                continue
            epoch.out_frames.append(n)

    # register process

    def apb_timing(self, transfers):
        previous = -1
        for transfer in transfers:
            if transfer.setup <= previous or transfer.setup < 0:
                raise ModelError("transfer with setup in clock %d starts before the one before "
                                 "it completes" % transfer.setup)
            # a MESH_DATA read, accepted or refused, takes one wait state
            wait = 1 if not transfer.write and self.offset(transfer) == REGISTERS["MESH_DATA"] else 0
            transfer.complete = transfer.setup + 1 + wait
            transfer.decide = transfer.setup
            for fall, rise in self.stim.resets:
                if transfer.setup + 1 + wait >= fall and transfer.setup <= rise:
                    transfer.complete = rise + 2 + wait
                    transfer.meets_reset = (fall, rise)
                    # the registers the access depends on hold their reset values from the
                    # fall to the first clock after the reset
                    transfer.decide = max(transfer.setup, fall)
            previous = transfer.complete

    def run(self):
        build = self.build
        self.signals()
        self.epoch_list = self.epochs()
        transfers = [Transfer(*record) for record in self.stim.transfers]
        self.apb_timing(transfers)
        self.transfers = transfers

        queue = []
        sequence = [0]

        def push(clock, phase, kind, *payload):
            sequence[0] += 1
            heapq.heappush(queue, (clock, phase, sequence[0], kind, payload))

        for fall, _ in self.stim.resets:
            push(fall, -1, "reset")
        for index, transfer in enumerate(transfers):
            if transfer.complete >= self.stim.clocks:
                raise ModelError("transfer with setup in clock %d completes after the end"
                                 % transfer.setup)
            push(transfer.decide, 0, "decide", index)
            push(transfer.complete, 0 if not transfer.write else 1,
                 "write" if transfer.write else "read", index)
        self.output_frames = []
        for epoch in self.epoch_list:
            epoch.sizes = {}
            for frame, start in enumerate(epoch.frame_starts):
                push(int(start), 2, "input_frame", epoch.index, frame)
            for n in epoch.out_frames:
                push(int(epoch.out_start[n]), 0, "output_frame", epoch.index, n)

        self.irq_enable = [(0, 0)]
        self.status_clears = []
        self.count_writes = []
        self.active_changes = [(0, 0, 0)]
        self.reset_registers(0)
        decisions = {}
        while queue:
            clock, phase, _, kind, payload = heapq.heappop(queue)
            if kind == "reset":
                self.reset_registers(clock)
            elif kind == "decide":
                decisions[payload[0]] = (self.ctrl & 1, self.active_enable, self.mesh_addr)
            elif kind == "read":
                self.read(transfers[payload[0]], decisions.get(payload[0]), clock)
            elif kind == "write":
                self.write(transfers[payload[0]], decisions.get(payload[0]), clock)
            elif kind == "input_frame":
                epoch = self.epoch_list[payload[0]]
                epoch.sizes[payload[1]] = self.frame_size
            elif kind == "output_frame":
                self.start_output_frame(clock, self.epoch_list[payload[0]], payload[1], push)
            elif kind == "activate":
                frame = payload[0]
                self.active_enable, self.active_band = frame.enable, frame.band
                self.active_changes.append((clock + 1, frame.enable, frame.band))
            elif kind == "transform":
                frame, row = payload
                frame.row_starts[row] = (clock, self.committed if frame.band else frame.frame_pose)

        for frame in self.output_frames:
            self.render(frame)
        self.build_status()
        for transfer in transfers:
            if transfer.status_read:
                self.read_status(transfer)
        self.build_irq()
        self.build_output()
        return self

    def reset_registers(self, clock):
        self.ctrl = 0
        self.fill = 0
        self.frame_size = (self.build.max_width, self.build.max_height)
        self.pending = POSE_IDENTITY
        self.committed = POSE_IDENTITY
        self.mesh_addr = 0
        self.irq_en = 0
        self.active_enable = 0
        self.active_band = 0
        if clock:
            self.irq_enable.append((clock, 0))
            self.active_changes.append((clock, 0, 0))

    def offset(self, transfer):
        return transfer.addr & 0xFFC

    def mesh_decision(self, decision):
        enable, active, addr = decision
        return not enable and not active and addr < self.build.entries

    def read(self, transfer, decision, clock):
        offset = self.offset(transfer)
        transfer.mask = 0xFFFFFFFF
        if offset > LAST_OFFSET:
            transfer.slverr = 1
            return
        if offset in READ_ONLY[:4]:
            transfer.rdata = self.build.read_only_value(offset)
        elif offset == 0x10:
            transfer.rdata = self.ctrl
        elif offset == 0x14:
            transfer.rdata = self.frame_size[0] | self.frame_size[1] << 16
        elif offset == 0x18:
            transfer.rdata = self.fill
        elif offset == 0x1C:
            transfer.rdata = 0
        elif 0x20 <= offset <= 0x40:
            transfer.rdata = self.pending[(offset - 0x20) // 4] & 0xFFFFFFFF
        elif offset == 0x44:
            transfer.rdata = self.mesh_addr
        elif offset == 0x48:
            if not self.mesh_decision(decision):
                transfer.slverr = 1
                transfer.accepted = False
                return
            address = decision[2]
            transfer.rdata = int(self.mesh[address])
            if not self.mesh_known[address]:
                transfer.mask = 0
            self.mesh_addr = address + 1
        elif offset == 0x50:
            transfer.rdata = self.irq_en
        else:
            transfer.status_read = True

    def write(self, transfer, decision, clock):
        offset = self.offset(transfer)
        data = transfer.data
        if offset > LAST_OFFSET or offset in READ_ONLY:
            transfer.slverr = 1
            return
        if offset == 0x10:
            self.ctrl = data & 3
        elif offset == 0x14:
            width = min(max(data & 0xFFF, MIN_WIDTH), self.build.max_width)
            height = min(max(data >> 16 & 0xFFF, 1), self.build.max_height)
            self.frame_size = (width, height)
        elif offset == 0x18:
            self.fill = data & 0xFFFFFF
        elif offset == 0x1C:
            if data & 1:
                self.committed = self.pending
        elif 0x20 <= offset <= 0x40:
            pose = list(self.pending)
            pose[(offset - 0x20) // 4] = signed(data, 20)
            self.pending = tuple(pose)
        elif offset == 0x44:
            self.mesh_addr = data & 0x3FFF
        elif offset == 0x48:
            if not self.mesh_decision(decision):
                transfer.slverr = 1
                transfer.accepted = False
                return
            address = decision[2]
            self.mesh[address] = data
            self.mesh_known[address] = True
            self.mesh_addr = address + 1
        elif offset == 0x4C:
            if data & 0x7F:
                self.status_clears.append((clock, data & 0x7F))
        elif offset == 0x50:
            self.irq_en = data & 0x7F
            self.irq_enable.append((clock + 1, self.irq_en))
        elif offset == 0x5C:
            self.count_writes.append(clock)

    def start_output_frame(self, clock, epoch, n, push):
        input_frame = int(epoch.line_frame[n])
        width, height = epoch.sizes.get(input_frame, self.frame_size)
        frame = OutputFrame(start=clock, epoch=epoch.index, input_frame=input_frame, first_line=n,
                            width=width, height=height, enable=self.ctrl & 1,
                            band=self.ctrl >> 1 & 1, fill=self.fill, frame_pose=self.committed)
        self.output_frames.append(frame)
        push(clock, 2, "activate", frame)
        if not frame.enable:
            return
        frame.mesh = self.mesh.copy()
        frame.mesh_known = self.mesh_known.copy()
        columns = frame_columns(width)
        starts = {0: clock + 1, 1: clock + 1 + 3 * columns}
        members = np.flatnonzero((epoch.line_frame == input_frame) & epoch.active)
        for band in range(1, -(-height // CELL)):
            line = 32 * band - 1
            if line < len(members) and n <= members[line] < epoch.outputs:
                starts[band + 1] = int(epoch.out_start[members[line]]) + 1
        for row, start in starts.items():
            if start < epoch.end:
                push(start, 0, "transform", frame, row)

    # output frames

    def frame_lines(self, frame):
        epoch = self.epoch_list[frame.epoch]
        following = [m for m in epoch.out_frames if m > frame.first_line]
        last = following[0] if following else epoch.outputs
        lines = np.arange(frame.first_line, last)
        return epoch, lines, (int(epoch.out_start[following[0]]) if following else epoch.end)

    def geometry(self, frame, epoch, lines):
        rules = set()
        build = self.build
        delay = build.line_delay
        index = frame.input_frame
        begin = int(epoch.frame_starts[index])
        finish = int(epoch.frame_starts[index + 1]) if index + 1 < len(epoch.frame_starts) \
            else epoch.end
        own = np.flatnonzero(epoch.line_frame == index)
        line_starts = set(epoch.starts.tolist())
        for change in epoch.vsync_changes:
            if begin <= change < finish and int(change) not in line_starts:
                rules.add("G1")
        if ((epoch.dirty >= begin) & (epoch.dirty < finish)).any():
            rules.add("G2")
        count = len(epoch.starts)
        for n in own.tolist():
            active = bool(epoch.active[n])
            if active and epoch.de_count[n] != epoch.de[n] - epoch.ds[n]:
                rules.add("G3")
            if epoch.length_known[n] and not (LINE_CLOCKS_MIN <= epoch.lengths[n]
                                              <= LINE_CLOCKS_MAX):
                rules.add("G4")
            finish_de = int(epoch.de[n]) if active else int(epoch.hs[n])
            if epoch.length_known[n] and finish_de + FRONT_PORCH_MIN > epoch.lengths[n]:
                rules.add("G5")
            later = n + delay
            if later < count and epoch.length_known[later] \
                    and finish_de + FRONT_PORCH_MIN > epoch.lengths[later]:
                rules.add("G5")
            if active and n + 1 < count and epoch.active[n + 1]:
                gap = int(epoch.ds[n + 1]) - int(epoch.de[n])
                if epoch.length_known[n] and epoch.lengths[n] + gap < HBLANK_MIN:
                    rules.add("G6")
                if later < count and epoch.length_known[later] \
                        and epoch.lengths[later] + gap < HBLANK_MIN:
                    rules.add("G6")
        self.frame_timing(frame, epoch, own)
        members = own[epoch.active[own]]
        beats = -(-frame.width // self.ppc)
        # a frame cut short by a reset is judged on the lines it has
        cut = index == len(epoch.frame_starts) - 1 and epoch.end < self.stim.clocks
        if cut:
            members = members[epoch.length_known[members]]
        if (len(members) != frame.height and not cut) or len(members) > frame.height or (
                len(members) and (
                (np.diff(members) != 1).any() or (epoch.de_count[members] != beats).any())):
            rules.add("G7")
        if len(members):
            first = int(members[0])
            if first < epoch.outputs:
                lead = int(epoch.out_start[first]) + int(epoch.ds[first]) - frame.start
                if lead < vblank_min(frame.width):
                    rules.add("G8")
        return tuple(sorted(rules))

    def frame_timing(self, frame, epoch, own):
        """Shortest line, front porch, horizontal and vertical blanking of an input frame."""
        delay = self.build.line_delay
        count = len(epoch.starts)
        known = [n for n in own.tolist() if epoch.length_known[n]]
        timing = {"line_min": min((int(epoch.lengths[n]) for n in known), default=None)}
        porch, blank = [], []
        for n in known:
            finish = int(epoch.de[n]) if epoch.active[n] else int(epoch.hs[n])
            lengths = [int(epoch.lengths[n])]
            if n + delay < count and epoch.length_known[n + delay]:
                lengths.append(int(epoch.lengths[n + delay]))
            porch.extend(length - finish for length in lengths)
            if epoch.active[n] and n + 1 < count and epoch.active[n + 1]:
                blank.extend(length - int(epoch.de[n]) + int(epoch.ds[n + 1]) for length in lengths)
        timing["front_porch"] = min(porch, default=None)
        timing["hblank"] = min(blank, default=None)
        active = own[epoch.active[own]]
        timing["vblank"] = None
        if len(active) and int(active[0]) < epoch.outputs:
            timing["vblank"] = int(epoch.out_start[active[0]]) + int(epoch.ds[active[0]]) \
                - frame.start
        frame.timing = timing

    def source_image(self, frame, epoch):
        members = np.flatnonzero((epoch.line_frame == frame.input_frame) & epoch.active)
        image = np.zeros((frame.height, frame.width, CHANNELS), dtype=np.uint8)
        for row, n in enumerate(members[:frame.height].tolist()):
            first = int(epoch.beat_first[n])
            beats = self.stim.beats[first:first + int(epoch.de_count[n])]
            pixels = beats.reshape(-1)[:frame.width]
            image[row, :len(pixels)] = unpack(pixels)
        return image

    def vertex_rows(self, frame):
        """TU, TV, validity and the reference of every vertex row of the frame."""
        columns = frame_columns(frame.width)
        rows = -(-frame.height // CELL) + 1
        vcm = self.build.vertex_columns
        column = np.arange(columns)[None, :, None]
        row = np.arange(rows)[:, None, None]
        entry = 3 * (row * vcm + column) + np.arange(CHANNELS)[None, None, :]
        if not frame.mesh_known[entry].all():
            missing = int(entry[~frame.mesh_known[entry]].min())
            raise ModelError("enabled frame at clock %d reads vertex table entry %d, which was "
                             "never written" % (frame.start, missing))
        words = frame.mesh[entry]
        du = np.array(signed_array(words & 0xFFFF, 16))
        dv = np.array(signed_array(words >> 16 & 0xFFFF, 16))
        pose = np.zeros((rows, 1, 1, 9), dtype=np.int64)
        started = set()
        for index in range(rows):
            pose[index, 0, 0] = frame.row_starts.get(index, (0, POSE_IDENTITY))[1]
            if index in frame.row_starts:
                started.add(index)
        tu, tv, valid = transform(du, dv, column, row, pose)
        ru, rv = transform_reference(du, dv, column, row, pose)
        return tu, tv, valid, ru, rv, started

    def render(self, frame):
        build = self.build
        epoch, lines, frame.end = self.frame_lines(frame)
        frame.geometry = self.geometry(frame, epoch, lines)
        width, height = frame.width, frame.height
        beats = -(-width // self.ppc)
        count = beats * self.ppc
        fill = unpack(frame.fill)
        frame.pixels = {}
        frame.range_beats = []
        frame.window_beats = []
        frame.pose_rows = []
        source = self.source_image(frame, epoch)
        members = [n for n in lines.tolist() if epoch.active[n]]
        drawn = [(n, int(epoch.active_index[n])) for n in members
                 if epoch.active_index[n] < height and epoch.de_count[n] == beats]
        limits, detail = True, ""
        if frame.enable:
            tu, tv, valid, ru, rv, started = self.vertex_rows(frame)
            columns = frame_columns(width)
            for row, (start, _) in frame.row_starts.items():
                if not valid[row, :columns].all():
                    frame.pose_rows.append((start, columns))
            if not valid.all():
                limits, detail = False, "invalid vertex"
            needed = set(y >> 5 for _, y in drawn) | set((y >> 5) + 1 for _, y in drawn)
            if not needed <= started:
                if not frame.geometry:
                    raise ModelError("the frame at clock %d draws a band whose vertex row never "
                                     "starts" % frame.start)
                drawn = []
            saturated = (np.abs(tu) >= (1 << 23) - 1) | (np.abs(tv) >= (1 << 23) - 1)
        worst = [1 << 40, -(1 << 40), 1 << 40, -(1 << 40)]
        for first in range(0, len(drawn), CELL):
            chunk = drawn[first:first + CELL]
            ys = np.array([y for _, y in chunk], dtype=np.int64)
            if frame.enable:
                su, sv, cell_valid = interpolate(tu, tv, valid, ys, count)
                eu, ev = interpolate_reference(ru, rv, ys, count)
                sat_line = cell_any(saturated, ys, count)
                inside = cell_valid & ~sat_line
                inside[:, width:] = False
                if inside.any():
                    error = max(np.abs(su / 32.0 - eu)[inside].max(),
                                np.abs(sv / 32.0 - ev)[inside].max())
                    frame.error = max(frame.error, float(error))
            else:
                su = np.broadcast_to((32 * np.arange(count))[None, :, None],
                                     (len(ys), count, CHANNELS)).copy()
                sv = np.broadcast_to((32 * ys)[:, None, None], su.shape).copy()
                cell_valid = np.ones(su.shape, dtype=bool)
            if frame.enable:
                hstep = np.diff(su, axis=1)
                vstep = np.diff(sv, axis=1)
                worst = [min(worst[0], int(hstep.min())), max(worst[1], int(hstep.max())),
                         min(worst[2], int(vstep.min())), max(worst[3], int(vstep.max()))]
                if hstep.min() < 0 or hstep.max() > 48 or vstep.min() < -2 or vstep.max() > 2:
                    limits = False
                    detail = detail or "source step"
                inside_frame = (su >= 0) & (su < 32 * width) & (sv >= 0) & (sv < 32 * height)
                row0 = sv >> 5
                far = (row0 < ys[:, None, None] - build.reach) | (row0 > ys[:, None, None]
                                                                  + build.reach)
                if (inside_frame & far).any():
                    limits = False
                    detail = detail or "reach"
            for k, (n, y) in enumerate(chunk if self.pixels else []):
                out, cls = render_line(su[k], sv[k], cell_valid[k], y, width, height,
                                       build.reach, self.ppc, source, fill)
                frame.pixels[n] = pack(out).reshape(beats, self.ppc)
                start = int(epoch.out_start[n]) + int(epoch.ds[n])
                range_lanes = (cls == CLASS_RANGE).any(axis=1).reshape(beats, self.ppc).sum(1)
                window_beat = (cls == CLASS_WINDOW).any(axis=1).reshape(beats, self.ppc).any(1)
                for beat in np.flatnonzero(range_lanes).tolist():
                    frame.range_beats.append((start + beat - RANGE_LEAD, int(range_lanes[beat])))
                for beat in np.flatnonzero(window_beat).tolist():
                    frame.window_beats.append(start + beat - WINDOW_LEAD)
                frame.range_pixels += int(range_lanes.sum())
                frame.window_pixels += int(window_beat.sum())
        frame.steps = tuple(worst) if worst[0] <= worst[1] else (0, 0, 0, 0)
        frame.limits = limits
        frame.limit_detail = detail
        frame.exact = not frame.geometry and limits
        frame.last_pixel = max([int(epoch.out_start[n]) + int(epoch.de[n]) for n in members],
                               default=frame.start)

    # status, counters and interrupt

    def build_status(self):
        bits = [StatusBit() for _ in range(STATUS_EVENTS)]
        self.range_increments = []
        self.count_windows = []
        self.status_bits = bits
        limits = {epoch.index: epoch.end for epoch in self.epoch_list}

        def event(bit, clock, epoch):
            if clock < limits[epoch]:
                bits[bit].sets.append(clock)

        def window(bit, low, high, epoch, definite):
            if low >= limits[epoch]:
                return
            bits[bit].windows.append((low, min(high, limits[epoch] - 1)))
            if definite and high < limits[epoch]:
                bits[bit].sets.append(high)

        for epoch in self.epoch_list:
            for start in epoch.frame_starts.tolist():
                event(STATUS_IN_FRAME, start + 2, epoch.index)
        frames = self.output_frames
        for index, frame in enumerate(frames):
            following = frames[index + 1] if index + 1 < len(frames) \
                and frames[index + 1].epoch == frame.epoch else None
            event(STATUS_OUT_FRAME, frame.start + 1, frame.epoch)
            for clock in frame.window_beats:
                event(STATUS_WINDOW, clock, frame.epoch)
            for clock, pixels in frame.range_beats:
                event(STATUS_RANGE, clock, frame.epoch)
                if clock < limits[frame.epoch]:
                    self.range_increments.append((clock, pixels))
            for start, columns in frame.pose_rows:
                window(STATUS_POSE, start + 1, start + 3 * columns + 33, frame.epoch, True)
            if frame.geometry:
                epoch = self.epoch_list[frame.epoch]
                begin = int(epoch.frame_starts[frame.input_frame])
                deadline = following.start + 1 if following else self.stim.clocks
                window(STATUS_GEOMETRY, begin, deadline, frame.epoch, following is not None)
                for bit in (STATUS_RANGE, STATUS_WINDOW, STATUS_LATE):
                    window(bit, frame.start, frame.end, frame.epoch, False)
                if frame.start < limits[frame.epoch]:
                    self.count_windows.append((frame.start, min(frame.end, limits[frame.epoch])))
            elif not frame.limits:
                window(STATUS_LATE, frame.start, frame.last_pixel, frame.epoch, False)
        for clock, mask in self.status_clears:
            for bit in range(STATUS_EVENTS):
                if mask >> bit & 1:
                    bits[bit].clears.append(clock)
        for fall, _ in self.stim.resets:
            for bit in bits:
                bit.clears.append(fall - 1)
        for bit in bits:
            bit.freeze()
        self.range_increments.sort()
        self.range_clock = np.array([c for c, _ in self.range_increments], dtype=np.int64)
        self.range_total = np.cumsum([0] + [n for _, n in self.range_increments])
        self.count_resets = np.array(sorted(self.count_writes
                                            + [fall - 1 for fall, _ in self.stim.resets]),
                                     dtype=np.int64)

    def status_value(self, clock):
        value, mask = 0, 0xFFFFFFFF
        for bit, status in enumerate(self.status_bits):
            shown = status.value(clock)
            if shown is None:
                mask &= ~(1 << bit)
            elif shown:
                value |= 1 << bit
        enable, band = self.active_at(clock)
        return value | enable << 8 | band << 9, mask

    def active_at(self, clock):
        enable, band = 0, 0
        for start, value, bit in self.active_changes:
            if start <= clock:
                enable, band = value, bit
        return enable, band

    def epoch_at(self, clock):
        for epoch in self.epoch_list:
            if epoch.begin <= clock < epoch.end:
                return epoch
        return None

    def read_status(self, transfer):
        clock = transfer.complete
        offset = self.offset(transfer)
        if offset == 0x4C:
            transfer.rdata, transfer.mask = self.status_value(clock)
        elif offset == 0x54 or offset == 0x58:
            epoch = self.epoch_at(clock)
            starts = [f.start for f in self.output_frames if f.epoch == epoch.index
                      and f.start + 1 <= clock]
            if offset == 0x54:
                transfer.rdata = len(starts) & 0xFFFFFFFF
            else:
                since = starts[-1] + 1 if starts else epoch.begin
                active = epoch.out_start[epoch.replayed & epoch.active[:epoch.outputs]] + 1
                transfer.rdata = int(((active >= since) & (active <= clock)).sum()) & 0xFFF
        elif offset == 0x5C:
            index = np.searchsorted(self.count_resets, clock - 1, side="right")
            since = int(self.count_resets[index - 1]) + 1 if index else -(1 << 40)
            low = np.searchsorted(self.range_clock, since, side="left")
            high = np.searchsorted(self.range_clock, clock, side="right")
            transfer.rdata = min(int(self.range_total[high] - self.range_total[low]), 0xFFFFFFFF)
            for begin, end in self.count_windows:
                if max(begin, since) <= min(end, clock):
                    transfer.mask = 0

    def irq_level(self, clock, enables):
        for fall, rise in self.stim.resets:
            if fall <= clock <= rise + 1:
                return "0"
        state = clock - 1
        enable = 0
        for start, value in enables:
            if start <= state:
                enable = value
        level = "0"
        for bit, status in enumerate(self.status_bits):
            if enable >> bit & 1:
                shown = status.value(state)
                if shown == 1:
                    return "1"
                if shown is None:
                    level = "x"
        return level

    def build_irq(self):
        changes = set()
        for bit in self.status_bits:
            changes.update(bit.sets)
            changes.update(c + 1 for c in bit.clears)
            for low, high in bit.windows:
                changes.update((low, high, high + 1))
        changes.update(c for c, _ in self.irq_enable)
        points = {0} | {c + 1 for c in changes}
        for fall, rise in self.stim.resets:
            points.update((fall, rise + 2))
        enables = sorted(self.irq_enable)
        self.irq = []
        for clock in sorted(p for p in points if 0 <= p < self.stim.clocks):
            level = self.irq_level(clock, enables)
            if not self.irq or self.irq[-1][1] != level:
                self.irq.append((clock, level))

    def build_output(self):
        records = []
        beats = []
        frame_of = {}
        for frame in self.output_frames:
            epoch, lines, _ = self.frame_lines(frame)
            for n in lines.tolist():
                frame_of[(frame.epoch, n)] = frame
        clock = 0
        for epoch in self.epoch_list:
            for n in range(epoch.outputs):
                start, end = int(epoch.out_start[n]), int(epoch.out_end[n])
                if start > clock:
                    records.append((clock, start, 0, 0, 0, 0, 0))
                clock = end
                if not epoch.replayed[n]:
                    records.append((start, end, 0, 0, 0, 0, 0))
                    continue
                hs = min(int(epoch.hs[n]), OFFSET_CAP)
                ds = min(int(epoch.ds[n]), OFFSET_CAP)
                de = min(int(epoch.de[n]), OFFSET_CAP)
                shown = max(0, min(de, end - start) - ds)
                kind = 0
                if epoch.active[n] and shown:
                    frame = frame_of.get((epoch.index, n))
                    kind = 1 if frame is not None and frame.exact and n in frame.pixels else 2
                    if kind == 1:
                        beats.append(frame.pixels[n][:shown])
                records.append((start, end, hs, int(epoch.vs[n]), ds, de, kind))
        if clock < self.stim.clocks:
            records.append((clock, self.stim.clocks, 0, 0, 0, 0, 0))
        self.records = records
        self.limit_spans = self.strict_spans()
        self.out_beats = np.concatenate(beats) if beats else np.zeros((0, self.ppc),
                                                                       dtype=np.int64)

    def strict_spans(self):
        """Clocks from V to the next V of every output frame that keeps the timing rules and the
        geometry limits, and is followed by an input frame that keeps the rules as well.

        A forced write is charged to the output frame being drawn, because the reads of its
        lines are the only traffic that can hold a write back."""
        spans = []
        frames = self.output_frames
        for index, frame in enumerate(frames):
            following = frames[index + 1] if index + 1 < len(frames) \
                and frames[index + 1].epoch == frame.epoch else None
            if not frame.exact or (following is not None and following.geometry):
                continue
            end = min(frame.end, self.stim.clocks)
            if end > frame.start:
                spans.append((frame.start, end))
        return spans


def cell_any(flag, lines, count):
    """Cells of each line position that touch a flagged vertex."""
    lines = np.asarray(lines, dtype=np.int64)
    band = lines >> 5
    rows = flag[band] | flag[band + 1]
    cell = np.arange(count) >> 5
    return rows[:, cell] | rows[:, cell + 1]


def signed_array(values, bits):
    values = np.asarray(values, dtype=np.int64)
    return np.where(values >> (bits - 1) & 1, values - (1 << bits), values)


def simulate(stimulus):
    return Model(stimulus).run()
