import copy
from collections import deque
from dataclasses import dataclass, field

import numpy as np

import tcn_align
import tcn_denoise

OUT_MAX = (1 << 20) - 1
CURVE_MAX = (1 << 14) - 1
CURVE_POINTS = 257
CURVE_WORDS = 129
CURVE_BANKS = 2
CURVE_FRAC_BITS = 12
RAW_MAX = 4095
TILE = 32
QUEUE_DEPTH = 4
GAIN_ONE = 256

MODE_VIDEO = 0
MODE_BURST = 1
MODE_BRACKET = 2

PUSH_OK = 0
PUSH_QUEUE_FULL = 1
PUSH_HALTED = 2
PUSH_MODE = 3
PUSH_REF_INDEX = 4
PUSH_SIZE = 5
PUSH_GAIN = 6
PUSH_ALIGNMENT = 7
PUSH_PITCH = 8
PUSH_FEATURE = 9
PUSH_PEDESTAL = 10

PYRAMID_TAPS = np.array([1, 4, 6, 4, 1], dtype=np.int64)
VAR_ONE = 81 * 256
RECIP = np.array([(2 * (1 << 25) + (513 + 2 * i)) // (2 * (513 + 2 * i)) for i in range(256)],
                 dtype=np.int64)


def up64(n):
    return (n + 63) // 64 * 64


def ceil_div(n, d):
    return -(-n // d)


@dataclass
class FrameSettings:
    gain: int = 0
    exp_index: int = 0
    black: list = field(default_factory=lambda: [0, 0, 0, 0])
    noise_a: list = field(default_factory=lambda: [0, 0, 0, 0])
    noise_b: list = field(default_factory=lambda: [0, 0, 0, 0])


@dataclass
class Descriptor:
    mode: int = MODE_BURST
    frames: int = 2
    ref_index: int = 0
    bayer: int = 0
    align: int = 0
    pyramid: int = 0
    defect: int = 0
    denoise: int = 0
    curve: int = 0
    stats: int = 0
    exp_match: int = 0
    curve_bank: int = 0
    width: int = 64
    height: int = 64
    job_id: int = 0
    k: int = 16
    pedestal: int = 0
    clip: int = RAW_MAX
    ceiling: int = 0
    threshold: int = 0
    line_timeout: int = 0
    h: int = 0
    dn_strength: list = field(default_factory=lambda: [0] * 16)
    in_base: int = 0
    frame_pitch: int = 0
    out_base: int = 0
    out_stride: int = 0
    stats_base: int = 0
    margin: int = 0
    frame: list = field(default_factory=lambda: [FrameSettings() for _ in range(8)])
    # bank contents the job will use, fixed at push
    curve_points: list = None

    def copy(self):
        return copy.deepcopy(self)

    def software_ceiling(self):
        return min(((self.clip - fs.black[c]) * fs.gain) >> 8
                   for fs in self.frame[:self.frames] for c in range(4))

    def register_writes(self, regs):
        r = regs
        ctrl = (r.field("DESC_CTRL_MODE", self.mode)
                | r.field("DESC_CTRL_FRAMES", self.frames)
                | r.field("DESC_CTRL_REF_INDEX", self.ref_index)
                | r.field("DESC_CTRL_BAYER", self.bayer)
                | r.flag("DESC_CTRL_ALIGN", self.align)
                | r.flag("DESC_CTRL_PYRAMID", self.pyramid)
                | r.flag("DESC_CTRL_DEFECT", self.defect)
                | r.flag("DESC_CTRL_DENOISE", self.denoise)
                | r.flag("DESC_CTRL_CURVE", self.curve)
                | r.flag("DESC_CTRL_STATS", self.stats)
                | r.flag("DESC_CTRL_EXP_MATCH", self.exp_match)
                | r.flag("DESC_CTRL_CURVE_BANK", self.curve_bank))
        writes = [
            (r.DESC_CTRL, ctrl),
            (r.DESC_SIZE, r.field("DESC_SIZE_WIDTH", self.width)
             | r.field("DESC_SIZE_HEIGHT", self.height)),
            (r.DESC_JOB_ID, self.job_id & 0xFFFF),
            (r.DESC_MERGE, r.field("DESC_MERGE_K", self.k)
             | r.field("DESC_MERGE_PEDESTAL", self.pedestal)),
            (r.DESC_LEVELS, r.field("DESC_LEVELS_CLIP", self.clip)
             | r.field("DESC_LEVELS_CEILING", self.ceiling)),
            (r.DESC_DEFECT, self.threshold & 0xFFF),
            (r.DESC_TIMEOUT, self.line_timeout & 0xFFFFFF),
            (r.DESC_DENOISE, self.h & 0xFF),
        ]
        for n in range(4):
            word = 0
            for i in range(4):
                word |= (self.dn_strength[4 * n + i] & 0xFF) << (8 * i)
            writes.append((r.DESC_DN_STRENGTH(n), word))
        writes += [
            (r.DESC_IN_BASE_LO, self.in_base & 0xFFFFFFFF),
            (r.DESC_IN_BASE_HI, (self.in_base >> 32) & 0xFF),
            (r.DESC_FRAME_PITCH, self.frame_pitch & 0xFFFFFFFF),
            (r.DESC_OUT_BASE_LO, self.out_base & 0xFFFFFFFF),
            (r.DESC_OUT_BASE_HI, (self.out_base >> 32) & 0xFF),
            (r.DESC_OUT_STRIDE, self.out_stride & 0xFFFFFF),
            (r.DESC_STATS_BASE_LO, self.stats_base & 0xFFFFFFFF),
            (r.DESC_STATS_BASE_HI, (self.stats_base >> 32) & 0xFF),
            (r.DESC_ALIGN, self.margin & 0xFFFF),
        ]
        for f, fs in enumerate(self.frame):
            writes.append((r.FRAME_GAIN(f), r.field("FRAME_GAIN_GAIN", fs.gain)
                           | r.field("FRAME_GAIN_EXP", fs.exp_index)))
            writes.append((r.FRAME_BLACK01(f), fs.black[0] | fs.black[1] << 16))
            writes.append((r.FRAME_BLACK23(f), fs.black[2] | fs.black[3] << 16))
            for c in range(4):
                writes.append((r.FRAME_NOISE(f, c), r.field("FRAME_NOISE_A", fs.noise_a[c])
                               | r.field("FRAME_NOISE_B", fs.noise_b[c])))
        return writes


@dataclass
class Layout:
    rs: int
    w1: int
    h1: int
    s1: int
    o1: int
    w2: int
    h2: int
    s2: int
    o2: int
    w3: int
    h3: int
    s3: int
    o3: int
    region: int


def writes_pyramid(desc):
    return bool(desc.pyramid or desc.align)


def layout(width, height, pyramid):
    rs = up64(3 * width // 2)
    w1, h1 = width // 2, height // 2
    s1 = up64(2 * w1)
    o1 = rs * height
    w2, h2 = ceil_div(width, 8), ceil_div(height, 8)
    s2 = up64(2 * w2)
    o2 = o1 + s1 * h1
    w3, h3 = ceil_div(width, 32), ceil_div(height, 32)
    s3 = up64(2 * w3)
    o3 = o2 + s2 * h2
    region = o3 + s3 * h3 if pyramid else rs * height
    return Layout(rs, w1, h1, s1, o1, w2, h2, s2, o2, w3, h3, s3, o3, region)


def validate(desc, queue_count=0, halted=False):
    if queue_count >= QUEUE_DEPTH:
        return PUSH_QUEUE_FULL
    if halted:
        return PUSH_HALTED

    if desc.mode == 3:
        return PUSH_MODE
    low, high = (2, 3) if desc.mode == MODE_VIDEO else (2, 8)
    if not low <= desc.frames <= high:
        return PUSH_MODE

    if desc.ref_index >= desc.frames:
        return PUSH_REF_INDEX

    w, h = desc.width, desc.height
    if w % 2 or h % 2 or w < 64 or h < 64 or w > 8192 or h > 6144:
        return PUSH_SIZE
    if desc.mode == MODE_VIDEO and (w > 3840 or h > 2160):
        return PUSH_SIZE

    frames = desc.frame[:desc.frames]
    for fs in frames:
        if fs.gain == 0 or (desc.mode == MODE_BURST and fs.gain != GAIN_ONE):
            return PUSH_GAIN

    bases = (desc.in_base, desc.out_base, desc.stats_base)
    if any(b % 256 for b in bases) or desc.frame_pitch % 256:
        return PUSH_ALIGNMENT
    if desc.out_stride % 64 or desc.out_stride < (2 if desc.curve else 4) * w:
        return PUSH_ALIGNMENT

    if desc.frame_pitch < layout(w, h, writes_pyramid(desc)).region:
        return PUSH_PITCH

    if any(desc.pedestal > b for fs in frames for b in fs.black):
        return PUSH_PEDESTAL
    return PUSH_OK


# stream input

@dataclass
class Beats:
    tdata: np.ndarray
    tuser: np.ndarray
    tlast: np.ndarray


@dataclass
class Gap:
    cycles: int


@dataclass
class IngestJob:
    desc: Descriptor
    frames: list
    index: int = 0
    receiving: bool = False
    line: int = 0
    beat: int = 0
    discard: bool = False
    extra_armed: bool = False
    frame_faulted: bool = False
    frame_error: bool = False
    sequence_error: bool = False
    buffer: np.ndarray = None


class IngestModel:
    def __init__(self):
        self.pending = deque()
        self.job = None
        self.done = []
        self.frames_dropped = 0
        self.seq_errors = 0
        self.frame_errors = 0
        self.idle = 0
        self.last_ingested = 0

    def push(self, desc):
        self.pending.append(IngestJob(desc, [None] * desc.frames))
        self._next_job()

    def _next_job(self):
        if self.job is None and self.pending:
            self.job = self.pending.popleft()

    def play(self, items):
        for item in items:
            if isinstance(item, Gap):
                self._gap(item.cycles)
            else:
                self._beats(item)

    # faults

    def _fault(self):
        job = self.job
        job.frame_error = True
        if not job.frame_faulted:
            job.frame_faulted = True
            self.frame_errors += 1

    def _begin(self, index):
        job = self.job
        job.index = index
        job.receiving = True
        job.line = 0
        job.beat = 0
        job.discard = False
        job.extra_armed = False
        job.frame_faulted = False
        job.buffer = np.zeros((job.desc.height, job.desc.width), dtype=np.int64)

    def _complete_frame(self):
        job = self.job
        job.frames[job.index] = job.buffer
        job.buffer = None
        job.receiving = False
        job.discard = False
        job.index += 1
        if job.index == job.desc.frames:
            self.last_ingested = job.desc.job_id
            self.done.append(job)
            self.job = None
            self._next_job()
        else:
            job.extra_armed = True

    def _line_done(self):
        job = self.job
        job.line += 1
        job.beat = 0
        if job.line == job.desc.height:
            self._complete_frame()

    def _start_of_frame(self, exposure):
        job = self.job
        if job is not None and job.receiving:
            self._fault()
            self._complete_frame()
        job = self.job
        if job is None:
            self.frames_dropped += 1
            return
        job.extra_armed = False
        if not job.desc.exp_match:
            self._begin(job.index)
            return

        expected = [fs.exp_index for fs in job.desc.frame[:job.desc.frames]]
        if job.index > 0 and exposure != expected[job.index]:
            self.seq_errors += 1
            job.sequence_error = True
            job.index = 0
        if exposure == expected[job.index]:
            self._begin(job.index)
        else:
            self.frames_dropped += 1

    def _data(self, pixels, ends_line):
        job = self.job
        if job is None or not job.receiving:
            if job is not None and job.extra_armed and len(pixels):
                self._fault()
                job.extra_armed = False
            return
        if job.discard:
            if ends_line:
                job.discard = False
            return

        beats = len(pixels) // 2
        per_line = job.desc.width // 2
        take = min(beats, per_line - job.beat)
        column = 2 * job.beat
        job.buffer[job.line, column:column + 2 * take] = pixels[:2 * take]
        job.beat += take

        if job.beat == per_line:
            long_line = not (take == beats and ends_line)
            if long_line:
                self._fault()
            self._line_done()
            if long_line and not ends_line and self.job is job and job.receiving:
                job.discard = True
        elif ends_line:
            self._fault()
            self._line_done()

    def _gap(self, cycles):
        self.idle += cycles
        job = self.job
        if job is None or not job.receiving:
            return
        timeout = job.desc.line_timeout
        if timeout and self.idle >= timeout:
            self._fault()
            self._complete_frame()

    def _beats(self, chunk):
        tdata = chunk.tdata.astype(np.int64)
        pixels = np.stack([tdata & 0xFFF, (tdata >> 16) & 0xFFF], axis=1).reshape(-1)
        sof = np.flatnonzero(chunk.tuser & 1)
        last = np.flatnonzero(chunk.tlast)
        count = len(tdata)
        if count:
            self.idle = 0
        position = 0
        while position < count:
            if chunk.tuser[position] & 1:
                self._start_of_frame(int(chunk.tuser[position]) >> 1 & 7)
            next_last = last[np.searchsorted(last, position)] if len(last) and \
                last[-1] >= position else count
            following = np.searchsorted(sof, position, side="right")
            next_sof = sof[following] if following < len(sof) else count
            end = min(next_last, next_sof - 1, count - 1)
            self._data(pixels[2 * position:2 * end + 2], end == next_last)
            position = end + 1


# pixel processing at ingest

def channel_map(height, width):
    y, x = np.mgrid[0:height, 0:width]
    return 2 * (y % 2) + (x % 2)


def green_mask(height, width, bayer):
    y, x = np.mgrid[0:height, 0:width]
    odd = (x + y) % 2 == 1
    return odd if bayer in (0, 3) else ~odd


def same_color_index(n, halo=2):
    # -2 reads 0, -1 reads 1, n reads n - 2, n + 1 reads n - 1
    index = np.arange(-halo, n + halo)
    index = np.where(index < 0, index % 2, index)
    return np.where(index >= n, n - 2 + index % 2, index)


def padded(image, halo=2):
    h, w = image.shape
    return image[np.ix_(same_color_index(h, halo), same_color_index(w, halo))]


def correct_defects(raw, bayer, threshold):
    h, w = raw.shape
    rows = np.arange(h)[:, None]
    cols = np.arange(w)[None, :]

    # a neighbour outside the frame is taken at the opposite offset
    def tap(dy, dx):
        ty = np.where((rows + dy < 0) | (rows + dy >= h), rows - dy, rows + dy)
        tx = np.where((cols + dx < 0) | (cols + dx >= w), cols - dx, cols + dx)
        return raw[ty, tx]

    green_taps = [(-1, -1), (-1, 1), (1, -1), (1, 1), (0, -2), (0, 2), (-2, 0), (2, 0)]
    other_taps = [(0, -2), (0, 2), (-2, 0), (2, 0), (-2, -2), (-2, 2), (2, -2), (2, 2)]
    green = np.stack([tap(dy, dx) for dy, dx in green_taps])
    other = np.stack([tap(dy, dx) for dy, dx in other_taps])
    is_green = green_mask(h, w, bayer)
    high = np.where(is_green, green.max(axis=0), other.max(axis=0))
    low = np.where(is_green, green.min(axis=0), other.min(axis=0))
    out = np.where(raw > high + threshold, high, raw)
    return np.where(raw < low - threshold, low, out)


def store_values(desc, f, raw):
    h, w = raw.shape
    corrected = correct_defects(raw, desc.bayer, desc.threshold) if desc.defect else raw
    black = np.array(desc.frame[f].black, dtype=np.int64)[channel_map(h, w)]
    return np.clip(corrected - black + desc.pedestal, 0, RAW_MAX)


def pack_raw(stored):
    even = stored[:, 0::2].astype(np.uint32)
    odd = stored[:, 1::2].astype(np.uint32)
    word = even | odd << 12
    out = np.stack([word & 0xFF, word >> 8 & 0xFF, word >> 16 & 0xFF], axis=2)
    return out.reshape(stored.shape[0], -1).astype(np.uint8)


def pyramid_reduce(level, out_height, out_width):
    h, w = level.shape
    rows = np.clip(4 * np.arange(out_height)[:, None] + 1 + np.arange(-2, 3)[None, :], 0, h - 1)
    cols = np.clip(4 * np.arange(out_width)[:, None] + 1 + np.arange(-2, 3)[None, :], 0, w - 1)
    vertical = np.einsum("a,rac->rc", PYRAMID_TAPS, level[rows])
    total = np.einsum("b,rcb->rc", PYRAMID_TAPS, vertical[:, cols])
    return (total + 128) // 256


def pyramid(desc, f, stored):
    lay = layout(desc.width, desc.height, True)
    signed = stored - desc.pedestal
    quad = signed[0::2, 0::2] + signed[0::2, 1::2] + signed[1::2, 0::2] + signed[1::2, 1::2]
    g1 = np.clip((quad * desc.frame[f].gain + 512) // 1024, 0, desc.ceiling)
    g2 = pyramid_reduce(g1, lay.h2, lay.w2)
    g3 = pyramid_reduce(g2, lay.h3, lay.w3)
    return g1, g2, g3


# merge

def msb(values):
    _, exponent = np.frexp(values.astype(np.float64))
    return exponent.astype(np.int64) - 1


def shift_down(values, amount):
    return np.where(amount >= 0, values >> np.maximum(amount, 0), values << np.maximum(-amount, 0))


# 2^31 / vm for vm in [2^15, 2^16), from the table and one newton step
def reciprocal(vm):
    r0 = RECIP[(vm >> 7) & 255]
    g = (1 << 31) - vm * r0
    return r0 + ((r0 * g) >> 31)


def weight(d9, m9, a, b, k):
    d = np.abs(np.asarray(d9, dtype=np.int64))
    m9 = np.maximum(np.asarray(m9, dtype=np.int64), 0)
    a = np.asarray(a, dtype=np.int64)
    b = np.asarray(b, dtype=np.int64)

    # variance times 81 * 256
    v = np.maximum(VAR_ONE, ((9 * a * m9) >> 8) + VAR_ONE * b)
    ev = msb(v)
    vm = shift_down(v, ev - 15)
    r = reciprocal(vm)

    # squared difference
    sd = msb(np.maximum(d, 1)) - 15
    dm = shift_down(d, sd)
    q = dm * dm
    top = q >> 31
    qm = q >> (15 + top)

    p2 = ((qm * r) >> 16) * k
    e = 2 * sd + top - ev + 11
    half = np.where(e < 0, 1 << np.maximum(-e - 1, 0), 0)
    t = np.where(e >= 0, p2 << np.maximum(e, 0), (p2 + half) >> np.maximum(-e, 0))
    w = np.where(t < 256, 256 - t, 0)
    return np.where(d == 0, 256, w)


def tap_sum(image):
    h, w = image.shape[0] - 4, image.shape[1] - 4
    total = np.zeros((h, w), dtype=np.int64)
    for dy in (0, 2, 4):
        for dx in (0, 2, 4):
            total += image[dy:dy + h, dx:dx + w]
    return total


def normalize(s, w):
    s = np.asarray(s, dtype=np.int64)
    w = np.asarray(w, dtype=np.int64)
    safe = np.maximum(w, 1)
    value = np.minimum(OUT_MAX, (s + 8 * safe) // (16 * safe))
    return np.where(s <= 0, 0, value)


def fallback_frame(desc):
    order = [desc.ref_index] + [f for f in range(desc.frames) if f != desc.ref_index]
    gains = [desc.frame[f].gain for f in range(desc.frames)]
    best = max(gains)
    return next(f for f in order if gains[f] == best)


@dataclass
class MergeResult:
    output: np.ndarray
    weights: np.ndarray
    scaled: np.ndarray
    reference_clipped: np.ndarray
    fallback: int


def merge(desc, stored, vectors=None):
    frames = desc.frames
    h, w = desc.height, desc.width
    channel = channel_map(h, w)
    reference = desc.ref_index

    scaled = np.stack([(stored[f] - desc.pedestal) * desc.frame[f].gain for f in range(frames)])
    blacks = [np.array(desc.frame[f].black, dtype=np.int64)[channel] for f in range(frames)]
    clipped = np.stack([stored[f] + blacks[f] - desc.pedestal > desc.clip for f in range(frames)])
    taps = None
    if vectors is not None:
        scaled, clipped, taps = tcn_align.displace(scaled, clipped, vectors)

    ref_padded = padded(scaled[reference])
    m9 = tap_sum(ref_padded)

    weights = np.zeros((frames, h, w), dtype=np.int64)
    ref_clipped = clipped[reference]
    weights[reference] = np.where(ref_clipped, 0, 256)
    for f in range(frames):
        if f == reference:
            continue
        d9 = tap_sum(padded(scaled[f]) - ref_padded) if taps is None else taps[f] - m9
        a = np.array(desc.frame[f].noise_a, dtype=np.int64)[channel]
        b = np.array(desc.frame[f].noise_b, dtype=np.int64)[channel]
        tested = weight(d9, m9, a, b, desc.k)
        tested = np.where(ref_clipped, 256, tested)
        weights[f] = np.where(clipped[f], 0, tested)

    s = (weights * scaled).sum(axis=0)
    total = weights.sum(axis=0)
    fallback = fallback_frame(desc)
    spare = np.clip((scaled[fallback] + 8) // 16, 0, OUT_MAX)
    output = np.where(total > 0, normalize(s, total), spare)
    return MergeResult(output, weights, scaled, ref_clipped, fallback)


def apply_curve(points, values):
    points = np.asarray(points, dtype=np.int64)
    values = np.asarray(values, dtype=np.int64)
    segment = values >> CURVE_FRAC_BITS
    frac = values & ((1 << CURVE_FRAC_BITS) - 1)
    low = points[segment]
    slope = points[segment + 1] - low
    step = (slope * frac + (1 << (CURVE_FRAC_BITS - 1))) >> CURVE_FRAC_BITS
    return np.clip(low + step, 0, CURVE_MAX)


def tile_grid(desc):
    return ceil_div(desc.width, TILE), ceil_div(desc.height, TILE)


def tile_sums(image, desc):
    cols, rows = tile_grid(desc)
    h, w = image.shape
    full = np.zeros((rows * TILE, cols * TILE), dtype=np.int64)
    full[:h, :w] = image
    return full.reshape(rows, TILE, cols, TILE).sum(axis=(1, 3))


def statistics(desc, result, vectors=None):
    cols, rows = tile_grid(desc)
    ones = np.ones((desc.height, desc.width), dtype=np.int64)
    pixels = tile_sums(ones, desc)
    clipped = tile_sums(result.reference_clipped.astype(np.int64), desc)
    alternates = [f for f in range(desc.frames) if f != desc.ref_index]

    records = np.zeros((rows, cols, 8), dtype=np.uint32)
    row_index, col_index = np.mgrid[0:rows, 0:cols]
    records[:, :, 0] = clipped & 0xFFFF | col_index << 16 | row_index << 24
    for slot, f in enumerate(alternates):
        mean = tile_sums(result.weights[f], desc) // pixels
        records[:, :, 1 + slot] = (mean & 0x1FF) << 16
        if vectors is not None:
            records[:, :, 1 + slot] |= tcn_align.record_fields(vectors[f]).reshape(rows, cols)
    return records.reshape(rows * cols, 8)


# memory image

class MemoryImage:
    PAGE = 4096

    def __init__(self):
        self.pages = {}

    def write(self, address, data):
        data = np.asarray(data, dtype=np.uint8).reshape(-1)
        offset = 0
        while offset < len(data):
            page, start = divmod(address + offset, self.PAGE)
            count = min(self.PAGE - start, len(data) - offset)
            if page not in self.pages:
                self.pages[page] = (np.zeros(self.PAGE, np.uint8), np.zeros(self.PAGE, bool))
            values, written = self.pages[page]
            values[start:start + count] = data[offset:offset + count]
            written[start:start + count] = True
            offset += count

    def write_rows(self, base, stride, rows):
        for y, row in enumerate(rows):
            self.write(base + y * stride, row)

    def byte_count(self):
        return int(sum(written.sum() for _, written in self.pages.values()))

    def runs(self, line_bytes=64):
        for page in sorted(self.pages):
            values, written = self.pages[page]
            edges = np.flatnonzero(np.diff(np.concatenate(([0], written.view(np.int8), [0]))))
            for start, stop in zip(edges[0::2], edges[1::2]):
                position = start
                while position < stop:
                    limit = min(stop, (position // line_bytes + 1) * line_bytes)
                    yield page * self.PAGE + position, values[position:limit].tobytes()
                    position = limit


# one job from frames as received to memory

@dataclass
class JobResult:
    desc: Descriptor
    layout: Layout
    raw: list
    stored: list
    merge: MergeResult
    records: np.ndarray
    frame_error: bool = False
    sequence_error: bool = False
    vectors: np.ndarray = None
    image: np.ndarray = None


def words_to_bytes(values, width_bytes):
    values = np.asarray(values, dtype=np.uint64)
    shifts = np.arange(width_bytes, dtype=np.uint64) * np.uint64(8)
    return ((values[..., None] >> shifts) & np.uint64(0xFF)).astype(np.uint8).reshape(
        values.shape[:-1] + (-1,))


def run_job(desc, raw_frames, memory=None):
    lay = layout(desc.width, desc.height, writes_pyramid(desc))
    stored = [store_values(desc, f, raw_frames[f].astype(np.int64)) for f in range(desc.frames)]
    levels = None
    if writes_pyramid(desc):
        levels = [pyramid(desc, f, stored[f]) for f in range(desc.frames)]

    if memory is not None:
        for f in range(desc.frames):
            region = desc.in_base + f * desc.frame_pitch
            memory.write_rows(region, lay.rs, pack_raw(stored[f]))
            if levels is not None:
                g1, g2, g3 = levels[f]
                memory.write_rows(region + lay.o1, lay.s1, words_to_bytes(g1, 2))
                memory.write_rows(region + lay.o2, lay.s2, words_to_bytes(g2, 2))
                memory.write_rows(region + lay.o3, lay.s3, words_to_bytes(g3, 2))

    vectors = tcn_align.estimate(desc, levels) if desc.align else None
    result = merge(desc, stored, vectors)
    records = statistics(desc, result, vectors)
    image = result.output
    if desc.denoise:
        image = tcn_denoise.denoise_job(desc, image, result.weights.sum(axis=0))
    if memory is not None:
        if desc.curve:
            curved = apply_curve(desc.curve_points, image)
            memory.write_rows(desc.out_base, desc.out_stride, words_to_bytes(curved, 2))
        else:
            memory.write_rows(desc.out_base, desc.out_stride, words_to_bytes(image, 4))
        if desc.stats:
            memory.write(desc.stats_base, words_to_bytes(records, 4).reshape(-1))
    return JobResult(desc, lay, raw_frames, stored, result, records, vectors=vectors, image=image)


# a whole case: pushes, stream and completions in program order

@dataclass
class PushOutcome:
    desc: Descriptor
    code: int
    slot: int = -1
    tag: int = -1


class CaseModel:
    def __init__(self):
        self.ingest = IngestModel()
        self.accepted = []
        self.queue = []
        self.dropped = []
        self.pushes = []
        self.completed = 0
        self.pushed_since_reset = 0
        self.halted = False
        self.memory = MemoryImage()
        self.results = []
        self.curve_banks = [[0] * CURVE_POINTS for _ in range(CURVE_BANKS)]

    def queue_count(self):
        return len(self.queue)

    # Tags are assumed to follow push order from reset, as the slots of a ring of four.
    def push(self, desc):
        code = validate(desc, self.queue_count(), self.halted)
        outcome = PushOutcome(desc.copy(), code)
        if code == PUSH_OK and desc.curve:
            outcome.desc.curve_points = list(self.curve_banks[desc.curve_bank])
        if code == PUSH_OK:
            outcome.slot = len(self.accepted)
            outcome.tag = self.pushed_since_reset % QUEUE_DEPTH
            self.pushed_since_reset += 1
            self.accepted.append(outcome.desc)
            self.queue.append(outcome.desc)
            self.ingest.push(outcome.desc)
        self.pushes.append(outcome)
        return outcome

    def curve_bank_busy(self, bank):
        return any(d.curve and d.curve_bank == bank for d in self.queue)

    # A job whose frames have all arrived may complete at any time, so a write to its bank
    # has no single expected outcome.
    def curve_bank_settling(self, bank):
        return any(j.desc.curve and j.desc.curve_bank == bank for j in self.ingest.done)

    def curve_write(self, bank, word, value):
        # true when the write is accepted, false when it answers PSLVERR
        if word >= CURVE_WORDS or self.curve_bank_busy(bank):
            return False
        points = self.curve_banks[bank]
        points[2 * word] = value & CURVE_MAX
        if 2 * word + 1 < CURVE_POINTS:
            points[2 * word + 1] = (value >> 16) & CURVE_MAX
        return True

    def curve_read(self, bank, word):
        points = self.curve_banks[bank]
        value = points[2 * word]
        if 2 * word + 1 < CURVE_POINTS:
            value |= points[2 * word + 1] << 16
        return value

    def stream(self, items):
        self.ingest.play(items)

    def wait_done(self, count):
        while self.completed < count:
            if not self.ingest.done:
                raise RuntimeError(f"job {len(self.results)} never receives all its frames")
            job = self.ingest.done.pop(0)
            result = run_job(job.desc, job.frames, self.memory)
            result.frame_error = job.frame_error
            result.sequence_error = job.sequence_error
            self.results.append(result)
            self.queue.pop(0)
            self.completed += 1

    # A halt drops every queued job, whatever stage it had reached.
    def halt(self):
        self.dropped.extend(self.queue)
        self.queue = []
        self.ingest.pending.clear()
        self.ingest.job = None
        self.ingest.done.clear()
        self.halted = True

    def abort(self):
        self.halt()

    def clear_halt(self):
        self.halted = False

    def reset(self):
        self.halt()
        self.halted = False
        self.ingest = IngestModel()
        self.completed = 0
        self.pushed_since_reset = 0
        self.curve_banks = [[0] * CURVE_POINTS for _ in range(CURVE_BANKS)]
