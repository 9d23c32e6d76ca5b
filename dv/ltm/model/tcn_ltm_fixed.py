from dataclasses import dataclass, field

import numpy as np

G_FRAC = 11
D_FRAC = 13
E_FRAC = 16
E_LIMIT = 1 << (E_FRAC + 5)
GAIN_LIMIT = 1 << 15
HIST_BINS = 64
COUNT_MAX = (1 << 32) - 1
RANGE_STEP = 512
RANGE_FRAC = 8

BAYER_COLORS = {
    0: ("r", "gr", "gb", "b"),
    1: ("gr", "r", "b", "gb"),
    2: ("gb", "b", "r", "gr"),
    3: ("b", "gb", "gr", "r"),
}

LOG2_TABLE = [int(np.floor(2048 * np.log2(1 + i / 64) + 0.5)) for i in range(65)]
EXP2_TABLE = [int(np.floor(32768 * 2 ** (i / 64) + 0.5)) for i in range(65)]

# spatial taps per fine parity: (coarse offset from fine >> 1, weight)
# the taps reach two coarse samples out, so a quad next to an edge that moved by one coarse
# spacing still finds a sample of its own side
KERNEL = {
    0: ((-2, 1), (0, 1), (2, 1)),
    1: ((-1, 1), (2, 1)),
}

DEFAULT_RANGE = [255, 250, 224, 180, 128, 80, 45, 22, 10, 4, 2, 1, 1, 1, 1, 1]
DEFAULT_BASE = [7168 + 1024 * i for i in range(33)]
IDENTITY_BASE = [2048 * i for i in range(33)]
IDENTITY_DETAIL = [512 * j for j in range(1, 17)]


@dataclass
class Job:
    bayer: int = 0
    weights: tuple = (64, 64, 64, 64)
    pedestal_in: int = 0
    pedestal_out: int = 0
    levels: int = 5
    shift: int = 0
    out_width: int = 14
    gain_min: int = -GAIN_LIMIT
    gain_max: int = GAIN_LIMIT - 1
    hist_low: int = 0
    hist_shift: int = 10
    in_clip: int = (1 << 20) - 1


@dataclass
class Bank:
    base: list = field(default_factory=lambda: list(DEFAULT_BASE))
    detail: list = field(default_factory=lambda: [list(IDENTITY_DETAIL) for _ in range(4)])
    range_table: list = field(default_factory=lambda: list(DEFAULT_RANGE))


def identity_bank(range_table=None):
    return Bank(base=list(IDENTITY_BASE),
                range_table=list(DEFAULT_RANGE if range_table is None else range_table))


def level_sizes(height, width, levels):
    sizes = [(height // 2, width // 2)]
    for _ in range(levels):
        h, w = sizes[-1]
        sizes.append(((h + 1) // 2, (w + 1) // 2))
    return sizes


def kernel_taps(size, coarse_size, kernel=KERNEL):
    x = np.arange(size)
    parity = x & 1
    base = x >> 1
    slots = max(len(kernel[0]), len(kernel[1]))
    taps = []
    for t in range(slots):
        index = np.zeros(size, dtype=np.int64)
        weight = np.zeros(size, dtype=np.int64)
        for p in (0, 1):
            if t < len(kernel[p]):
                offset, w = kernel[p][t]
                sel = parity == p
                index[sel] = np.clip(base[sel] + offset, 0, coarse_size - 1)
                weight[sel] = w
        taps.append((index, weight))
    return taps


def saturate(v, low, high):
    return np.clip(v, low, high)


def quad_channels(raw, job):
    planes = {}
    for c in range(4):
        y, x = divmod(c, 2)
        planes[BAYER_COLORS[job.bayer][c]] = raw[y::2, x::2].astype(np.int64)
    return planes


def luma(raw, job):
    names = ("r", "gr", "gb", "b")
    weight = dict(zip(names, job.weights))
    total = 0
    for name, plane in quad_channels(raw, job).items():
        total = total + weight[name] * np.maximum(plane - job.pedestal_in, 0)
    return total


# leading one and interpolated table
def log2_fixed(y):
    v = np.maximum(np.asarray(y, dtype=np.int64), 256)
    lead = np.frexp(v.astype(np.float64))[1].astype(np.int64) - 1
    left = np.maximum(14 - lead, 0)
    right = np.maximum(lead - 14, 0)
    mantissa = ((v << left) >> right) & 0x3FFF
    index = mantissa >> 8
    rest = mantissa & 255
    table = np.array(LOG2_TABLE, dtype=np.int64)
    low = table[index]
    frac = low + (((table[index + 1] - low) * rest + 128) >> 8)
    return (lead - 8) * 2048 + frac


def g0_plane(raw, job):
    return log2_fixed(luma(raw, job))


def gaussian_down(g):
    taps = (1, 4, 6, 4, 1)
    height, width = g.shape
    cols = np.arange(0, width, 2)
    rows = np.arange(0, height, 2)
    horizontal = np.zeros((height, len(cols)), dtype=np.int64)
    for t, w in zip(range(-2, 3), taps):
        horizontal += w * g[:, np.clip(cols + t, 0, width - 1)]
    total = np.zeros((len(rows), len(cols)), dtype=np.int64)
    for t, w in zip(range(-2, 3), taps):
        total += w * horizontal[np.clip(rows + t, 0, height - 1), :]
    return (total + 128) >> 8


def pyramid(g0, levels):
    planes = [g0]
    for _ in range(levels):
        planes.append(gaussian_down(planes[-1]))
    return planes


# four times the co-sited average, no rounding
def plain_upsample4(coarse, height, width):
    def axis_maps(size, coarse_size):
        x = np.arange(size)
        low = x >> 1
        high = np.minimum(low + (x & 1), coarse_size - 1)
        return low, high

    row_low, row_high = axis_maps(height, coarse.shape[0])
    col_low, col_high = axis_maps(width, coarse.shape[1])
    rows = coarse[row_low, :] + coarse[row_high, :]
    return rows[:, col_low] + rows[:, col_high]


def detail_band(fine, coarse):
    return 4 * fine - plain_upsample4(coarse, *fine.shape)


def range_weight(diff, table):
    table = np.maximum(np.asarray(table, dtype=np.int64), 1)
    d = np.abs(diff)
    index = np.minimum(d >> 9, 15)
    frac = d & (RANGE_STEP - 1)
    low = table[index]
    step = table[np.minimum(index + 1, 15)] - low
    drop = 9 - RANGE_FRAC
    half = (1 << drop) >> 1
    interp = (low << RANGE_FRAC) + ((step * frac + half) >> drop)
    return np.where(d >> 9 >= 15, table[15] << RANGE_FRAC, interp)


def guided_upsample(e_coarse, g_fine, g_coarse, table, kernel=KERNEL):
    height, width = g_fine.shape
    row_taps = kernel_taps(height, g_coarse.shape[0], kernel)
    col_taps = kernel_taps(width, g_coarse.shape[1], kernel)
    total = np.zeros((height, width), dtype=np.int64)
    weight_sum = np.zeros((height, width), dtype=np.int64)
    for row_index, row_weight in row_taps:
        e_rows = e_coarse[row_index, :]
        g_rows = g_coarse[row_index, :]
        for col_index, col_weight in col_taps:
            spatial = row_weight[:, None] * col_weight[None, :]
            w = spatial * range_weight(g_fine - g_rows[:, col_index], table)
            total += w * e_rows[:, col_index]
            weight_sum += w
    return (2 * total + weight_sum) // (2 * weight_sum)


def base_curve(g, points):
    p = np.asarray(points, dtype=np.int64)
    index = g >> 11
    frac = g & 2047
    return p[index] + (((p[index + 1] - p[index]) * frac + 1024) >> 11)


def detail_curve(d, points):
    q = np.asarray([0] + list(points), dtype=np.int64)
    a = np.abs(d)
    index = np.minimum(a >> 11, 15)
    frac = a - (index << 11)
    m = 4 * q[index] + ((4 * (q[index + 1] - q[index]) * frac + 1024) >> 11)
    return np.where(d < 0, -m, m)


def base_gain(g_top, bank):
    return (base_curve(g_top, bank.base) - g_top) << (E_FRAC - G_FRAC)


def reconstruct(planes, bank, kernel=KERNEL):
    levels = len(planes) - 1
    e = base_gain(planes[levels], bank)
    stored = {}
    for k in range(levels - 1, 0, -1):
        fine = planes[k]
        detail = detail_band(fine, planes[k + 1])
        e_up = guided_upsample(e, fine, planes[k + 1], bank.range_table, kernel)
        correction = (detail_curve(detail, bank.detail[k - 1]) - detail) << (E_FRAC - D_FRAC)
        e = saturate(e_up + correction, -E_LIMIT, E_LIMIT - 1)
        stored[k] = e
    return stored


def gain_plane_e1(e1):
    rounded = (e1 + (1 << (E_FRAC - G_FRAC - 1))) >> (E_FRAC - G_FRAC)
    return saturate(rounded, -GAIN_LIMIT, GAIN_LIMIT - 1)


def pack_gain_plane(e1, g1):
    return ((e1 & 0xFFFF) << 16 | g1).astype(np.uint32)


def unpack_gain_plane(words):
    words = words.astype(np.int64)
    e1 = words >> 16
    return np.where(e1 >= 1 << 15, e1 - (1 << 16), e1), words & 0xFFFF


def exp2_mantissa(frac):
    table = np.array(EXP2_TABLE, dtype=np.int64)
    index = frac >> 5
    rest = frac & 31
    low = table[index]
    return low + (((table[index + 1] - low) * rest + 16) >> 5)


def final_gain(g0, e1, g1, job, bank, kernel=KERNEL):
    if e1 is None:
        e0 = np.zeros(g0.shape, dtype=np.int64)
    else:
        e0 = guided_upsample(e1, g0, g1, bank.range_table, kernel)
    return saturate(e0, job.gain_min, job.gain_max)


def scale_output(raw, job, e0):
    exponent = np.repeat(np.repeat(e0 >> 11, 2, axis=0), 2, axis=1)
    mantissa = exp2_mantissa(np.repeat(np.repeat(e0 & 2047, 2, axis=0), 2, axis=1))
    shift = 15 + job.shift - exponent
    product = (raw.astype(np.int64) - job.pedestal_in) * mantissa
    half = np.where(shift > 0, np.left_shift(1, np.maximum(shift - 1, 0)), 0)
    value = (product + half) >> shift
    return saturate(value + job.pedestal_out, 0, (1 << job.out_width) - 1)


def histogram(g0, raw, job):
    bins = saturate((g0 - job.hist_low) >> job.hist_shift, 0, HIST_BINS - 1)
    counts = np.minimum(np.bincount(bins.ravel(), minlength=HIST_BINS), COUNT_MAX)
    clipped = np.zeros(g0.shape, dtype=bool)
    for y in (0, 1):
        for x in (0, 1):
            clipped |= raw[y::2, x::2] >= job.in_clip
    return counts.astype(np.uint64), int(np.count_nonzero(clipped))


@dataclass
class PyramidPass:
    g0: np.ndarray
    planes: list
    hist: np.ndarray
    clipped: int


@dataclass
class ReconPass:
    e_planes: dict
    gain_plane: np.ndarray


def pyramid_pass(raw, job):
    g0 = g0_plane(raw, job)
    hist, clipped = histogram(g0, raw, job)
    return PyramidPass(g0, pyramid(g0, job.levels), hist, clipped)


def recon_pass(levels, bank, kernel=KERNEL):
    stored = reconstruct(levels.planes, bank, kernel)
    e1 = gain_plane_e1(stored[1])
    return ReconPass(stored, pack_gain_plane(e1, levels.planes[1]))


def apply_pass(raw, job, bank, g0, gain_plane=None, kernel=KERNEL):
    if gain_plane is None:
        e0 = final_gain(g0, None, None, job, bank, kernel)
    else:
        e1, g1 = unpack_gain_plane(gain_plane)
        e0 = final_gain(g0, e1, g1, job, bank, kernel)
    return e0, scale_output(raw, job, e0)


def three_pass(raw, job, bank, kernel=KERNEL):
    levels = pyramid_pass(raw, job)
    recon = recon_pass(levels, bank, kernel)
    e0, out = apply_pass(raw, job, bank, levels.g0, recon.gain_plane, kernel)
    return levels, recon, e0, out


def fused(raw, job, bank, gain_plane=None, kernel=KERNEL):
    levels = pyramid_pass(raw, job)
    e0, out = apply_pass(raw, job, bank, levels.g0, gain_plane, kernel)
    recon = recon_pass(levels, bank, kernel)
    return levels, recon, e0, out


def rounded_scale(raw, job):
    shift = job.shift
    signal = raw.astype(np.int64) - job.pedestal_in
    value = signal if shift == 0 else (signal + (1 << (shift - 1))) >> shift
    return saturate(value + job.pedestal_out, 0, (1 << job.out_width) - 1)


def random_raw(rng, height, width, pedestal):
    log_map = rng.uniform(0.0, 19.5, size=(height // 8 + 1, width // 8 + 1))
    log_map = np.repeat(np.repeat(log_map, 8, axis=0), 8, axis=1)[:height, :width]
    signal = 2.0 ** log_map * rng.uniform(0.5, 1.0, size=(height, width))
    raw = np.floor(signal + rng.normal(0.0, 4.0, size=(height, width))) + pedestal
    return np.clip(raw, 0, (1 << 20) - 1).astype(np.uint32)


def self_test():
    rng = np.random.default_rng(7)

    # identity curves return the scaled input
    for trial in range(6):
        height = 2 * int(rng.integers(32, 100))
        width = 2 * int(rng.integers(32, 160))
        job = Job(bayer=trial % 4, weights=tuple(int(w) for w in rng.integers(0, 257, 4)),
                  pedestal_in=int(rng.integers(0, 4096)), pedestal_out=int(rng.integers(0, 512)),
                  levels=2 + trial % 4, shift=int(rng.integers(0, 9)),
                  out_width=(12, 14)[trial % 2])
        bank = identity_bank(rng.integers(1, 256, 16).tolist())
        raw = random_raw(rng, height, width, job.pedestal_in)
        expected = rounded_scale(raw, job)
        levels, recon, e0, out = three_pass(raw, job, bank)
        assert not e0.any() and np.array_equal(out, expected), "identity, three-pass"
        _, _, e0, out = fused(raw, job, bank, recon.gain_plane)
        assert not e0.any() and np.array_equal(out, expected), "identity, fused"
        _, _, e0, out = fused(raw, job, bank, None)
        assert not e0.any() and np.array_equal(out, expected), "identity, no plane"

    # a flat frame gets one gain
    for levels in (2, 5):
        job = Job(levels=levels, pedestal_in=64)
        raw = np.full((64, 96), 5000, dtype=np.uint32)
        _, recon, e0, out = three_pass(raw, job, Bank())
        assert np.unique(e0).size == 1 and np.unique(out).size == 1, "flat frame"
        assert e0[0, 0] != 0, "flat frame gain"

    # a constant plane upsamples to itself
    for value in (-(1 << 21), -12345, 0, 1, 777777, (1 << 21) - 1):
        coarse_guide = rng.integers(0, 1 << 16, size=(9, 17))
        fine_guide = rng.integers(0, 1 << 16, size=(17, 33))
        plane = np.full(coarse_guide.shape, value, dtype=np.int64)
        table = rng.integers(0, 256, 16).tolist()
        result = guided_upsample(plane, fine_guide, coarse_guide, table)
        assert np.all(result == value), "constant plane"

    # log2 at the table nodes and powers of two
    y = np.array([0, 256, 512, 257 << 6, (1 << 31) - 1])
    assert log2_fixed(y).tolist() == [0, 0, 2048, 2048 * 6 + 12, 22 * 2048 + 2048], "log2"
    print("tcn_ltm_fixed self-test passed")


if __name__ == "__main__":
    self_test()
